-F common.f
ring/lnc_ring_stop.sv
ring/lnc_ring_master.sv
power/lnc_power_pkg.sv
power/lnc_power_node.sv
power/lnc_power.sv
regs/lnc_regs_pkg.sv
regs/lnc_regs_counters.sv
regs/lnc_regs.sv
home/lnc_mem_port.sv
home/lnc_home_state_pkg.sv
home/lnc_home_state_fill.sv
home/lnc_home_state.sv
home/lnc_home_blocks.sv
home/lnc_home_records.sv
home/lnc_home_replies.sv
home/lnc_home.sv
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
io/lnc_io_pkg.sv
io/lnc_io_axi_decode.sv
io/lnc_io_axi_slots.sv
io/lnc_io_axi_read.sv
io/lnc_io_axi_write.sv
io/lnc_io_axi.sv
io/lnc_io_bridge_dma_write.sv
io/lnc_io_bridge.sv
top/lnc_cluster.sv
