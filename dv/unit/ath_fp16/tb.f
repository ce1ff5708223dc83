rtl/ath_pkg.sv
rtl/ath_fp16_round.sv
rtl/ath_fp16_widen.sv
dv/unit/ath_fp16/tb_ath_fp16.sv
