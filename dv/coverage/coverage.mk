# Line and branch coverage of the RTL over every unit and top-level test

ifeq ($(strip $(UNITS)),)
$(error dv/coverage/coverage.mk uses UNITS and TOP_TESTS, so include it after dv/top/top.mk)
endif

COV_DIR := $(BUILD)/coverage
COV_RUN_DIR := $(COV_DIR)/runs
COV_PARALLEL ?= 4
COV_TIMEOUT ?= 900
COV_MIN ?= 90
COV_MAKEFILE := $(firstword $(MAKEFILE_LIST))

COV_UNIT_FLAGS := --coverage-line
COV_TOP_FLAGS := --coverage-line --coverage-user
COV_TOP_EXTRA := dv/coverage/tb_cover_top.sv dv/coverage/tb_cover_batch.sv dv/coverage/tb_cover_hit.sv \
	dv/coverage/tb_cover_keys.sv
COV_EXTRA_ath_batch := dv/coverage/tb_cover_batch.sv

# Same target names as make test, one data file per run
# A listed known failure stops early, so it gives no data and is left out
COV_RUNS := $(addprefix test-,$(UNITS)) $(filter-out $(KNOWN_FAIL_TESTS),$(addprefix top-test-,$(TOP_TESTS)))
COV_DATA := $(addprefix $(COV_RUN_DIR)/,$(addsuffix .dat,$(COV_RUNS)))

.PHONY: coverage coverage-runs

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

# The top-level build is the longest, so it goes first
coverage-runs: $(COV_DIR)/top/Vtb_top $(COV_DATA)

# Builds. Verilator skips an unchanged model, so FORCE costs little.
define cov_unit
$(COV_DIR)/$(1)/Vtb_$(1): FORCE
	@mkdir -p $(COV_DIR)/$(1)
	@$(VERILATOR) $(SIM_FLAGS) $(COV_UNIT_FLAGS) --Mdir $(COV_DIR)/$(1) --top-module tb_$(1) \
		-f dv/unit/$(1)/tb.f $(if $(COV_EXTRA_$(1)),--coverage-user $(COV_EXTRA_$(1))) -o Vtb_$(1) \
		> $(COV_DIR)/$(1)/build.log 2>&1 || { tail -40 $(COV_DIR)/$(1)/build.log; exit 1; }

$(COV_RUN_DIR)/test-$(1).dat: $(COV_DIR)/$(1)/Vtb_$(1)
	@$$(call cov_run,$$<)
endef
$(foreach unit,$(UNITS),$(eval $(call cov_unit,$(unit))))

$(COV_DIR)/top/Vtb_top: FORCE
	@mkdir -p $(COV_DIR)/top
	@$(VERILATOR) $(SIM_FLAGS) $(TOP_SIM_FLAGS) $(COV_TOP_FLAGS) --timescale 1ps/1ps -Wno-TIMESCALEMOD \
		--Mdir $(COV_DIR)/top --top-module tb_top -f $(RTL_F) -f dv/top/tb.f $(COV_TOP_EXTRA) \
		-o Vtb_top > $(COV_DIR)/top/build.log 2>&1 || { tail -40 $(COV_DIR)/top/build.log; exit 1; }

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
