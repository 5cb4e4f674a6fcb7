-F ../../rtl/node.f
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
tb_lnc_l2_data_case.sv
tb_lnc_l2_data.sv
tb_lnc_l2_tags_case.sv
tb_lnc_l2_tags.sv
tb_lnc_l2_plru.sv
tb_lnc_dual_tags_case.sv
tb_lnc_dual_tags.sv
tb_lnc_presence_filter_case.sv
tb_lnc_presence_filter.sv
tb_lnc_wb_buffer_case.sv
tb_lnc_wb_buffer.sv
