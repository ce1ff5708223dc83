`verilator_config
// Package constants are shared; each unit uses only some of them
lint_off -rule UNUSEDPARAM -file "*rtl/ath_pkg.sv"
// One file holds every macro model
lint_off -rule DECLFILENAME -file "*syn/fakeram_models.v"
// These nets feed only assertions, which the synthesis build leaves out
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_ctx.sv" -match "*'mark_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_ctx.sv" -match "*'mark_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_ctx.sv" -match "*'writer_failed'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_batch.sv" -match "*'byp_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_dispatch.sv" -match "*'i_store_rd_valid'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_dispatch.sv" -match "*'beat_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_dispatch.sv" -match "*'beat_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_rungen_stage.sv" -match "*'first_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_rungen_stage.sv" -match "*'second_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_hit_drain.sv" -match "*'beat_push_ready'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_hit_drain.sv" -match "*'beat_count'*"
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_rsu.sv" -match "*'hit_drain_entries'*"
// The head-move observation point is read only by the testbench
lint_off -rule UNUSEDSIGNAL -file "*rtl/ath_rsu.sv" -match "*'in_move'*"
