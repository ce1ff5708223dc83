# Atherstone-RSU build, lint and test entry points
SHELL := /bin/bash
BUILD ?= build
VERILATOR ?= verilator
SEED ?= 1
JOBS ?= $(shell nproc)

RTL_F := rtl/ath_rsu.f
UNITS := ath_merge ath_rungen ath_runmem ath_keygen ath_ingest ath_store ath_batch ath_dispatch ath_regs ath_ctx ath_ctx_save ath_ctx_restore \
	ath_hit_gather ath_hit_store ath_hit_drain ath_fp16

# The C++ that runs once (construction and the coverage point table) is compiled without
# optimization, because gcc took nine minutes at -O1 on the top-level testbench's table alone
SIM_FLAGS := --binary --timing --assert -j $(JOBS) -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -O2 -MAKEFLAGS OPT_FAST=-O1 -MAKEFLAGS OPT_SLOW=-O0
RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(SEED) +seed=$(SEED)

.PHONY: all lint test test-runs regress elab mutants synth pnr pnr-macro-units pnr-sta pnr-report gate-sim gate-reset clean FORCE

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

# One build of each testbench serves make test, make coverage and the mutant rows, so every
# build counts coverage
COV_FLAGS := --coverage-line
COV_EXTRA_ath_batch := --coverage-user dv/coverage/tb_cover_batch.sv
COV_EXTRA_ath_ingest := --coverage-user dv/coverage/tb_cover_ingest.sv
COV_TOP_SOURCES := $(addprefix dv/coverage/tb_cover_,top.sv batch.sv hit.sv keys.sv ingest.sv)
COV_TOP16_SOURCES := $(COV_TOP_SOURCES) dv/coverage/tb_cover_fp16.sv

# Verilator build of module $(2) into folder $(1), with the rest of the arguments in $(3)
verilate = mkdir -p $(1) && $(VERILATOR) $(SIM_FLAGS) --Mdir $(1) --top-module $(2) -o V$(2) $(3) \
	> $(1)/build.log 2>&1 || { tail -40 $(1)/build.log; exit 1; }

# Test runs keep a log, coverage data and a result line (PASS or FAIL, then seconds) per seed
RUN_DIR := $(BUILD)/runs/seed$(SEED)
RUN_TIMEOUT ?= 900

# Run of binary $(1) with plusargs $(2), after the optional command $(3). A run passes only if it
# exits 0 and writes its coverage data. A failed result is dated back, so the next make repeats
# the run instead of reusing the failure.
run_test = mkdir -p $(@D); rm -f $@ $(@:.result=.dat); start=$$SECONDS; \
	if { $(3) timeout $(RUN_TIMEOUT) $(1) $(RUN_FLAGS) +verilator+coverage+file+$(@:.result=.dat) $(2); } \
		> $(@:.result=.log) 2>&1 && [[ -s $(@:.result=.dat) ]]; then verdict=PASS; \
	else verdict=FAIL; rm -f $(@:.result=.dat); fi; \
	echo "$$verdict $$((SECONDS - start))" > $@; [[ $$verdict == PASS ]] || touch -d @0 $@

# A test target prints its run's log and fails with it
show_run = cat $(<:.result=.log); [[ $$(cut -d' ' -f1 $<) == PASS ]]

# Unit testbenches: dv/unit/<unit>/tb.f builds module tb_<unit>, and <unit>_fp16 is the same
# testbench with PAYLOAD_FP16 set. The generated files are not grouped, so a mutant row
# recompiles only the files that its fault changes.
define unit_rules
$(BUILD)/$(1)$(2)/Vtb_$(1): FORCE
	@$$(call verilate,$$(@D),tb_$(1),$(3) $$(COV_FLAGS) $$(COV_EXTRA_$(1)) --output-groups 0 -f dv/unit/$(1)/tb.f)

$(RUN_DIR)/test-$(1)$(2).result: $(BUILD)/$(1)$(2)/Vtb_$(1)
	@$$(call run_test,$$<)

test-$(1)$(2): $(RUN_DIR)/test-$(1)$(2).result
	@$$(show_run)
endef
FP16_UNITS := ath_ingest ath_store ath_dispatch ath_regs
$(foreach unit,$(UNITS),$(eval $(call unit_rules,$(unit))))
$(foreach unit,$(FP16_UNITS),$(eval $(call unit_rules,$(unit),_fp16,-GPAYLOAD_FP16=1)))

# The build that synthesis, layout and the gate-level runs take: PAYLOAD_FP16=1 gives the
# FP16 build, in a flow variant and folders of its own
PAYLOAD_FP16 ?= 0
BUILD_FP16 := $(filter 1,$(PAYLOAD_FP16))
SYNTH_VARIANT := $(if $(BUILD_FP16),full_fp16,full)

-include dv/top/top.mk

TEST_TARGETS := $(addprefix test-,$(UNITS) $(addsuffix _fp16,$(FP16_UNITS))) \
	$(addprefix top-test-,$(TOP_TESTS) $(filter-out $(TOP_TESTS),$(TOP_TWO_INPUT_TESTS))) \
	$(addprefix top16-test-,$(TOP_FP16_TESTS))
test_results = $(addprefix $(RUN_DIR)/,$(addsuffix .result,$(1)))

-include dv/coverage/coverage.mk
-include dv/formal/formal.mk
-include dv/gate/gate.mk

KNOWN_FAIL ?= $(KNOWN_FAIL_TESTS)

# Inside a make that already has a job server, its jobs are shared
PARALLEL = $(if $(findstring jobserver,$(MAKEFLAGS)),,-j$(JOBS))

# The top-level builds take longest, so they start first
test-runs: $(TOP_BIN) $(TOP16_BIN) $(call test_results,$(TEST_TARGETS))

# Every unit and top-level test of both builds, with one summary line. A run is repeated only
# when its testbench or its inputs changed since it passed at this SEED.
test:
	-@$(MAKE) --no-print-directory -k $(PARALLEL) test-runs
	@KNOWN_FAIL="$(KNOWN_FAIL)" dv/scripts/run_tests.sh $(RUN_DIR) $(TEST_TARGETS)

# make test on each seed of SEEDS (outside CI), one summary line per seed and a total
SEEDS ?= 1
regress:
	@SEEDS="$(SEEDS)" LOG_ROOT=$(BUILD)/regress KNOWN_FAIL="$(KNOWN_FAIL)" dv/scripts/regress.sh

# Mutants of every unit whose own tests pass. Each row starts from the build and the passed run
# of its test.
MUTANT_UNITS ?= $(UNITS)
MUTANT_TESTS := $(shell awk -F'\t' -v units=" $(MUTANT_UNITS) " 'NR > 1 && index(units, " " $$2 " ") \
	{ print $$8 }' dv/mutants/mutants.tsv | sort -u)
mutants: $(call test_results,$(MUTANT_TESTS))
	BUILD=$(BUILD) RUN_DIR=$(RUN_DIR) RUN_FLAGS="$(RUN_FLAGS)" PARALLEL=$(JOBS) dv/mutants/run.sh $(MUTANT_UNITS)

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
	@grep -hE '^worst slack max|fmax = ' $(BUILD)/syn/reports/asap7/ath_rsu/$(SYNTH_VARIANT)/2_floorplan_final.rpt
	@status=0; \
	$(SYNTH_FLOW) run RUN_SCRIPT=$(CURDIR)/syn/port_paths.tcl RUN_LOG_NAME_STEM=port_paths || status=1; \
	python3 syn/report.py $(BUILD)/syn/reports/asap7/ath_rsu/$(SYNTH_VARIANT) \
		--netlist $(BUILD)/syn/results/asap7/ath_rsu/$(SYNTH_VARIANT)/1_2_yosys.v \
		$(if $(BUILD_FP16),--payload-fp16) || status=1; \
	exit $$status

# Layout of each unit on its own with the stock OpenROAD flow (outside CI). The block is too
# large for one run, so every unit is a design of its own from syn/config.mk and the block's
# SDC: each unit port gets the block's port budgets. PNR_JOBS units run at once, and the units
# with SRAM macros one after the other, because ath_store alone takes about 15 GB.
PNR_ALL_UNITS := ath_ctx ath_store ath_runmem ath_merge ath_rungen ath_dispatch ath_ingest ath_regs ath_keygen ath_batch \
	ath_hit_gather ath_hit_store ath_hit_drain
# The FP16 build (PAYLOAD_FP16=1) lays out only the units whose RTL depends on the build, in a
# work folder of its own; make pnr-sta of that build times the other units from their FP32
# layouts, which it links into the FP16 folder.
PNR_FP16_UNITS := ath_store ath_ingest ath_dispatch ath_regs
PNR_WORK = $(BUILD)/$(if $(BUILD_FP16),pnr_fp16,pnr)
PNR_UNITS ?= $(if $(BUILD_FP16),$(PNR_FP16_UNITS),$(PNR_ALL_UNITS))
PNR_MACRO_UNITS := ath_store ath_runmem ath_ingest ath_hit_store
PNR_JOBS ?= 2
# The flow runs in a make of its own, without this one's -j and -k, which it does not support
PNR_FLOW = env -u MAKEFLAGS -u MFLAGS -u MAKELEVEL make -f $(FLOW_HOME)/Makefile \
	DESIGN_CONFIG=$(CURDIR)/syn/config.mk WORK_HOME=$(CURDIR)/$(PNR_WORK) PAYLOAD_FP16=$(PAYLOAD_FP16)

pnr:
	@test -n "$(FLOW_HOME)" && test -d "$(FLOW_HOME)" || { echo "pnr: FLOW_HOME is not set"; exit 1; }
	@status=0; $(MAKE) -k -j$(PNR_JOBS) pnr-macro-units \
		$(addprefix pnr-unit-,$(filter-out $(PNR_MACRO_UNITS),$(PNR_UNITS))) || status=1; \
	$(MAKE) pnr-sta || status=1; \
	$(MAKE) pnr-report || status=1; exit $$status

pnr-macro-units:
	@status=0; for unit in $(filter $(PNR_MACRO_UNITS),$(PNR_UNITS)); do \
		$(MAKE) --no-print-directory pnr-unit-$$unit || status=1; done; exit $$status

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
	python3 syn/pnr_report.py $(if $(README),--readme README.md) \
		$(if $(BUILD_FP16),--payload-fp16 --borrowed $(BUILD)/pnr) --top rtl/ath_rsu.sv \
		$(PNR_WORK) $(PNR_UNITS)
