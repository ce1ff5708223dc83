rtl/ath_pkg.sv
rtl/ath_fifo.sv
rtl/ath_reg_slice.sv
rtl/ath_batch.sv
dv/unit/ath_batch/tb_ath_batch.sv
