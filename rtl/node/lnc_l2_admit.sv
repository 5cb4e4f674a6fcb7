// Admission to the L2 pipeline. A snoop command goes in in the cycle it is
// offered, and otherwise releases, fills, core requests, recall scans and
// the flush walk take turns. The flush walk visits one way of one set per
// pass, each in a hand-over cycle of its set's parity.
module lnc_l2_admit #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned Sets = Cfg.l2_sets,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned L2WayWidth = $clog2(Ways)
) (
    input  logic                                 clk_i,
    input  logic                                 rst_ni,
    // Sources
    input  logic                                 snoop_valid_i,
    input  lnc_pkg::line_addr_t                  snoop_line_i,
    input  logic                                 release_valid_i,
    input  lnc_pkg::line_addr_t                  release_line_i,
    input  logic                                 fill_valid_i,
    input  lnc_pkg::line_addr_t                  fill_line_i,
    input  logic                                 fill_hold_i,
    input  logic                                 pick_valid_i,
    input  lnc_pkg::line_addr_t                  pick_line_i,
    output logic                                 pick_take_o,
    input  logic                                 scan_valid_i,
    input  logic                [  SetWidth-1:0] scan_set_i,
    // Flush walk
    input  logic                                 flush_i,
    input  logic                                 walk_next_i,
    output logic                [L2WayWidth-1:0] walk_way_o,
    output logic                                 walk_done_o,
    // Pipeline state and holds
    input  logic                [           1:0] handover_last_i,
    input  logic                                 b_valid_i,
    input  lnc_l2_pkg::op_e                      b_op_i,
    input  logic                                 c_valid_i,
    input  lnc_l2_pkg::op_e                      c_op_i,
    input  logic                                 amo_hold_i,
    input  logic                                 clear_busy_i,
    // Admitted operation
    output logic                                 a_valid_o,
    output lnc_l2_pkg::op_e                      a_op_o,
    output lnc_pkg::line_addr_t                  a_line_o
);

  import lnc_pkg::*;
  import lnc_l2_pkg::*;

  localparam int unsigned NumSources = 5;
  localparam int unsigned SourceRelease = 0;
  localparam int unsigned SourceFill = 1;
  localparam int unsigned SourceCore = 2;
  localparam int unsigned SourceScan = 3;
  localparam int unsigned SourceWalk = 4;

  typedef logic [L2WayWidth-1:0] l2_way_t;
  typedef logic [SetWidth-1:0] set_t;

  // Compare-stage operations, decoded a cycle early from the stage before.
  // The L2's own decode of the stage is heavily loaded, and the request
  // table's pick depends on these.
  logic c_release_q;
  logic c_fill_q;
  logic c_scan_q;
  logic c_walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      c_release_q <= 1'b0;
      c_fill_q <= 1'b0;
      c_scan_q <= 1'b0;
      c_walk_q <= 1'b0;
    end else begin
      c_release_q <= b_valid_i && b_op_i == OpRelease;
      c_fill_q <= b_valid_i && b_op_i == OpFill;
      c_scan_q <= b_valid_i && b_op_i == OpScan;
      c_walk_q <= b_valid_i && b_op_i == OpWalk;
    end
  end

  // Flush walk
  logic walk_active_q;
  logic walk_done_q;
  set_t walk_set_q;
  l2_way_t walk_way_q;
  logic walk_valid;

  assign walk_valid = walk_active_q && handover_last_i[line_parity(
      line_addr_t'(walk_set_q)
  )] && !(b_valid_i && b_op_i == OpWalk) && !c_walk_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_done_q <= 1'b0;
      walk_set_q <= '0;
      walk_way_q <= '0;
    end else if (!flush_i) begin
      walk_active_q <= 1'b0;
      walk_done_q <= 1'b0;
      walk_set_q <= '0;
      walk_way_q <= '0;
    end else begin
      if (!walk_active_q && !walk_done_q) walk_active_q <= 1'b1;
      if (walk_next_i) begin
        walk_way_q <= walk_way_q + 1'b1;
        if (walk_way_q == l2_way_t'(Ways - 1)) begin
          walk_set_q <= walk_set_q + 1'b1;
          if (walk_set_q == set_t'(Sets - 1)) begin
            walk_active_q <= 1'b0;
            walk_done_q   <= 1'b1;
          end
        end
      end
    end
  end

  assign walk_way_o  = walk_way_q;
  assign walk_done_o = walk_done_q;

  // Source requests, each kept out while its own last pass is in flight
  logic [NumSources-1:0] source_request;
  logic [NumSources-1:0] source_grant;
  logic [$clog2(NumSources)-1:0] source_index;
  logic source_any;
  logic release_inflight;
  logic fill_inflight;

  assign release_inflight = (b_valid_i && b_op_i == OpRelease) || c_release_q;
  assign fill_inflight = (b_valid_i && b_op_i == OpFill) || c_fill_q;

  // Only snoop commands go in while an atomic result may need the data port
  // two cycles later, because the result is written through the compare
  // stage's port in a cycle that its own operation leaves free.
  assign source_request[SourceRelease] = release_valid_i && !release_inflight && !amo_hold_i;
  assign source_request[SourceFill] = fill_valid_i && !fill_inflight && !fill_hold_i &&
      handover_last_i[line_parity(
      fill_line_i
  )] && !amo_hold_i;
  assign source_request[SourceCore] = pick_valid_i && !amo_hold_i;
  assign source_request[SourceScan] = scan_valid_i && !(b_valid_i && b_op_i == OpScan) &&
      !c_scan_q && !amo_hold_i;
  assign source_request[SourceWalk] = walk_valid && !amo_hold_i;

  lnc_rr_arbiter #(
      .NumRequesters(NumSources)
  ) u_sources (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (clear_busy_i ? '0 : source_request),
      .grant_o      (source_grant),
      .grant_index_o(source_index),
      .valid_o      (source_any),
      .ready_i      (!snoop_valid_i)
  );

  assign a_valid_o   = snoop_valid_i || source_any;
  assign pick_take_o = !snoop_valid_i && source_grant[SourceCore];

  // The lookup address takes the one-hot grant, not the encoded index,
  // because it is the admission's critical path
  line_addr_t [NumSources-1:0] source_line;

  assign source_line[SourceRelease] = release_line_i;
  assign source_line[SourceFill] = fill_line_i;
  assign source_line[SourceCore] = pick_line_i;
  assign source_line[SourceScan] = line_addr_t'(scan_set_i);
  assign source_line[SourceWalk] = line_addr_t'(walk_set_q);

  always_comb begin
    a_op_o   = OpNone;
    a_line_o = '0;
    if (snoop_valid_i) begin
      a_op_o   = OpSnoop;
      a_line_o = snoop_line_i;
    end else begin
      for (int source = 0; source < NumSources; source++) begin
        if (source_grant[source]) a_line_o = a_line_o | source_line[source];
      end
      if (source_any) begin
        unique case (source_index)
          3'(SourceRelease): a_op_o = OpRelease;
          3'(SourceFill): a_op_o = OpFill;
          3'(SourceCore): a_op_o = OpCore;
          3'(SourceScan): a_op_o = OpScan;
          default: a_op_o = OpWalk;
        endcase
      end
    end
  end

`ifndef SYNTHESIS
  // The early decodes match the compare stage's operation
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   {c_release_q, c_fill_q, c_scan_q, c_walk_q} ==
                   {c_valid_i && c_op_i == OpRelease, c_valid_i && c_op_i == OpFill,
                    c_valid_i && c_op_i == OpScan, c_valid_i && c_op_i == OpWalk})
  else $error("lnc_l2_admit: early decode differs from the compare stage's operation");
`endif

endmodule
