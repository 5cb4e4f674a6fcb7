pkg/lnc_pkg.sv
common/lnc_sram_pkg.sv
common/lnc_sync.sv
common/lnc_reset_sync.sv
common/lnc_clock_gate.sv
common/lnc_fifo.sv
common/lnc_rr_arbiter.sv
common/lnc_sram_1p_array.sv
common/lnc_sram_1r1w_array.sv
common/lnc_sram_asap7_1p_macro.sv
common/lnc_sram_asap7_1r1w_macro.sv
common/lnc_sram_asap7_1p.sv
common/lnc_sram_asap7_1r1w.sv
common/lnc_sram_1p.sv
common/lnc_sram_1r1w.sv
