// Random test of lnc_l2_data at one configuration against a line map
module tb_lnc_l2_data_case #(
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
  localparam int unsigned WordsPerLine = LineWidth / WordWidth;
  localparam int unsigned WordIndexWidth = $clog2(WordsPerLine);
  localparam int unsigned WordBytes = WordWidth / 8;
  localparam int unsigned Lines = Sets * Ways;
  localparam int unsigned Banks = (Lines / 128 >= Ways) ? Ways : (Lines / 128 >= 2) ? Lines / 128 : 2;

  typedef struct {
    int unsigned due;
    int          index;
    bit          known;
    line_data_t  data;
  } expect_t;

  logic rst_n;
  logic core_valid;
  logic core_ready;
  logic core_write;
  logic core_word;
  logic [SetWidth-1:0] core_set;
  logic [WayWidth-1:0] core_way;
  line_data_t core_wdata;
  logic [WordIndexWidth-1:0] core_word_index;
  logic [WordWidth-1:0] core_word_data;
  logic [WordBytes-1:0] core_byte_enable;
  logic core_rvalid;
  line_data_t core_rdata;
  logic snoop_valid;
  logic [SetWidth-1:0] snoop_set;
  logic [WayWidth-1:0] snoop_way;
  logic snoop_rvalid;
  line_data_t snoop_rdata;
  logic bank_conflict;

  lnc_l2_data #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i             (clk_i),
      .rst_ni            (rst_n),
      .core_valid_i      (core_valid),
      .core_ready_o      (core_ready),
      .core_write_i      (core_write),
      .core_word_i       (core_word),
      .core_set_i        (core_set),
      .core_way_i        (core_way),
      .core_wdata_i      (core_wdata),
      .core_word_index_i (core_word_index),
      .core_word_data_i  (core_word_data),
      .core_byte_enable_i(core_byte_enable),
      .core_rvalid_o     (core_rvalid),
      .core_rdata_o      (core_rdata),
      .snoop_valid_i     (snoop_valid),
      .snoop_set_i       (snoop_set),
      .snoop_way_i       (snoop_way),
      .snoop_rvalid_o    (snoop_rvalid),
      .snoop_rdata_o     (snoop_rdata),
      .bank_conflict_o   (bank_conflict)
  );

  // Reference: line contents by set and way, known only once written
  line_data_t model[int];
  expect_t core_expect[$];
  expect_t snoop_expect[$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned core_reads_checked;
  int unsigned snoop_reads_checked;
  int unsigned word_writes;
  int unsigned conflicts_seen;
  int unsigned resets;

  // Banks are picked by the low way bits. A word write holds the core port
  // until its merged line is written, in the first cycle from three after
  // acceptance in which no snoop read takes its bank.
  bit rmw_open;
  bit core_held;
  int unsigned rmw_accepted;
  int unsigned rmw_way;

  function automatic line_data_t random_line();
    line_data_t line;
    for (int piece = 0; piece < LineWidth / 32; piece++) begin
      line[piece*32+:32] = $urandom;
    end
    return line;
  endfunction

  function automatic line_data_t merge_reference(line_data_t line, int unsigned word,
                                                 logic [WordWidth-1:0] data,
                                                 logic [WordBytes-1:0] enables);
    for (int byte_index = 0; byte_index < WordBytes; byte_index++) begin
      if (enables[byte_index]) begin
        line[(word*WordBytes+byte_index)*8+:8] = data[byte_index*8+:8];
      end
    end
    return line;
  endfunction

  function automatic int line_index(int unsigned set, int unsigned way);
    return int'(set * Ways + way);
  endfunction

  task automatic fail(string message);
    errors++;
    $error("l2_data[%0d sets] cycle %0d: %s", Sets, cycle, message);
  endtask

  task automatic idle_inputs();
    core_valid = 1'b0;
    core_write = 1'b0;
    core_word = 1'b0;
    core_set = '0;
    core_way = '0;
    core_wdata = '0;
    core_word_index = '0;
    core_word_data = '0;
    core_byte_enable = '0;
    snoop_valid = 1'b0;
    snoop_set = '0;
    snoop_way = '0;
  endtask

  // Outputs due in this cycle
  task automatic check_outputs();
    bit core_due;
    bit snoop_due;
    core_due  = core_expect.size() > 0 && core_expect[0].due == cycle;
    snoop_due = snoop_expect.size() > 0 && snoop_expect[0].due == cycle;
    if (core_rvalid !== core_due) begin
      fail($sformatf("core_rvalid_o %b, expected %b", core_rvalid, core_due));
    end
    if (core_due) begin
      expect_t item = core_expect.pop_front();
      if (item.known && core_rdata !== item.data) begin
        fail($sformatf(
             "core read of line %0d returned %h, expected %h", item.index, core_rdata, item.data));
      end
      if (item.known) core_reads_checked++;
    end
    if (snoop_rvalid !== snoop_due) begin
      fail($sformatf("snoop_rvalid_o %b, expected %b", snoop_rvalid, snoop_due));
    end
    if (snoop_due) begin
      expect_t item = snoop_expect.pop_front();
      if (item.known && snoop_rdata !== item.data) begin
        fail($sformatf(
             "snoop read of line %0d returned %h, expected %h", item.index, snoop_rdata, item.data
             ));
      end
      if (item.known) snoop_reads_checked++;
    end
  endtask

  // Address window: a few sets and ways most of the time, so that accesses meet
  function automatic int unsigned pick_set(bit narrow);
    return narrow ? ($urandom % 2) * (Sets / 2) + $urandom % 2 : $urandom % Sets;
  endfunction

  function automatic int unsigned pick_way(bit narrow);
    return $urandom % (narrow && Ways > 3 ? 3 : Ways);
  endfunction

  task automatic drive(bit narrow, int unsigned core_percent, int unsigned snoop_percent);
    // A core request waiting for ready stays as it is
    if (!core_held) begin
      core_valid = ($urandom % 100) < core_percent;
      core_set   = pick_set(narrow);
      core_way   = pick_way(narrow);
      case ($urandom % 10)
        0, 1, 2, 3: begin
          core_write = 1'b0;
          core_word  = 1'b0;
        end
        4, 5, 6: begin
          core_write = 1'b1;
          core_word  = 1'b0;
        end
        default: begin
          core_write = 1'b1;
          core_word  = 1'b1;
        end
      endcase
      core_wdata = random_line();
      core_word_index = $urandom;
      core_word_data = {$urandom, $urandom};
      core_byte_enable = $urandom;
    end
    snoop_valid = ($urandom % 100) < snoop_percent;
    snoop_set   = pick_set(narrow);
    snoop_way   = pick_way(narrow);
  endtask

  // Handshakes of this cycle, applied to the reference
  task automatic sample ();
    bit expected_ready;
    bit expected_conflict;
    bit rmw_write_now;
    int index;

    // Port rules
    rmw_write_now = rmw_open && cycle >= rmw_accepted + 3 &&
        !(snoop_valid && snoop_way % Banks == rmw_way % Banks);
    expected_ready = !rmw_open && !(snoop_valid && snoop_way % Banks == core_way % Banks);
    if (rmw_open && cycle >= rmw_accepted + 3) begin
      expected_conflict = snoop_valid && snoop_way % Banks == rmw_way % Banks;
    end else begin
      expected_conflict = !rmw_open && core_valid && snoop_valid &&
          snoop_way % Banks == core_way % Banks;
    end
    if (core_ready !== expected_ready) begin
      fail($sformatf("core_ready_o %b, expected %b", core_ready, expected_ready));
    end
    if (bank_conflict !== expected_conflict) begin
      fail($sformatf("bank_conflict_o %b, expected %b", bank_conflict, expected_conflict));
    end
    if (bank_conflict) conflicts_seen++;
    core_held = core_valid && !core_ready;
    if (rmw_write_now) rmw_open = 0;

    // Reads see every write accepted before this cycle
    if (snoop_valid) begin
      index = line_index(snoop_set, snoop_way);
      snoop_expect.push_back('{due: cycle + 2, index: index, known: model.exists(index),
                             data: model.exists(index) ? model[index] : '0});
    end
    if (core_valid && core_ready) begin
      index = line_index(core_set, core_way);
      if (!core_write) begin
        core_expect.push_back('{due: cycle + 2, index: index, known: model.exists(index),
                              data: model.exists(index) ? model[index] : '0});
      end else if (!core_word) begin
        model[index] = core_wdata;
      end else begin
        word_writes++;
        if (model.exists(index)) begin
          model[index] =
              merge_reference(model[index], core_word_index, core_word_data, core_byte_enable);
        end
        rmw_open = 1;
        rmw_accepted = cycle;
        rmw_way = core_way;
      end
    end
  endtask

  task automatic apply_reset(int unsigned length);
    resets++;
    rst_n = 1'b0;
    idle_inputs();
    model.delete();
    core_expect.delete();
    snoop_expect.delete();
    rmw_open  = 0;
    core_held = 0;
    repeat (length) begin
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
      if (core_rvalid !== 1'b0 || snoop_rvalid !== 1'b0 || bank_conflict !== 1'b0) begin
        fail("read valid or conflict raised in reset");
      end
    end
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
    rmw_open = 0;
    reset_at = cycles / 3 + $urandom % (cycles / 3);

    @(negedge clk_i);
    apply_reset(2);

    for (int unsigned step = 0; step < cycles; step++) begin
      if (step % 500 == 0) narrow = ($urandom % 3) != 0;

      // Reset in mid-traffic, then an access in the first cycle out of reset
      if (step == reset_at || ($urandom % 4000) == 0) begin
        apply_reset(1 + $urandom % 3);
        check_outputs();
        drive(narrow, 100, 50);
      end else begin
        check_outputs();
        case ((step / 1000) % 3)
          0: drive(narrow, 70, 50);
          1: drive(narrow, 90, 90);
          default: drive(narrow, 40, 20);
        endcase
      end
      #1;
      sample ();
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
    end

    // Let a waiting request go in, then drain the reads
    repeat (16) begin
      check_outputs();
      drive(narrow, 0, 0);
      #1;
      sample ();
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
    end
    if (core_expect.size() != 0 || snoop_expect.size() != 0) fail("reads never answered");
    if (core_reads_checked < 100 || snoop_reads_checked < 100 || word_writes < 50 ||
        conflicts_seen < 10) begin
      fail($sformatf(
           "too little checked: %0d core, %0d snoop reads, %0d word writes, %0d conflicts",
           core_reads_checked,
           snoop_reads_checked,
           word_writes,
           conflicts_seen
           ));
    end
    $display(
        "l2_data[%0d sets x %0d ways]: %0d core and %0d snoop reads checked, %0d word writes, %0d conflicts, %0d resets, %0d errors",
        Sets, Ways, core_reads_checked, snoop_reads_checked, word_writes, conflicts_seen, resets,
        errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
