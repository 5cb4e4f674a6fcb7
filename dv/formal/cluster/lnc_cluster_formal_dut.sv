// Proof-size cluster with the ring links and dual-tag writes brought out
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

  import lnc_pkg::*;

  localparam cfg_t Cfg = lnc_cluster_formal_pkg::ProofCfg;
  localparam int unsigned Nodes = Cfg.num_nodes;
  localparam int unsigned Stops = num_stops(Cfg);

  core_req_t core_req[Nodes];
  core_rsp_t core_rsp[Nodes];
  axi_req_t  mem_req [    1];
  axi_rsp_t  mem_rsp [    1];
  apb_rsp_t  apb_rsp;
  logic      irq;

  for (genvar n = 0; n < Nodes; n++) begin : g_core
    assign core_req[n]   = core_req_i[n];
    assign core_rsp_o[n] = core_rsp[n];
  end
  assign mem_req_o  = mem_req[0];
  assign mem_rsp[0] = mem_rsp_i;

  // The register block keeps its reset settings
  lnc_cluster #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .core_req_i(core_req),
      .core_rsp_o(core_rsp),
      .mem_req_o (mem_req),
      .mem_rsp_i (mem_rsp),
      .dma_req_i (dma_req_i),
      .dma_rsp_o (dma_rsp_o),
      .apb_req_i (apb_req_t'('0)),
      .apb_rsp_o (apb_rsp),
      .irq_o     (irq)
  );

  // Ring links
  for (genvar p = 0; p < Stops; p++) begin : g_link
    assign view_hdr_o[p]   = u_dut.view[p].hdr;
    assign view_valid_o[p] = u_dut.view[p].valid;
    assign cmd_o[p]        = u_dut.cmd[p];
    assign take_o[p]       = u_dut.take[p];
    assign out_hdr_o[p]    = u_dut.link[p+1].hdr;
  end
  assign master_hdr_o   = u_dut.link[0].hdr;
  assign agents_ready_o = u_dut.agents_ready;
  assign rst_sync_no    = u_dut.rst_sync_n;

  // Dual tags. Nodes 0 to 2 sit at stop positions 2 to 4.
  for (genvar n = 0; n < Nodes; n++) begin : g_node
    for (genvar b = 0; b < 2; b++) begin : g_bank
      assign tag_write_o[n][b] =
          u_dut.g_agent[n+2].g_node.i_node.u_snoop.g_halves[b].u_half.u_bank.write_valid_i &&
          u_dut.g_agent[n+2].g_node.i_node.u_snoop.g_halves[b].u_half.u_bank.write_ready_o;
      assign tag_line_o[n][b] =
          u_dut.g_agent[n+2].g_node.i_node.u_snoop.g_halves[b].u_half.bank_write_line;
      assign tag_way_o[n][b] =
          u_dut.g_agent[n+2].g_node.i_node.u_snoop.g_halves[b].u_half.u_bank.write_way_i;
      assign tag_state_o[n][b] =
          u_dut.g_agent[n+2].g_node.i_node.u_snoop.g_halves[b].u_half.u_bank.write_state_i;
      assign tag_clear_o[n][b] =
          u_dut.g_agent[n+2].g_node.i_node.u_snoop.g_halves[b].u_half.u_bank.clear_busy_o;
    end
  end

endmodule
