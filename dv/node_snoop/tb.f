-F ../../rtl/common.f
../../rtl/pkg/lnc_node_pkg.sv
../../rtl/node/lnc_dual_tags_bank.sv
../../rtl/node/lnc_presence_filter.sv
../../rtl/node/lnc_node_snoop_windows.sv
../../rtl/node/lnc_node_snoop_half.sv
../../rtl/node/lnc_node_snoop.sv
../../rtl/node/lnc_l2_barrier.sv
../../rtl/node/lnc_l2_scan.sv
../../rtl/node/lnc_l2_recall.sv
tb_lnc_node_snoop_ref.sv
tb_lnc_node_snoop.sv
tb_lnc_l2_recall_room.sv
