rtl/ath_pkg.sv
rtl/ath_fifo.sv
rtl/ath_reg_slice.sv
rtl/ath_spram.sv
rtl/ath_merge_cell.sv
rtl/ath_merge.sv
rtl/ath_runmem_sched.sv
rtl/ath_runmem.sv
dv/unit/ath_runmem/tb_ath_runmem.sv
