rtl/ath_pkg.sv
rtl/ath_ctx_save.sv
dv/unit/ath_ctx_save/tb_ath_ctx_save.sv
