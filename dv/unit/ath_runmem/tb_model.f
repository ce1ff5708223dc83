+define+TB_MERGE_MODEL
rtl/ath_pkg.sv
rtl/ath_fifo.sv
rtl/ath_reg_slice.sv
rtl/ath_spram.sv
rtl/ath_runmem_sched.sv
rtl/ath_runmem.sv
dv/unit/ath_runmem/tb_merge_model.sv
dv/unit/ath_runmem/tb_ath_runmem.sv
