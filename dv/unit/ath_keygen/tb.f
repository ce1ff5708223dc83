rtl/ath_pkg.sv
rtl/ath_keygen.sv
dv/unit/ath_keygen/tb_ath_keygen.sv
