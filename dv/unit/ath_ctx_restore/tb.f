rtl/ath_pkg.sv
rtl/ath_fifo.sv
rtl/ath_ctx_restore.sv
dv/unit/ath_ctx_restore/tb_ath_ctx_restore.sv
