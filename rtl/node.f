-F common.f
pkg/lnc_node_pkg.sv
node/lnc_l2_data.sv
node/lnc_l2_plru.sv
node/lnc_l2_tags.sv
node/lnc_dual_tags_bank.sv
node/lnc_dual_tags.sv
node/lnc_presence_filter.sv
node/lnc_wb_buffer.sv
node/lnc_node_amo.sv
node/lnc_node_req_issue.sv
node/lnc_node_req_fill.sv
node/lnc_node_req_notice.sv
node/lnc_node_req.sv
node/lnc_node_snoop_windows.sv
node/lnc_node_snoop_half.sv
node/lnc_node_snoop.sv
node/lnc_l2_pkg.sv
node/lnc_l2_table.sv
node/lnc_l2_barrier.sv
node/lnc_l2_scan.sv
node/lnc_l2_recall.sv
node/lnc_l2_evict.sv
node/lnc_l2_victim.sv
node/lnc_l2_decide_line.sv
node/lnc_l2_decide.sv
node/lnc_l2_admit.sv
node/lnc_l2_atomics.sv
node/lnc_l2_respond.sv
node/lnc_l2_late.sv
node/lnc_l2.sv
node/lnc_node.sv
