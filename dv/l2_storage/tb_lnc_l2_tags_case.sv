// Random test of lnc_l2_tags at one configuration against a set model with
// its own tree pseudo-LRU
module tb_lnc_l2_tags_case #(
  parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
) (
  input  logic        clk_i,
  output logic        done_o,
  output int unsigned errors_o
);

  import lnc_pkg::*;

  localparam int unsigned Sets = Cfg.l2_sets;
  localparam int unsigned Ways = Cfg.l2_ways;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned LineTagWidth = LineAddrWidth - SetWidth;

  typedef logic [LineTagWidth-1:0] line_tag_t;

  typedef struct {
    int unsigned due;
    line_addr_t  line;
    bit          hit;
    int unsigned hit_way;
    line_state_e hit_state;
    bit          victim_valid;
    int unsigned victim_way;
    line_tag_t   tags[Ways];
    line_state_e states[Ways];
    bit          l1[Ways];
  } expect_t;

  logic rst_n;
  logic clear;
  logic clear_busy;
  logic clear_done;
  logic lookup_valid;
  logic lookup_ready;
  line_addr_t lookup_line;
  logic lookup_touch;
  logic [Ways-1:0] lookup_exclude;
  logic result_valid;
  line_addr_t result_line;
  logic result_hit;
  logic [WayWidth-1:0] result_hit_way;
  line_state_e result_hit_state;
  logic result_victim_valid;
  logic [WayWidth-1:0] result_victim_way;
  logic [Ways-1:0][LineTagWidth-1:0] result_tags;
  line_state_e [Ways-1:0] result_states;
  logic [Ways-1:0] result_l1;
  logic write_valid;
  logic write_ready;
  line_addr_t write_line;
  logic [WayWidth-1:0] write_way;
  line_state_e write_state;
  logic write_l1;
  logic write_touch;

  lnc_l2_tags #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i                (clk_i),
    .rst_ni               (rst_n),
    .clear_i              (clear),
    .clear_busy_o         (clear_busy),
    .clear_done_o         (clear_done),
    .lookup_valid_i       (lookup_valid),
    .lookup_ready_o       (lookup_ready),
    .lookup_line_i        (lookup_line),
    .lookup_touch_i       (lookup_touch),
    .lookup_exclude_i     (lookup_exclude),
    .result_valid_o       (result_valid),
    .result_line_o        (result_line),
    .result_hit_o         (result_hit),
    .result_hit_way_o     (result_hit_way),
    .result_hit_state_o   (result_hit_state),
    .result_victim_valid_o(result_victim_valid),
    .result_victim_way_o  (result_victim_way),
    .result_tags_o        (result_tags),
    .result_states_o      (result_states),
    .result_l1_o          (result_l1),
    .write_valid_i        (write_valid),
    .write_ready_o        (write_ready),
    .write_line_i         (write_line),
    .write_way_i          (write_way),
    .write_state_i        (write_state),
    .write_l1_i           (write_l1),
    .write_touch_i        (write_touch)
  );

  // Reference set contents and one tree per set; tree[n] set means the
  // victim lies in the upper half of node n's ways
  line_tag_t model_tag[Sets][Ways];
  line_state_e model_state[Sets][Ways];
  bit model_l1[Sets][Ways];
  bit tree[Sets][Ways];
  int unsigned busy_left;
  bit done_due;
  bit lookup_held;
  bit write_held;

  expect_t results[$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned hits_checked;
  int unsigned misses_checked;
  int unsigned tree_victims;
  int unsigned resets;
  int unsigned clears;

  task automatic fail(string message);
    errors++;
    $error("l2_tags[%0d sets] cycle %0d: %s", Sets, cycle, message);
  endtask

  function automatic int unsigned set_of(line_addr_t line);
    return line % Sets;
  endfunction

  function automatic line_tag_t tag_of(line_addr_t line);
    return line_tag_t'(line / Sets);
  endfunction

  function automatic line_addr_t make_line(int unsigned set, line_tag_t tag);
    return line_addr_t'(tag) * Sets + set;
  endfunction

  task automatic wipe();
    for (int set = 0; set < Sets; set++) begin
      for (int way = 0; way < Ways; way++) begin
        model_tag[set][way] = '0;
        model_state[set][way] = LineI;
        model_l1[set][way] = 0;
        tree[set][way] = 0;
      end
    end
    busy_left = Sets;
    done_due  = 0;
  endtask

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

  function automatic bit any_eligible(bit eligible[Ways], int unsigned low, int unsigned high);
    for (int unsigned way = low; way < high; way++) begin
      if (eligible[way]) return 1;
    end
    return 0;
  endfunction

  function automatic int unsigned tree_victim(int unsigned set, bit eligible[Ways]);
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

  function automatic expect_t predict(line_addr_t line, logic [Ways-1:0] exclude);
    expect_t item;
    int unsigned set = set_of(line);
    bit eligible[Ways];
    bit have_eligible = 0;
    int free_way = -1;
    item.line = line;
    item.hit = 0;
    item.hit_way = 0;
    item.hit_state = LineI;
    for (int way = 0; way < Ways; way++) begin
      item.tags[way] = model_tag[set][way];
      item.states[way] = model_state[set][way];
      item.l1[way] = model_l1[set][way];
      if (model_state[set][way] != LineI && model_tag[set][way] == tag_of(line)) begin
        item.hit = 1;
        item.hit_way = way;
        item.hit_state = model_state[set][way];
      end
      eligible[way] = !exclude[way];
      have_eligible |= eligible[way];
      if (eligible[way] && model_state[set][way] == LineI && free_way < 0) free_way = way;
    end
    item.victim_valid = have_eligible;
    item.victim_way   = 0;
    if (have_eligible) begin
      item.victim_way = (free_way >= 0) ? free_way : tree_victim(set, eligible);
    end
    return item;
  endfunction

  task automatic idle_inputs();
    clear = 1'b0;
    lookup_valid = 1'b0;
    lookup_line = '0;
    lookup_touch = 1'b0;
    lookup_exclude = '0;
    write_valid = 1'b0;
    write_line = '0;
    write_way = '0;
    write_state = LineI;
    write_l1 = 1'b0;
    write_touch = 1'b0;
  endtask

  task automatic check_outputs();
    bit due;
    due = results.size() > 0 && results[0].due == cycle;
    if (result_valid !== due) fail($sformatf("result_valid_o %b, expected %b", result_valid, due));
    if (due) begin
      expect_t item = results.pop_front();
      if (result_line !== item.line)
        fail($sformatf("result line %h, expected %h", result_line, item.line));
      if (result_hit !== item.hit || (item.hit && (result_hit_way !== WayWidth'(item.hit_way) ||
                                                   result_hit_state !== item.hit_state))) begin
        fail($sformatf(
             "line %h: hit %b way %0d state %s, expected hit %b way %0d state %s",
             item.line,
             result_hit,
             result_hit_way,
             result_hit_state.name(),
             item.hit,
             item.hit_way,
             item.hit_state.name()
             ));
      end
      if (!item.hit && result_hit_state !== LineI) fail("miss with a state other than I");
      if (result_victim_valid !== item.victim_valid ||
          (item.victim_valid && result_victim_way !== WayWidth'(item.victim_way))) begin
        fail($sformatf(
             "line %h: victim %b way %0d, expected %b way %0d",
             item.line,
             result_victim_valid,
             result_victim_way,
             item.victim_valid,
             item.victim_way
             ));
      end
      for (int way = 0; way < Ways; way++) begin
        if (result_tags[way] !== item.tags[way] || result_states[way] !== item.states[way] ||
            result_l1[way] !== item.l1[way]) begin
          fail($sformatf(
               "line %h way %0d: tag %h state %s l1 %b, expected %h %s %b",
               item.line,
               way,
               result_tags[way],
               result_states[way].name(),
               result_l1[way],
               item.tags[way],
               item.states[way].name(),
               item.l1[way]
               ));
        end
      end
      if (item.hit) hits_checked++;
      else misses_checked++;
    end

    // Walk timing: busy for exactly one cycle per set, done in the cycle after
    if (clear_busy !== (busy_left != 0))
      fail($sformatf("clear_busy_o %b, expected %b", clear_busy, busy_left != 0));
    if (clear_done !== done_due)
      fail($sformatf("clear_done_o %b, expected %b", clear_done, done_due));
  endtask

  // Lines from a small pool of tags in a few sets most of the time
  function automatic line_addr_t pick_line(bit narrow);
    if (narrow) return make_line($urandom % 3, line_tag_t'($urandom % 12));
    return make_line($urandom % Sets, line_tag_t'({$urandom, $urandom}));
  endfunction

  function automatic logic [Ways-1:0] pick_exclude();
    case ($urandom % 8)
      0: return '1;
      1, 2: return Ways'($urandom);
      3: return ~(Ways'(1) << ($urandom % Ways));
      default: return '0;
    endcase
  endfunction

  // A write keeps every line at most once per set
  task automatic pick_write(bit narrow);
    int unsigned set;
    int unsigned way;
    line_addr_t line;
    bit clash;
    line = pick_line(narrow);
    set  = set_of(line);
    way  = $urandom % Ways;
    if ($urandom % 3 == 0 && model_state[set][way] != LineI) begin
      line = make_line(set, model_tag[set][way]);
    end
    clash = 0;
    for (int other = 0; other < Ways; other++) begin
      if (other != way && model_state[set][other] != LineI && model_tag[set][other] == tag_of(
              line
          )) begin
        clash = 1;
      end
    end
    write_line = line;
    write_way = way;
    write_state = (clash || $urandom % 8 == 0) ? LineI : line_state_e'(1 + $urandom % 3);
    write_l1 = $urandom;
    write_touch = $urandom;
  endtask

  task automatic drive(bit narrow, int unsigned lookup_percent, int unsigned write_percent);
    if (!lookup_held) begin
      lookup_valid = ($urandom % 100) < lookup_percent;
      lookup_line = pick_line(narrow);
      lookup_touch = ($urandom % 4) != 0;
      lookup_exclude = pick_exclude();
    end
    if (!write_held) begin
      write_valid = ($urandom % 100) < write_percent;
      pick_write(narrow);
    end
    clear = ($urandom % 3000) == 0;
  endtask

  task automatic sample ();
    bit expected_lookup_ready;
    expected_lookup_ready = busy_left == 0 && !write_valid;
    if (lookup_ready !== expected_lookup_ready)
      fail($sformatf("lookup_ready_o %b, expected %b", lookup_ready, expected_lookup_ready));
    if (write_ready !== (busy_left == 0)) fail($sformatf("write_ready_o %b", write_ready));
    lookup_held = lookup_valid && !lookup_ready;
    write_held  = write_valid && !write_ready;

    if (lookup_valid && lookup_ready) begin
      expect_t item = predict(lookup_line, lookup_exclude);
      bit free_eligible = 0;
      item.due = cycle + 2;
      for (int way = 0; way < Ways; way++) begin
        free_eligible |= item.states[way] == LineI && !lookup_exclude[way];
      end
      if (item.victim_valid && !free_eligible) tree_victims++;
      results.push_back(item);
      if (item.hit && lookup_touch) touch(set_of(lookup_line), item.hit_way);
    end
    if (write_valid && write_ready) begin
      int unsigned set = set_of(write_line);
      model_tag[set][write_way] = tag_of(write_line);
      model_state[set][write_way] = write_state;
      model_l1[set][write_way] = write_l1;
      if (write_touch) touch(set, write_way);
    end

    // Walk bookkeeping for the next cycle
    done_due = busy_left == 1;
    if (busy_left != 0) busy_left--;
    if (clear) begin
      clears++;
      wipe();
    end
  endtask

  task automatic apply_reset(int unsigned length);
    resets++;
    rst_n = 1'b0;
    idle_inputs();
    results.delete();
    lookup_held = 0;
    write_held  = 0;
    repeat (length) begin
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
      if (result_valid !== 1'b0 || lookup_ready !== 1'b0 || write_ready !== 1'b0 ||
          clear_busy !== 1'b1) begin
        fail("ports open or walk not pending in reset");
      end
    end
    wipe();
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned cycles;
    int unsigned reset_at;
    bit narrow;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    done_o = 1'b0;
    errors_o = 0;
    cycle = 0;
    errors = 0;
    idle_inputs();
    rst_n = 1'b0;
    reset_at = cycles / 3 + $urandom % (cycles / 3);

    @(negedge clk_i);
    apply_reset(2);

    // A lookup and a write wait at the ports from the first cycle out of reset
    for (int unsigned step = 0; step < cycles; step++) begin
      if (step % 400 == 0) narrow = ($urandom % 4) != 0;
      if (step == reset_at || ($urandom % 5000) == 0) begin
        apply_reset(1 + $urandom % 3);
        check_outputs();
        drive(narrow, 100, 100);
        clear = 1'b0;
      end else begin
        check_outputs();
        case ((step / 1000) % 3)
          0: drive(narrow, 70, 30);
          1: drive(narrow, 90, 60);
          default: drive(narrow, 40, 10);
        endcase
      end
      #1;
      sample ();
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
    end

    // Let waiting requests go in, then drain the results
    repeat (Sets + 8) begin
      check_outputs();
      drive(narrow, 0, 0);
      clear = 1'b0;
      #1;
      sample ();
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
    end
    if (results.size() != 0) fail("lookups never answered");
    if (hits_checked < 200 || misses_checked < 200 || tree_victims < 50 || clears < 2) begin
      fail($sformatf(
           "too little checked: %0d hits, %0d misses, %0d tree victims, %0d clears",
           hits_checked,
           misses_checked,
           tree_victims,
           clears
           ));
    end
    $display(
        "l2_tags[%0d sets x %0d ways]: %0d hits, %0d misses, %0d tree victims, %0d clears, %0d resets, %0d errors",
        Sets, Ways, hits_checked, misses_checked, tree_victims, clears, resets, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
