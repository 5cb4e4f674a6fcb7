// Recall scan source of the L2. A mark that finds no recall entry leaves a
// bit for its set, and the scan takes the lowest such set, found in two
// levels (a group of sets, then a set in it) and registered, so the pick
// trails the bits by a cycle. The cycle after a scan finishes is skipped,
// because the pick may still name the set it cleared.
module lnc_l2_scan #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned Sets = Cfg.l2_sets,
    localparam int unsigned SetWidth = $clog2(Sets)
) (
    input  logic                clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    // A mark that owes a recall of its set
    input  logic                owe_valid_i,
    input  logic [SetWidth-1:0] owe_set_i,
    // Scan handshake and result
    input  logic                room_i,
    output logic                scan_valid_o,
    output logic [SetWidth-1:0] scan_set_o,
    input  logic                scan_take_i,
    input  logic                done_valid_i,
    input  logic [SetWidth-1:0] done_set_i,
    input  logic                keep_i,
    output logic                owed_o
);

  localparam int unsigned GroupSize = (Sets < 16) ? Sets : 16;
  localparam int unsigned Groups = Sets / GroupSize;
  localparam int unsigned GroupWidth = (Groups > 1) ? $clog2(Groups) : 1;
  localparam int unsigned MemberWidth = $clog2(GroupSize);

  typedef logic [SetWidth-1:0] set_t;

  logic [Sets-1:0] owe_q;
  logic owe_valid_q;
  set_t owe_new_set_q;
  logic scan_busy_q;
  logic scan_settle_q;
  logic owe_any_q;
  set_t owe_set_q;
  logic [Groups-1:0] group_any;
  logic [GroupWidth-1:0] owe_group;
  logic [GroupSize-1:0] group_bits;
  logic [MemberWidth-1:0] owe_member;
  set_t owe_set;

  // Lowest owing set
  for (genvar group = 0; group < Groups; group++) begin : g_owe_groups
    assign group_any[group] = owe_q[group*GroupSize+:GroupSize] != '0;
  end

  always_comb begin
    owe_group = '0;
    for (int group = Groups - 1; group >= 0; group--) begin
      if (group_any[group]) owe_group = GroupWidth'(group);
    end
    group_bits = owe_q[32'(owe_group)*GroupSize+:GroupSize];
    owe_member = '0;
    for (int member = GroupSize - 1; member >= 0; member--) begin
      if (group_bits[member]) owe_member = MemberWidth'(member);
    end
    owe_set = set_t'(32'(owe_group) * GroupSize + 32'(owe_member));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owe_any_q <= 1'b0;
      owe_set_q <= '0;
      scan_settle_q <= 1'b0;
    end else begin
      owe_any_q <= group_any != '0;
      owe_set_q <= owe_set;
      scan_settle_q <= done_valid_i;
    end
  end

  assign scan_valid_o = owe_any_q && room_i && !scan_busy_q && !scan_settle_q;
  assign scan_set_o = owe_set_q;
  assign owed_o = owe_q != '0 || owe_valid_q;

  // Owing sets
  // A new owing set is registered before it reaches the bits, because the
  // mark is decided late in the compare stage and every bit would wait for
  // it. A scan that clears the set meanwhile only costs one more scan.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owe_q <= '0;
      owe_valid_q <= 1'b0;
      owe_new_set_q <= '0;
      scan_busy_q <= 1'b0;
    end else begin
      owe_valid_q   <= owe_valid_i;
      owe_new_set_q <= owe_set_i;
      if (scan_take_i) scan_busy_q <= 1'b1;
      if (done_valid_i) begin
        scan_busy_q <= 1'b0;
        owe_q[done_set_i] <= keep_i;
      end
      if (owe_valid_q) owe_q[owe_new_set_q] <= 1'b1;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // The registered pick names a set that still owes a recall
  assert property (@(posedge clk_i) disable iff (!rst_ni) scan_valid_o |-> owe_q[scan_set_o])
  else $error("lnc_l2_scan: scan of set %0d that owes no recall", scan_set_o);
`endif

endmodule
