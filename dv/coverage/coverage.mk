# Line and branch coverage of the RTL over every unit and top-level test, in both builds

ifeq ($(strip $(UNITS)),)
$(error dv/coverage/coverage.mk uses UNITS and TOP_TESTS, so include it after dv/top/top.mk)
endif

COV_DIR := $(BUILD)/coverage
COV_RUN_DIR := $(COV_DIR)/runs
# Parallel runs and the jobs of each top-level build follow the cores, up to four
COV_CORES := $(shell n=$$(nproc); echo $$((n < 4 ? n : 4)))
COV_PARALLEL ?= $(COV_CORES)
COV_TIMEOUT ?= 900
COV_MIN ?= 90
COV_MAKEFILE := $(firstword $(MAKEFILE_LIST))

COV_UNIT_FLAGS := --coverage-line
COV_TOP_FLAGS := --coverage-line --coverage-user
COV_TOP_EXTRA := dv/coverage/tb_cover_top.sv dv/coverage/tb_cover_batch.sv dv/coverage/tb_cover_hit.sv \
	dv/coverage/tb_cover_keys.sv
COV_TOP16_EXTRA := $(COV_TOP_EXTRA) $(wildcard dv/coverage/tb_cover_fp16.sv)
COV_EXTRA_ath_batch := dv/coverage/tb_cover_batch.sv

# Same target names as make test, one data file per run
# A listed known failure stops early, so it gives no data and is left out
COV_RUNS := $(addprefix test-,$(UNITS) $(addsuffix _fp16,$(FP16_UNITS))) \
	$(filter-out $(KNOWN_FAIL_TESTS),$(addprefix top-test-,$(TOP_TESTS)) $(addprefix top16-test-,$(TOP_FP16_TESTS)))
COV_DATA := $(addprefix $(COV_RUN_DIR)/,$(addsuffix .dat,$(COV_RUNS)))
COV_TOP_DATA := $(filter $(COV_RUN_DIR)/top-test-%,$(COV_DATA))
COV_TOP16_DATA := $(filter $(COV_RUN_DIR)/top16-test-%,$(COV_DATA))

.PHONY: coverage coverage-runs

# Both builds go into one merge. A generate branch of one build has points only in that
# build's data, and a point of both builds sums its counts, so every line is counted from
# the runs of the builds that have it.
coverage:
	@rm -rf $(COV_RUN_DIR) $(COV_DIR)/merged.dat $(COV_DIR)/annotated $(COV_DIR)/report.txt
	@mkdir -p $(COV_RUN_DIR)
	@start=$$SECONDS; status=0; \
	$(MAKE) --no-print-directory -f $(COV_MAKEFILE) -k -j $(COV_PARALLEL) JOBS=2 coverage-runs \
		> $(COV_DIR)/runs.log 2>&1 || { status=1; tail -40 $(COV_DIR)/runs.log; }; \
	data=$$(ls $(COV_RUN_DIR)/*.dat 2>/dev/null); \
	if [[ -n $$data ]]; then \
		verilator_coverage --write $(COV_DIR)/merged.dat $$data \
			&& verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null \
			|| { status=1; rm -f $(COV_DIR)/merged.dat; }; \
	fi; \
	python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --runs $(COV_RUN_DIR) \
		--exclusions dv/coverage/exclusions.txt --sources $(RTL_F) --minimum $(COV_MIN) \
		$(COV_RUNS) | tee $(COV_DIR)/report.txt; \
	[[ $${PIPESTATUS[0]} -eq 0 ]] || status=1; \
	echo "make coverage: $$((SECONDS - start)) s, report in $(COV_DIR)/report.txt"; \
	exit $$status

# The two top-level builds are the longest, so they go first. The FP16 subset comes ahead of
# the FP32 top-level runs, so it starts as soon as its build is done and runs beside them.
coverage-runs: $(if $(COV_TOP_DATA),$(COV_DIR)/top/Vtb_top) $(if $(COV_TOP16_DATA),$(COV_DIR)/top_fp16/Vtb_top) \
	$(filter-out $(COV_TOP_DATA) $(COV_TOP16_DATA),$(COV_DATA)) $(COV_TOP16_DATA) $(COV_TOP_DATA)

# Builds. Verilator skips an unchanged model, so FORCE costs little.
# Unit builds take the unit, the suffix of the build and the run, and any extra flags.
define cov_unit
$(COV_DIR)/$(1)$(2)/Vtb_$(1): FORCE
	@mkdir -p $(COV_DIR)/$(1)$(2)
	@$(VERILATOR) $(SIM_FLAGS) $(COV_UNIT_FLAGS) $(3) --Mdir $(COV_DIR)/$(1)$(2) --top-module tb_$(1) \
		-f dv/unit/$(1)/tb.f $(if $(COV_EXTRA_$(1)),--coverage-user $(COV_EXTRA_$(1))) -o Vtb_$(1) \
		> $(COV_DIR)/$(1)$(2)/build.log 2>&1 || { tail -40 $(COV_DIR)/$(1)$(2)/build.log; exit 1; }

$(COV_RUN_DIR)/test-$(1)$(2).dat: $(COV_DIR)/$(1)$(2)/Vtb_$(1)
	@$$(call cov_run,$$<)
endef
$(foreach unit,$(UNITS),$(eval $(call cov_unit,$(unit),,)))
$(foreach unit,$(FP16_UNITS),$(eval $(call cov_unit,$(unit),_fp16,-GPAYLOAD_FP16=1)))

# The top-level builds take a job per core rather than the runs' two. More jobs than cores
# only add compiler processes of about a gigabyte each.
COV_TOP_JOBS ?= $(COV_CORES)
cov_top_build = mkdir -p $(@D); \
	$(VERILATOR) $(subst -j $(JOBS),-j $(COV_TOP_JOBS),$(SIM_FLAGS)) $(TOP_SIM_FLAGS) $(COV_TOP_FLAGS) $(1) --timescale 1ps/1ps -Wno-TIMESCALEMOD \
		--Mdir $(@D) --top-module tb_top -f $(RTL_F) -f dv/top/tb.f $(2) \
		-o Vtb_top > $(@D)/build.log 2>&1 || { tail -40 $(@D)/build.log; exit 1; }

$(COV_DIR)/top/Vtb_top: FORCE
	@$(call cov_top_build,,$(COV_TOP_EXTRA))

$(COV_DIR)/top_fp16/Vtb_top: FORCE
	@$(call cov_top_build,-GPAYLOAD_FP16=1,$(COV_TOP16_EXTRA))

# Runs. A run passes only if the testbench exits 0 and its data file was written, and a
# failed run leaves no data behind.
cov_run = rm -f $@; start=$$SECONDS; \
	if timeout $(COV_TIMEOUT) $(1) $(RUN_FLAGS) +verilator+coverage+file+$@ $(2) > $(@:.dat=.log) 2>&1 \
		&& [[ -s $@ ]]; then verdict=PASS; else verdict=FAIL; rm -f $@; fi; \
	echo "$$verdict $$((SECONDS - start))" > $(@:.dat=.result); \
	echo "$$verdict $(notdir $(@:.dat=))"; [[ $$verdict == PASS ]]

$(COV_RUN_DIR)/top-test-cells_%.dat: $(COV_DIR)/top/Vtb_top
	@python3 dv/scripts/cells.py dv/tests/cases/$*.vec
	@$(call cov_run,$<,+test=cells +case=$*)

$(COV_RUN_DIR)/top-test-%.dat: $(COV_DIR)/top/Vtb_top
	@$(call cov_run,$<,+test=$*)

# FP16 runs take the same plusargs as make test gives them
$(COV_RUN_DIR)/top16-test-cells_%.dat: $(COV_DIR)/top_fp16/Vtb_top
	@python3 dv/scripts/cells.py dv/tests/cases/$*.vec
	@$(call cov_run,$<,$(call top16-ready,cells_$*) +test=cells +case=$*)

$(COV_RUN_DIR)/top16-test-%.dat: $(COV_DIR)/top_fp16/Vtb_top
	@$(call cov_run,$<,$(call top16-ready,$*) +test=$*)
