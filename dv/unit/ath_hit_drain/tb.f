rtl/ath_pkg.sv
rtl/ath_fifo.sv
rtl/ath_hit_drain.sv
dv/unit/ath_hit_drain/tb_ath_hit_drain.sv
