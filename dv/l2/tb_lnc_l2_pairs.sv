// Two requests of one core to one line, every ordered pair of operations
// 0 to 8 cycles apart, with the first fill held at the core port or behind
// the fill barrier in part of the runs, and the B1, B2, F11 and F16
// sequences of the design review. Expected values come from the bench's
// model of the L1 and the line, applied in the order of the responses.
module tb_lnc_l2_pairs;

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  `include "tb_lnc_l2_bench.svh"

  localparam int unsigned Timeout = 2000;
  localparam int unsigned NumOps = 8;
  localparam int unsigned MaxGap = 8;

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < LineWidth / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  // Model of the line, the L1 and memory, keyed by line
  line_data_t latest[line_addr_t];
  line_data_t memory[line_addr_t];
  line_state_e l1_state[line_addr_t];
  line_data_t l1_data[line_addr_t];
  bit l1_dirty[line_addr_t];
  bit shared_by_clean[line_addr_t];
  line_state_e dual_state[line_addr_t];
  way_t dual_way[line_addr_t];

  // Reservation, in the order of the responses
  bit resv_valid;
  line_addr_t resv_line;

  // Requests in flight
  bit id_busy[1<<CoreIdWidth];
  core_request_t id_req[1<<CoreIdWidth];
  int unsigned answered;

  // Controls of the sequence
  bit hold_rsp;
  bit hold_rcl;
  bit hold_fill;
  line_addr_t held_line;
  int unsigned rsp_ready_rate;
  int unsigned stores_rate;

  function automatic line_addr_t line_of(core_request_t request);
    return request.addr[AddrWidth-1:LineOffsetWidth];
  endfunction

  function automatic int word_of(core_request_t request);
    return int'(request.addr[5:3]);
  endfunction

  // The L1 store that a core makes once it holds the line M
  task automatic maybe_store(line_addr_t line);
    if ($urandom_range(99) < stores_rate) begin
      l1_data[line][$urandom_range(7)*64+:64] = {$urandom, $urandom};
      l1_dirty[line] = 1'b1;
      latest[line] = l1_data[line];
    end
  endtask

  // Responses, checked and applied in the order they are taken
  task automatic take_response(core_response_t rsp);
    core_request_t request;
    line_addr_t line;
    logic [63:0] old_word;
    if (!id_busy[rsp.id]) begin
      fail($sformatf("response for idle id %0d", rsp.id));
      return;
    end
    request = id_req[rsp.id];
    line = line_of(request);
    id_busy[rsp.id] = 1'b0;
    answered++;
    old_word = latest[line][word_of(request)*64+:64];
    unique case (request.op)
      CoreReadShared: begin
        if (rsp.kind != RspFill || !(rsp.state inside {LineS, LineI}))
          fail($sformatf("read answered kind %0d state %0d", rsp.kind, rsp.state));
        if (rsp.data != latest[line]) fail("read returned stale data");
        if (rsp.state == LineS) begin
          if (l1_state[line] == LineM && l1_dirty[line])
            fail("read filled S over the L1's modified copy");
          l1_state[line] = LineS;
          l1_data[line]  = rsp.data;
          l1_dirty[line] = 1'b0;
        end
      end
      CoreReadUnique, CoreUpgrade: begin
        if (rsp.state != LineM || !(rsp.kind inside {RspFill, RspGrant}))
          fail($sformatf("write answered kind %0d state %0d", rsp.kind, rsp.state));
        if (rsp.kind == RspGrant) begin
          if (request.op != CoreUpgrade) fail("grant for a ReadUnique");
          if (l1_state[line] != LineS || l1_data[line] != latest[line])
            fail("grant for a copy that the L1 does not hold current");
        end else begin
          if (rsp.data != latest[line]) fail("write fill returned stale data");
          if (l1_state[line] == LineM && l1_dirty[line])
            fail("write fill over the L1's modified copy");
          l1_data[line] = rsp.data;
        end
        l1_state[line] = LineM;
        l1_dirty[line] = 1'b0;
        maybe_store(line);
      end
      CoreCleanLine: begin
        if (rsp.kind != RspDone) fail($sformatf("CleanLine answered %0d", rsp.kind));
        if (l1_dirty[line]) fail("CleanLine done while the L1 holds the line modified");
        // A CleanLine that wrote the line back leaves it S and not owned
        if (shared_by_clean[line] && resv_line == line) resv_valid = 1'b0;
        shared_by_clean[line] = 1'b0;
      end
      CoreFlushLine: begin
        if (rsp.kind != RspDone) fail($sformatf("FlushLine answered %0d", rsp.kind));
        if (l1_state[line] != LineI) fail("FlushLine done while the L1 holds the line");
        if (resv_line == line) resv_valid = 1'b0;
      end
      CoreAmo: begin
        if (rsp.kind != RspDone || rsp.state != LineI || rsp.sc_fail)
          fail($sformatf("AMO answered kind %0d state %0d", rsp.kind, rsp.state));
        if (rsp.data[63:0] != old_word)
          fail($sformatf("AMO returned %h, expected %h", rsp.data[63:0], old_word));
        if (l1_state[line] != LineI) fail("AMO performed while the L1 holds a copy");
        latest[line][word_of(request)*64+:64] = old_word + request.data;
      end
      CoreLoadReserved: begin
        if (rsp.kind != RspDone || rsp.state != LineI)
          fail($sformatf("LR answered kind %0d state %0d", rsp.kind, rsp.state));
        if (rsp.data[63:0] != old_word)
          fail($sformatf("LR returned %h, expected %h", rsp.data[63:0], old_word));
        if (l1_state[line] != LineI) fail("LR performed while the L1 holds a copy");
        resv_valid = 1'b1;
        resv_line  = line;
      end
      default: begin
        logic expected_success;
        expected_success = resv_valid && resv_line == line;
        if (rsp.kind != RspDone || rsp.state != LineI)
          fail($sformatf("SC answered kind %0d state %0d", rsp.kind, rsp.state));
        if (rsp.sc_fail == expected_success)
          fail($sformatf(
               "SC %s, expected it to %s",
               rsp.sc_fail ? "failed" : "stored",
               expected_success ? "store" : "fail"
               ));
        if (rsp.data[63:0] != (rsp.sc_fail ? 64'd1 : 64'd0)) fail("SC returned a wrong value");
        if (!rsp.sc_fail) begin
          if (l1_state[line] != LineI) fail("SC stored while the L1 holds a copy");
          latest[line][word_of(request)*64+:64] = request.data;
        end
        resv_valid = 1'b0;
      end
    endcase
  endtask

  // Recalls change the L1 when taken; their answers follow a few cycles later
  core_release_t answers[$];
  int unsigned answer_wait;
  bit rel_taken;

  task automatic take_recall(core_recall_t recall);
    core_release_t rel;
    line_addr_t line;
    line = recall.line;
    rel = '0;
    rel.line = line;
    rel.kind = ReleaseAck;
    if (!l1_state.exists(line)) l1_state[line] = LineI;
    if (l1_state[line] == LineM && l1_dirty[line]) begin
      rel.kind = ReleaseData;
      rel.dirty = 1'b1;
      rel.data = l1_data[line];
      l1_dirty[line] = 1'b0;
    end
    unique case (recall.kind)
      RecallInvalidate: l1_state[line] = LineI;
      RecallShare: if (l1_state[line] != LineI) l1_state[line] = LineS;
      default: ;
    endcase
    answers.push_back(rel);
  endtask

  // Request engine stand-in: one MSHR a line; a miss merges into it until
  // its fill is taken, and waits from then until the fill is done
  typedef struct {
    bit          valid;
    line_addr_t  line;
    msg_e        msg;
    int unsigned timer;
    bit          offered;
    bit          taken;
    bit          probed;
  } mshr_t;
  mshr_t mshrs[Mshrs];
  int fill_mshr;

  function automatic int find_mshr(line_addr_t line);
    for (int m = 0; m < Mshrs; m++) if (mshrs[m].valid && mshrs[m].line == line) return m;
    return -1;
  endfunction

  function automatic int free_mshr();
    for (int m = 0; m < Mshrs; m++) if (!mshrs[m].valid) return m;
    return -1;
  endfunction

  function automatic logic miss_acceptable(miss_req_t request);
    int m;
    m = find_mshr(request.line);
    if (m < 0) return free_mshr() >= 0;
    return !mshrs[m].taken &&
        !(request.msg inside {MsgCleanLine, MsgFlushLine}) &&
        !(mshrs[m].msg inside {MsgCleanLine, MsgFlushLine});
  endfunction

  function automatic msg_e stronger(msg_e held, msg_e added);
    if (held == MsgReadUnique || added == MsgReadUnique) return MsgReadUnique;
    if (held == MsgUpgrade || added == MsgUpgrade) return MsgUpgrade;
    return held;
  endfunction

  task automatic accept_miss(miss_req_t request);
    int m;
    m = find_mshr(request.line);
    if (m >= 0) begin
      // As in the request engine, a merge changes the request only while it
      // waits to go out; a read that merges into an Upgrade needs the data
      if (mshrs[m].offered) return;
      mshrs[m].msg = (mshrs[m].msg == MsgUpgrade && request.msg == MsgReadShared) ? MsgReadUnique :
          stronger(mshrs[m].msg, request.msg);
      return;
    end
    m = free_mshr();
    mshrs[m] = '{
        valid: 1'b1,
        line: request.line,
        msg: request.msg,
        timer: $urandom_range(12, 3),
        offered: 1'b0,
        taken: 1'b0,
        probed: 1'b0
    };
  endtask

  // The home probes this node for a CleanLine or FlushLine of a line it holds
  function automatic logic needs_probe(int m);
    line_addr_t line;
    line = mshrs[m].line;
    if (mshrs[m].probed || !dual_state.exists(line)) return 1'b0;
    if (mshrs[m].msg == MsgFlushLine) return dual_state[line] != LineI;
    if (mshrs[m].msg == MsgCleanLine) return dual_state[line] == LineM;
    return 1'b0;
  endfunction

  function automatic fill_t fill_of(int m);
    fill_t value;
    line_addr_t line;
    line = mshrs[m].line;
    value = '0;
    value.mshr = mshr_index_t'(m);
    value.line = line;
    value.data = memory[line];
    unique case (mshrs[m].msg)
      MsgReadShared: value.state = $urandom_range(1) ? LineE : LineS;
      MsgReadUnique: value.state = LineM;
      MsgUpgrade: begin
        value.state = LineM;
        value.grant = 1'b1;
      end
      default: begin
        value.state = LineI;
        value.grant = 1'b1;
      end
    endcase
    return value;
  endfunction

  // Snoop side stand-in: one command at a time, from the test or for the
  // home's probe of a CleanLine or FlushLine
  snoop_data_t replies[$];
  bit other_write;
  line_addr_t other_write_line;
  bit snoop_busy;

  // An atomic performed ahead of the probe may not have answered yet
  function automatic logic reply_current(snoop_data_t reply);
    line_data_t value;
    if (reply.data == latest[reply.line]) return 1'b1;
    for (int id = 0; id < (1 << CoreIdWidth); id++) begin
      if (id_busy[id] && line_of(
              id_req[id]
          ) == reply.line && id_req[id].op inside {CoreAmo, CoreStoreConditional}) begin
        value = latest[reply.line];
        value[word_of(id_req[id])*64+:64] = (id_req[id].op == CoreAmo) ?
            value[word_of(id_req[id])*64+:64] + id_req[id].data : id_req[id].data;
        if (reply.data == value) return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  bit trace;

  function automatic logic write_out(line_addr_t line);
    for (int id = 0; id < (1 << CoreIdWidth); id++) begin
      if (id_busy[id] && line_of(
              id_req[id]
          ) == line && id_req[id].op inside {CoreReadUnique, CoreUpgrade, CoreAmo, CoreLoadReserved,
                                             CoreStoreConditional})
        return 1'b1;
    end
    return 1'b0;
  endfunction

  // Every port handshake, sampled at the rising edge
  always @(posedge clk) begin
    if (rst_n && trace) begin
      if (core_req.req_valid && core_rsp.req_ready)
        $display(
            "%0d req id %0d op %s line %h",
            cycle,
            core_req.req.id,
            core_req.req.op.name(),
            core_req.req.addr[AddrWidth-1:LineOffsetWidth]
        );
      if (core_rsp.rsp_valid && core_req.rsp_ready)
        $display(
            "%0d rsp id %0d kind %0d state %0d",
            cycle,
            core_rsp.rsp.id,
            core_rsp.rsp.kind,
            core_rsp.rsp.state
        );
      if (core_rsp.rcl_valid && core_req.rcl_ready)
        $display("%0d recall %0d line %h", cycle, core_rsp.rcl.kind, core_rsp.rcl.line);
      if (core_req.rel_valid && core_rsp.rel_ready)
        $display("%0d release %0d line %h", cycle, core_req.rel.kind, core_req.rel.line);
      if (miss_valid && miss_ready) $display("%0d miss %0d line %h", cycle, miss.msg, miss.line);
      if (fill_valid && fill_ready)
        $display("%0d fill line %h state %0d grant %b", cycle, fill.line, fill.state, fill.grant);
      if (dir_valid && dir_ready)
        $display(
            "%0d dir %0d line %h way %0d state %0d", cycle, dir.op, dir.line, dir.way, dir.state
        );
      if (snoop_cmd_valid)
        $display(
            "%0d snoop %0d line %h way %0d", cycle, snoop_cmd.action, snoop_cmd.line, snoop_cmd.way
        );
      if (snoop_data_valid && snoop_data_ready)
        $display("%0d reply line %h", cycle, snoop_data.line);
    end
    if (rst_n) begin
      if (core_rsp.rsp_valid && core_req.rsp_ready) take_response(core_rsp.rsp);
      if (core_rsp.rcl_valid && core_req.rcl_ready) take_recall(core_rsp.rcl);
      if (core_req.rel_valid && core_rsp.rel_ready) rel_taken = 1'b1;
      if (snoop_data_valid && snoop_data_ready) begin
        replies.push_back(snoop_data);
        if (!reply_current(snoop_data))
          fail($sformatf("owner reply of line %h without its latest data", snoop_data.line));
        memory[snoop_data.line] = snoop_data.data;
        // The other node's write, written back at once
        if (other_write && snoop_data.line == other_write_line) begin
          latest[snoop_data.line] = random_line();
          memory[snoop_data.line] = latest[snoop_data.line];
          other_write = 1'b0;
        end
      end
      if (send_valid && send_ready) begin
        if (send.hdr.msg == MsgWriteBack) memory[send.hdr.line] = send_data;
        else if (send.hdr.msg != MsgEvictNotice) fail("unexpected block message");
      end
      if (dir_valid && dir_ready) begin
        // Only a request that writes the line gives the node M
        if (dir.op != DirEvict && dir.state == LineM && !write_out(dir.line))
          fail($sformatf("line %h made M with no write to it outstanding", dir.line));
        if (dir.op == DirFill) dual_way[dir.line] = dir.way;
        if (dir.op != DirFill && dir.op != DirEvict && dir.state == LineS)
          shared_by_clean[dir.line] = 1'b1;
        dual_state[dir.line] = (dir.op == DirEvict) ? LineI : dir.state;
      end
      // A CleanLine or FlushLine goes to the ring only for a line the node
      // does not hold. The home would probe this node for it, and a node
      // never answers its own probe.
      if (miss_valid && miss_ready && miss.msg inside {MsgCleanLine, MsgFlushLine} &&
          dual_state.exists(
              miss.line
          ) && dual_state[miss.line] != LineI)
        fail($sformatf(
             "%s miss taken for line %h, which the node holds in state %0d",
             miss.msg.name(),
             miss.line,
             dual_state[miss.line]
             ));
      if (miss_valid && miss_ready) accept_miss(miss);
      if (fill_valid && fill_ready) begin
        mshrs[fill_mshr].taken = 1'b1;
        fill_mshr = -1;
      end
      if (fill_done_valid) begin
        if (!mshrs[fill_done.mshr].valid || !mshrs[fill_done.mshr].taken)
          fail($sformatf("fill done for MSHR %0d that has no fill", fill_done.mshr));
        mshrs[fill_done.mshr].valid = 1'b0;
      end
    end
  end

  // Inputs change at the falling edge
  always @(negedge clk) begin
    if (rst_n) begin
      core_req.rsp_ready <= !hold_rsp && $urandom_range(99) < rsp_ready_rate;
      core_req.rcl_ready <= !hold_rcl && $urandom_range(99) < 70;
      snoop_data_ready <= 1'b1;
      send_ready <= $urandom_range(99) < 80;
      // Recall answers and evictions, in order, each held until taken
      if (rel_taken) begin
        core_req.rel_valid <= 1'b0;
        rel_taken = 1'b0;
      end else if (!core_req.rel_valid && answers.size() != 0) begin
        if (answer_wait != 0) begin
          answer_wait--;
        end else begin
          core_req.rel_valid <= 1'b1;
          core_req.rel <= answers.pop_front();
          answer_wait = $urandom_range(3);
        end
      end
      // One fill offered at a time, and held until taken
      for (int m = 0; m < Mshrs; m++) if (mshrs[m].valid && mshrs[m].timer != 0) mshrs[m].timer--;
      if (fill_mshr < 0) begin
        fill_valid <= 1'b0;
        for (int m = 0; m < Mshrs; m++) begin
          if (fill_mshr < 0 && mshrs[m].valid && !mshrs[m].offered && mshrs[m].timer == 0 &&
              !needs_probe(
                  m
              ) && !(hold_fill && mshrs[m].line == held_line)) begin
            fill_mshr = m;
            mshrs[m].offered = 1'b1;
            fill_valid <= 1'b1;
            fill <= fill_of(m);
          end
        end
      end
      miss_ready <= miss_valid && miss_acceptable(miss);
    end
  end

  // One core request, held until accepted
  task automatic request(core_op_e op, int id, line_addr_t line);
    core_request_t value;
    value = '0;
    value.op = op;
    value.id = core_id_t'(id);
    value.addr = addr_t'(line) << LineOffsetWidth;
    value.addr[5:3] = 3'($urandom);
    value.double_word = 1'b1;
    value.amo = AmoAdd;
    value.data = {$urandom, $urandom};
    id_busy[id] = 1'b1;
    id_req[id] = value;
    @(negedge clk);
    core_req.req_valid = 1'b1;
    core_req.req = value;
    do @(posedge clk); while (!core_rsp.req_ready);
    @(negedge clk);
    core_req.req_valid = 1'b0;
  endtask

  task automatic wait_until(string what, ref bit condition);
    longint unsigned start;
    start = cycle;
    while (!condition) begin
      @(posedge clk);
      if (cycle - start > Timeout) begin
        fail($sformatf("no %s within %0d cycles", what, Timeout));
        return;
      end
    end
  endtask

  bit all_answered;
  bit settled;

  always_comb begin
    all_answered = 1'b1;
    for (int id = 0; id < (1 << CoreIdWidth); id++) if (id_busy[id]) all_answered = 1'b0;
    settled = all_answered && idle && answers.size() == 0 && !core_req.rel_valid &&
        !fill_valid && !send_valid;
    for (int m = 0; m < Mshrs; m++) if (mshrs[m].valid) settled = 1'b0;
  end

  // One invalidating or owner probe of a line the L2 holds
  task automatic snoop(line_addr_t line, snoop_action_e action);
    while (snoop_busy) @(negedge clk);
    snoop_busy = 1'b1;
    @(negedge clk);
    snoop_cmd_valid = 1'b1;
    snoop_cmd = '{
        action: action,
        line: line,
        way: dual_way[line],
        need_data: action != SnoopInvalidate
    };
    probe_seen_valid = action inside {SnoopInvalidate, SnoopGiveUp};
    probe_seen = '{line: line, msg: MsgReadUnique, source: stop_id_t'(5), nacked: 1'b0};
    if (action != SnoopFetch && resv_line == line) resv_valid = 1'b0;
    // The snoop unit changes its directory copy when the probe commits
    unique case (action)
      SnoopShare: dual_state[line] = LineS;
      SnoopFetch: ;
      default: dual_state[line] = LineI;
    endcase
    @(posedge clk);
    @(negedge clk);
    snoop_cmd_valid = 1'b0;
    probe_seen_valid = 1'b0;
    snoop_busy = 1'b0;
  endtask

  // Probes of the home for CleanLine and FlushLine
  initial begin
    forever begin
      @(negedge clk);
      for (int m = 0; m < Mshrs; m++) begin
        if (rst_n && mshrs[m].valid && !mshrs[m].offered && mshrs[m].timer == 0 && needs_probe(
                m
            )) begin
          line_addr_t line;
          line = mshrs[m].line;
          mshrs[m].probed = 1'b1;
          if (mshrs[m].msg == MsgCleanLine) snoop(line, SnoopShare);
          else snoop(line, dual_state[line] == LineS ? SnoopInvalidate : SnoopGiveUp);
        end
      end
    end
  end

  line_addr_t next_line;

  function automatic line_addr_t fresh_line();
    line_addr_t line;
    line = next_line;
    next_line = next_line + 1;
    latest[line] = random_line();
    memory[line] = latest[line];
    l1_state[line] = LineI;
    l1_data[line] = '0;
    l1_dirty[line] = 1'b0;
    shared_by_clean[line] = 1'b0;
    dual_state[line] = LineI;
    return line;
  endfunction

  // Setup: the L1 holds the line S, or the L2 holds it with no L1 copy
  task automatic setup(line_addr_t line, bit l1_copy);
    request(CoreReadShared, 0, line);
    wait_until("setup read", all_answered);
    if (!l1_copy && l1_state[line] != LineI) begin
      l1_state[line] = LineI;
      answers.push_back('{kind: ReleaseEvict, line: line, dirty: 1'b0, data: '0});
    end
    wait_until("setup to settle", settled);
  endtask

  // Close a run: the L1's copy matches the line, and a flush leaves memory current
  task automatic close(line_addr_t line);
    wait_until("both responses", all_answered);
    wait_until("the run to settle", settled);
    if (l1_state[line] != LineI && l1_data[line] != latest[line])
      fail($sformatf("L1 holds a stale copy in state %0d", l1_state[line]));
    hold_rsp = 1'b0;
    hold_rcl = 1'b0;
    request(CoreFlushLine, 15, line);
    wait_until("closing flush", all_answered);
    wait_until("closing flush to settle", settled);
    if (memory[line] != latest[line]) fail("memory not current after the closing flush");
  endtask

  core_op_e ops[NumOps] = '{
      CoreReadShared,
      CoreReadUnique,
      CoreUpgrade,
      CoreAmo,
      CoreLoadReserved,
      CoreStoreConditional,
      CoreCleanLine,
      CoreFlushLine
  };

  // One ordered pair. Hold 0: none; 1: the first response waits at the core
  // port until the second request is in; 2: fills wait behind the recall of
  // another line that a probe took and the L1 answers late.
  task automatic pair(core_op_e first, core_op_e second, int gap, int hold);
    line_addr_t line;
    line_addr_t other;
    run_name =
        $sformatf("%s then %s, %0d cycles, hold %0d", first.name(), second.name(), gap, hold);
    line = fresh_line();
    if (first == CoreUpgrade || second == CoreUpgrade || $urandom_range(1)) setup(line, 1'b1);
    else if ($urandom_range(1)) setup(line, 1'b0);
    if (first == CoreStoreConditional || second == CoreStoreConditional) begin
      // A reservation on the line now and then, so that both outcomes are checked
      if ($urandom_range(1)) begin
        request(CoreLoadReserved, 1, line);
        wait_until("setup LR", all_answered);
      end
    end
    if (hold == 2) begin
      other = fresh_line();
      setup(other, 1'b1);
      hold_rcl = 1'b1;
      snoop(other, dual_state[other] == LineS ? SnoopInvalidate : SnoopGiveUp);
    end
    if (hold == 1) hold_rsp = 1'b1;
    request(first, 2, line);
    repeat (gap) @(posedge clk);
    request(second, 3, line);
    repeat (12) @(posedge clk);
    hold_rsp = 1'b0;
    repeat (20) @(posedge clk);
    hold_rcl = 1'b0;
    close(line);
    if (hold == 2) close(other);
  endtask

  // B1: a load's fill waits behind the recall of an older probe, and an AMO
  // to its line follows before the core has the fill
  bit line_filled;
  line_addr_t watch_line;

  always @(posedge clk)
    if (fill_valid && fill_ready && fill.line == watch_line)
      line_filled <= 1'b1;

  task automatic sequence_b1(core_op_e load);
    line_addr_t line;
    line_addr_t other;
    run_name = $sformatf("B1 after %s", load.name());
    line = fresh_line();
    other = fresh_line();
    setup(other, 1'b1);
    hold_rcl = 1'b1;
    hold_rsp = 1'b1;
    snoop(other, dual_state[other] == LineS ? SnoopInvalidate : SnoopGiveUp);
    watch_line  = line;
    line_filled = 1'b0;
    request(load, 2, line);
    repeat (30) @(posedge clk);
    hold_rcl = 1'b0;
    wait_until("the held fill", line_filled);
    repeat (6) @(posedge clk);
    request(CoreAmo, 3, line);
    repeat (20) @(posedge clk);
    hold_rsp = 1'b0;
    close(line);
    close(other);
  endtask

  // B2: a read of a line the L1 holds modified recalls it and parks, and
  // another node's write takes the line before the recall is answered
  task automatic sequence_b2(snoop_action_e action);
    line_addr_t line;
    run_name = $sformatf("B2 with %s", action.name());
    line = fresh_line();
    request(CoreReadUnique, 2, line);
    wait_until("write fill", all_answered);
    // Only the store makes the L1's copy modified
    if (!l1_dirty[line]) begin
      l1_data[line][0+:64] = ~l1_data[line][0+:64];
      l1_dirty[line] = 1'b1;
      latest[line] = l1_data[line];
    end
    wait_until("write to settle", settled);
    replies.delete();
    hold_rcl = 1'b1;
    request(CoreReadShared, 3, line);
    repeat (6) @(posedge clk);
    other_write = action == SnoopGiveUp;
    other_write_line = line;
    snoop(line, action);
    repeat (6) @(posedge clk);
    hold_rcl = 1'b0;
    wait_until("the read", all_answered);
    wait_until("B2 to settle", settled);
    if (replies.size() != 1) fail($sformatf("%0d owner replies, expected 1", replies.size()));
    else if (!replies[0].dirty) fail("owner reply of modified data marked clean");
    close(line);
  endtask

  // F11 and F16: a CleanLine or FlushLine and a later read of its line both
  // wait for the miss port behind a miss that the request engine cannot take
  // yet. The maintenance miss must leave first. Were the read picked ahead of
  // it, the read's fill would bring the line back, the maintenance request
  // would leave for a line the node holds, and its grant of state I would
  // find the line in the L2, where it must install nothing.
  task automatic sequence_maintenance_first(core_op_e maintenance, bit held_shared);
    line_addr_t line;
    line_addr_t other;
    run_name = $sformatf(
        "%s %s%s behind a read of its line",
        maintenance == CoreCleanLine ? "F11" : "F16",
        maintenance.name(),
        held_shared ? " of a shared line" : ""
    );
    line = fresh_line();
    other = fresh_line();

    // A FlushLine of a line held S drops the copy and then misses
    if (held_shared) begin
      setup(line, 1'b0);
      if (dual_state[line] != LineS) snoop(line, SnoopShare);
      wait_until("the shared line to settle", settled);
    end

    // The FlushLine's grant is held, so the read of the same line waits at
    // the miss port, unmerged
    held_line = other;
    hold_fill = 1'b1;
    request(CoreFlushLine, 6, other);
    request(CoreReadShared, 7, other);
    repeat (6) @(posedge clk);

    // The maintenance request misses first, with no other miss of its line
    // out. The miss pick after id 7 starts again from id 0, so a pick by id
    // alone would take the read first.
    request(maintenance, 5, line);
    repeat (20) @(posedge clk);
    request(CoreReadShared, 3, line);
    repeat (6) @(posedge clk);
    hold_fill = 1'b0;
    close(line);
    close(other);
  endtask

  int unsigned runs;
  int only_pair;
  int only_first;
  int only_second;
  int only_gap;
  int only_hold;

  initial begin
    errors = 0;
    cycle = 0;
    runs = 0;
    answered = 0;
    next_line = 34'h100;
    fill_mshr = -1;
    for (int m = 0; m < Mshrs; m++) mshrs[m].valid = 1'b0;
    resv_valid = 1'b0;
    resv_line = '1;
    hold_rsp = 1'b0;
    hold_rcl = 1'b0;
    hold_fill = 1'b0;
    held_line = '0;
    rsp_ready_rate = 70;
    stores_rate = 75;
    answer_wait = 0;
    rel_taken = 1'b0;
    other_write = 1'b0;
    snoop_busy = 1'b0;
    trace = $test$plusargs("trace");
    core_req = '0;
    miss_ready = 1'b0;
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
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    repeat (4) @(posedge clk);

    // +only=ABCD runs one pair alone: first op A, second op B, gap C, hold D
    only_pair = -1;
    if ($value$plusargs("only=%d", only_pair)) begin
      only_first  = only_pair / 1000;
      only_second = (only_pair / 100) % 10;
      only_gap    = (only_pair / 10) % 10;
      only_hold   = only_pair % 10;
      pair(ops[only_first], ops[only_second], only_gap, only_hold);
      runs++;
    end else begin
      sequence_b1(CoreReadShared);
      sequence_b1(CoreReadUnique);
      sequence_b2(SnoopGiveUp);
      sequence_b2(SnoopShare);
      sequence_b2(SnoopFetch);
      sequence_maintenance_first(CoreCleanLine, 1'b0);
      sequence_maintenance_first(CoreFlushLine, 1'b0);
      sequence_maintenance_first(CoreFlushLine, 1'b1);
    end
    for (int first = 0; first < NumOps && only_pair < 0; first++) begin
      for (int second = 0; second < NumOps; second++) begin
        for (int gap = 0; gap <= MaxGap; gap++) begin
          pair(ops[first], ops[second], gap, (gap + first + second) % 3);
          runs++;
          if (errors > 20) $fatal(1, "%0d checks failed", errors);
        end
      end
    end

    $display("pairs %0d responses %0d cycles %0d", runs, answered, cycle);
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

endmodule
