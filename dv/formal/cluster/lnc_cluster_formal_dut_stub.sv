// Port list of lnc_cluster_formal_dut, which the proofs read separately
(* blackbox *)
module lnc_cluster_formal_dut (
    input logic clk_i,
    input logic rst_ni,
    input lnc_pkg::core_req_t [lnc_pkg::FormalCfg.num_nodes-1:0] core_req_i,
    output lnc_pkg::core_rsp_t [lnc_pkg::FormalCfg.num_nodes-1:0] core_rsp_o,
    output lnc_pkg::axi_req_t mem_req_o,
    input lnc_pkg::axi_rsp_t mem_rsp_i,
    input lnc_pkg::axi_req_t dma_req_i,
    output lnc_pkg::axi_rsp_t dma_rsp_o,
    // Ring links, by stop position
    output lnc_pkg::slot_hdr_t [lnc_pkg::num_stops(lnc_pkg::FormalCfg)-1:0] view_hdr_o,
    output logic [lnc_pkg::num_stops(lnc_pkg::FormalCfg)-1:0] view_valid_o,
    output lnc_pkg::stop_cmd_t [lnc_pkg::num_stops(lnc_pkg::FormalCfg)-1:0] cmd_o,
    output logic [lnc_pkg::num_stops(lnc_pkg::FormalCfg)-1:0] take_o,
    output lnc_pkg::slot_hdr_t [lnc_pkg::num_stops(lnc_pkg::FormalCfg)-1:0] out_hdr_o,
    output lnc_pkg::slot_hdr_t master_hdr_o,
    output logic agents_ready_o,
    output logic rst_sync_no,
    // Dual-tag bank writes, by node and bank
    output logic [lnc_pkg::FormalCfg.num_nodes-1:0][1:0] tag_write_o,
    output lnc_pkg::line_addr_t [lnc_pkg::FormalCfg.num_nodes-1:0][1:0] tag_line_o,
    output logic [lnc_pkg::FormalCfg.num_nodes-1:0][1:0][$clog2(
lnc_pkg::FormalCfg.l2_ways
)-1:0] tag_way_o,
    output lnc_pkg::line_state_e [lnc_pkg::FormalCfg.num_nodes-1:0][1:0] tag_state_o,
    output logic [lnc_pkg::FormalCfg.num_nodes-1:0][1:0] tag_clear_o
);

endmodule
