rtl/ath_pkg.sv
rtl/ath_fifo.sv
rtl/ath_ctx_save.sv
rtl/ath_ctx_restore.sv
rtl/ath_ctx.sv
dv/unit/ath_ctx/tb_ath_ctx.sv
