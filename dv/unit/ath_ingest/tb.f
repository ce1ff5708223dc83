-Idv/unit
-Idv/unit/ath_ingest
rtl/ath_pkg.sv
rtl/ath_reg_slice.sv
rtl/ath_spram.sv
rtl/ath_fp16_round.sv
rtl/ath_fp16_widen.sv
rtl/ath_freelist.sv
rtl/ath_ingest_quota.sv
rtl/ath_ingest_entry.sv
rtl/ath_ingest_buffer.sv
rtl/ath_ingest_arbiter.sv
rtl/ath_ingest_restore.sv
rtl/ath_ingest.sv
dv/unit/ath_ingest/tb_ath_ingest.sv
