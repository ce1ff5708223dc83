rtl/ath_pkg.sv
rtl/ath_spram.sv
rtl/ath_store.sv
dv/unit/ath_store/tb_ath_store.sv
