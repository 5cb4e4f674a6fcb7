// Random test of lnc_l2_plru at the full, layout and proof sizes against a
// tree model of its own
module tb_lnc_l2_plru;

  import lnc_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned Sets = Cfg.l2_sets;
  localparam int unsigned Ways = Cfg.l2_ways;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned WayWidth = $clog2(Ways);

  logic clk = 1'b0;
  logic rst_n;
  logic clear;
  logic [SetWidth-1:0] victim_set;
  logic [Ways-1:0] victim_free;
  logic [Ways-1:0] victim_exclude;
  logic victim_valid;
  logic [WayWidth-1:0] victim_way;
  logic early_touch;
  logic [SetWidth-1:0] early_set;
  logic [WayWidth-1:0] early_way;
  logic late_touch;
  logic [SetWidth-1:0] late_set;
  logic [WayWidth-1:0] late_way;

  always #5 clk = !clk;

  lnc_l2_plru #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .clear_i         (clear),
      .victim_set_i    (victim_set),
      .victim_free_i   (victim_free),
      .victim_exclude_i(victim_exclude),
      .victim_valid_o  (victim_valid),
      .victim_way_o    (victim_way),
      .early_touch_i   (early_touch),
      .early_set_i     (early_set),
      .early_way_i     (early_way),
      .late_touch_i    (late_touch),
      .late_set_i      (late_set),
      .late_way_i      (late_way)
  );

  // tree[s][n] set means the victim lies in the upper half of node n's ways
  bit tree[Sets][Ways];
  int unsigned errors;
  int unsigned tree_victims;
  int unsigned free_victims;
  int unsigned double_touches;

  task automatic touch(int unsigned set, int unsigned way);
    int unsigned node = 1;
    int unsigned low = 0;
    int unsigned high = Ways;
    while (high - low > 1) begin
      int unsigned middle = (low + high) / 2;
      if (way < middle) begin
        tree[set][node] = 1;
        high = middle;
        node = 2 * node;
      end else begin
        tree[set][node] = 0;
        low = middle;
        node = 2 * node + 1;
      end
    end
  endtask

  function automatic bit any_eligible(logic [Ways-1:0] eligible, int unsigned low,
                                      int unsigned high);
    for (int unsigned way = low; way < high; way++) begin
      if (eligible[way]) return 1;
    end
    return 0;
  endfunction

  function automatic int unsigned tree_victim(int unsigned set, logic [Ways-1:0] eligible);
    int unsigned node = 1;
    int unsigned low = 0;
    int unsigned high = Ways;
    while (high - low > 1) begin
      int unsigned middle = (low + high) / 2;
      bit go_high;
      if (tree[set][node]) go_high = any_eligible(eligible, middle, high);
      else go_high = !any_eligible(eligible, low, middle);
      if (go_high) begin
        low  = middle;
        node = 2 * node + 1;
      end else begin
        high = middle;
        node = 2 * node;
      end
    end
    return low;
  endfunction

  task automatic wipe();
    for (int set = 0; set < Sets; set++) begin
      for (int node = 0; node < Ways; node++) tree[set][node] = 0;
    end
  endtask

  // Victim first, then the touches of the cycle, the late one on top
  task automatic check_and_update();
    logic [Ways-1:0] eligible;
    int free_way;
    eligible = ~victim_exclude;
    free_way = -1;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (eligible[way] && victim_free[way]) free_way = way;
    end
    if (victim_valid !== (eligible != '0)) begin
      errors++;
      $error("set %0d: victim valid %b with exclude %b", victim_set, victim_valid, victim_exclude);
    end else if (eligible != '0) begin
      int unsigned expected;
      expected = (free_way >= 0) ? free_way : tree_victim(victim_set, eligible);
      if (free_way >= 0) free_victims++;
      else tree_victims++;
      if (victim_way !== WayWidth'(expected)) begin
        errors++;
        $error("set %0d: victim way %0d, expected %0d (free %b, exclude %b)", victim_set,
               victim_way, expected, victim_free, victim_exclude);
      end
    end
    if (early_touch) touch(early_set, early_way);
    if (late_touch) touch(late_set, late_way);
    if (early_touch && late_touch && early_set == late_set) double_touches++;
    if (clear) wipe();
  endtask

  initial begin
    int unsigned cycles;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 40000;
    errors = 0;
    rst_n = 1'b0;
    clear = 1'b0;
    early_touch = 1'b0;
    late_touch = 1'b0;
    victim_set = '0;
    victim_free = '0;
    victim_exclude = '0;
    early_set = '0;
    early_way = '0;
    late_set = '0;
    late_way = '0;
    wipe();
    repeat (2) @(posedge clk);
    #1 rst_n = 1'b1;
    for (int unsigned step = 0; step < cycles; step++) begin
      @(negedge clk);
      // A few sets most of the time, so that touches pile up on one tree
      victim_set  = ($urandom % 4 != 0) ? SetWidth'($urandom % 3) : SetWidth'($urandom);
      victim_free = ($urandom % 3 == 0) ? Ways'($urandom) : '0;
      case ($urandom % 8)
        0: victim_exclude = '1;
        1, 2: victim_exclude = Ways'($urandom);
        3: victim_exclude = ~(Ways'(1) << ($urandom % Ways));
        default: victim_exclude = '0;
      endcase
      early_touch = $urandom % 3 == 0;
      early_set = ($urandom % 2 == 0) ? victim_set : SetWidth'($urandom);
      early_way = WayWidth'($urandom);
      late_touch = $urandom % 2 == 0;
      late_set = ($urandom % 2 == 0) ? early_set : victim_set;
      late_way = WayWidth'($urandom);
      clear = $urandom % 5000 == 0;
      #1;
      check_and_update();
    end
    if (tree_victims < 1000 || free_victims < 1000 || double_touches < 100) begin
      errors++;
      $error("too little checked: %0d tree victims, %0d free victims, %0d double touches",
             tree_victims, free_victims, double_touches);
    end
    $display("l2_plru: %0d tree victims, %0d free victims, %0d double touches, %0d errors",
             tree_victims, free_victims, double_touches, errors);
    if (errors == 0) $display("TEST PASSED");
    else $error("%0d errors", errors);
    $finish;
  end

endmodule
