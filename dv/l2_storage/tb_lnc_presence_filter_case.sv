// Random test of lnc_presence_filter at one configuration. The bench keeps
// a model cache of resident lines, fills and evicts lines within its ways,
// and counts lines per set and tag hash.
module tb_lnc_presence_filter_case #(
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
  localparam int unsigned HashWidth = $clog2(Cfg.filter_counters / Sets);
  localparam int unsigned LineTagWidth = LineAddrWidth - SetWidth;

  typedef logic [LineTagWidth-1:0] line_tag_t;

  typedef struct {
    int unsigned due;
    line_addr_t  line;
    bit          present;
  } expect_t;

  logic rst_n;
  logic clear;
  logic clear_busy;
  logic clear_done;
  logic read_valid;
  line_addr_t read_line;
  logic present;
  logic update_valid;
  logic update_ready;
  line_addr_t update_line;
  logic update_increment;

  lnc_presence_filter #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .clear_i           (clear),
      .clear_busy_o      (clear_busy),
      .clear_done_o      (clear_done),
      .read_valid_i      (read_valid),
      .read_line_i       (read_line),
      .present_o         (present),
      .update_valid_i    (update_valid),
      .update_ready_o    (update_ready),
      .update_line_i     (update_line),
      .update_increment_i(update_increment)
  );

  // Model cache and the counters it implies, keyed by set and hash
  line_addr_t resident[$];
  int unsigned set_fill[Sets];
  int unsigned counter[int];
  int unsigned last_update[int];
  int unsigned busy_left;
  bit done_due;

  expect_t reads[$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned present_checked;
  int unsigned absent_checked;
  int unsigned close_updates;
  int unsigned max_count;
  int unsigned resets;
  int unsigned clears;

  task automatic fail(string message);
    errors++;
    $error("presence_filter[%0d sets] cycle %0d: %s", Sets, cycle, message);
  endtask

  // Tag bit i lands on bit i mod HashWidth of the fold, which starts from the
  // set, and tag bits above the first piece also on the rotated fold
  function automatic int unsigned hash_reference(line_addr_t line);
    line_tag_t   tag = line_tag_t'(line / Sets);
    int unsigned size = 1 << HashWidth;
    int unsigned fold = (line % Sets) % size;
    int unsigned spread = 0;
    for (int bit_index = 0; bit_index < LineTagWidth; bit_index++) begin
      int unsigned piece = bit_index / HashWidth;
      if (tag[bit_index]) begin
        fold ^= 1 << (bit_index % HashWidth);
        if (piece > 0) spread ^= 1 << ((bit_index % HashWidth + piece + 2) % HashWidth);
      end
    end
    return ((fold * (2 * fold + 1)) % size) ^ spread;
  endfunction

  function automatic int counter_key(line_addr_t line);
    return int'((line % Sets) * (1 << HashWidth) + hash_reference(line));
  endfunction

  function automatic int unsigned count_of(line_addr_t line);
    int key = counter_key(line);
    return counter.exists(key) ? counter[key] : 0;
  endfunction

  function automatic bit is_resident(line_addr_t line);
    foreach (resident[index]) if (resident[index] == line) return 1;
    return 0;
  endfunction

  task automatic wipe();
    resident.delete();
    counter.delete();
    for (int set = 0; set < Sets; set++) set_fill[set] = 0;
    busy_left = Sets;
    done_due  = 0;
  endtask

  task automatic idle_inputs();
    clear = 1'b0;
    read_valid = 1'b0;
    read_line = '0;
    update_valid = 1'b0;
    update_line = '0;
    update_increment = 1'b0;
  endtask

  task automatic check_outputs();
    bit due;
    due = reads.size() > 0 && reads[0].due == cycle;
    if (due) begin
      expect_t item = reads.pop_front();
      if (present !== item.present) begin
        fail($sformatf("line %h: present %b, expected %b", item.line, present, item.present));
      end
      if (item.present) present_checked++;
      else absent_checked++;
    end
    if (clear_busy !== (busy_left != 0))
      fail($sformatf("clear_busy_o %b, expected %b", clear_busy, busy_left != 0));
    if (clear_done !== done_due)
      fail($sformatf("clear_done_o %b, expected %b", clear_done, done_due));
  endtask

  // Tags of sets 0 and 1 that share the counter of tag 3
  line_tag_t same_counter[2][$];

  function automatic void find_same_counter();
    for (int set = 0; set < 2; set++) begin
      int target = counter_key(line_addr_t'(3) * Sets + set);
      for (int tag = 0; tag < 1 << 16 && same_counter[set].size() < 16; tag++) begin
        if (counter_key(line_addr_t'(tag) * Sets + set) == target)
          same_counter[set].push_back(line_tag_t'(tag));
      end
    end
  endfunction

  // Small pools: a few sets and tags, and tags that share one counter
  function automatic line_addr_t pick_line(int unsigned mode);
    line_tag_t   tag;
    int unsigned set;
    case (mode)
      0: begin
        set = $urandom % 4;
        tag = line_tag_t'($urandom % 16);
      end
      1: begin
        set = $urandom % 2;
        tag = same_counter[set][$urandom%same_counter[set].size()];
      end
      default: begin
        set = $urandom % Sets;
        tag = line_tag_t'({$urandom, $urandom});
      end
    endcase
    return line_addr_t'(tag) * Sets + set;
  endfunction

  task automatic drive(int unsigned mode, int unsigned read_percent, int unsigned update_percent);
    read_valid = ($urandom % 100) < read_percent;
    read_line = ($urandom % 2 && resident.size() > 0) ? resident[$urandom % resident.size()] :
        pick_line(mode);

    // Fill a line the model set has room for, or evict a resident one
    update_valid = 1'b0;
    if (update_ready && ($urandom % 100) < update_percent) begin
      if (resident.size() > 0 && ($urandom % 2 || resident.size() > 48)) begin
        update_valid = 1'b1;
        update_increment = 1'b0;
        update_line = resident[$urandom%resident.size()];
      end else begin
        line_addr_t line = pick_line(mode);
        if (set_fill[line%Sets] < Ways && !is_resident(line)) begin
          update_valid = 1'b1;
          update_increment = 1'b1;
          update_line = line;
        end
      end
    end
    clear = ($urandom % 3000) == 0;
  endtask

  task automatic sample ();
    if (update_ready !== (busy_left == 0)) fail($sformatf("update_ready_o %b", update_ready));
    if (read_valid) begin
      reads.push_back('{due: cycle + 1, line: read_line, present: count_of(read_line) != 0});
    end
    if (update_valid) begin
      int key = counter_key(update_line);
      int unsigned set = update_line % Sets;
      if (last_update.exists(key) && cycle - last_update[key] <= 2) close_updates++;
      last_update[key] = cycle;
      if (update_increment) begin
        counter[key] = count_of(update_line) + 1;
        resident.push_back(update_line);
        set_fill[set]++;
        if (counter[key] > max_count) max_count = counter[key];
      end else begin
        counter[key] = count_of(update_line) - 1;
        foreach (resident[index]) begin
          if (resident[index] == update_line) begin
            resident.delete(index);
            break;
          end
        end
        set_fill[set]--;
      end
    end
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
    reads.delete();
    repeat (length) begin
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
      if (update_ready !== 1'b0 || clear_busy !== 1'b1)
        fail("updates open or walk not pending in reset");
    end
    wipe();
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned cycles;
    int unsigned reset_at;
    int unsigned mode;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    done_o = 1'b0;
    errors_o = 0;
    cycle = 0;
    errors = 0;
    max_count = 0;
    idle_inputs();
    rst_n = 1'b0;
    reset_at = cycles / 3 + $urandom % (cycles / 3);
    find_same_counter();

    @(negedge clk_i);
    apply_reset(2);

    for (int unsigned step = 0; step < cycles; step++) begin
      if (step % 400 == 0) mode = $urandom % 3;
      if (step == reset_at || ($urandom % 6000) == 0) begin
        // A read in the first cycle out of reset finds nothing
        apply_reset(1 + $urandom % 3);
        check_outputs();
        drive(mode, 100, 100);
        clear = 1'b0;
      end else begin
        check_outputs();
        case ((step / 900) % 3)
          0: drive(mode, 60, 60);
          1: drive(mode, 95, 95);
          default: drive(mode, 30, 20);
        endcase
      end
      #1;
      sample ();
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
    end

    idle_inputs();
    repeat (4) begin
      check_outputs();
      #1;
      sample ();
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
    end
    if (present_checked < 500 || absent_checked < 500 || close_updates < 200 || max_count < Ways ||
        clears < 2) begin
      fail($sformatf(
           "too little checked: %0d present, %0d absent, %0d close updates, max count %0d, %0d clears",
           present_checked,
           absent_checked,
           close_updates,
           max_count,
           clears
           ));
    end
    $display(
        "presence_filter[%0d sets, %0d counters]: %0d present and %0d absent reads, %0d close updates, max count %0d, %0d clears, %0d resets, %0d errors",
        Sets, Cfg.filter_counters, present_checked, absent_checked, close_updates, max_count,
        clears, resets, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
