-F ../../rtl/regs.f
lnc_regs_tb_header.c
lnc_regs_tb.sv
lnc_regs_tb_small.sv
lnc_regs_tb_odd.sv
