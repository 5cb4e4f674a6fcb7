// Directed tests of lnc_l2: reads whose S fill loses its line to a probe after the install
module tb_lnc_l2_fill_lost;

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  `include "tb_lnc_l2_bench.svh"

  localparam int unsigned Timeout = 400;
  localparam line_addr_t LineX = 34'h25;
  localparam int unsigned FillMshr = 2;
  localparam int unsigned LaterId = 9;

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < LineWidth / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // Observed traffic
  core_response_t responses[$];
  core_recall_t recalls[$];
  miss_req_t misses[$];
  int unsigned replies;
  int unsigned dones;
  bit installed;
  way_t dual_way;

  always @(posedge clk) begin
    if (rst_n && core_rsp.rsp_valid && core_req.rsp_ready) responses.push_back(core_rsp.rsp);
    if (rst_n && core_rsp.rcl_valid && core_req.rcl_ready) recalls.push_back(core_rsp.rcl);
    if (rst_n && miss_valid && miss_ready) misses.push_back(miss);
    if (rst_n && snoop_data_valid && snoop_data_ready) replies++;
    if (rst_n && fill_done_valid) dones++;
    if (rst_n && dir_valid && dir_ready && dir.op == DirFill && dir.line == LineX) begin
      installed = 1'b1;
      dual_way  = dir.way;
    end
    if (rst_n && send_valid && send_ready)
      fail($sformatf("unexpected block for line %h", send.hdr.line));
  end

  task automatic wait_cycles_for(ref bit flag, input string what);
    longint unsigned start;
    start = cycle;
    while (!flag) begin
      @(posedge clk);
      if (cycle - start > Timeout) begin
        fail($sformatf("no %s within %0d cycles", what, Timeout));
        return;
      end
    end
  endtask

  task automatic request(core_op_e op, int id, line_addr_t line);
    longint unsigned start;
    @(negedge clk);
    core_req.req_valid = 1'b1;
    core_req.req = '0;
    core_req.req.op = op;
    core_req.req.id = core_id_t'(id);
    core_req.req.addr = addr_t'(line) << LineOffsetWidth;
    start = cycle;
    do begin
      @(posedge clk);
      if (cycle - start > Timeout) fail("request not accepted");
    end while (!core_rsp.req_ready && cycle - start <= Timeout);
    @(negedge clk);
    core_req.req_valid = 1'b0;
  endtask

  // The L1 acknowledges every recall in order, and never holds the line
  // modified
  line_addr_t pending_acks[$];
  bit ack_taken;

  always @(posedge clk) begin
    if (rst_n && core_rsp.rcl_valid && core_req.rcl_ready) begin
      pending_acks.push_back(core_rsp.rcl.line);
    end
    ack_taken = rst_n && core_req.rel_valid && core_rsp.rel_ready;
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (ack_taken) begin
        core_req.rel_valid = 1'b0;
        void'(pending_acks.pop_front());
      end
      if (!core_req.rel_valid && pending_acks.size() != 0) begin
        core_req.rel_valid = 1'b1;
        core_req.rel = '{kind: ReleaseAck, line: pending_acks[0], dirty: 1'b0, data: '0};
      end
    end
  end

  int delay;
  int readers;
  bit lock;
  line_data_t fill_data;
  line_data_t written_data;
  int unsigned first_misses;
  bit seen_state_s;

  // The reads are ordered ahead of the probe, so each must be answered once
  // with the fill's data and must not miss again. +delay=N offers the
  // invalidation N cycles after the install, +lock holds the snoop lock of
  // the line from the install until the command is taken, and +readers=N
  // lets N reads wait on the fill. A read after the probe must miss and see
  // the writer's value.
  initial begin
    delay = 0;
    readers = 1;
    void'($value$plusargs("delay=%d", delay));
    void'($value$plusargs("readers=%d", readers));
    lock = $test$plusargs("lock");
    run_name = $sformatf("delay %0d, %0d readers%s", delay, readers, lock ? ", lock" : "");
    errors = 0;
    cycle = 0;
    replies = 0;
    dones = 0;
    installed = 1'b0;
    core_req = '0;
    core_req.rsp_ready = 1'b1;
    core_req.rcl_ready = 1'b1;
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
    fill_data = random_line();
    written_data = random_line();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // Reads that miss and wait on one Read-Only MSHR
    for (int reader = 0; reader < readers; reader++) request(CoreReadShared, reader + 3, LineX);
    repeat (12) @(posedge clk);
    first_misses = misses.size();
    if (first_misses == 0) fail("reads of X did not miss");
    foreach (misses[index]) begin
      if (misses[index].line != LineX || misses[index].msg != MsgReadShared)
        fail($sformatf("miss %0d of line %h, expected a read of X", misses[index].msg,
                       misses[index].line));
    end

    // The S fill, offered until the L2 takes it
    @(negedge clk);
    fill_valid = 1'b1;
    fill = '{
        mshr: mshr_index_t'(FillMshr),
        line: LineX,
        state: LineS,
        grant: 1'b0,
        error: 1'b0,
        data: fill_data
    };
    fork
      begin
        longint unsigned start;
        start = cycle;
        do begin
          @(posedge clk);
        end while (!(fill_valid && fill_ready) && cycle - start <= Timeout);
        if (!(fill_valid && fill_ready)) fail("fill not taken");
        @(negedge clk);
        fill_valid = 1'b0;
      end
      begin
        // A writer's probe passes once the line is installed. The snoop
        // unit's lock covers the line from its decision to the command.
        wait_cycles_for(installed, "install of X");
        @(negedge clk);
        if (lock) snoop_lock[line_parity(LineX)] = '{valid: 1'b1, line: LineX};
        repeat (delay) @(negedge clk);
        snoop_cmd_valid = 1'b1;
        snoop_cmd = '{action: SnoopInvalidate, line: LineX, way: dual_way, need_data: 1'b0};
        probe_seen_valid = 1'b1;
        probe_seen = '{line: LineX, msg: MsgReadUnique, source: stop_id_t'(5), nacked: 1'b0};
        @(posedge clk);
        if (!snoop_cmd_ready) fail("snoop command not taken in the cycle it was offered");
        @(negedge clk);
        snoop_cmd_valid = 1'b0;
        probe_seen_valid = 1'b0;
        snoop_lock = '0;

        // The request engine marks its Read-Only MSHR stale, and a fill still
        // offered then carries state I
        mshr_stale[FillMshr] = 1'b1;
        if (fill_valid) fill.state = LineI;
      end
    join

    // Every waiting read is answered once, and the MSHR is done
    begin
      longint unsigned start;
      start = cycle;
      while ((responses.size() < readers || dones == 0) && cycle - start < Timeout) begin
        @(posedge clk);
      end
    end
    repeat (20) @(posedge clk);
    mshr_stale[FillMshr] = 1'b0;

    if (misses.size() != first_misses)
      fail($sformatf(
           "a read of X missed again after its fill was installed (%0d misses, %0d first)",
           misses.size(), first_misses));
    if (dones != 1) fail($sformatf("fill done pulsed %0d times", dones));
    if (replies != 0) fail("a sharer invalidation sent a reply");
    if (responses.size() != readers)
      fail($sformatf("%0d responses for %0d reads", responses.size(), readers));
    seen_state_s = 1'b0;
    for (int reader = 0; reader < readers; reader++) begin
      int found;
      found = 0;
      foreach (responses[index]) begin
        if (responses[index].id == core_id_t'(reader + 3)) begin
          found++;
          if (responses[index].kind != RspFill || responses[index].data != fill_data)
            fail($sformatf("read %0d not answered with the fill's data", reader + 3));
          if (responses[index].state == LineS) seen_state_s = 1'b1;
          else if (responses[index].state != LineI)
            fail($sformatf("read %0d answered with state %0d", reader + 3,
                           responses[index].state));
        end
      end
      if (found != 1) fail($sformatf("read %0d answered %0d times", reader + 3, found));
    end

    // An L1 that kept the line S loses it to the probe
    if (seen_state_s) begin
      bit recalled;
      recalled = 1'b0;
      foreach (recalls[index]) begin
        if (recalls[index].line == LineX && recalls[index].kind == RecallInvalidate) begin
          recalled = 1'b1;
        end
      end
      if (!recalled) fail("an L1 copy of X kept S was not recalled by the probe");
    end

    // The writer's value is what a later read sees
    responses.delete();
    request(CoreReadShared, LaterId, LineX);
    begin
      longint unsigned start;
      start = cycle;
      while (misses.size() == first_misses && cycle - start < Timeout) @(posedge clk);
    end
    if (misses.size() != first_misses + 1 || misses[first_misses].line != LineX)
      fail("a read of X after the probe did not miss");
    @(negedge clk);
    fill_valid = 1'b1;
    fill = '{
        mshr: mshr_index_t'(FillMshr + 1),
        line: LineX,
        state: LineS,
        grant: 1'b0,
        error: 1'b0,
        data: written_data
    };
    begin
      longint unsigned start;
      start = cycle;
      do @(posedge clk); while (!(fill_valid && fill_ready) && cycle - start <= Timeout);
      @(negedge clk);
      fill_valid = 1'b0;
      while (responses.size() == 0 && cycle - start < Timeout) @(posedge clk);
    end
    if (responses.size() != 1 || responses[0].id != core_id_t'(LaterId) ||
        responses[0].data != written_data)
      fail("a read of X after the probe not answered with the writer's value");
    repeat (20) @(posedge clk);
    if (!idle) fail("L2 not idle at the end");

    $display("%s: %0d misses, %0d recalls, %0d fill dones", run_name, misses.size(),
             recalls.size(), dones);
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
