// Random test of lnc_l2_tags at one configuration against a set model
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
    bit          match[Ways];
    line_tag_t   tags[Ways];
    line_state_e states[Ways];
    bit          l1[Ways];
    bit          l1_dirty[Ways];
    bit          epoch[Ways];
  } expect_t;

  logic rst_n;
  logic clear;
  logic clear_busy;
  logic clear_done;
  logic lookup_valid;
  logic lookup_ready;
  line_addr_t lookup_line;
  logic result_valid;
  line_addr_t result_line;
  logic result_hit;
  logic [WayWidth-1:0] result_hit_way;
  line_state_e result_hit_state;
  logic [Ways-1:0] result_match;
  logic [Ways-1:0][LineTagWidth-1:0] result_tags;
  line_state_e [Ways-1:0] result_states;
  logic [Ways-1:0] result_l1;
  logic [Ways-1:0] result_l1_dirty;
  logic [Ways-1:0] result_epoch;
  logic write_valid;
  logic write_ready;
  line_addr_t write_line;
  logic [WayWidth-1:0] write_way;
  line_state_e write_state;
  logic write_l1;
  logic write_l1_dirty;
  logic write_epoch;

  lnc_l2_tags #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .clear_busy_o      (clear_busy),
      .clear_done_o      (clear_done),
      .lookup_valid_i    (lookup_valid),
      .lookup_ready_o    (lookup_ready),
      .lookup_line_i     (lookup_line),
      .result_valid_o    (result_valid),
      .result_line_o     (result_line),
      .result_hit_o      (result_hit),
      .result_hit_way_o  (result_hit_way),
      .result_hit_state_o(result_hit_state),
      .result_match_o    (result_match),
      .result_tags_o     (result_tags),
      .result_states_o   (result_states),
      .result_l1_o       (result_l1),
      .result_l1_dirty_o (result_l1_dirty),
      .result_epoch_o    (result_epoch),
      .write_valid_i     (write_valid),
      .write_ready_o     (write_ready),
      .write_line_i      (write_line),
      .write_way_i       (write_way),
      .write_state_i     (write_state),
      .write_l1_i        (write_l1),
      .write_l1_dirty_i  (write_l1_dirty),
      .write_epoch_i     (write_epoch)
  );

  // Reference set contents
  line_tag_t model_tag[Sets][Ways];
  line_state_e model_state[Sets][Ways];
  bit model_l1[Sets][Ways];
  bit model_l1_dirty[Sets][Ways];
  bit model_epoch[Sets][Ways];
  int unsigned busy_left;
  bit done_due;
  bit lookup_held;
  bit write_held;

  expect_t results[$];
  line_addr_t pending_line;
  bit pending;
  int unsigned cycle;
  int unsigned errors;
  int unsigned hits_checked;
  int unsigned misses_checked;
  int unsigned forwarded;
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
        model_l1_dirty[set][way] = 0;
        model_epoch[set][way] = 0;
      end
    end
    busy_left = Sets;
    done_due  = 0;
  endtask

  // A result holds every write accepted up to the cycle after its lookup
  function automatic expect_t predict(line_addr_t line);
    expect_t item;
    int unsigned set = set_of(line);
    item.line = line;
    item.hit = 0;
    item.hit_way = 0;
    item.hit_state = LineI;
    for (int way = 0; way < Ways; way++) begin
      item.tags[way] = model_tag[set][way];
      item.states[way] = model_state[set][way];
      item.l1[way] = model_l1[set][way];
      item.l1_dirty[way] = model_l1_dirty[set][way];
      item.epoch[way] = model_epoch[set][way];
      item.match[way] = model_tag[set][way] == tag_of(line) &&
          (model_state[set][way] != LineI || model_l1[set][way]);
      if (model_state[set][way] != LineI && model_tag[set][way] == tag_of(line)) begin
        item.hit = 1;
        item.hit_way = way;
        item.hit_state = model_state[set][way];
      end
    end
    return item;
  endfunction

  task automatic idle_inputs();
    clear = 1'b0;
    lookup_valid = 1'b0;
    lookup_line = '0;
    write_valid = 1'b0;
    write_line = '0;
    write_way = '0;
    write_state = LineI;
    write_l1 = 1'b0;
    write_l1_dirty = 1'b0;
    write_epoch = 1'b0;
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
      for (int way = 0; way < Ways; way++) begin
        if (result_tags[way] !== item.tags[way] || result_states[way] !== item.states[way] ||
            result_l1[way] !== item.l1[way] || result_l1_dirty[way] !== item.l1_dirty[way] ||
            result_epoch[way] !== item.epoch[way] || result_match[way] !== item.match[way]) begin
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
    write_l1_dirty = $urandom;
    write_epoch = $urandom;
  endtask

  task automatic drive(bit narrow, int unsigned lookup_percent, int unsigned write_percent);
    if (!lookup_held) begin
      lookup_valid = ($urandom % 100) < lookup_percent;
      lookup_line  = pick_line(narrow);
    end
    if (!write_held) begin
      write_valid = ($urandom % 100) < write_percent;
      pick_write(narrow);
    end
    clear = ($urandom % 3000) == 0;
  endtask

  task automatic sample ();
    bit expected_lookup_ready;
    expected_lookup_ready = busy_left == 0;
    if (lookup_ready !== expected_lookup_ready)
      fail($sformatf("lookup_ready_o %b, expected %b", lookup_ready, expected_lookup_ready));
    if (write_ready !== (busy_left == 0)) fail($sformatf("write_ready_o %b", write_ready));
    lookup_held = lookup_valid && !lookup_ready;
    write_held  = write_valid && !write_ready;

    if (write_valid && write_ready) begin
      int unsigned set = set_of(write_line);
      model_tag[set][write_way] = tag_of(write_line);
      model_state[set][write_way] = write_state;
      model_l1[set][write_way] = write_l1;
      model_l1_dirty[set][write_way] = write_l1_dirty;
      model_epoch[set][write_way] = write_epoch;
    end
    if (pending) begin
      expect_t item = predict(pending_line);
      item.due = cycle + 1;
      results.push_back(item);
      if (write_valid && write_ready && set_of(write_line) == set_of(pending_line)) forwarded++;
    end
    pending = lookup_valid && lookup_ready;
    pending_line = lookup_line;
    // A walk starting now leaves the lookup it meets with the old contents
    if (clear && pending) begin
      expect_t item = predict(pending_line);
      item.due = cycle + 2;
      results.push_back(item);
      pending = 0;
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
    pending = 0;
    lookup_held = 0;
    write_held = 0;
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
    if (hits_checked < 200 || misses_checked < 200 || forwarded < 50 || clears < 2) begin
      fail($sformatf(
           "too little checked: %0d hits, %0d misses, %0d forwarded writes, %0d clears",
           hits_checked,
           misses_checked,
           forwarded,
           clears
           ));
    end
    $display(
        "l2_tags[%0d sets x %0d ways]: %0d hits, %0d misses, %0d forwarded writes, %0d clears, %0d resets, %0d errors",
        Sets, Ways, hits_checked, misses_checked, forwarded, clears, resets, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
