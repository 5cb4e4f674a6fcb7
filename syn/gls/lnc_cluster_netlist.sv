// Testbench stand-in for lnc_cluster that runs its synthesized netlist.
// The netlist packs each unpacked array port into one vector with element 0
// in the top bits. After reset every control output must be known.
module lnc_cluster_netlist #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::FormalCfg,
    parameter type core_req_t = lnc_pkg::core_req_t,
    parameter type core_rsp_t = lnc_pkg::core_rsp_t,
    parameter type axi_req_t = lnc_pkg::axi_req_t,
    parameter type axi_rsp_t = lnc_pkg::axi_rsp_t,
    parameter type apb_req_t = lnc_pkg::apb_req_t,
    parameter type apb_rsp_t = lnc_pkg::apb_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  core_req_t core_req_i[Cfg.num_nodes],
    output core_rsp_t core_rsp_o[Cfg.num_nodes],
    output axi_req_t  mem_req_o [Cfg.num_homes],
    input  axi_rsp_t  mem_rsp_i [Cfg.num_homes],
    input  axi_req_t  dma_req_i,
    output axi_rsp_t  dma_rsp_o,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output logic      irq_o
);

  localparam int unsigned Nodes = Cfg.num_nodes;
  localparam int unsigned Homes = Cfg.num_homes;
  localparam int unsigned CoreReqWidth = $bits(core_req_t);
  localparam int unsigned CoreRspWidth = $bits(core_rsp_t);
  localparam int unsigned AxiReqWidth = $bits(axi_req_t);
  localparam int unsigned AxiRspWidth = $bits(axi_rsp_t);

  logic [Nodes*CoreReqWidth-1:0] core_req_bits;
  logic [Nodes*CoreRspWidth-1:0] core_rsp_bits;
  logic [ Homes*AxiReqWidth-1:0] mem_req_bits;
  logic [ Homes*AxiRspWidth-1:0] mem_rsp_bits;

  for (genvar node = 0; node < Nodes; node++) begin : g_node
    localparam int unsigned Slot = Nodes - 1 - node;
    assign core_req_bits[Slot*CoreReqWidth+:CoreReqWidth] = core_req_i[node];
    assign core_rsp_o[node] = core_rsp_bits[Slot*CoreRspWidth+:CoreRspWidth];
  end

  for (genvar home = 0; home < Homes; home++) begin : g_home
    localparam int unsigned Slot = Homes - 1 - home;
    assign mem_rsp_bits[Slot*AxiRspWidth+:AxiRspWidth] = mem_rsp_i[home];
    assign mem_req_o[home] = mem_req_bits[Slot*AxiReqWidth+:AxiReqWidth];
  end

  lnc_cluster u_netlist (
      .clk_i     (clk_i),
      .rst_ni    (rst_ni),
      .core_req_i(core_req_bits),
      .core_rsp_o(core_rsp_bits),
      .mem_req_o (mem_req_bits),
      .mem_rsp_i (mem_rsp_bits),
      .dma_req_i (dma_req_i),
      .dma_rsp_o (dma_rsp_o),
      .apb_req_i (apb_req_i),
      .apb_rsp_o (apb_rsp_o),
      .irq_o     (irq_o)
  );

  // Control outputs known from the first edge after reset
  logic out_of_reset;

  initial out_of_reset = 1'b0;

  always @(posedge clk_i) begin
    if (rst_ni) out_of_reset <= 1'b1;
  end

  for (genvar node = 0; node < Nodes; node++) begin : g_node_checks
    assert property (@(posedge clk_i) out_of_reset |-> !$isunknown(
        {
          core_rsp_o[node].req_ready,
          core_rsp_o[node].rel_ready,
          core_rsp_o[node].rsp_valid,
          core_rsp_o[node].rcl_valid
        }
    ))
    else $error("lnc_cluster_netlist: node %0d has an unknown control output", node);
  end

  for (genvar home = 0; home < Homes; home++) begin : g_home_checks
    assert property (@(posedge clk_i) out_of_reset |-> !$isunknown(
        {
          mem_req_o[home].aw_valid,
          mem_req_o[home].w_valid,
          mem_req_o[home].b_ready,
          mem_req_o[home].ar_valid,
          mem_req_o[home].r_ready
        }
    ))
    else $error("lnc_cluster_netlist: home %0d has an unknown control output", home);
  end

  assert property (@(posedge clk_i) out_of_reset |-> !$isunknown(
      {
        dma_rsp_o.aw_ready,
        dma_rsp_o.w_ready,
        dma_rsp_o.b_valid,
        dma_rsp_o.ar_ready,
        dma_rsp_o.r_valid,
        apb_rsp_o.pready,
        irq_o
      }
  ))
  else
    $error(
        "lnc_cluster_netlist: a control output of the DMA port, APB port or interrupt is unknown"
    );

endmodule
