-F common.f
power/lnc_power_pkg.sv
regs/lnc_regs_pkg.sv
regs/lnc_regs_counters.sv
regs/lnc_regs.sv
