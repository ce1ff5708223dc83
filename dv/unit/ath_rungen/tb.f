rtl/ath_pkg.sv
rtl/ath_fifo.sv
rtl/ath_rungen_stage.sv
rtl/ath_rungen.sv
dv/unit/ath_rungen/tb_ath_rungen.sv
