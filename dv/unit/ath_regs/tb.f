rtl/ath_pkg.sv
rtl/ath_regs_counters.sv
rtl/ath_regs_ctx.sv
rtl/ath_regs_tree.sv
rtl/ath_regs.sv
dv/unit/ath_regs/tb_ath_regs.sv
