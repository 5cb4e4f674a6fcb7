// Unit testbench of the L2's owner-reply places: reply room counts the
// normal places only, and escalated replies still find a place
module tb_lnc_l2_recall_room;

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned ReplyEntries = 4;
  localparam int unsigned NormalPlaces = 2;
  localparam int unsigned SetWidth = $clog2(Cfg.l2_sets);
  localparam int unsigned WayWidth = $clog2(Cfg.l2_ways);
  localparam int unsigned SlotWidth = $clog2(ReplyEntries);

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // Owner-reply side
  logic reply_alloc;
  line_addr_t reply_line;
  logic reply_dirty;
  logic [SlotWidth-1:0] reply_tail;
  logic reply_room;
  logic [1:0] reply_coming;
  logic reply_fill_valid;
  logic [SlotWidth-1:0] reply_fill_slot;
  line_data_t reply_fill_data;
  logic snoop_data_valid;
  logic snoop_data_ready;
  snoop_data_t snoop_data;

  // Outputs this bench does not read
  // verilator lint_off UNUSEDSIGNAL
  logic [Cfg.l2_ways-1:0] busy_ways;
  logic [Cfg.l2_ways-1:0] entry_ways;
  logic line_locked;
  logic answer_hit;
  logic answer_sent;
  logic answer_reply;
  logic [SlotWidth-1:0] answer_slot;
  recall_kind_e answer_kind;
  recall_kind_e answer_action;
  logic answer_dirty;
  logic answer_inval;
  logic answer_epoch;
  logic slot_hit;
  logic epoch;
  logic recall_room;
  logic cancel_hit;
  logic scan_valid;
  logic [SetWidth-1:0] scan_set;
  logic fill_clear;
  logic rcl_valid;
  core_recall_t rcl;
  logic send_lost;
  logic idle;
  // verilator lint_on UNUSEDSIGNAL

  lnc_l2_recall #(
      .Cfg         (Cfg),
      .ReplyEntries(ReplyEntries)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .query_set_i       ('0),
      .busy_ways_o       (busy_ways),
      .entry_ways_o      (entry_ways),
      .query_line_i      ('1),
      .next_line_i       ('1),
      .line_locked_o     (line_locked),
      .answer_hit_o      (answer_hit),
      .answer_sent_o     (answer_sent),
      .answer_reply_o    (answer_reply),
      .answer_slot_o     (answer_slot),
      .answer_kind_o     (answer_kind),
      .answer_action_o   (answer_action),
      .answer_dirty_o    (answer_dirty),
      .answer_inval_o    (answer_inval),
      .answer_epoch_o    (answer_epoch),
      .slot_hit_o        (slot_hit),
      .slot_invalidate_i (1'b0),
      .mark_own_epoch_i  (1'b0),
      .mark_epoch_i      (1'b0),
      .epoch_o           (epoch),
      .room_o            (recall_room),
      .mark_valid_i      (1'b0),
      .mark_line_i       ('0),
      .mark_way_i        ('0),
      .unmark_valid_i    (1'b0),
      .unmark_epoch_i    (1'b0),
      .recall_valid_i    (1'b0),
      .recall_line_i     ('0),
      .recall_way_i      ('0),
      .recall_kind_i     (RecallInvalidate),
      .found_valid_i     (1'b0),
      .found_line_i      ('0),
      .found_way_i       ('0),
      .found_epoch_i     (1'b0),
      .scan_done_valid_i (1'b0),
      .scan_done_set_i   ('0),
      .scan_keep_i       (1'b0),
      .answer_valid_i    (1'b0),
      .cancel_i          (1'b0),
      .cancel_hit_o      (cancel_hit),
      .reply_alloc_i     (reply_alloc),
      .reply_park_i      (1'b0),
      .reply_line_i      (reply_line),
      .reply_way_i       (WayWidth'(1)),
      .reply_dirty_i     (reply_dirty),
      .reply_kind_i      (RecallShare),
      .reply_tail_o      (reply_tail),
      .reply_room_o      (reply_room),
      .reply_coming_i    (reply_coming),
      .reply_fill_valid_i(reply_fill_valid),
      .reply_fill_slot_i (reply_fill_slot),
      .reply_fill_data_i (reply_fill_data),
      .reply_fill_dirty_i(reply_dirty),
      .snoop_data_valid_o(snoop_data_valid),
      .snoop_data_ready_i(snoop_data_ready),
      .snoop_data_o      (snoop_data),
      .scan_valid_o      (scan_valid),
      .scan_set_o        (scan_set),
      .scan_take_i       (1'b0),
      .probe_seen_i      (1'b0),
      .fill_check_i      (1'b0),
      .fill_clear_o      (fill_clear),
      .fill_taken_i      (1'b0),
      .rcl_valid_o       (rcl_valid),
      .rcl_ready_i       (1'b1),
      .rcl_o             (rcl),
      .block_valid_i     ('0),
      .block_line_i      ('0),
      .send_lost_o       (send_lost),
      .idle_o            (idle)
  );

  int errors = 0;
  int checks = 0;
  line_addr_t order[$];
  logic [SlotWidth-1:0] slot_of[line_addr_t];

  function automatic line_addr_t make_line(int unsigned tag, bit parity);
    return line_addr_t'({26'(tag), 7'h15, parity});
  endfunction

  function automatic line_data_t data_of(line_addr_t line);
    return {16{line[31:0] ^ 32'h3c5a_0000}};
  endfunction

  task automatic check(logic condition, string text);
    checks++;
    if (!condition) begin
      errors++;
      $display("ERROR %0t: %s", $time, text);
    end
  endtask

  // Inputs change and outputs are checked at the falling edge
  // One owner reply enters its place at the next rising edge
  task automatic allocate(line_addr_t line);
    reply_alloc = 1'b1;
    reply_line = line;
    slot_of[line] = reply_tail;
    order.push_back(line);
    @(negedge clk);
    reply_alloc = 1'b0;
  endtask

  task automatic fill(line_addr_t line);
    reply_fill_valid = 1'b1;
    reply_fill_slot  = slot_of[line];
    reply_fill_data  = data_of(line);
    @(negedge clk);
    reply_fill_valid = 1'b0;
  endtask

  // Take the head reply and check it against the allocation order
  task automatic take_one();
    line_addr_t line;
    int wait_cycles;
    line = order.pop_front();
    wait_cycles = 0;
    while (!snoop_data_valid && wait_cycles < 20) begin
      @(negedge clk);
      wait_cycles++;
    end
    check(snoop_data_valid, $sformatf("no reply data for line %h", line));
    check(snoop_data.line == line && snoop_data.data == data_of(line), $sformatf(
          "reply data for line %h, expected %h", snoop_data.line, line));
    snoop_data_ready = 1'b1;
    @(negedge clk);
    snoop_data_ready = 1'b0;
  endtask

  line_addr_t normal_even, normal_odd, escalated_even, escalated_odd, later;

  initial begin
    reply_alloc = 1'b0;
    reply_line = '0;
    reply_dirty = 1'b1;
    reply_coming = '0;
    reply_fill_valid = 1'b0;
    reply_fill_slot = '0;
    reply_fill_data = '0;
    snoop_data_ready = 1'b0;
    normal_even = make_line(26'h101, 1'b0);
    normal_odd = make_line(26'h102, 1'b1);
    escalated_even = make_line(26'h103, 1'b0);
    escalated_odd = make_line(26'h104, 1'b1);
    later = make_line(26'h105, 1'b0);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (2) @(negedge clk);

    // Room for the two normal places, commands on their way included
    check(reply_room, "room with every place free");
    reply_coming = 2'b11;
    @(negedge clk);
    check(!reply_room, "room with two commands on their way and two normal places");
    reply_coming = 2'b01;
    @(negedge clk);
    check(reply_room, "no room with one command on its way");
    reply_coming = 2'b00;

    // Fill the normal places
    allocate(normal_even);
    check(reply_room, "no room with one normal place taken");
    reply_coming = 2'b10;
    @(negedge clk);
    check(!reply_room, "room with one normal place left and one command on its way");
    reply_coming = 2'b00;
    allocate(normal_odd);
    check(!reply_room, "room promised with the normal places full");

    // Escalated replies of both parities take the reserved places
    allocate(escalated_even);
    check(!reply_room, "room promised from a reserved place");
    allocate(escalated_odd);
    check(!reply_room, "room promised with every place taken");

    // Data arrive out of order and leave in command order
    fill(escalated_odd);
    fill(normal_odd);
    check(!snoop_data_valid, "reply data ahead of the head reply");
    fill(escalated_even);
    fill(normal_even);
    take_one();
    check(reply_room, "no room once a normal place is free again");
    take_one();
    take_one();
    check(reply_room, "room lost while a reserved place drains");

    // With the normal places taken again, a second escalated reply of the
    // odd parity takes the reserved place that the even one left
    allocate(later);
    allocate(make_line(26'h106, 1'b1));
    check(!reply_room, "room promised with the normal places full again");
    allocate(make_line(26'h107, 1'b1));
    check(!reply_room, "room promised from the reserved places");
    // The odd escalated reply got its data above
    foreach (order[index]) begin
      if (order[index] != escalated_odd) fill(order[index]);
    end
    while (order.size() != 0) take_one();
    repeat (3) @(negedge clk);
    check(idle, "reply places not empty at the end");
    check(reply_room, "no room at the end");

    if (errors == 0 && checks > 10) begin
      $display("checks: %0d", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
