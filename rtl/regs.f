-F common.f
regs/lnc_regs_pkg.sv
regs/lnc_regs_counters.sv
regs/lnc_regs.sv
