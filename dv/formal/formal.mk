# Formal proofs of the merge cell, merge tree, free list, hit gather and binary16 converters, and
# simulation runs of the first four

FORMAL_DIR := $(BUILD)/formal
FORMAL_SRC := dv/formal

# Proof tasks as <sby file>/<task>, longest first so that make -j4 finishes early
FORMAL_TASKS := \
	merge_tree/counts merge_tree/tokens merge_tree/cover merge_tree/cover_progress merge_tree/runs \
	merge_tree/progress \
	freelist/prove freelist/bmc freelist/offer freelist/cover \
	merge_cell/perm merge_cell/runs merge_cell/progress merge_cell/cover merge_cell/cover_progress \
	hit_gather/prove hit_gather/cover \
	fp16/round_trip fp16/sign fp16/reference

# Ingest heads at four contexts, unbounded
FORMAL_INGEST_TASKS := ingest/prove ingest/cover ingest/cover_slot
FORMAL_TASKS += $(FORMAL_INGEST_TASKS)

FORMAL_SIM_SEEDS ?= 1 2 3

# Merge proofs at 4-bit keys, as in the .sby files. The progress bounds are the ones proved.
FORMAL_SIM_MERGE_PARAMS := -GKEY_W=4 -GTAG_W=3
FORMAL_SIM_sim_merge_cell := $(FORMAL_SIM_MERGE_PARAMS) -GWAYS=2 -GGROUP_W=3 -GCOUNT_W=4 -GWAIT_BOUND=3 -GREADY_GAP=2
FORMAL_SIM_sim_merge_tree := $(FORMAL_SIM_MERGE_PARAMS) -GWAYS=8 -GGROUP_W=4 -GCOUNT_W=5 -GWAIT_BOUND=6 -GREADY_GAP=1

# Free-list sizes of the proofs, with the proved wait for an offer
FORMAL_SIM_sim_freelist := -GOFFER_BOUND=3
FORMAL_SIM_sim_freelist_small := -GSLOTS=16 -GOFFER_BOUND=3

FORMAL_MERGE_RTL := rtl/ath_merge_cell.sv rtl/ath_merge.sv
FORMAL_FREELIST_RTL := rtl/ath_pkg.sv rtl/ath_spram.sv rtl/ath_freelist.sv

FORMAL_TARGETS := $(foreach t,$(FORMAL_TASKS),formal-task-$(subst /,.,$(t)))

.PHONY: formal formal-sim

# One sby task. It records the first word of sby's status file (PASS, FAIL, ERROR,
# UNKNOWN or TIMEOUT) and always succeeds, so that every task runs and formal reports
# them all. These targets are not phony, because make skips pattern rules for phony
# targets.
formal-task-%:
	@mkdir -p $(FORMAL_DIR)
	@file=$(firstword $(subst ., ,$*)); task=$(lastword $(subst ., ,$*)); \
	work=$(abspath $(FORMAL_DIR))/$${file}_$${task}; \
	rm -f $$work.result; start=$$(date +%s); \
	( cd $(FORMAL_SRC) && sby -f -d $$work $$file.sby $$task ) > $$work.log 2>&1; \
	status=$$(head -1 $$work/status 2>/dev/null | cut -d' ' -f1); \
	echo "$$file $$task: $${status:-NO_STATUS} in $$(( $$(date +%s) - start )) s" | tee $$work.result

# Fails unless every task passed and every simulation twin of the properties ran clean
formal: $(FORMAL_TARGETS) formal-sim
	@failed=0; \
	for t in $(subst /,_,$(FORMAL_TASKS)); do \
	  line=$$(cat $(FORMAL_DIR)/$$t.result 2>/dev/null); \
	  case "$$line" in \
	    *": PASS in"*) ;; \
	    *) failed=1; echo "formal: $$t did not pass: $${line:-no result}"; \
	       grep -E 'summary|ERROR' $(FORMAL_DIR)/$$t.log 2>/dev/null | tail -8 ;; \
	  esac; \
	done; \
	if [ $$failed -ne 0 ]; then echo "formal: FAILED"; exit 1; fi; \
	echo "formal: every proof passed"

# Simulation runs of the same rules with random stimulus
FORMAL_SIMS := sim_merge_cell/Vsim_merge sim_merge_tree/Vsim_merge sim_freelist/Vsim_freelist \
	sim_freelist_small/Vsim_freelist
FORMAL_SIMS += sim_ingest/Vsim_ingest

$(FORMAL_DIR)/sim_merge_cell/Vsim_merge $(FORMAL_DIR)/sim_merge_tree/Vsim_merge: $(FORMAL_DIR)/%/Vsim_merge: \
		$(FORMAL_MERGE_RTL) $(FORMAL_SRC)/merge_monitor.sv $(FORMAL_SRC)/sim_merge.sv
	@$(call verilate,$(@D),sim_merge,$(FORMAL_SIM_$*) $^)

$(FORMAL_DIR)/sim_freelist/Vsim_freelist $(FORMAL_DIR)/sim_freelist_small/Vsim_freelist: $(FORMAL_DIR)/%/Vsim_freelist: \
		$(FORMAL_FREELIST_RTL) $(FORMAL_SRC)/sim_freelist.sv
	@$(call verilate,$(@D),sim_freelist,$(FORMAL_SIM_$*) $^)

FORMAL_INGEST_RTL := rtl/ath_pkg.sv rtl/ath_ingest_buffer.sv rtl/ath_ingest_arbiter.sv rtl/ath_ingest_restore.sv

$(FORMAL_DIR)/sim_ingest/Vsim_ingest: $(FORMAL_INGEST_RTL) $(FORMAL_SRC)/ingest_heads.sv $(FORMAL_SRC)/sim_ingest.sv
	@$(call verilate,$(@D),sim_ingest,$^)

formal-sim: $(addprefix $(FORMAL_DIR)/,$(FORMAL_SIMS))
	@for sim in $^; do \
	  for seed in $(FORMAL_SIM_SEEDS); do \
	    $$sim +verilator+rand+reset+2 +verilator+seed+$$seed > $$(dirname $$sim)/seed$$seed.log 2>&1 \
	      || { tail -20 $$(dirname $$sim)/seed$$seed.log; echo "formal-sim: $$sim seed $$seed FAILED"; exit 1; }; \
	    grep -E '^sim_' $$(dirname $$sim)/seed$$seed.log | sed "s/^/seed $$seed: /"; \
	  done; \
	done; \
	echo "formal-sim: every run passed"

# The ingest proofs and their simulation run alone
.PHONY: formal-ingest
formal-ingest:
	@$(MAKE) --no-print-directory formal formal-sim FORMAL_TASKS="$(FORMAL_INGEST_TASKS)" \
		FORMAL_SIMS=sim_ingest/Vsim_ingest
