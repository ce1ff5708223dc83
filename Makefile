# Atherstone-RSU build, lint and test entry points
SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
SEED ?= 1
JOBS ?= $(shell nproc)

RTL_F := rtl/ath_rsu.f
UNITS := ath_merge ath_rungen ath_runmem ath_keygen ath_ingest ath_store ath_batch ath_dispatch ath_regs ath_ctx

SIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 -CFLAGS -O1
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED)

.PHONY: all lint test elab unit-tests top-tests clean $(addprefix test-,$(UNITS))

all: lint test elab

# Unit testbenches: dv/unit/<unit>/tb.f builds module tb_<unit>
$(BUILD)/%/Vtb_%: FORCE
	@mkdir -p $(BUILD)/$*
	$(VERILATOR) $(SIM_FLAGS) --Mdir $(BUILD)/$* --top-module tb_$* -f dv/unit/$*/tb.f -o Vtb_$* > $(BUILD)/$*/build.log 2>&1 || { tail -40 $(BUILD)/$*/build.log; exit 1; }

test-%: $(BUILD)/%/Vtb_%
	$(BUILD)/$*/Vtb_$* $(RUN_FLAGS)

FORCE:

clean:
	rm -rf $(BUILD)
