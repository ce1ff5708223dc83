rtl/ath_pkg.sv
rtl/ath_rfram.sv
rtl/ath_hit_store.sv
dv/unit/ath_hit_store/tb_ath_hit_store.sv
