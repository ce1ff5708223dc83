rtl/ath_pkg.sv
rtl/ath_fifo.sv
rtl/ath_reg_slice.sv
rtl/ath_spram.sv
rtl/ath_regs_counters.sv
rtl/ath_regs_ctx.sv
rtl/ath_regs_tree.sv
rtl/ath_regs.sv
rtl/ath_ctx_save.sv
rtl/ath_ctx_restore.sv
rtl/ath_ctx.sv
rtl/ath_freelist.sv
rtl/ath_ingest_quota.sv
rtl/ath_fp16_round.sv
rtl/ath_fp16_widen.sv
rtl/ath_ingest_entry.sv
rtl/ath_ingest_buffer.sv
rtl/ath_ingest_arbiter.sv
rtl/ath_ingest_restore.sv
rtl/ath_ingest.sv
rtl/ath_keygen.sv
rtl/ath_store.sv
rtl/ath_batch.sv
rtl/ath_rungen_stage.sv
rtl/ath_rungen.sv
rtl/ath_runmem_sched.sv
rtl/ath_runmem.sv
rtl/ath_merge_cell.sv
rtl/ath_merge.sv
rtl/ath_dispatch.sv
rtl/ath_rfram.sv
rtl/ath_hit_gather.sv
rtl/ath_hit_store.sv
rtl/ath_hit_drain.sv
rtl/ath_rsu.sv
