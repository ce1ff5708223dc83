# Top-level tests: one Verilator build in $(BUILD)/top, one run per test

TOP_DIR := $(BUILD)/top
TOP_BIN := $(TOP_DIR)/Vtb_top
TOP_SOURCES := $(shell cat $(RTL_F)) $(RTL_F) $(wildcard dv/top/*.sv dv/top/*.svh dv/top/tb.f)

TOP_CASES := spec_examples corner_octant corner_far random_mix dir_spec_examples dir_corners dir_corners_fine dir_random tree_spec_examples tree_corners tree_overlap tree_owners tree_grid_edge tree_all16 tree_driver tree_mix tree_random

# Tests of the second ray input
TOP_TWO_INPUT_TESTS :=
TOP_TWO_INPUT_TESTS += dual_throughput dual_input1_idle dual_tdest dual_commands_full_rate
TOP_TWO_INPUT_TESTS += dual_restore_running dual_reset_mid dual_pass2_stalled
TOP_TWO_INPUT_TESTS += dual_pressure_other_input dual_pressure_single dual_flush_twice \
	dual_abort_restore dual_abort_restore_traffic dual_abort_save_other_waits
TOP_TWO_INPUT_TESTS += dual_hit_port_change dual_port_writes dual_wrong_port dual_counters

TOP_TESTS := smoke registers random_traffic corner_octant corner_far identical_1024 timeout_one \
	flush_after_last abort_after_last abort_output_held abort_pass2_stalled quota_max pressure_stall reset_mid \
	reset_one_edge reset_edge_command reset_ports_fall \
	throughput throughput_bypass throughput_timeout save_basic restore_basic save_slverr restore_decerr \
	$(addprefix cells_,$(TOP_CASES)) \
	save_error_first save_error_middle restore_error_beat abort_restore save_restore_target \
	engine_busy save_4k restore_4k reset_mid_save reset_mid_restore \
	round_trip save_after_last save_ingest_stalled save_restore_serialized save_pass2_stalled \
	save_records_resume save_dispatch_bound restore_rate \
	disable_inside quota_lowered batch_close_rules reset_edge counter_clear_traffic irq_causes \
	restore_burst_limit abort_restore_full stray_b stray_r drop_flags \
	marker_cycle disable_boundary config_timing bypass_state_change config_window \
	hit_stream hit_one_key hit_keys_32 hit_keys_33 hit_store_full hit_causes hit_flush_offsets \
	hit_abort_save hit_disable hit_state_edge hit_drain_edge hit_reset_mid hit_registers hit_ray_mixed \
	hit_throughput \
	throughput_hits throughput_direction glossy \
	dirkey_corners dirkey_mixed_batch dirkey_random dirkey_write_rules dirkey_save_restore \
	bypass_nan_packets bypass_share_drop save_error_held_hits command_meets_end markers_held save_restore_rekey \
	irq_set_meets_clear restore_done_waiting \
	hit_drop_clear hit_held_drop hit_out_clear hit_held_out \
	hit_threshold_raise abort_restore_end flush_waiting_records \
	treelet_registers treelet_examples treelet_corners treelet_mixed_batch treelet_random \
	treelet_write_rules treelet_grid_rules treelet_save_restore throughput_treelet treelet_workload \
	fp16_registers save_delay_bound $(TOP_TWO_INPUT_TESTS)

# The FP16 subset: tests that reach the rounding and widening paths, run on a second build
# with PAYLOAD_FP16 set
TOP_FP16_CASES := fp16_rounding fp16_cell_edges fp16_tree_faces

TOP_FP16_TESTS := smoke random_traffic throughput identical_1024 corner_octant corner_far \
	save_basic restore_basic round_trip save_slverr restore_decerr abort_pass2_stalled \
	save_pass2_stalled restore_rate restore_burst_limit config_timing marker_cycle reset_mid reset_edge \
	reset_one_edge reset_ports_fall \
	fp16_registers fp16_rounding_ports fp16_nan_rays fp16_directions fp16_far_origins fp16_treelet_faces \
	fp16_restore_fp32_records fp16_round_trip fp16_bypass_skid fp16_reset_first_access save_delay_bound \
	fp16_abort_pass2_held fp16_save_pass2_held fp16_restore_aligned_full dual_fp16_full_rate \
	$(addprefix cells_,$(TOP_FP16_CASES))

# FP16 runs have random output backpressure, except those that measure a target. random_traffic
# sets its own, so its other phases check the drain bound as in the FP32 build.
TOP_FP16_READY ?= 60
TOP_FP16_TARGETS := throughput save_delay_bound random_traffic

# Make targets (top-test-NAME) whose failure is reported but does not fail the run
KNOWN_FAIL_TESTS ?=

# Verilator's gate optimization took about 100 of the 110 seconds that Verilator itself spends
# on this testbench, in one thread, and the simulation does not need it
TOP_SIM_FLAGS ?= -fno-gate

TOP_BUILD_FLAGS = $(TOP_SIM_FLAGS) $(COV_FLAGS) --coverage-user --output-groups $(TOP_GROUPS) --timescale 1ps/1ps \
	-Wno-TIMESCALEMOD -f $(RTL_F) -f dv/top/tb.f

# The generated C++ is split into this many compiler runs whatever the jobs, because a few very
# large files compile far slower than many small ones
TOP_GROUPS ?= 16

.PHONY: top-build top-tests

top-build: $(TOP_BIN)

$(TOP_BIN): $(TOP_SOURCES) $(COV_TOP_SOURCES)
	@$(call verilate,$(@D),tb_top,$(TOP_BUILD_FLAGS) $(COV_TOP_SOURCES))

top-tests: $(addprefix top-test-,$(TOP_TESTS))

$(RUN_DIR)/top-test-cells_%.result: $(TOP_BIN) dv/tests/cases/%.vec dv/scripts/cells.py
	@$(call run_test,$(TOP_BIN),+test=cells +case=$*,python3 dv/scripts/cells.py dv/tests/cases/$*.vec &&)

$(RUN_DIR)/top-test-%.result: $(TOP_BIN)
	@$(call run_test,$(TOP_BIN),+test=$*)

top-test-%: $(RUN_DIR)/top-test-%.result
	@$(show_run)

# FP16 build
TOP16_DIR := $(BUILD)/top_fp16
TOP16_BIN := $(TOP16_DIR)/Vtb_top

.PHONY: top16-build top16-tests top16-vectors

top16-build: $(TOP16_BIN)

$(TOP16_BIN): $(TOP_SOURCES) $(COV_TOP16_SOURCES)
	@$(call verilate,$(@D),tb_top,-GPAYLOAD_FP16=1 $(TOP_BUILD_FLAGS) $(COV_TOP16_SOURCES))

top16-tests: $(addprefix top16-test-,$(TOP_FP16_TESTS))

top16-ready = $(if $(filter $(1),$(TOP_FP16_TARGETS)),,+pkt_ready_percent=$(TOP_FP16_READY))

# The FP16 cases must hold every rounding corner before they are run
top16-vectors:
	python3 dv/scripts/fp16_vectors.py

$(RUN_DIR)/top16-test-cells_%.result: $(TOP16_BIN) dv/tests/cases/%.vec dv/scripts/cells.py dv/scripts/fp16_vectors.py
	@$(call run_test,$(TOP16_BIN),$(call top16-ready,cells_$*) +test=cells +case=$*,\
		python3 dv/scripts/fp16_vectors.py && python3 dv/scripts/cells.py dv/tests/cases/$*.vec &&)

$(RUN_DIR)/top16-test-%.result: $(TOP16_BIN)
	@$(call run_test,$(TOP16_BIN),$(call top16-ready,$*) +test=$*)

top16-test-%: $(RUN_DIR)/top16-test-%.result
	@$(show_run)
