// Directed tests of lnc_l2: owner replies of one line that must act in
// command order while an older one waits for a recall of its own. In the
// first sequence a fetch parks on its recall, the L1 writes the line back
// across it, a second fetch parks behind it, and a give-up comes once the
// first has left while the second's recall is held behind another line's.
// With +rotate=N, N replies of a third line go first, so that the reply
// slots wrap between the second fetch and the give-up. With +crossed, the
// core's read recalls the line, a fetch parks for a recall of its own, the
// L1 writes the line back across the read's recall, and a give-up rides on
// that recall. Expected replies and responses come from the bench's model
// of the line and the L1, taken in command order.
module tb_lnc_l2_replies;

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  `include "tb_lnc_l2_bench.svh"

  localparam int unsigned Timeout = 400;
  localparam line_addr_t LineX = 34'h15;
  localparam line_addr_t LineY = 34'h19;
  localparam line_addr_t LineZ = 34'h16;

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < LineWidth / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // Model of each line: its latest value, whether the node holds it and
  // modified against memory, and the L1's copy
  line_data_t latest[line_addr_t];
  bit node_holds[line_addr_t];
  bit node_modified[line_addr_t];
  bit l1_holds[line_addr_t];
  bit l1_dirty[line_addr_t];
  line_data_t l1_data[line_addr_t];
  way_t dual_way[line_addr_t];

  // Replies expected in command order, and what came
  snoop_data_t expected_replies[$];
  snoop_data_t replies[$];
  core_recall_t recalls[$];
  core_response_t responses[$];

  always @(posedge clk) begin
    if (rst_n && snoop_data_valid && snoop_data_ready) replies.push_back(snoop_data);
    if (rst_n && core_rsp.rcl_valid && core_req.rcl_ready) recalls.push_back(core_rsp.rcl);
    if (rst_n && core_rsp.rsp_valid && core_req.rsp_ready) responses.push_back(core_rsp.rsp);
    if (rst_n && dir_valid && dir_ready && dir.op == DirFill) dual_way[dir.line] = dir.way;
    if (rst_n && send_valid && send_ready)
      fail($sformatf("unexpected block for line %h", send.hdr.line));
  end

  // Events the test waits on
  typedef enum int {
    EventRequest,
    EventRelease,
    EventMiss,
    EventFill,
    EventFillDone,
    EventResponse,
    EventRecall,
    EventReply,
    EventIdle
  } event_e;

  function automatic logic happened(event_e kind);
    unique case (kind)
      EventRequest: return core_req.req_valid && core_rsp.req_ready;
      EventRelease: return core_req.rel_valid && core_rsp.rel_ready;
      EventMiss: return miss_valid && miss_ready;
      EventFill: return fill_valid && fill_ready;
      EventFillDone: return fill_done_valid;
      EventResponse: return core_rsp.rsp_valid && core_req.rsp_ready;
      EventRecall: return core_rsp.rcl_valid;
      EventReply: return snoop_data_valid;
      default: return idle;
    endcase
  endfunction

  // Wait for an event, sampled at the rising edge
  task automatic wait_for(event_e kind);
    longint unsigned start;
    start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > Timeout) begin
        fail($sformatf("no %s within %0d cycles", kind.name(), Timeout));
        return;
      end
    end while (!happened(
        kind
    ));
  endtask

  task automatic request(core_op_e op, int id, line_addr_t line);
    @(negedge clk);
    core_req.req_valid = 1'b1;
    core_req.req = '0;
    core_req.req.op = op;
    core_req.req.id = core_id_t'(id);
    core_req.req.addr = addr_t'(line) << LineOffsetWidth;
    wait_for(EventRequest);
    @(negedge clk);
    core_req.req_valid = 1'b0;
  endtask

  // A miss of the line and its fill, with the line's latest value
  task automatic miss_and_fill(line_addr_t line, msg_e msg, int mshr, line_state_e state);
    wait_for(EventMiss);
    if (miss.line != line || miss.msg != msg)
      fail($sformatf("miss %0d of line %h, expected %0d of %h", miss.msg, miss.line, msg, line));
    @(negedge clk);
    fill_valid = 1'b1;
    fill = '{
        mshr: mshr_index_t'(mshr),
        line: line,
        state: state,
        grant: 1'b0,
        error: 1'b0,
        data: latest[line]
    };
    wait_for(EventFill);
    @(negedge clk);
    fill_valid = 1'b0;
    node_holds[line] = 1'b1;
    node_modified[line] = state == LineM;
  endtask

  // The core writes the line it holds M: every word gets a new value
  task automatic store(line_addr_t line);
    l1_data[line]  = random_line();
    l1_dirty[line] = 1'b1;
    latest[line]   = l1_data[line];
  endtask

  // A write miss that leaves the L1 holding the line M, and a store to it
  task automatic own_line(line_addr_t line, int id, int mshr);
    int unsigned seen;
    seen = responses.size();
    request(CoreReadUnique, id, line);
    miss_and_fill(line, MsgReadUnique, mshr, LineM);
    wait_for(EventResponse);
    @(negedge clk);
    if (responses.size() != seen + 1 || responses[seen].kind != RspFill ||
        responses[seen].state != LineM || responses[seen].data != latest[line])
      fail($sformatf("write miss of %h not answered with a fill of M and the line", line));
    l1_holds[line] = 1'b1;
    l1_data[line]  = latest[line];
    l1_dirty[line] = 1'b0;
    wait_for(EventFillDone);
    store(line);
  endtask

  task automatic release_line(release_kind_e kind, line_addr_t line);
    @(negedge clk);
    core_req.rel_valid = 1'b1;
    core_req.rel = '{
        kind: kind,
        line: line,
        dirty: kind inside {ReleaseData, ReleaseWriteBack},
        data: kind inside {ReleaseData, ReleaseWriteBack} ? l1_data[line] : '0
    };
    wait_for(EventRelease);
    @(negedge clk);
    core_req.rel_valid = 1'b0;
  endtask

  // The L1 writes its modified copy back and drops it
  task automatic write_back(line_addr_t line);
    release_line(ReleaseWriteBack, line);
    l1_holds[line] = 1'b0;
    l1_dirty[line] = 1'b0;
    node_modified[line] = 1'b1;
  endtask

  // One owner probe, offered for one cycle. The model gives the reply's
  // data and applies the probe's state change in command order.
  task automatic snoop(line_addr_t line, snoop_action_e action);
    @(negedge clk);
    if (!reply_room) fail("no reply room for an owner probe");
    if (!node_holds[line]) fail($sformatf("owner probe of line %h that the node gave up", line));
    snoop_cmd_valid = 1'b1;
    snoop_cmd = '{action: action, line: line, way: dual_way[line], need_data: 1'b1};
    probe_seen_valid = action inside {SnoopInvalidate, SnoopGiveUp};
    probe_seen = '{line: line, msg: MsgReadUnique, source: stop_id_t'(5), nacked: 1'b0};
    expected_replies.push_back('{line: line, dirty: node_modified[line] || l1_dirty[line],
                               data: latest[line]});
    if (action inside {SnoopInvalidate, SnoopGiveUp}) node_holds[line] = 1'b0;
    @(posedge clk);
    if (!snoop_cmd_ready) fail("snoop command not taken in the cycle it was offered");
    @(negedge clk);
    snoop_cmd_valid  = 1'b0;
    probe_seen_valid = 1'b0;
  endtask

  // Take the recall that waits on the channel, and check what it names
  task automatic take_recall(line_addr_t line, recall_kind_e kind);
    int unsigned seen;
    seen = recalls.size();
    if (!core_rsp.rcl_valid) wait_for(EventRecall);
    @(negedge clk);
    core_req.rcl_ready = 1'b1;
    @(posedge clk);
    @(negedge clk);
    core_req.rcl_ready = 1'b0;
    if (recalls.size() != seen + 1) fail("recall not taken");
    else if (recalls[seen].line != line || recalls[seen].kind != kind)
      fail($sformatf(
           "recall %0d of line %h, expected %0d of %h",
           recalls[seen].kind,
           recalls[seen].line,
           kind,
           line
           ));
  endtask

  // The L1's answer to a recall of the line, from its model copy
  task automatic answer(line_addr_t line, recall_kind_e kind);
    if (l1_holds[line] && l1_dirty[line]) begin
      release_line(ReleaseData, line);
      l1_dirty[line] = 1'b0;
    end else begin
      release_line(ReleaseAck, line);
    end
    if (kind == RecallInvalidate) l1_holds[line] = 1'b0;
  endtask

  // Take and answer every recall from the model, and fill every miss with
  // the line's latest value, until the L2 is idle with every reply out
  task automatic drain();
    longint unsigned start;
    start = cycle;
    while ((!idle || replies.size() < expected_replies.size()) && cycle - start < Timeout) begin
      @(posedge clk);
      if (core_rsp.rcl_valid) begin
        core_recall_t recall;
        recall = core_rsp.rcl;
        take_recall(recall.line, recall.kind);
        answer(recall.line, recall.kind);
      end
      if (miss_valid && miss_ready) begin
        line_addr_t line;
        line = miss.line;
        if (miss.msg != MsgReadShared)
          fail($sformatf("miss %0d of line %h, expected a read", miss.msg, line));
        @(negedge clk);
        fill_valid = 1'b1;
        fill = '{
            mshr: mshr_index_t'(3),
            line: line,
            state: LineS,
            grant: 1'b0,
            error: 1'b0,
            data: latest[line]
        };
        wait_for(EventFill);
        @(negedge clk);
        fill_valid = 1'b0;
      end
    end
    if (!idle) fail("recall entries, reply slots or requests still busy");
  endtask

  // The read of a line by id, answered with the line's latest value
  task automatic check_read(int id, line_addr_t line);
    int found;
    found = 0;
    foreach (responses[index]) begin
      if (responses[index].id == core_id_t'(id)) begin
        found++;
        if (responses[index].kind != RspFill || responses[index].data != latest[line])
          fail($sformatf("read of %h not answered with the line's latest value", line));
      end
    end
    if (found != 1) fail($sformatf("read of %h answered %0d times", line, found));
  endtask

  // The core's read recalls X with RecallShare, and a fetch of X parks for
  // a recall of its own behind it. The L1 writes X back across the read's
  // recall, so a give-up that comes next rides on that recall. Its answer
  // must not settle the give-up ahead of the fetch.
  task automatic crossed_sequence();
    request(CoreReadShared, 7, LineX);
    wait_for(EventRecall);
    if (core_rsp.rcl.line != LineX || core_rsp.rcl.kind != RecallShare)
      fail("read's recall of X not on the channel");
    snoop(LineX, SnoopFetch);
    repeat (2) @(posedge clk);
    write_back(LineX);
    repeat (2) @(posedge clk);
    snoop(LineX, SnoopGiveUp);
    repeat (2) @(posedge clk);
    take_recall(LineX, RecallShare);
    answer(LineX, RecallShare);
    drain();
    check_read(7, LineX);
  endtask

  int rotate;
  bit crossed;
  line_addr_t lines[3] = '{LineX, LineY, LineZ};
  int unsigned seen;

  initial begin
    rotate = 0;
    void'($value$plusargs("rotate=%d", rotate));
    crossed = $test$plusargs("crossed");
    errors = 0;
    cycle = 0;
    core_req = '0;
    core_req.rsp_ready = 1'b1;
    miss_ready = 1'b1;
    fill_valid = 1'b0;
    fill = '0;
    mshr_stale = '0;
    probe_seen_valid = 1'b0;
    probe_seen = '0;
    snoop_cmd_valid = 1'b0;
    snoop_cmd = '0;
    snoop_lock = '0;
    snoop_data_ready = 1'b1;
    dir_ready = 1'b1;
    send_ready = 1'b1;
    power = '0;
    foreach (lines[index]) begin
      line_addr_t line;
      line = lines[index];
      latest[line] = random_line();
      node_holds[line] = 1'b0;
      node_modified[line] = 1'b0;
      l1_holds[line] = 1'b0;
      l1_dirty[line] = 1'b0;
      dual_way[line] = '0;
    end
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Replies of a line that the L1 has written back move the slots on
    if (rotate > 0) begin
      own_line(LineZ, 2, 2);
      write_back(LineZ);
      for (int step = 0; step < rotate; step++) snoop(LineZ, SnoopFetch);
      wait_for(EventIdle);
    end

    // The L1 holds Y and X modified. Y is in X's set and comes first, so
    // that X is not in way 0.
    own_line(LineY, 4, 1);
    own_line(LineX, 3, 0);
    repeat (4) @(posedge clk);

    if (crossed) begin
      crossed_sequence();
    end else begin
      // The first fetch of X parks on its recall, which stays on the channel.
      // The L1 then writes X back across it, and a second fetch parks because
      // that recall is out.
      snoop(LineX, SnoopFetch);
      wait_for(EventRecall);
      if (!core_rsp.rcl_valid || core_rsp.rcl.line != LineX || core_rsp.rcl.kind != RecallFetch)
        fail("first fetch's recall not on the channel");
      write_back(LineX);
      snoop(LineX, SnoopFetch);

      // A read of Y recalls the L1's copy; the recall waits behind the fetch's
      request(CoreReadShared, 5, LineY);
      repeat (4) @(posedge clk);
      take_recall(LineX, RecallFetch);
      repeat (2) @(posedge clk);
      if (!core_rsp.rcl_valid || core_rsp.rcl.line != LineY)
        fail("read's recall of Y not on the channel behind the fetch's");

      // The first fetch's answer. The second fetch's recall cannot go out
      // while Y's holds the channel.
      answer(LineX, RecallFetch);
      wait_for(EventReply);
      repeat (2) @(posedge clk);

      // The give-up of X comes while the second fetch waits
      snoop(LineX, SnoopGiveUp);
      repeat (4) @(posedge clk);

      // Y's recall and answer, then every recall that follows, from the model
      take_recall(LineY, RecallShare);
      answer(LineY, RecallShare);
      drain();
    end

    // Replies in command order, each with the line as it stood then
    if (replies.size() != expected_replies.size())
      fail($sformatf("%0d owner replies, expected %0d", replies.size(), expected_replies.size()));
    foreach (replies[index]) begin
      if (index < expected_replies.size()) begin
        if (replies[index].line != expected_replies[index].line)
          fail($sformatf(
               "reply %0d names line %h, expected %h",
               index,
               replies[index].line,
               expected_replies[index].line
               ));
        if (replies[index].data != expected_replies[index].data)
          fail($sformatf("reply %0d of line %h carries stale data", index, replies[index].line));
        if (replies[index].dirty != expected_replies[index].dirty)
          fail($sformatf(
               "reply %0d dirty %b, expected %b",
               index,
               replies[index].dirty,
               expected_replies[index].dirty
               ));
      end
    end

    if (!crossed) check_read(5, LineY);

    // The give-up took X, so a read misses and gets the line from outside
    if (!crossed) begin
      seen = responses.size();
      request(CoreReadShared, 6, LineX);
      miss_and_fill(LineX, MsgReadShared, 2, LineS);
      wait_for(EventResponse);
      @(negedge clk);
      if (responses.size() != seen + 1 || responses[seen].kind != RspFill ||
          responses[seen].data != latest[LineX])
        fail("read of X after the give-up not answered with the line's value");
    end

    repeat (10) @(posedge clk);
    $display("recalls %0d replies %0d", recalls.size(), replies.size());
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

  initial begin
    #200000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
