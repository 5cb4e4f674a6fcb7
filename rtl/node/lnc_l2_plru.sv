// Tree pseudo-LRU state for the core-side L2 tags, one tree per set.
// Each tree node points at the half that holds the next victim, and a touch
// turns every node on the touched way's path away from it. The victim is the
// lowest free way that is not excluded, or else the way the tree points at,
// stepping round any subtree whose ways are all excluded.
module lnc_l2_plru #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned Sets = Cfg.l2_sets,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned WayWidth = $clog2(Ways)
) (
    input  logic                clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                clear_i,
    // Victim choice
    input  logic [SetWidth-1:0] victim_set_i,
    input  logic [    Ways-1:0] victim_free_i,
    input  logic [    Ways-1:0] victim_exclude_i,
    output logic                victim_valid_o,
    output logic [WayWidth-1:0] victim_way_o,
    // Touch ports, the later port applied on top of the earlier one
    input  logic                early_touch_i,
    input  logic [SetWidth-1:0] early_set_i,
    input  logic [WayWidth-1:0] early_way_i,
    input  logic                late_touch_i,
    input  logic [SetWidth-1:0] late_set_i,
    input  logic [WayWidth-1:0] late_way_i
);

  localparam int unsigned Levels = WayWidth;

  // Node n has children 2n and 2n+1, and a set bit puts the victim on the right
  typedef logic [Ways-1:1] tree_t;

  tree_t tree_q[Sets];

  // Trees written in the last cycle. The touches come late in the compare
  // stage, so they are registered whole and reach the array a cycle later,
  // and every read takes them from these registers until then.
  logic early_pending_q;
  logic late_pending_q;
  logic [SetWidth-1:0] early_pending_set_q;
  logic [SetWidth-1:0] late_pending_set_q;
  tree_t early_pending_tree_q;
  tree_t late_pending_tree_q;

  function automatic tree_t tree_of(logic [SetWidth-1:0] set);
    tree_t tree;
    tree = tree_q[set];
    if (early_pending_q && early_pending_set_q == set) tree = early_pending_tree_q;
    if (late_pending_q && late_pending_set_q == set) tree = late_pending_tree_q;
    return tree;
  endfunction

  function automatic tree_t touch(tree_t tree, logic [WayWidth-1:0] way);
    tree_t result;
    int unsigned node;
    result = tree;
    node   = 1;
    for (int level = 0; level < Levels; level++) begin
      logic right;
      right = way[Levels-1-level];
      result[node] = !right;
      node = 2 * node + int'(right);
    end
    return result;
  endfunction

  // Victim walk
  tree_t victim_tree;
  logic [Ways-1:0] eligible;
  logic [Ways-1:0] free_eligible;
  logic [2*Ways-1:1] available;
  logic [WayWidth-1:0] tree_way;
  logic [WayWidth-1:0] free_way;

  // In processes, so that simulation also follows the registers that
  // tree_of() reads
  always_comb victim_tree = tree_of(victim_set_i);
  assign eligible = ~victim_exclude_i;
  assign free_eligible = victim_free_i & eligible;

  // Leaves sit at nodes Ways to 2*Ways-1
  always_comb begin
    available = '0;
    for (int way = 0; way < Ways; way++) begin
      available[Ways+way] = eligible[way];
    end
    for (int node = Ways - 1; node >= 1; node--) begin
      available[node] = available[2*node] | available[2*node+1];
    end
  end

  always_comb begin
    int unsigned node;
    node = 1;
    for (int level = 0; level < Levels; level++) begin
      logic right;
      if (victim_tree[node]) begin
        right = available[2*node+1] || !available[2*node];
      end else begin
        right = !available[2*node];
      end
      node = 2 * node + int'(right);
    end
    tree_way = WayWidth'(node - Ways);
  end

  always_comb begin
    free_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (free_eligible[way]) begin
        free_way = WayWidth'(way);
      end
    end
  end

  assign victim_valid_o = |eligible;
  assign victim_way_o   = (free_eligible != '0) ? free_way : tree_way;

  // Touch update
  tree_t early_tree;
  tree_t late_base;
  tree_t late_tree;

  always_comb begin
    early_tree = touch(tree_of(early_set_i), early_way_i);
    late_base  = (early_touch_i && early_set_i == late_set_i) ? early_tree : tree_of(late_set_i);
    late_tree  = touch(late_base, late_way_i);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      early_pending_q <= 1'b0;
      late_pending_q  <= 1'b0;
    end else begin
      early_pending_q <= early_touch_i && !clear_i;
      late_pending_q  <= late_touch_i && !clear_i;
    end
  end

  always_ff @(posedge clk_i) begin
    early_pending_set_q  <= early_set_i;
    late_pending_set_q   <= late_set_i;
    early_pending_tree_q <= early_tree;
    late_pending_tree_q  <= late_tree;
  end

  // The late touch lands last, so it wins when both name one set
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tree_q <= '{default: '0};
    end else if (clear_i) begin
      tree_q <= '{default: '0};
    end else begin
      if (early_pending_q) begin
        tree_q[early_pending_set_q] <= early_pending_tree_q;
      end
      if (late_pending_q) begin
        tree_q[late_pending_set_q] <= late_pending_tree_q;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Ways >= 2 && (1 << WayWidth) == Ways)
    else $fatal(1, "lnc_l2_plru: ways must be a power of two, at least two");
    assert (Sets >= 2 && (1 << SetWidth) == Sets)
    else $fatal(1, "lnc_l2_plru: sets must be a power of two, at least two");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, early_touch_i, late_touch_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) early_touch_i |-> !$isunknown(
      {early_set_i, early_way_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) late_touch_i |-> !$isunknown(
      {late_set_i, late_way_i}
  ));
`endif

endmodule
