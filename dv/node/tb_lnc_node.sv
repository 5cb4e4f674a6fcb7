// Node tests: one lnc_node on a proof-size ring with a scripted home, a
// scripted remote node and a core model checked against a reference memory.
// With +notice_parity the I/O stop keeps every even probe slot busy, and an
// even notice must ask for the grant and leave while odd notices go out.
// +owed_grant and +error_fill_copy run the cases of the Interface document's
// core port rule on held grants and of an exclusive fill that fails.
// +unknown_line runs requests to lines whose state the home cannot read.
// With +power_reply the testbench plays the power manager around a remote
// ReadUnique that meets the node's flush.
module tb_lnc_node;

  import lnc_pkg::*;

  localparam cfg_t Cfg = FormalCfg;
  localparam int unsigned Stops = num_stops(Cfg);
  localparam int unsigned Loop = ring_stages(Cfg);
  localparam stop_id_t HomeId = home_stop_id(0);
  localparam stop_id_t RemoteId = stop_id_t'(2);
  localparam stop_id_t IoId = stop_id_t'(IoStopId);
  localparam int unsigned Lines = 1 << (Cfg.mem_bytes_log2 - LineOffsetWidth);

  logic clk;
  logic rst_n;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  localparam int DutPosition = 2;
  localparam int HomePosition = 1;
  localparam int RemotePosition = 4;

  // The power manager's side of the node, played by the power test
  node_power_ctrl_t power_ctrl;
  logic dut_bypass;
  logic node_rst_n;

  // Ring
  slot_t master_out;
  slot_t [Stops-1:0] link;
  logic ring_ready;
  stop_view_t [Stops-1:0] view;
  line_data_t [Stops-1:0] view_data;
  stop_view_t [Stops-1:0] link_view;
  line_data_t [Stops-1:0] link_view_data;
  stop_cmd_t [Stops-1:0] cmd;
  line_data_t [Stops-1:0] insert_data;
  logic [Stops-1:0] take;

  // Outputs only watched in waveforms
  // verilator lint_off PINCONNECTEMPTY
  lnc_ring_master #(
      .Cfg(Cfg)
  ) u_master (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slot_i       (link[Stops-1]),
      .slot_o       (master_out),
      .ring_ready_o (ring_ready),
      .grant_valid_o(),
      .grant_stop_o (),
      .events_o     ()
  );
  // verilator lint_on PINCONNECTEMPTY

  for (genvar position = 0; position < Stops; position++) begin : g_stops
    lnc_ring_stop #(
        .Cfg   (Cfg),
        .StopId(stop_at_position(Cfg, position))
    ) u_stop (
        .clk_i           (clk),
        .rst_ni          (rst_n),
        .slot_i          ((position == 0) ? master_out : link[(position+Stops-1)%Stops]),
        .slot_o          (link[position]),
        .bypass_i        (position == DutPosition && dut_bypass),
        .view_o          (view[position]),
        .view_data_o     (view_data[position]),
        .link_view_o     (link_view[position]),
        .link_view_data_o(link_view_data[position]),
        .cmd_i           (cmd[position]),
        .insert_data_i   (insert_data[position]),
        .take_i          (take[position])
    );
  end

  function automatic int position_of(stop_id_t id);
    for (int position = 0; position < Stops; position++) begin
      if (stop_at_position(Cfg, position) == id) return position;
    end
    return -1;
  endfunction

  // Device under test, stop 0
  core_req_t core_req;
  core_rsp_t core_rsp;
  rt_cfg_t rt_cfg;
  node_events_t events;
  node_power_status_t power_status;

  int unsigned retry_limit;
  bit notice_test;

  assign rt_cfg = '{
          retry_limit: RetryCountWidth'(retry_limit),
          fill_timeout: 16'(Cfg.fill_timeout_reset),
          resv_window: 8'(Cfg.resv_window_reset),
          filter_enable: 1'b1
      };

  lnc_node #(
      .Cfg   (Cfg),
      .StopId(stop_id_t'(0))
  ) dut (
      .clk_i        (clk),
      .rst_ni       (rst_n && node_rst_n),
      .core_req_i   (core_req),
      .core_rsp_o   (core_rsp),
      .view_i       (link_view[DutPosition]),
      .view_data_i  (link_view_data[DutPosition]),
      .cmd_o        (cmd[DutPosition]),
      .insert_data_o(insert_data[DutPosition]),
      .take_o       (take[DutPosition]),
      .ready_i      (ring_ready),
      .rt_cfg_i     (rt_cfg),
      .power_i      (power_ctrl),
      .power_o      (power_status),
      .events_o     (events)
  );

  // Scripted I/O stop. While blocking, it parks a ReadOnce of an unused even
  // line in every even probe slot it may use, so no even slot reaches the
  // node empty. A parked probe never comes back to be removed, so it steps
  // aside when the master reserves its slot for another stop, and is taken
  // off once blocking ends.
  localparam line_addr_t FillerLine = 34'h3f0;

  logic blocking;
  logic block_blocking;
  int unsigned fillers;

  always @(negedge clk) begin
    stop_cmd_t command;
    slot_hdr_t hdr;
    logic ours;
    command = StopCmdIdle;
    hdr = view[0].hdr;
    ours = hdr.valid && hdr.source == IoId && hdr.line == FillerLine;
    if (!rst_n) begin
      fillers = 0;
    end else if (view[0].valid && hdr.kind == SlotBlock) begin
      // Parked blocks are addressed to the I/O stop itself and go round
      // until blocking ends or the slot is reserved for another stop
      logic parked;
      logic foreign;
      parked  = hdr.valid && hdr.source == IoId && hdr.dest == IoId;
      foreign = hdr.reserved && hdr.reserved_for != IoId;
      if (parked) command.remove = 1'b1;
      if (block_blocking && hdr.frame != '0 && !foreign && (!hdr.valid || parked)) begin
        command.insert = 1'b1;
        command.insert_hdr = '0;
        command.insert_hdr.valid = 1'b1;
        command.insert_hdr.msg = MsgDataReply;
        command.insert_hdr.line = FillerLine;
        command.insert_hdr.source = IoId;
        command.insert_hdr.dest = IoId;
      end
    end else if (view[0].valid && hdr.kind == SlotProbeEven) begin
      if (ours && (!blocking || (hdr.reserved && hdr.reserved_for != IoId))) begin
        command.remove = 1'b1;
        fillers--;
      end else if (blocking && !hdr.valid && !(hdr.reserved && hdr.reserved_for != IoId)) begin
        command.insert = 1'b1;
        command.insert_hdr = '0;
        command.insert_hdr.valid = 1'b1;
        command.insert_hdr.msg = MsgReadOnce;
        command.insert_hdr.line = FillerLine;
        command.insert_hdr.source = IoId;
        fillers++;
      end
    end
    cmd[0] <= command;
  end

  assign insert_data[0] = '0;
  assign take[0] = 1'b0;

  // Node 1 stays idle
  assign cmd[3] = StopCmdIdle;
  assign insert_data[3] = '0;
  assign take[3] = 1'b0;

  int unsigned errors;
  longint unsigned cycle;

  task automatic fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  // Reference memory: the latest store to every line
  line_data_t latest[Lines];

  function automatic line_data_t pattern(int line, int version);
    line_data_t value;
    for (int word = 0; word < LineWidth / 32; word++)
    value[word*32+:32] = {line[15:0], version[7:0], word[7:0]};
    return value;
  endfunction

  // Scripted home: dirty and cached bits, memory, one reply queue
  line_data_t memory[Lines];
  logic dirty[Lines];
  logic cached[Lines];
  logic read_error[Lines];
  logic unknown[Lines];
  int unsigned window[Lines];

  typedef struct {
    logic        valid;
    logic        answer;
    logic        unknown;
    probe_resp_t resp;
    msg_e        msg;
    line_addr_t  line;
    stop_id_t    source;
    tag_t        tag;
  } home_decision_t;

  home_decision_t home_pipe[3];

  // The home's DataReply to a probe it acked
  function automatic slot_hdr_t home_reply(home_decision_t decision);
    slot_hdr_t reply;
    reply = '0;
    reply.valid = 1'b1;
    reply.msg = MsgDataReply;
    reply.line = decision.line;
    reply.source = HomeId;
    reply.tag = decision.tag;
    reply.dest = decision.source;
    return reply;
  endfunction
  slot_hdr_t reply_queue[$];
  logic remote_acked_by_home;
  int unsigned writebacks_taken;
  int unsigned notices_taken;
  longint unsigned notice_cycle[Lines];
  int unsigned odd_notices;
  int unsigned unknown_replies;
  line_addr_t chase_line;
  logic chase_go;
  logic chase_silent;
  int unsigned chase_nacked;
  int unsigned chase_unanswered;
  longint unsigned chase_started;
  int unsigned unknown_upgrades;

  function automatic logic reply_pending(line_addr_t line);
    foreach (reply_queue[i]) if (reply_queue[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    stop_cmd_t command;
    line_data_t data;
    logic take_block;
    slot_hdr_t hdr;
    home_decision_t decision;
    command = StopCmdIdle;
    data = '0;
    take_block = 1'b0;
    hdr = view[HomePosition].hdr;
    decision = '{
        valid: 1'b0,
        answer: 1'b0,
        unknown: 1'b0,
        resp: RespNone,
        msg: MsgReadShared,
        line: '0,
        source: '0,
        tag: '0
    };
    if (!rst_n) begin
      foreach (home_pipe[i]) home_pipe[i].valid = 1'b0;
      reply_queue.delete();
    end else if (view[HomePosition].valid) begin
      for (int line = 0; line < Lines; line++) if (window[line] != 0) window[line]--;

      // Commit of the probe seen three cycles ago
      if (home_pipe[2].valid && home_pipe[2].answer && hdr.resp == RespNone) begin
        command.resp_write = 1'b1;
        command.resp = home_pipe[2].resp;
        if (home_pipe[2].resp.ack && home_pipe[2].unknown) begin
          // No bit changes, and a reply with error, keep_shared and zero data
          slot_hdr_t reply;
          reply = home_reply(home_pipe[2]);
          reply.error = 1'b1;
          reply.keep_shared = 1'b1;
          reply_queue.push_back(reply);
          unknown_replies++;
          if (home_pipe[2].msg == MsgUpgrade) unknown_upgrades++;
        end else if (home_pipe[2].resp.ack) begin
          int line;
          line = int'(home_pipe[2].line);
          unique case (home_pipe[2].msg)
            MsgReadShared: if (!cached[line]) dirty[line] = 1'b1;
            MsgReadUnique, MsgUpgrade: begin
              dirty[line]  = 1'b1;
              cached[line] = 1'b0;
              window[line] = Loop + 1;
            end
            default: ;
          endcase
          if (home_pipe[2].source == RemoteId) remote_acked_by_home = 1'b1;
          if (home_pipe[2].msg inside {MsgReadShared, MsgReadUnique}) begin
            slot_hdr_t reply;
            reply = home_reply(home_pipe[2]);
            reply.exclusive = home_pipe[2].resp.exclusive;
            reply.error = read_error[line];
            reply_queue.push_back(reply);
          end
        end
      end
      home_pipe[2] = home_pipe[1];
      home_pipe[1] = home_pipe[0];

      // Probe decision: answer only while the home owns the line. The I/O
      // stop's parked probes get no answer.
      if (is_probe_kind(
              hdr.kind
          ) && hdr.valid && hdr.msg inside {[MsgReadShared : MsgFlushLine]} &&
              hdr.source != HomeId && hdr.source != IoId) begin
        int line;
        line = int'(hdr.line);
        decision.valid = 1'b1;
        decision.msg = hdr.msg;
        decision.line = hdr.line;
        decision.source = hdr.source;
        decision.tag = hdr.tag;
        if (window[line] != 0 || reply_pending(hdr.line)) begin
          decision.answer = 1'b1;
          decision.resp.nack = 1'b1;
        end else if (unknown[line] && hdr.msg inside {MsgReadShared, MsgReadUnique, MsgUpgrade}) begin
          decision.answer = 1'b1;
          decision.unknown = 1'b1;
          decision.resp.ack = 1'b1;
          decision.resp.data_follows = 1'b1;
        end else if (!dirty[line]) begin
          decision.answer = 1'b1;
          decision.resp.ack = 1'b1;
          decision.resp.exclusive = hdr.msg == MsgReadShared && !cached[line];
          decision.resp.data_follows = hdr.msg inside {MsgReadShared, MsgReadUnique};
        end
      end
      home_pipe[0] = decision;

      // Notices and blocks for the home
      if (is_probe_kind(hdr.kind) && hdr.valid && hdr.msg == MsgEvictNotice) begin
        dirty[int'(hdr.line)] = 1'b0;
        cached[int'(hdr.line)] = 1'b0;
        command.remove = 1'b1;
        notices_taken++;
        notice_cycle[int'(hdr.line)] = cycle;
        if (line_parity(hdr.line)) odd_notices++;
      end
      if (hdr.kind == SlotBlock && hdr.valid) begin
        if (hdr.msg == MsgWriteBack) begin
          memory[int'(hdr.line)] = view_data[HomePosition];
          dirty[int'(hdr.line)] = 1'b0;
          cached[int'(hdr.line)] = hdr.keep_shared;
          command.remove = 1'b1;
          writebacks_taken++;
        end else if (hdr.msg == MsgDataReply && hdr.update_home && !hdr.home_taken) begin
          memory[int'(hdr.line)] = view_data[HomePosition];
          dirty[int'(hdr.line)]  = 1'b0;
          cached[int'(hdr.line)] = 1'b1;
          if (hdr.requester_taken) command.remove = 1'b1;
          else take_block = 1'b1;
        end
      end

      // Replies from memory, into an empty block slot or one just emptied
      if (hdr.kind == SlotBlock && (!hdr.valid || command.remove) && reply_queue.size() != 0 &&
          !(hdr.reserved && hdr.reserved_for != HomeId)) begin
        command.insert = 1'b1;
        command.insert_hdr = reply_queue.pop_front();
        data = command.insert_hdr.keep_shared ? '0 : memory[int'(command.insert_hdr.line)];
        // The remote node's ReadUnique follows the unknown-line reply. The
        // home stays silent for its first pass, as for a line that a node
        // owns, so that only the node can answer it.
        if (command.insert_hdr.keep_shared && command.insert_hdr.line == chase_line) begin
          unknown[int'(chase_line)] = 1'b0;
          dirty[int'(chase_line)] = 1'b1;
          cached[int'(chase_line)] = 1'b0;
          chase_go = 1'b1;
          chase_started = cycle;
        end
      end
    end
    cmd[HomePosition] <= command;
    insert_data[HomePosition] <= data;
    take[HomePosition] <= take_block;
  end

  // Scripted remote node: one request at a time. A ReadUnique, or a
  // ReadShared granted E, stores a new version and writes it back. An acked
  // WriteFull stands for a DMA write of the whole line, which the bench
  // writes to the home's memory at once.
  typedef enum logic [2:0] {
    RemoteIdle,
    RemoteSend,
    RemoteFlight,
    RemoteResponse,
    RemoteData,
    RemoteWriteBack
  } remote_phase_e;

  remote_phase_e remote_phase;
  msg_e remote_msg;
  line_addr_t remote_line;
  int unsigned remote_nacks;
  line_data_t remote_data;
  int unsigned remote_countdown;
  logic remote_done;
  logic [1:0] remote_tag;

  always @(negedge clk) begin
    stop_cmd_t command;
    line_data_t data;
    logic take_block;
    slot_hdr_t hdr;
    command = StopCmdIdle;
    data = '0;
    take_block = 1'b0;
    hdr = view[RemotePosition].hdr;
    if (!rst_n) begin
      remote_phase = RemoteIdle;
    end else if (chase_go) begin
      chase_go = 1'b0;
      remote_line = chase_line;
      remote_msg = MsgReadUnique;
      remote_nacks = 0;
      remote_done = 1'b0;
      remote_phase = RemoteSend;
      chase_silent = 1'b1;
    end else if (view[RemotePosition].valid) begin
      if (remote_countdown != 0) begin
        remote_countdown--;
        if (remote_countdown == 0) begin
          command.resp_write = 1'b1;
          command.resp = RespNone;
          // After the silent pass the home reads the line's state well
          // again, with both bits clear
          if (chase_silent) begin
            if (hdr.resp == RespNone) chase_unanswered++;
            if (hdr.resp.nack) chase_nacked++;
            dirty[int'(remote_line)] = 1'b0;
            chase_silent = 1'b0;
          end
          if (hdr.resp.ack && !hdr.resp.nack && remote_msg == MsgWriteFull) begin
            int line;
            line = int'(remote_line);
            latest[line] = pattern(line, 150);
            memory[line] = latest[line];
            dirty[line] = 1'b0;
            cached[line] = 1'b0;
            remote_phase = RemoteIdle;
            remote_done = 1'b1;
          end else if (hdr.resp.ack && !hdr.resp.nack) begin
            remote_phase = RemoteData;
          end else begin
            remote_nacks++;
            remote_phase = RemoteSend;
          end
        end
      end
      unique case (remote_phase)
        RemoteSend: begin
          if (is_probe_kind(
                  hdr.kind
              ) && !hdr.valid && (hdr.kind == SlotProbeOdd) == remote_line[0] &&
                  !(hdr.reserved && hdr.reserved_for != RemoteId)) begin
            command.insert = 1'b1;
            command.insert_hdr = '0;
            command.insert_hdr.valid = 1'b1;
            command.insert_hdr.msg = remote_msg;
            command.insert_hdr.line = remote_line;
            command.insert_hdr.source = RemoteId;
            command.insert_hdr.tag = tag_t'(remote_tag);
            remote_phase = RemoteFlight;
          end
        end
        RemoteFlight: begin
          if (hdr.valid && hdr.source == RemoteId && is_probe_kind(hdr.kind)) begin
            command.remove = 1'b1;
            remote_countdown = 3;
            remote_phase = RemoteResponse;
          end
        end
        RemoteData: begin
          if (hdr.kind == SlotBlock && hdr.valid && hdr.msg == MsgDataReply && hdr.dest == RemoteId &&
              !hdr.requester_taken) begin
            remote_data = view_data[RemotePosition];
            if (remote_data != latest[int'(remote_line)])
              fail($sformatf("remote fill of line %h is stale", remote_line));
            if (remote_msg == MsgReadUnique && hdr.update_home)
              fail("data reply for a ReadUnique asks the home to take it");
            command.remove = 1'b1;
            // Store a new version and write it back
            if (remote_msg == MsgReadUnique || hdr.exclusive) begin
              remote_data = pattern(int'(remote_line), 200);
              latest[int'(remote_line)] = remote_data;
              remote_phase = RemoteWriteBack;
            end else begin
              remote_phase = RemoteIdle;
              remote_done  = 1'b1;
            end
          end
        end
        RemoteWriteBack: begin
          if (hdr.kind == SlotBlock && !hdr.valid && !command.remove &&
              !(hdr.reserved && hdr.reserved_for != RemoteId)) begin
            command.insert = 1'b1;
            command.insert_hdr = '0;
            command.insert_hdr.valid = 1'b1;
            command.insert_hdr.msg = MsgWriteBack;
            command.insert_hdr.line = remote_line;
            command.insert_hdr.source = RemoteId;
            command.insert_hdr.dirty = 1'b1;
            data = remote_data;
            remote_phase = RemoteIdle;
            remote_done = 1'b1;
          end
        end
        default: ;
      endcase
    end
    cmd[RemotePosition] <= command;
    insert_data[RemotePosition] <= data;
    take[RemotePosition] <= take_block;
  end

  // Core model with an L1 copy of every line it touches
  line_state_e l1_state[Lines];
  line_data_t l1_data[Lines];
  logic l1_dirty[Lines];
  core_id_t next_id;
  logic rsp_seen;
  core_response_t rsp_last;
  int unsigned recalls;

  // Clean eviction asked for by a test
  logic evict_pending;
  line_addr_t evict_line;

  // Recall answers, one at a time, and clean evictions
  always @(posedge clk) begin
    if (rst_n && core_rsp.rcl_valid && core_req.rcl_ready) begin
      core_recall_t recall;
      core_release_t release_message;
      int line;
      recall = core_rsp.rcl;
      line = int'(recall.line);
      release_message = '0;
      release_message.line = recall.line;
      release_message.kind = ReleaseAck;
      if (l1_dirty[line]) begin
        release_message.kind = ReleaseData;
        release_message.dirty = 1'b1;
        release_message.data = l1_data[line];
        l1_dirty[line] = 1'b0;
      end
      unique case (recall.kind)
        RecallInvalidate: l1_state[line] = LineI;
        RecallShare: if (l1_state[line] != LineI) l1_state[line] = LineS;
        default: ;
      endcase
      recalls++;
      core_req.rel_valid <= 1'b1;
      core_req.rel <= release_message;
    end else if (core_req.rel_valid && core_rsp.rel_ready) begin
      core_req.rel_valid <= 1'b0;
    end else if (rst_n && evict_pending && !core_req.rel_valid) begin
      core_release_t release_message;
      release_message = '0;
      release_message.line = evict_line;
      release_message.kind = ReleaseEvict;
      l1_state[int'(evict_line)] = LineI;
      evict_pending = 1'b0;
      core_req.rel_valid <= 1'b1;
      core_req.rel <= release_message;
    end
  end

  // Slow recalls: the core takes a recall only after it has waited
  // recall_delay cycles
  int unsigned recall_delay;
  int unsigned recall_waited;

  always @(negedge clk) begin
    if (recall_delay != 0) begin
      if (!core_rsp.rcl_valid || core_req.rcl_ready) begin
        recall_waited = 0;
        core_req.rcl_ready = 1'b0;
      end else begin
        recall_waited++;
        if (recall_waited >= recall_delay) core_req.rcl_ready = 1'b1;
      end
    end
  end

  core_response_t answers[core_id_t];

  always @(posedge clk) begin
    rsp_seen <= 1'b0;
    if (rst_n && core_rsp.rsp_valid && core_req.rsp_ready) begin
      rsp_seen <= 1'b1;
      rsp_last <= core_rsp.rsp;
      answers[core_rsp.rsp.id] = core_rsp.rsp;
    end
  end

  task automatic wait_cycles(int unsigned count);
    repeat (count) @(posedge clk);
  endtask

  // One core request, answered and checked
  task automatic core_access(core_op_e op, line_addr_t line, logic store);
    core_request_t request;
    core_response_t response;
    int index;
    longint unsigned start;
    index = int'(line);
    request = '0;
    request.op = op;
    request.id = next_id;
    request.addr = addr_t'(line) << LineOffsetWidth;
    next_id++;
    @(negedge clk);
    core_req.req_valid = 1'b1;
    core_req.req = request;
    do @(posedge clk); while (!core_rsp.req_ready);
    #1 core_req.req_valid = 1'b0;
    start = cycle;
    do begin
      @(posedge clk);
      #1;
      if (cycle - start > 2000) begin
        fail($sformatf("no response to op %0d on line %h", op, line));
        return;
      end
    end while (!rsp_seen);
    response = rsp_last;
    if (response.id != request.id) fail("response for another id");
    unique case (op)
      CoreReadShared: begin
        if (response.kind != RspFill || !(response.state inside {LineS, LineE}))
          fail($sformatf(
               "read of %h answered kind %0d state %0d", line, response.kind, response.state));
        if (response.data != latest[index])
          fail($sformatf("read of line %h returned stale data", line));
        l1_state[index] = response.state;
        l1_data[index]  = response.data;
      end
      CoreReadUnique, CoreUpgrade: begin
        if (response.state != LineM)
          fail($sformatf("write of %h answered state %0d", line, response.state));
        if (response.kind == RspFill) begin
          if (response.data != latest[index])
            fail($sformatf("write fill of line %h is stale", line));
          l1_data[index] = response.data;
        end else if (response.kind != RspGrant || l1_state[index] != LineS) begin
          fail($sformatf(
               "write of %h answered kind %0d with L1 state %0d",
               line,
               response.kind,
               l1_state[index]
               ));
        end
        l1_state[index] = LineM;
        if (store) begin
          l1_data[index][63:0] = {32'hC0DE0000 | 32'(index), cycle[31:0]};
          l1_dirty[index] = 1'b1;
          latest[index] = l1_data[index];
        end
      end
      CoreFlushLine: begin
        if (response.kind != RspDone)
          fail($sformatf("flush of %h answered kind %0d", line, response.kind));
        if (l1_state[index] != LineI)
          fail($sformatf("flush of %h done with the L1 holding it", line));
      end
      default: ;
    endcase
  endtask

  // Request sent without waiting for its answer
  task automatic core_send(core_request_t request);
    @(negedge clk);
    core_req.req_valid = 1'b1;
    core_req.req = request;
    do @(posedge clk); while (!core_rsp.req_ready);
    #1 core_req.req_valid = 1'b0;
  endtask

  task automatic wait_answer(core_id_t id, int unsigned limit);
    longint unsigned start;
    start = cycle;
    while (!answers.exists(id) && cycle - start < limit) @(posedge clk);
  endtask

  // A fill that sleeps on a way protected for an Upgrade, with that
  // Upgrade's own fill ready behind it. The core sends an Upgrade of X and
  // then gives its copy back, so X's way keeps its protection without an L1
  // copy. Z fills the other way of the set and stays in the L1, so X's way
  // is the only victim for a fill of Y. The home nacks X for a while, so the
  // fill of Y is offered first.
  task automatic fill_behind_sleep();
    localparam line_addr_t LineX = 34'h120;
    localparam line_addr_t LineZ = 34'h124;
    localparam line_addr_t LineY = 34'h128;
    core_request_t upgrade;
    core_request_t read;

    cached[int'(LineX)] = 1'b1;
    core_access(CoreReadShared, LineX, 1'b0);
    if (l1_state[int'(LineX)] != LineS) fail("read of a cached line not granted S");
    core_access(CoreReadShared, LineZ, 1'b0);

    upgrade = '0;
    upgrade.op = CoreUpgrade;
    upgrade.id = next_id;
    upgrade.addr = addr_t'(LineX) << LineOffsetWidth;
    next_id++;
    read = '0;
    read.op = CoreReadShared;
    read.id = next_id;
    read.addr = addr_t'(LineY) << LineOffsetWidth;
    next_id++;

    window[int'(LineX)] = 3 * Loop;
    core_send(upgrade);
    wait_cycles(8);
    evict_line = LineX;
    evict_pending = 1'b1;
    wait_cycles(4);
    if (evict_pending) fail("clean eviction of X not sent");
    core_send(read);
    wait_answer(upgrade.id, 2000);
    wait_answer(read.id, 2000);

    if (!answers.exists(upgrade.id)) begin
      fail("Upgrade of X not answered");
    end else if (answers[upgrade.id].kind != RspFill || answers[upgrade.id].state != LineM ||
                 answers[upgrade.id].data != latest[int'(LineX)]) begin
      fail($sformatf(
           "Upgrade of X without its L1 copy answered kind %0d state %0d",
           answers[upgrade.id].kind,
           answers[upgrade.id].state
           ));
    end
    if (!answers.exists(read.id)) begin
      fail("read of Y not answered");
    end else if (answers[read.id].kind != RspFill || answers[read.id].data != latest[int'(LineY)]) begin
      fail("read of Y answered wrongly");
    end
  endtask

  // First response that the node writes as an ack once watching starts
  logic watch_ack;
  longint unsigned node_ack_cycle;
  longint unsigned taken_cycle[core_id_t];

  always @(posedge clk) begin
    if (rst_n && watch_ack && cmd[DutPosition].resp_write && cmd[DutPosition].resp.ack) begin
      node_ack_cycle = cycle;
      watch_ack = 1'b0;
    end
    if (rst_n && core_rsp.rsp_valid && core_req.rsp_ready) taken_cycle[core_rsp.rsp.id] = cycle;
  end

  // The L2 answers an Upgrade from its E copy, and the core takes the grant
  // 28 cycles after it is offered, inside the fill acceptance limit. A DMA
  // write of the whole line (the remote's WriteFull) meanwhile must be
  // nacked until the core has the grant, and acked after it. The core
  // stores to the line before the write is acked, so a later read returns
  // the DMA data.
  task automatic owed_grant();
    localparam line_addr_t LineX = 34'h130;
    core_request_t upgrade;
    longint unsigned offered;
    int index;
    index = int'(LineX);

    core_access(CoreReadShared, LineX, 1'b0);
    if (!dirty[index]) fail("read of an uncached line not granted E by the home");
    if (l1_state[index] != LineS) fail("read of X not filled S");

    upgrade = '0;
    upgrade.op = CoreUpgrade;
    upgrade.id = next_id;
    upgrade.addr = addr_t'(LineX) << LineOffsetWidth;
    next_id++;
    @(negedge clk);
    core_req.rsp_ready = 1'b0;
    core_send(upgrade);
    while (!core_rsp.rsp_valid) @(posedge clk);
    offered = cycle;
    watch_ack = 1'b1;
    remote_line = LineX;
    remote_msg = MsgWriteFull;
    remote_done = 1'b0;
    remote_phase = RemoteSend;
    while (cycle < offered + 28) @(posedge clk);
    @(negedge clk);
    core_req.rsp_ready = 1'b1;
    wait_answer(upgrade.id, 100);
    if (!answers.exists(upgrade.id)) begin
      fail("Upgrade of X not answered");
      return;
    end
    if (answers[upgrade.id].kind != RspGrant || answers[upgrade.id].state != LineM)
      fail($sformatf(
           "Upgrade of X answered kind %0d state %0d",
           answers[upgrade.id].kind,
           answers[upgrade.id].state
           ));
    l1_state[index] = LineM;
    l1_data[index][63:0] = {32'hC0DE0000 | 32'(index), cycle[31:0]};
    l1_dirty[index] = 1'b1;
    latest[index] = l1_data[index];

    wait_remote();
    if (remote_nacks == 0) fail("the WriteFull never met the waiting grant");
    if (node_ack_cycle <= taken_cycle[upgrade.id])
      fail($sformatf(
           "WriteFull acked at cycle %0d, before the core took the grant at %0d",
           node_ack_cycle,
           taken_cycle[upgrade.id]
           ));
    $display("grant offered at %0d, taken at %0d, WriteFull nacked %0d times and acked at %0d",
             offered, taken_cycle[upgrade.id], remote_nacks, node_ack_cycle);
    wait_cycles(4 * Loop);
    if (l1_state[index] != LineI) fail("L1 copy of X kept after the DMA write");
    core_access(CoreReadShared, LineX, 1'b0);
  endtask

  // The node holds Y S in its L2 only (the core gave its copy back) and its
  // core writes Y. The ReadUnique is acked by the home, whose memory read
  // fails, so the core gets Error and the node returns the line with an
  // error notice. The remote node then reads Y, is granted E, stores and
  // writes back. A read of the core must return the remote's data.
  task automatic error_fill_copy();
    localparam line_addr_t LineY = 34'h134;
    core_request_t write;
    longint unsigned start;
    int index;
    index = int'(LineY);

    cached[index] = 1'b1;
    core_access(CoreReadShared, LineY, 1'b0);
    if (l1_state[index] != LineS) fail("read of a cached line not filled S");
    evict_line = LineY;
    evict_pending = 1'b1;
    wait_cycles(8);
    if (evict_pending) fail("clean eviction of Y not sent");

    read_error[index] = 1'b1;
    write = '0;
    write.op = CoreReadUnique;
    write.id = next_id;
    write.addr = addr_t'(LineY) << LineOffsetWidth;
    next_id++;
    core_send(write);
    wait_answer(write.id, 2000);
    read_error[index] = 1'b0;
    if (!answers.exists(write.id)) begin
      fail("ReadUnique of Y not answered");
      return;
    end
    if (answers[write.id].kind != RspError)
      fail($sformatf("ReadUnique of Y with a failed read answered kind %0d", answers[write.id].kind
           ));
    start = cycle;
    while ((dirty[index] || cached[index]) && cycle - start < 2000) @(posedge clk);
    if (dirty[index] || cached[index]) fail("no error notice of Y reached the home");

    remote_line  = LineY;
    remote_msg   = MsgReadShared;
    remote_done  = 1'b0;
    remote_phase = RemoteSend;
    wait_remote();
    if (latest[index] != pattern(index, 200)) fail("the remote node was not granted E for Y");
    wait_cycles(4 * Loop);
    core_access(CoreReadShared, LineY, 1'b0);
  endtask

  // The home cannot read the state of U and V, so its replies carry error
  // and keep_shared and grant nothing. The core writes U with a ReadUnique
  // and V, which it holds S, with an Upgrade, and gets Error each time. No
  // notice may reach the home. The remote node's ReadUnique of the line,
  // sent right behind the reply, must find no owner in the node, so its
  // first pass, which the home leaves alone, comes back unanswered rather
  // than nacked. The home answers the next pass, and a read of the core
  // then returns the remote's data.
  task automatic unknown_line();
    localparam line_addr_t LineU = 34'h138;
    localparam line_addr_t LineV = 34'h13c;
    line_addr_t lines[2];
    core_request_t write;
    int unsigned notices_before;
    int index;

    lines = '{LineU, LineV};
    cached[int'(LineV)] = 1'b1;
    core_access(CoreReadShared, LineV, 1'b0);
    if (l1_state[int'(LineV)] != LineS) fail("read of a cached line not filled S");
    notices_before = notices_taken;

    foreach (lines[n]) begin
      index = int'(lines[n]);
      unknown[index] = 1'b1;
      chase_line = lines[n];
      write = '0;
      write.op = n == 0 ? CoreReadUnique : CoreUpgrade;
      write.id = next_id;
      write.addr = addr_t'(lines[n]) << LineOffsetWidth;
      next_id++;
      core_send(write);
      wait_answer(write.id, 2000);
      if (!answers.exists(write.id)) begin
        fail($sformatf("write of unknown line %h not answered", lines[n]));
        return;
      end
      if (answers[write.id].kind != RspError)
        fail($sformatf("write of unknown line %h answered kind %0d", lines[n],
                       answers[write.id].kind));
      l1_state[index] = LineI;
      wait_remote();
      chase_line = '1;
      $display("line %h: remote ReadUnique sent at %0d, behind the unknown-line reply",
               lines[n], chase_started);
      if (chase_nacked != 0)
        fail($sformatf("remote ReadUnique of line %h nacked after an unknown-line reply",
                       lines[n]));
      if (chase_unanswered != n + 1)
        fail($sformatf("first pass of the remote ReadUnique of line %h was answered", lines[n]));
      if (latest[index] != pattern(index, 200))
        fail($sformatf("the remote node did not write line %h", lines[n]));
      wait_cycles(4 * Loop);
      core_access(CoreReadShared, lines[n], 1'b0);
    end

    if (unknown_replies != 2)
      fail($sformatf("%0d unknown-line replies sent, expected 2", unknown_replies));
    if (unknown_upgrades != 1) fail("the write of V did not reach the home as an Upgrade");
    if (notices_taken != notices_before)
      fail($sformatf("%0d notices reached the home after unknown-line replies",
                     notices_taken - notices_before));
  endtask

  // Lines of set 0 (even) and set 1 (odd)
  localparam line_addr_t LineA = 34'h100;
  localparam line_addr_t LineB = 34'h104;
  localparam line_addr_t LineC = 34'h101;

  task automatic wait_remote();
    longint unsigned start;
    start = cycle;
    while (!remote_done && cycle - start < 2000) @(posedge clk);
    if (!remote_done) fail("remote ReadUnique did not complete");
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Notices of both parities. An even line is flushed from E while every
  // even slot is busy, and odd lines are flushed and read back meanwhile, so
  // odd notices keep going out. The even notice must ask for the grant after
  // the retry limit in loops of its own waiting, whatever the odd notices
  // do (Node document, The ring port), and then leave in the first reserved
  // even slot. The bound allows the limit plus one loop of waiting, two
  // loops for the master's window, one for the reserved slot to come round,
  // one to reach the home and one to spare.
  localparam line_addr_t EvenLine = 34'h120;
  localparam int NumOdd = 4;
  localparam line_addr_t OddLines[NumOdd] = '{34'h121, 34'h123, 34'h125, 34'h127};

  task automatic notice_parity();
    longint unsigned staged;
    longint unsigned bound;
    int unsigned odd_sent;
    int unsigned odd_before;

    // The home grants E to lines nobody else caches
    core_access(CoreReadShared, EvenLine, 1'b0);
    foreach (OddLines[i]) core_access(CoreReadShared, OddLines[i], 1'b0);
    if (!dirty[int'(EvenLine)]) fail("even line not granted E by the home");

    blocking = 1'b1;
    wait_cycles(2 * Loop);
    if (fillers == 0) fail("the I/O stop parked no probe in the even slots");

    core_access(CoreFlushLine, EvenLine, 1'b0);
    staged = cycle;
    bound = staged + longint'((retry_limit + 6) * Loop);
    odd_before = odd_notices;

    // Odd notices, about one every five loops, until well past the bound
    while (cycle < bound + 4 * Loop) begin
      foreach (OddLines[i]) begin
        core_access(CoreFlushLine, OddLines[i], 1'b0);
        core_access(CoreReadShared, OddLines[i], 1'b0);
      end
    end
    odd_sent = odd_notices - odd_before;

    if (dirty[int'(EvenLine)]) begin
      fail($sformatf("even notice staged at cycle %0d not at the home by cycle %0d", staged, cycle
           ));
    end else if (notice_cycle[int'(EvenLine)] > bound) begin
      fail($sformatf(
           "even notice staged at cycle %0d reached the home at %0d, bound %0d",
           staged,
           notice_cycle[int'(EvenLine)],
           bound
           ));
    end
    $display("even notice staged at %0d, at the home at %0d, bound %0d; %0d odd notices meanwhile",
             staged, notice_cycle[int'(EvenLine)], bound, odd_sent);
    if (odd_sent < 4) fail("too few odd notices went out beside the even one");

    blocking = 1'b0;
    wait_cycles(2 * Loop);
    if (fillers != 0) fail("parked probes left on the ring");
  endtask

  // Power-down around a remote ReadUnique. The node holds four lines M with
  // stores in the L1, and the core takes each recall recall_delay cycles
  // late. The node drains and starts its flush, and the remote node asks for
  // the line of the last set a few cycles later in each round, so that the
  // node answers it as owner at every point of the walk, or nacks it once
  // the line has gone home. The I/O stop keeps every block slot but frame
  // 0's busy, so a staged block waits up to a loop. Once the node shows
  // drained, flushed and windows closed together, its stop goes into bypass
  // at once, as no message of the node may be owed then. The remote must
  // still get the line with the stores, from the node or from the home. The
  // node is then reset and cold started for the next round.
  localparam line_addr_t PowerLines[4] = '{34'h140, 34'h141, 34'h142, 34'h143};
  int PowerRounds = 30;
  int PowerStep = 4;

  task automatic power_reply();
    longint unsigned start;
    int unsigned owner_rounds;
    owner_rounds = 0;
    recall_delay = 20;
    void'($value$plusargs("recall_delay=%d", recall_delay));
    void'($value$plusargs("rounds=%d", PowerRounds));
    void'($value$plusargs("step=%d", PowerStep));
    for (int round = 0; round < PowerRounds && errors == 0; round++) begin
      line_addr_t line;
      line = PowerLines[3];
      foreach (PowerLines[i]) core_access(CoreReadUnique, PowerLines[i], 1'b1);
      if (!dirty[int'(line)]) fail("the node does not own the last line");

      // Drain, then flush
      @(negedge clk);
      block_blocking = 1'b1;
      power_ctrl.drain = 1'b1;
      start = cycle;
      while (!power_status.drained && cycle - start < 2000) @(posedge clk);
      if (!power_status.drained) fail("node did not drain");
      @(negedge clk);
      power_ctrl.flush = 1'b1;
      wait_cycles(round * PowerStep);
      remote_line = line;
      remote_done = 1'b0;
      remote_acked_by_home = 1'b0;
      remote_phase = RemoteSend;

      // Isolate the node as soon as it reports it may go off
      start = cycle;
      while (!(power_status.drained && power_status.flushed && power_status.windows_closed) &&
             cycle - start < 3000) begin
        @(posedge clk);
      end
      if (!power_status.flushed) fail("node did not flush");
      @(negedge clk);
      dut_bypass = 1'b1;
      block_blocking = 1'b0;
      wait_remote();
      if (!remote_acked_by_home) owner_rounds++;
      wait_cycles(4 * Loop);
      if (memory[int'(line)] != latest[int'(line)])
        fail($sformatf("round %0d: remote write-back of line %h did not reach the home", round, line
             ));
      foreach (PowerLines[i]) begin
        if (i < 3 && memory[int'(PowerLines[i])] != latest[int'(PowerLines[i])])
          fail($sformatf("round %0d: flush lost the stores of line %h", round, PowerLines[i]));
      end

      // Reset and cold start behind the bypass
      @(negedge clk);
      node_rst_n = 1'b0;
      wait_cycles(3);
      @(negedge clk);
      node_rst_n = 1'b1;
      power_ctrl.flush = 1'b0;
      power_ctrl.cold_init = 1'b1;
      start = cycle;
      while (!power_status.cold_done && cycle - start < 2000) @(posedge clk);
      if (!power_status.cold_done) fail("node did not finish its cold start");
      @(negedge clk);
      power_ctrl = '0;
      dut_bypass = 1'b0;
      wait_cycles(2 * Loop);
    end
    $display("%0d rounds, %0d answered by the node as owner", PowerRounds, owner_rounds);
    if (owner_rounds == 0) fail("the node never answered the remote ReadUnique as owner");
  endtask

  task automatic smoke();
    // Read miss filled by the home, E grant
    core_access(CoreReadShared, LineA, 1'b0);
    if (!dirty[int'(LineA)]) fail("read of an uncached line not granted E by the home");

    // Write miss
    core_access(CoreReadUnique, LineB, 1'b1);

    // Read-Only copy, then an Upgrade granted by the home
    core_access(CoreReadShared, LineC, 1'b0);
    if (l1_state[int'(LineC)] != LineS) fail("read of a cached line not granted S");
    core_access(CoreUpgrade, LineC, 1'b1);

    // A remote write miss takes B away with its dirty data
    remote_line  = LineB;
    remote_phase = RemoteSend;
    wait_remote();
    wait_cycles(4 * Loop);
    if (l1_state[int'(LineB)] != LineI)
      fail("line B still held in the L1 after the remote write miss");

    // Evictions: set 0 and set 1 are refilled until A and C leave
    core_access(CoreReadShared, 34'h108, 1'b0);
    core_access(CoreReadShared, 34'h10c, 1'b0);
    core_access(CoreReadShared, 34'h110, 1'b0);
    core_access(CoreReadShared, 34'h105, 1'b0);
    core_access(CoreReadShared, 34'h109, 1'b0);
    core_access(CoreReadShared, 34'h10d, 1'b0);
    wait_cycles(6 * Loop);
    if (memory[int'(LineC)] != latest[int'(LineC)])
      fail("write-back of line C did not reach the home");
    if (memory[int'(LineB)] != latest[int'(LineB)])
      fail("remote write-back of line B did not reach the home");
    if (dirty[int'(LineA)] || dirty[int'(LineC)]) fail("home still marks an evicted line owned");

    // B again, now served by the home with the remote node's data
    core_access(CoreReadShared, LineB, 1'b0);
    core_access(CoreReadShared, LineC, 1'b0);

    $display("recalls %0d write-backs %0d notices %0d at the home", recalls, writebacks_taken,
             notices_taken);
    if (writebacks_taken < 2 || notices_taken < 1 || recalls < 1)
      fail("smoke test did not exercise write-backs, notices and recalls");
  endtask

  initial begin
    errors = 0;
    cycle = 0;
    next_id = '0;
    recalls = 0;
    writebacks_taken = 0;
    notices_taken = 0;
    odd_notices = 0;
    unknown_replies = 0;
    chase_line = '1;
    chase_go = 1'b0;
    chase_silent = 1'b0;
    chase_nacked = 0;
    chase_unanswered = 0;
    chase_started = 0;
    unknown_upgrades = 0;
    remote_done = 1'b0;
    remote_msg = MsgReadUnique;
    remote_nacks = 0;
    remote_countdown = 0;
    remote_tag = 2'd1;
    // The notice test runs at the product's reset limit, so that odd
    // notices come several times within one count of the even notice
    notice_test = $test$plusargs("notice_parity");
    retry_limit = notice_test ? 6 : Cfg.retry_limit_reset;
    blocking = 1'b0;
    watch_ack = 1'b0;
    node_ack_cycle = 0;
    block_blocking = 1'b0;
    power_ctrl = '0;
    dut_bypass = 1'b0;
    node_rst_n = 1'b1;
    recall_delay = 0;
    recall_waited = 0;
    remote_acked_by_home = 1'b0;
    evict_pending = 1'b0;
    evict_line = '0;
    core_req = '0;
    core_req.rsp_ready = 1'b1;
    core_req.rcl_ready = 1'b1;
    for (int line = 0; line < Lines; line++) begin
      latest[line] = pattern(line, 0);
      memory[line] = latest[line];
      dirty[line] = 1'b0;
      cached[line] = 1'b0;
      read_error[line] = 1'b0;
      unknown[line] = 1'b0;
      window[line] = 0;
      l1_state[line] = LineI;
      l1_dirty[line] = 1'b0;
    end
    // Another sharer of C makes the home grant S
    cached[int'(LineC)] = 1'b1;
    rst_n = 1'b0;
    wait_cycles(3);
    #1 rst_n = 1'b1;
    wait (ring_ready);

    if (notice_test) notice_parity();
    else if ($test$plusargs("fill_behind_sleep")) fill_behind_sleep();
    else if ($test$plusargs("owed_grant")) owed_grant();
    else if ($test$plusargs("error_fill_copy")) error_fill_copy();
    else if ($test$plusargs("power_reply")) power_reply();
    else if ($test$plusargs("unknown_line")) unknown_line();
    else smoke();

    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

  // Watchdog
  initial begin
    if ($test$plusargs("power_reply")) #2000000;
    else #200000;
    $fatal(1, "watchdog: test did not finish");
  end

endmodule
