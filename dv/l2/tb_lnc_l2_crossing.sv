// Directed tests of lnc_l2: an L1 write-back that crosses a recall already
// sent, with a second owner reply of the line that arrives before the
// write-back or, with +late_giveup, between the write-back and the answer.
// With +cross=clean, share or fetch, the recall crossed is a CleanLine's
// RecallShare, an owner share's or an owner fetch's, and an invalidation
// without data follows the write-back before the answer. With +shared_entry
// there is no crossing: a FlushLine's recall is out when an owner fetch and
// an owner give-up of the line arrive, and both replies ride on its entry.
// With +own_share, the core's own ReadShared has its RecallShare out when an
// invalidation without data (a WriteFull acked as owner) takes the line, and
// with +evict_first as well the core evicts the line before it answers.
module tb_lnc_l2_crossing;

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  `include "tb_lnc_l2_bench.svh"

  localparam line_addr_t Line = 34'h15;
  localparam line_addr_t OtherLine = 34'h16;
  localparam int unsigned Timeout = 400;

  function automatic line_data_t pattern(int version);
    line_data_t value;
    for (int word = 0; word < LineWidth / 32; word++)
    value[word*32+:32] = {8'hA5, version[7:0], word[15:0]};
    return value;
  endfunction

  // Handshakes of the channels the test waits on
  typedef enum int {
    HandshakeRequest,
    HandshakeRelease,
    HandshakeRecall,
    HandshakeResponse,
    HandshakeMiss,
    HandshakeFill,
    HandshakeFillDone
  } handshake_e;

  function automatic logic handshake(handshake_e channel);
    unique case (channel)
      HandshakeRequest: return core_req.req_valid && core_rsp.req_ready;
      HandshakeRelease: return core_req.rel_valid && core_rsp.rel_ready;
      HandshakeRecall: return core_rsp.rcl_valid && core_req.rcl_ready;
      HandshakeResponse: return core_rsp.rsp_valid && core_req.rsp_ready;
      HandshakeMiss: return miss_valid && miss_ready;
      HandshakeFill: return fill_valid && fill_ready;
      default: return fill_done_valid;
    endcase
  endfunction

  // Wait for a handshake, sampled at the rising edge
  task automatic wait_for(handshake_e channel);
    longint unsigned start;
    start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > Timeout) begin
        fail($sformatf("no %s within %0d cycles", channel.name(), Timeout));
        return;
      end
    end while (!handshake(
        channel
    ));
  endtask

  // One core request of the line, up to its handshake
  task automatic send_request(core_op_e op, int id, line_addr_t line);
    @(negedge clk);
    core_req.req_valid = 1'b1;
    core_req.req = '0;
    core_req.req.op = op;
    core_req.req.id = core_id_t'(id);
    core_req.req.addr = addr_t'(line) << LineOffsetWidth;
    wait_for(HandshakeRequest);
    @(negedge clk);
    core_req.req_valid = 1'b0;
  endtask

  // Wait for a recall of the line and check its kind. The messages name the
  // recall as the caller does.
  task automatic await_recall(recall_kind_e kind, string what, string subject, string expected,
                              output bit seen);
    longint unsigned start;
    start = cycle;
    while (!core_rsp.rcl_valid && cycle - start < Timeout) @(posedge clk);
    seen = core_rsp.rcl_valid;
    if (!seen) begin
      fail({"no recall", what});
      return;
    end
    if (core_rsp.rcl.kind != kind || core_rsp.rcl.line != Line)
      fail($sformatf(
           "%s is kind %0d of line %h, expected %s of %h",
           subject,
           core_rsp.rcl.kind,
           core_rsp.rcl.line,
           expected,
           Line
           ));
  endtask

  // Recalls and snoop data, as they come
  core_recall_t recalls[$];
  snoop_data_t replies[$];
  way_t line_way;

  core_response_t responses[$];
  core_response_t other_responses[$];

  always @(posedge clk) begin
    if (rst_n && core_rsp.rsp_valid && core_req.rsp_ready && core_rsp.rsp.id == core_id_t'(5))
      responses.push_back(core_rsp.rsp);
    if (rst_n && core_rsp.rsp_valid && core_req.rsp_ready && core_rsp.rsp.id == core_id_t'(6))
      other_responses.push_back(core_rsp.rsp);
    if (rst_n && core_rsp.rcl_valid && core_req.rcl_ready) recalls.push_back(core_rsp.rcl);
    if (rst_n && snoop_data_valid && snoop_data_ready) replies.push_back(snoop_data);
    if (rst_n && dir_valid && dir_ready && dir.line == Line && dir.op == DirFill)
      line_way = dir.way;
    if (rst_n && send_valid && send_ready)
      fail($sformatf("unexpected block for line %h", send.hdr.line));
  end

  // One snoop command, offered for one cycle; invalidating probes are
  // announced at their commit, with the command
  task automatic snoop(snoop_action_e action, bit need_data = 1'b1, msg_e msg = MsgReadUnique);
    @(negedge clk);
    if (!reply_room) fail("no reply room for an owner probe");
    snoop_cmd_valid = 1'b1;
    snoop_cmd = '{action: action, line: Line, way: line_way, need_data: need_data};
    probe_seen_valid = action inside {SnoopInvalidate, SnoopGiveUp};
    probe_seen = '{line: Line, msg: msg, source: stop_id_t'(5), nacked: 1'b0};
    @(posedge clk);
    if (!snoop_cmd_ready) fail("snoop command not taken in the cycle it was offered");
    @(negedge clk);
    snoop_cmd_valid  = 1'b0;
    probe_seen_valid = 1'b0;
  endtask

  // One core request that misses, its miss and its fill, up to the
  // core-side response
  task automatic miss_and_fill(core_op_e op, int id, msg_e msg, int mshr, line_state_e state,
                               line_data_t data, string wrong_miss);
    send_request(op, id, Line);
    wait_for(HandshakeMiss);
    if (miss.line != Line || miss.msg != msg) fail(wrong_miss);
    @(negedge clk);
    fill_valid = 1'b1;
    fill = '{
        mshr: mshr_index_t'(mshr),
        line: Line,
        state: state,
        grant: 1'b0,
        error: 1'b0,
        data: data
    };
    wait_for(HandshakeFill);
    @(negedge clk);
    fill_valid = 1'b0;
    wait_for(HandshakeResponse);
  endtask

  task automatic release_line(release_kind_e kind, line_data_t data);
    @(negedge clk);
    core_req.rel_valid = 1'b1;
    core_req.rel = '{
        kind: kind,
        line: Line,
        dirty: kind inside {ReleaseData, ReleaseWriteBack},
        data: data
    };
    wait_for(HandshakeRelease);
    @(negedge clk);
    core_req.rel_valid = 1'b0;
  endtask

  line_data_t memory_value;
  line_data_t stored_value;
  core_response_t response;
  bit late_giveup;
  bit shared_entry;
  string cross_source;

  // Wait for the recall of the line, then write the line back and take the
  // recall in the same cycle, so that the answer follows the write-back
  task automatic write_back_crossing(recall_kind_e kind);
    bit seen;
    await_recall(kind, "", "recall", $sformatf("kind %0d", kind), seen);
    if (!seen) return;
    @(negedge clk);
    core_req.rcl_ready = 1'b1;
    core_req.rel_valid = 1'b1;
    core_req.rel = '{kind: ReleaseWriteBack, line: Line, dirty: 1'b1, data: stored_value};
    @(posedge clk);
    if (!(core_rsp.rcl_valid && core_req.rcl_ready)) fail("recall not taken");
    while (!core_rsp.rel_ready) @(posedge clk);
    @(negedge clk);
    core_req.rel_valid = 1'b0;
  endtask

  // Crossing, then an invalidation without data before the answer. The
  // answer must still find its way, and the line ends invalid.
  task automatic cross_then_invalidate();
    longint unsigned start;
    core_req.rcl_ready = 1'b0;
    if (cross_source == "clean") begin
      send_request(CoreCleanLine, 5, Line);
    end else begin
      snoop(cross_source == "share" ? SnoopShare : SnoopFetch);
    end
    write_back_crossing(cross_source == "fetch" ? RecallFetch : RecallShare);
    repeat (2) @(posedge clk);
    snoop(SnoopInvalidate, 1'b0);
    repeat (2) @(posedge clk);
    release_line(ReleaseAck, '0);

    // The CleanLine finds the line gone and asks the home; every later
    // recall finds the L1 without the line
    start = cycle;
    while ((!idle || core_req.rel_valid) && cycle - start < Timeout) begin
      @(posedge clk);
      if (miss_valid && miss_ready && miss.line == Line) begin
        if (miss.msg != MsgCleanLine) fail($sformatf("miss %0d after the invalidation", miss.msg));
        @(negedge clk);
        fill_valid = 1'b1;
        fill = '{
            mshr: mshr_index_t'(2),
            line: Line,
            state: LineI,
            grant: 1'b1,
            error: 1'b0,
            data: '0
        };
        wait_for(HandshakeFill);
        @(negedge clk);
        fill_valid = 1'b0;
      end
      if (core_rsp.rcl_valid && core_req.rcl_ready) release_line(ReleaseAck, '0);
    end
    if (!idle) fail("recall entries, reply slots or requests still busy");
    if (cross_source == "clean") begin
      if (responses.size() != 1 || responses[0].kind != RspDone)
        fail("CleanLine not answered with Done");
    end else begin
      if (replies.size() != 1) fail($sformatf("%0d owner replies, expected 1", replies.size()));
      else if (replies[0].data != stored_value || !replies[0].dirty)
        fail("owner reply without the written-back data");
    end

    // The invalidation took the line, so a read misses and gets the new value
    miss_and_fill(CoreReadShared, 4, MsgReadShared, 1, LineS, memory_value,
                  "read after the invalidation did not miss");
    if (core_rsp.rsp.kind != RspFill || core_rsp.rsp.data != memory_value)
      fail("read after the invalidation not answered with the line's new data");
  endtask

  // Two owner replies on the recall entry of a FlushLine. The L1's answer
  // carries data for one reply only, so it settles the older, the fetch,
  // and the give-up sends a recall of its own, which the L1 acks.
  task automatic two_replies_on_entry();
    longint unsigned start;
    bit seen;
    core_req.rcl_ready = 1'b0;
    send_request(CoreFlushLine, 5, Line);
    await_recall(RecallInvalidate, " for the FlushLine", "FlushLine's recall", "an invalidation", seen);
    if (!seen) return;

    snoop(SnoopFetch);
    repeat (3) @(posedge clk);
    snoop(SnoopGiveUp);
    repeat (4) @(posedge clk);
    if (replies.size() != 0) fail("owner reply sent before the recall's answer");

    // The L1 gives up its modified copy
    @(negedge clk);
    core_req.rcl_ready = 1'b1;
    wait_for(HandshakeRecall);
    release_line(ReleaseData, stored_value);

    // Later recalls find the L1 without the line, and the FlushLine, once
    // the line is gone, asks the home and gets its grant
    start = cycle;
    while ((!idle || core_req.rel_valid || responses.size() == 0) && cycle - start < Timeout) begin
      @(posedge clk);
      if (miss_valid && miss_ready && miss.line == Line) begin
        if (miss.msg != MsgFlushLine) fail($sformatf("miss %0d after the give-up", miss.msg));
        @(negedge clk);
        fill_valid = 1'b1;
        fill = '{
            mshr: mshr_index_t'(2),
            line: Line,
            state: LineI,
            grant: 1'b1,
            error: 1'b0,
            data: '0
        };
        wait_for(HandshakeFill);
        @(negedge clk);
        fill_valid = 1'b0;
      end
      if (core_rsp.rcl_valid && core_req.rcl_ready) release_line(ReleaseAck, '0);
    end
    if (!idle) fail("recall entries, reply slots or requests still busy");

    // Both replies carry the L1's data, dirty against memory, fetch first
    if (replies.size() != 2) begin
      fail($sformatf("%0d owner replies, expected 2", replies.size()));
    end else begin
      foreach (replies[i]) begin
        if (replies[i].line != Line) fail($sformatf("reply %0d names line %h", i, replies[i].line));
        if (replies[i].data != stored_value)
          fail($sformatf("reply %0d does not carry the L1's data", i));
        if (!replies[i].dirty) fail($sformatf("reply %0d of modified data marked clean", i));
      end
    end
    foreach (recalls[i]) begin
      if (recalls[i].line != Line || recalls[i].kind != RecallInvalidate)
        fail($sformatf("recall %0d is kind %0d of line %h", i, recalls[i].kind, recalls[i].line));
    end
    if (recalls.size() != 2) fail($sformatf("%0d recalls, expected 2", recalls.size()));
    if (responses.size() != 1 || responses[0].kind != RspDone)
      fail("FlushLine not answered with Done");

    // The give-up took the line, so a read misses and gets the L1's data back
    miss_and_fill(CoreReadShared, 4, MsgReadShared, 1, LineS, stored_value,
                  "read after the give-up did not miss");
    if (core_rsp.rsp.kind != RspFill || core_rsp.rsp.data != stored_value)
      fail("read after the give-up not answered with the L1's data");
  endtask

  // The core's ReadShared finds its L1 holding the line modified and sends
  // a RecallShare, which the core takes. A WriteFull is then acked as owner
  // (an invalidation without data), and the core answers the recall with
  // its stores and keeps S. That copy is older than the WriteFull, so a
  // RecallInvalidate must follow, and neither the read nor a fill of another
  // line that arrives meanwhile may reach the core before the L1 has given
  // the copy up. With +evict_first the core evicts the line before it
  // answers, and the answer then settles the invalidation.
  task automatic own_share_then_invalidate();
    longint unsigned start;
    bit seen;
    longint unsigned acked_at;
    line_data_t written_value;
    line_data_t other_value;
    bit evict_first;
    evict_first = $test$plusargs("evict_first");
    written_value = pattern(3);
    other_value = pattern(4);
    core_req.rcl_ready = 1'b0;
    send_request(CoreReadShared, 5, Line);
    await_recall(RecallShare, " for the read", "read's recall", "a share", seen);
    if (!seen) return;
    @(negedge clk);
    core_req.rcl_ready = 1'b1;
    wait_for(HandshakeRecall);

    // The read misses once the line is gone, and the home's fill brings
    // the written data. The fill is offered whenever the miss leaves.
    fork
      forever begin
        @(posedge clk);
        if (miss_valid && miss_ready && miss.line == Line) begin
          if (miss.msg != MsgReadShared) fail($sformatf("miss %0d after the write", miss.msg));
          @(negedge clk);
          while (fill_valid) @(negedge clk);
          fill_valid = 1'b1;
          fill = '{
              mshr: mshr_index_t'(1),
              line: Line,
              state: LineS,
              grant: 1'b0,
              error: 1'b0,
              data: written_value
          };
          wait_for(HandshakeFill);
          @(negedge clk);
          fill_valid = 1'b0;
        end
      end
    join_none

    // The WriteFull passes, and the core answers about ten cycles later
    snoop(SnoopInvalidate, 1'b0, MsgWriteFull);
    repeat (4) @(posedge clk);
    if (evict_first) release_line(ReleaseWriteBack, stored_value);
    repeat (4) @(posedge clk);
    release_line(evict_first ? ReleaseAck : ReleaseData, evict_first ? '0 : stored_value);

    // The copy the L1 kept is recalled. A read of another line misses
    // meanwhile, and its fill waits for the recall's answer too.
    if (!evict_first) begin
      start = cycle;
      while (recalls.size() < 2 && cycle - start < Timeout) @(posedge clk);
      if (recalls.size() < 2) begin
        fail("no recall of the copy the L1 kept after the write");
        disable fork;
        return;
      end
      if (recalls[1].kind != RecallInvalidate || recalls[1].line != Line)
        fail($sformatf(
             "second recall is kind %0d of line %h, expected an invalidation of %h",
             recalls[1].kind,
             recalls[1].line,
             Line
             ));
      send_request(CoreReadShared, 6, OtherLine);
      wait_for(HandshakeMiss);
      if (miss.line != OtherLine || miss.msg != MsgReadShared)
        fail("read of the other line sent as another request");
      fork
        begin
          @(negedge clk);
          fill_valid = 1'b1;
          fill = '{
              mshr: mshr_index_t'(2),
              line: OtherLine,
              state: LineS,
              grant: 1'b0,
              error: 1'b0,
              data: other_value
          };
          wait_for(HandshakeFill);
          @(negedge clk);
          fill_valid = 1'b0;
        end
      join_none
      repeat (20) @(posedge clk);
      if (responses.size() != 0 || other_responses.size() != 0)
        fail("fill answered before the L1 gave up its old copy");
      release_line(ReleaseAck, '0);
    end
    acked_at = cycle;

    // Then the read is answered with the written data
    start = cycle;
    while ((responses.size() == 0 || !idle || fill_valid ||
            (!evict_first && other_responses.size() == 0)) && cycle - start < Timeout)
      @(posedge clk);
    disable fork;
    if (responses.size() != 1) begin
      fail($sformatf("%0d responses to the read, expected 1", responses.size()));
    end else if (responses[0].kind != RspFill || responses[0].state != LineS ||
                 responses[0].data != written_value) begin
      fail("read not answered with a fill of S and the written data");
    end
    if (!evict_first) begin
      if (other_responses.size() != 1 || other_responses[0].kind != RspFill ||
          other_responses[0].data != other_value)
        fail("read of the other line not answered with its fill");
    end
    if (recalls.size() != (evict_first ? 1 : 2))
      fail($sformatf("%0d recalls, expected %0d", recalls.size(), evict_first ? 1 : 2));
    if (replies.size() != 0) fail($sformatf("%0d owner replies, expected none", replies.size()));
    if (!idle) fail("recall entries, reply slots or requests still busy");
    $display("last recall answered at %0d", acked_at);
  endtask

  initial begin
    late_giveup  = $test$plusargs("late_giveup");
    shared_entry = $test$plusargs("shared_entry");
    cross_source = "";
    void'($value$plusargs("cross=%s", cross_source));
    errors = 0;
    cycle = 0;
    line_way = '0;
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
    memory_value = pattern(1);
    stored_value = pattern(2);
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Write miss: the line is filled M and the L1 stores to it
    miss_and_fill(CoreReadUnique, 3, MsgReadUnique, 0, LineM, memory_value,
                  "write miss sent as another request");
    response = core_rsp.rsp;
    if (response.kind != RspFill || response.state != LineM || response.data != memory_value)
      fail("write miss not answered with a fill of M and the line's data");
    wait_for(HandshakeFillDone);
    repeat (4) @(posedge clk);

    if (cross_source != "") begin
      cross_then_invalidate();
      finish_test();
    end
    if (shared_entry) begin
      two_replies_on_entry();
      finish_test();
    end
    if ($test$plusargs("own_share")) begin
      own_share_then_invalidate();
      finish_test();
    end

    // Hold the recall channel while two owner probes arrive: a fetch, then a
    // write of another node. Each needs the L1's data, so both replies park.
    // In the late case the write comes only once the write-back has passed.
    core_req.rcl_ready = 1'b0;
    snoop(SnoopFetch);
    if (!late_giveup) begin
      repeat (3) @(posedge clk);
      snoop(SnoopGiveUp);
    end

    // The fetch's recall is offered; the L1 writes the line back and takes
    // the recall in the same cycle, so it answers it with ReleaseAck after
    // the write-back (Interface document, section Recalls)
    begin
      bit seen;
      await_recall(RecallFetch, " for the fetch", "first recall", "a fetch", seen);
    end
    @(negedge clk);
    core_req.rcl_ready = 1'b1;
    core_req.rel_valid = 1'b1;
    core_req.rel = '{kind: ReleaseWriteBack, line: Line, dirty: 1'b1, data: stored_value};
    @(posedge clk);
    if (!(core_rsp.rcl_valid && core_req.rcl_ready)) fail("recall not taken");
    while (!core_rsp.rel_ready) @(posedge clk);
    @(negedge clk);
    core_req.rel_valid = 1'b0;

    // The write-back has cleared the L1's dirty bit, but the fetch's answer
    // is still to come, so the give-up's reply must wait for it as well
    if (late_giveup) begin
      repeat (2) @(posedge clk);
      snoop(SnoopGiveUp);
      repeat (2) @(posedge clk);
    end
    if (replies.size() != 0) fail("owner reply sent before the fetch's answer");
    release_line(ReleaseAck, '0);

    // Any later recall of the line finds the L1 without it and is acked
    begin
      longint unsigned start;
      int answered;
      start = cycle;
      answered = 1;
      while ((replies.size() < 2 || !idle) && cycle - start < Timeout) begin
        @(posedge clk);
        if (recalls.size() > answered) begin
          answered++;
          release_line(ReleaseAck, '0);
        end
      end
    end

    // Both replies carry the written-back data, dirty against memory,
    // and leave in command order
    if (replies.size() != 2) begin
      fail($sformatf("%0d owner replies, expected 2", replies.size()));
    end else begin
      foreach (replies[i]) begin
        if (replies[i].line != Line) fail($sformatf("reply %0d names line %h", i, replies[i].line));
        if (replies[i].data != stored_value)
          fail($sformatf("reply %0d does not carry the written-back data", i));
        if (!replies[i].dirty) fail($sformatf("reply %0d of modified data marked clean", i));
      end
    end
    foreach (recalls[i]) begin
      if (recalls[i].line != Line) fail($sformatf("recall of unexpected line %h", recalls[i].line));
      if (i > 0 && recalls[i].kind != RecallInvalidate)
        fail($sformatf("recall %0d of kind %0d after the give-up", i, recalls[i].kind));
    end
    if (!idle) fail("recall entries or reply slots still busy");

    // The give-up took the line, so a read misses again
    miss_and_fill(CoreReadShared, 4, MsgReadShared, 1, LineS, stored_value,
                  "read after the give-up did not miss");
    if (core_rsp.rsp.kind != RspFill || core_rsp.rsp.data != stored_value)
      fail("read after the give-up not answered with the written-back data");
    finish_test();
  end

  task automatic finish_test();
    repeat (10) @(posedge clk);
    $display("recalls %0d replies %0d", recalls.size(), replies.size());
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  endtask

  initial begin
    #100000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
