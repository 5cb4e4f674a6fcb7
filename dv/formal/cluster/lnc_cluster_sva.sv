// Cluster proof properties in the simulator, bound into lnc_cluster. Only
// the proof configuration is checked, whose nodes 0 to 2 sit at stop
// positions 2 to 4.
module lnc_cluster_sva #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned Nodes = Cfg.num_nodes,
    localparam int unsigned Stops = lnc_pkg::num_stops(Cfg),
    localparam int unsigned Checked = 3,
    localparam int unsigned WayWidth = (Cfg.l2_ways > 1) ? $clog2(Cfg.l2_ways) : 1
) (
    input logic                                                  clk_i,
    input logic                                                  rst_ni,
    input lnc_pkg::core_req_t                                    core_req_i [  Nodes],
    input lnc_pkg::core_rsp_t                                    core_rsp_i [  Nodes],
    input lnc_pkg::axi_req_t                                     dma_req_i,
    input lnc_pkg::axi_rsp_t                                     dma_rsp_i,
    input lnc_pkg::stop_view_t                                   view_i     [  Stops],
    input lnc_pkg::stop_cmd_t                                    cmd_i      [  Stops],
    input logic                                                  take_i     [  Stops],
    input lnc_pkg::slot_t                                        link_i     [Stops+1],
    input logic                 [Checked-1:0][1:0]               tag_write_i,
    input logic                 [Checked-1:0][1:0]               tag_ready_i,
    input lnc_pkg::line_addr_t  [Checked-1:0][1:0]               tag_line_i,
    input logic                 [Checked-1:0][1:0][WayWidth-1:0] tag_way_i,
    input lnc_pkg::line_state_e [Checked-1:0][1:0]               tag_state_i,
    input logic                 [Checked-1:0][1:0]               tag_clear_i
);

  import lnc_pkg::*;

  if (Cfg == FormalCfg) begin : g_checked
    core_req_t [Nodes-1:0] core_req;
    core_rsp_t [Nodes-1:0] core_rsp;
    slot_hdr_t [Stops-1:0] view_hdr;
    logic      [Stops-1:0] view_valid;
    stop_cmd_t [Stops-1:0] cmd;
    logic      [Stops-1:0] take;
    slot_hdr_t [Stops-1:0] out_hdr;

    for (genvar n = 0; n < Nodes; n++) begin : g_node
      assign core_req[n] = core_req_i[n];
      assign core_rsp[n] = core_rsp_i[n];
    end
    for (genvar p = 0; p < Stops; p++) begin : g_stop
      assign view_hdr[p]   = view_i[p].hdr;
      assign view_valid[p] = view_i[p].valid;
      assign cmd[p]        = cmd_i[p];
      assign take[p]       = take_i[p];
      assign out_hdr[p]    = link_i[p+1].hdr;
    end

    // Watch the first line of each parity that a core asks for, and follow
    // a random ownership-carrying message
    line_addr_t [              1:0] lines;
    line_addr_t [              1:0] lines_q;
    logic       [              1:0] latched;
    logic                           watch;
    logic       [$clog2(Stops)-1:0] watch_stop;

    always_comb begin
      lines = lines_q;
      for (int unsigned n = 0; n < Nodes; n++) begin
        line_addr_t line;
        line = line_addr_t'(core_req[n].req.addr >> LineOffsetWidth);
        if (core_req[n].req_valid && core_rsp[n].req_ready && !latched[line_parity(line)]) begin
          lines[line_parity(line)] = line;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        lines_q <= {line_addr_t'(1), line_addr_t'(0)};
        latched <= '0;
      end else begin
        lines_q <= lines;
        for (int unsigned n = 0; n < Nodes; n++) begin
          if (core_req[n].req_valid && core_rsp[n].req_ready) begin
            latched[line_parity(line_addr_t'(core_req[n].req.addr>>LineOffsetWidth))] <= 1'b1;
          end
        end
      end
    end

    always_ff @(posedge clk_i) begin
      watch      <= ($urandom % 4) == 0;
      watch_stop <= $bits(watch_stop)'($urandom % Stops);
    end

    // The static response bound fits only the proof harness's cores and
    // memory. We take the testbench's wait bound instead, which follows the
    // retry limit and the latency limits in force, so the checks hold every
    // request to the same bound as the reference model.
    lnc_cluster_checks #(
        .Cfg          (Cfg),
        .ResponseBound(0)
    ) u_checks (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .core_req_i      (core_req),
        .core_rsp_i      (core_rsp),
        .dma_req_i       (dma_req_i),
        .dma_rsp_i       (dma_rsp_i),
        .view_hdr_i      (view_hdr),
        .view_valid_i    (view_valid),
        .cmd_i           (cmd),
        .take_i          (take),
        .out_hdr_i       (out_hdr),
        .master_hdr_i    (link_i[0].hdr),
        .tag_write_i     (tag_write_i & tag_ready_i),
        .tag_line_i      (tag_line_i),
        .tag_way_i       (tag_way_i),
        .tag_state_i     (tag_state_i),
        .tag_clear_i     (tag_clear_i),
        .line_i          (lines),
        .watch_i         (watch),
        .watch_stop_i    (watch_stop),
        .response_bound_i(tb_cluster.request_bound)
    );
  end

endmodule
