rtl/ath_pkg.sv
rtl/ath_merge_cell.sv
rtl/ath_merge.sv
dv/unit/ath_merge/tb_ath_merge_env.sv
dv/unit/ath_merge/tb_ath_merge.sv
