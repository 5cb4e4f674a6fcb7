-F ../../rtl/common.f
+define+LNC_ASAP7_MACROS
../../syn/asap7/fakeram7_64x21.v
../../syn/asap7/fakeram7_64x25.v
../../syn/asap7/fakeram7_64x28.v
../../syn/asap7/fakeram7_64x256.v
../../syn/asap7/fakeram7_128x64.v
../../syn/asap7/fakeram7_256x32.v
../../syn/asap7/fakeram7_256x34.v
../../syn/asap7/fakeram7_256x256.v
../../syn/asap7/fakeram7_2048x39.v
../../syn/asap7/fakeregfile_32x46.v
../../syn/asap7/fakeregfile_64x64.v
../../syn/asap7/fakeregfile_128x64.v
../../syn/asap7/ICGx1_ASAP7_75t_R.v
tb_lnc_fifo_case.sv
tb_lnc_fifo.sv
tb_lnc_rr_arbiter_case.sv
tb_lnc_rr_arbiter.sv
tb_lnc_sram_1p_case.sv
tb_lnc_sram_1r1w_case.sv
tb_lnc_sram.sv
tb_lnc_clock_reset.sv
