# Atherstone-RSU build, lint and test entry points
SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
SEED ?= 1
JOBS ?= $(shell nproc)

RTL_F := rtl/ath_rsu.f
UNITS := ath_merge ath_rungen ath_runmem ath_keygen ath_ingest ath_store ath_batch ath_dispatch ath_regs ath_ctx ath_ctx_save ath_ctx_restore \
	ath_hit_gather ath_hit_store ath_hit_drain ath_fp16

SIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 -CFLAGS -O1
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

.PHONY: all lint test regress elab mutants synth pnr pnr-sta pnr-report gate-sim gate-reset clean FORCE

all: lint test elab

# Lint: Verilator -Wall and slang on the simulation and the synthesis views, FP32 build first,
# then the FP16 build
lint:
	$(VERILATOR) --lint-only -Wall rtl/lint.vlt -f $(RTL_F) --top-module ath_rsu
	$(VERILATOR) --lint-only -Wall -DSYNTHESIS rtl/lint.vlt -f $(RTL_F) syn/fakeram_models.v --top-module ath_rsu
	slang --quiet -f $(RTL_F) --top ath_rsu
	slang --quiet -DSYNTHESIS -f $(RTL_F) syn/fakeram_models.v --top ath_rsu
	$(VERILATOR) --lint-only -Wall -GPAYLOAD_FP16=1 rtl/lint.vlt -f $(RTL_F) --top-module ath_rsu
	$(VERILATOR) --lint-only -Wall -GPAYLOAD_FP16=1 -DSYNTHESIS rtl/lint.vlt -f $(RTL_F) syn/fakeram_models.v \
		--top-module ath_rsu
	slang --quiet -G PAYLOAD_FP16=1 -f $(RTL_F) --top ath_rsu
	slang --quiet -G PAYLOAD_FP16=1 -DSYNTHESIS -f $(RTL_F) syn/fakeram_models.v --top ath_rsu
	@echo "lint: clean"

# Elaboration checks in Yosys on both builds. The front end elaborates as it reads, so the
# FP16 build is read again with the parameter set rather than changed with chparam.
ELAB_READ = read_slang -DSYNTHESIS $(1) -f $(RTL_F) syn/fakeram_models.v --top ath_rsu

elab:
	@mkdir -p $(BUILD)/elab
	yosys -q -l $(BUILD)/elab/elab.log -p '$(call ELAB_READ); script syn/elab.ys'
	yosys -q -l $(BUILD)/elab/elab_fp16.log -p '$(call ELAB_READ,-G PAYLOAD_FP16=1); script syn/elab.ys'
	@echo "elab: clean"

# Unit testbenches: dv/unit/<unit>/tb.f builds module tb_<unit>
define unit_rules
$(BUILD)/$(1)/Vtb_$(1): FORCE
	@mkdir -p $(BUILD)/$(1)
	@$(VERILATOR) $(SIM_FLAGS) --Mdir $(BUILD)/$(1) --top-module tb_$(1) -f dv/unit/$(1)/tb.f -o Vtb_$(1) \
		> $(BUILD)/$(1)/build.log 2>&1 || { tail -40 $(BUILD)/$(1)/build.log; exit 1; }

test-$(1): $(BUILD)/$(1)/Vtb_$(1)
	$(BUILD)/$(1)/Vtb_$(1) $(RUN_FLAGS)
endef
$(foreach unit,$(UNITS),$(eval $(call unit_rules,$(unit))))

# The same testbenches in the FP16 build: test-<unit>_fp16 sets PAYLOAD_FP16 on tb_<unit>
FP16_UNITS := ath_ingest ath_store ath_dispatch ath_regs
define unit_fp16_rules
$(BUILD)/$(1)_fp16/Vtb_$(1): FORCE
	@mkdir -p $(BUILD)/$(1)_fp16
	@$(VERILATOR) $(SIM_FLAGS) -GPAYLOAD_FP16=1 --Mdir $(BUILD)/$(1)_fp16 --top-module tb_$(1) -f dv/unit/$(1)/tb.f \
		-o Vtb_$(1) > $(BUILD)/$(1)_fp16/build.log 2>&1 || { tail -40 $(BUILD)/$(1)_fp16/build.log; exit 1; }

test-$(1)_fp16: $(BUILD)/$(1)_fp16/Vtb_$(1)
	$(BUILD)/$(1)_fp16/Vtb_$(1) $(RUN_FLAGS)
endef
$(foreach unit,$(FP16_UNITS),$(eval $(call unit_fp16_rules,$(unit))))

# The build that synthesis, layout and the gate-level runs take: PAYLOAD_FP16=1 gives the
# FP16 build, in a flow variant and folders of its own
PAYLOAD_FP16 ?= 0
BUILD_FP16 := $(filter 1,$(PAYLOAD_FP16))
SYNTH_VARIANT := $(if $(BUILD_FP16),full_fp16,full)

-include dv/top/top.mk
-include dv/coverage/coverage.mk
-include dv/formal/formal.mk
-include dv/gate/gate.mk

KNOWN_FAIL ?= $(KNOWN_FAIL_TESTS)

# Every unit and top-level test, with one summary line
# Both top-level builds come first with every job, since the runs build with two
test:
	$(MAKE) --no-print-directory -j2 top-build top16-build
	KNOWN_FAIL="$(KNOWN_FAIL)" dv/scripts/run_tests.sh $(addprefix test-,$(UNITS)) $(addprefix test-,$(addsuffix _fp16,$(FP16_UNITS))) \
		$(addprefix top-test-,$(TOP_TESTS)) $(addprefix top16-test-,$(TOP_FP16_TESTS))

# Every test of both builds on each seed of SEEDS (outside CI), one summary line per seed and a
# total. Both top-level testbenches are built, one after the other, before the first seed so
# that the runs only share them.
SEEDS ?= 1
regress:
	@$(MAKE) -s top-build
	@$(MAKE) -s top16-build
	SEEDS="$(SEEDS)" LOG_ROOT=$(BUILD)/regress KNOWN_FAIL="$(KNOWN_FAIL)" dv/scripts/regress.sh \
		$(addprefix test-,$(UNITS)) $(addprefix test-,$(addsuffix _fp16,$(FP16_UNITS))) \
		$(addprefix top-test-,$(TOP_TESTS)) $(addprefix top16-test-,$(TOP_FP16_TESTS))

# Mutants of every unit whose own tests pass
MUTANT_UNITS ?= $(UNITS)
mutants:
	dv/mutants/run.sh $(MUTANT_UNITS)

FORCE:

clean:
	rm -rf $(BUILD)

# Synthesis of the full block with the OpenROAD flow, timed after floorplan (outside CI)
# FLOW_HOME comes from the environment of the flow installation
SYNTH_FLOW = $(MAKE) -f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(CURDIR)/syn/config.mk \
	WORK_HOME=$(CURDIR)/$(BUILD)/syn FLOW_VARIANT=$(SYNTH_VARIANT) PAYLOAD_FP16=$(PAYLOAD_FP16)

# The port path check and the storage report both run, so one failure does not hide the other
synth:
	@test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)" || { echo "synth: FLOW_HOME is not set"; exit 1; }
	$(SYNTH_FLOW) floorplan
	@status=0; \
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/port_paths.tcl RUN_LOG_NAME_STEM=port_paths || status=1; \
	python3 syn/report.py $(BUILD)/syn/reports/asap7/ath_rsu/$(SYNTH_VARIANT) \
		--netlist $(BUILD)/syn/results/asap7/ath_rsu/$(SYNTH_VARIANT)/1_2_yosys.v \
		$(if $(BUILD_FP16),--payload-fp16) || status=1; \
	exit $$status

# Layout of each unit on its own with the stock OpenROAD flow (outside CI). The block is too
# large for one run, so every unit is a design of its own from syn/config.mk and the block's
# SDC: each unit port gets the block's port budgets. PNR_JOBS units run at once.
PNR_ALL_UNITS := ath_ctx ath_store ath_runmem ath_merge ath_rungen ath_dispatch ath_ingest ath_regs ath_keygen ath_batch \
	ath_hit_gather ath_hit_store ath_hit_drain
# The FP16 build (PAYLOAD_FP16=1) lays out only the units whose RTL depends on the build, in a
# work folder of its own; make pnr-sta of that build times the other units from their FP32
# layouts, which it links into the FP16 folder.
PNR_FP16_UNITS := ath_store ath_ingest ath_dispatch ath_regs
PNR_WORK = $(BUILD)/$(if $(BUILD_FP16),pnr_fp16,pnr)
PNR_UNITS ?= $(if $(BUILD_FP16),$(PNR_FP16_UNITS),$(PNR_ALL_UNITS))
PNR_JOBS ?= 3
# The flow runs in a make of its own, without this one's -j and -k, which it does not support
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(PNR_WORK) PAYLOAD_FP16=$(PAYLOAD_FP16)

pnr:
	@test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; $(MAKE) -k -j$(PNR_JOBS) $(addprefix pnr-unit-,$(PNR_UNITS)) || status=1; \
	$(MAKE) pnr-sta || status=1; \
	$(MAKE) pnr-report || status=1; exit $$status

pnr-unit-%:
	@mkdir -p $(PNR_WORK)
	@echo "pnr: $* started $$(date -u +%H:%M)"
	@$(PNR_FLOW) DESIGN_NAME=$* FLOW_VARIANT=$* > $(PNR_WORK)/$*.log 2>&1 \
		|| { echo "pnr: $* failed, see $(PNR_WORK)/$*.log"; tail -20 $(PNR_WORK)/$*.log; exit 1; }
	@echo "pnr: $* finished $$(date -u +%H:%M)"

# Timing of the assembled block: the glue of ath_rsu, synthesized with the units as black
# boxes, and every unit's routed netlist and parasitics. Yosys cannot cost black boxes for
# keep_hierarchy, so the glue is synthesized flat. The flow's run target starts OpenSTA rather
# than openroad, whose link flattens the unit instances that read_spef -path names.
PNR_GLUE_FLOW = $(PNR_FLOW) DESIGN_NAME=ath_rsu FLOW_VARIANT=glue SYNTH_HIERARCHICAL=0 \
	SYNTH_BLACKBOXES="$(PNR_ALL_UNITS)" SYNTH_KEEP_MODULES=

pnr-sta:
	@test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)" || { echo "pnr-sta: FLOW_HOME is not set"; exit 1; }
	@mkdir -p $(PNR_WORK)/results/asap7/ath_rsu
	@$(if $(BUILD_FP16),for unit in $(filter-out $(PNR_FP16_UNITS),$(PNR_ALL_UNITS)); do \
		ln -sfn $(CURDIR)/$(BUILD)/pnr/results/asap7/ath_rsu/$$unit $(PNR_WORK)/results/asap7/ath_rsu/$$unit; done)
	@$(PNR_GLUE_FLOW) $(CURDIR)/$(PNR_WORK)/results/asap7/ath_rsu/glue/1_2_yosys.v > $(PNR_WORK)/glue.log 2>&1 \
		|| { echo "pnr-sta: glue synthesis failed, see $(PNR_WORK)/glue.log"; tail -20 $(PNR_WORK)/glue.log; exit 1; }
	@$(PNR_GLUE_FLOW) run OPENROAD_EXE=$$(command -v sta) RUN_SCRIPT=$(CURDIR)/syn/block_sta.tcl \
		RUN_LOG_NAME_STEM=block_sta

pnr-report:
	python3 syn/pnr_report.py $(if $(README),--readme README.md) $(if $(BUILD_FP16),--payload-fp16) \
		$(PNR_WORK) $(PNR_UNITS)
