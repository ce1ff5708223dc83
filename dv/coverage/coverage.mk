# Line and branch coverage of the RTL over every unit and top-level test, in both builds

COV_DIR := $(BUILD)/coverage
COV_MIN ?= 90

# The runs of make test, without the listed known failures, which stop early and give no data
COV_RUNS = $(filter-out $(KNOWN_FAIL_TESTS),$(TEST_TARGETS))

.PHONY: coverage

# Both builds go into one merge. A generate branch of one build has points only in that
# build's data, and a point of both builds sums its counts, so every line is counted from
# the runs of the builds that have it.
coverage: $(TOP_BIN) $(TOP16_BIN) $(call test_results,$(COV_RUNS))
	@rm -rf $(COV_DIR)
	@mkdir -p $(COV_DIR)
	@status=0; data=$$(ls $(addprefix $(RUN_DIR)/,$(addsuffix .dat,$(COV_RUNS))) 2>/dev/null); \
	if [[ -n $$data ]]; then \
		verilator_coverage --write $(COV_DIR)/merged.dat $$data \
			&& verilator_coverage --annotate $(COV_DIR)/annotated $(COV_DIR)/merged.dat > /dev/null \
			|| { status=1; rm -f $(COV_DIR)/merged.dat; }; \
	fi; \
	python3 dv/coverage/report.py --data $(COV_DIR)/merged.dat --runs $(RUN_DIR) \
		--exclusions dv/coverage/exclusions.txt --sources $(RTL_F) --minimum $(COV_MIN) \
		$(COV_RUNS) | tee $(COV_DIR)/report.txt; \
	[[ $${PIPESTATUS[0]} -eq 0 ]] || status=1; \
	echo "coverage: report in $(COV_DIR)/report.txt"; \
	exit $$status
