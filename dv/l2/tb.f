-F ../../rtl/node.f
+incdir+.
tb_lnc_l2.sv
tb_lnc_l2_crossing.sv
tb_lnc_l2_pairs.sv
tb_lnc_l2_replies.sv
tb_lnc_l2_fill_lost.sv
