-Idv/unit
rtl/ath_pkg.sv
rtl/ath_fifo.sv
rtl/ath_reg_slice.sv
rtl/ath_fp16_round.sv
rtl/ath_fp16_widen.sv
rtl/ath_dispatch.sv
dv/unit/ath_dispatch/tb_ath_dispatch.sv
