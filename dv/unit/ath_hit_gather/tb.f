rtl/ath_pkg.sv
rtl/ath_hit_gather.sv
dv/unit/ath_hit_gather/tb_ath_hit_gather.sv
