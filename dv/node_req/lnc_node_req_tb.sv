// Unit testbench of the node request engine on a behavioural ring
module lnc_node_req_tb;

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam stop_id_t Me = stop_id_t'(2);
  localparam stop_id_t Other = stop_id_t'(5);
  localparam stop_id_t OwnerNode = stop_id_t'(6);
  localparam int Stages = 3 * Cfg.num_frames;
  localparam int NumMshrs = Cfg.num_mshrs;
  // Stages downstream of the view where the remote agents act
  localparam int HomeStage0 = 6;
  localparam int HomeStage1 = 16;
  localparam int OwnerStage = 11;
  localparam int MasterStage = Stages - 1;
  localparam int FillerDropStage = 1;

  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #5 clk = !clk;

  // DUT ports
  logic miss_valid;
  logic miss_ready;
  miss_req_t miss;
  logic fill_valid;
  logic fill_ready;
  logic fill_sleeping;
  fill_t fill;
  logic fill_done_valid;
  fill_done_t fill_done;
  mshr_view_t [NumMshrs-1:0] mshr_view;
  logic [NumMshrs-1:0] mshr_stale;
  logic [NumMshrs-1:0] mshr_window;
  logic [1:0] notice_starving;
  logic probe_seen_valid;
  probe_seen_t probe_seen;
  logic recalled_valid;
  line_addr_t recalled_line;
  stop_view_t view;
  line_data_t view_data;
  stop_cmd_t cmd;
  slot_hdr_t insert_hdr;
  logic take;
  logic send_valid;
  logic send_ready;
  block_send_t send;
  line_data_t send_data;
  logic sent_valid;
  line_addr_t sent_line;
  rt_cfg_t rt_cfg;
  node_events_t events;

  lnc_node_req #(
      .Cfg   (Cfg),
      .StopId(Me)
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .ready_i           (1'b1),
      .miss_valid_i      (miss_valid),
      .miss_ready_o      (miss_ready),
      .miss_i            (miss),
      .fill_valid_o      (fill_valid),
      .fill_ready_i      (fill_ready),
      .fill_sleeping_i   (fill_sleeping),
      .fill_o            (fill),
      .fill_done_valid_i (fill_done_valid),
      .fill_done_i       (fill_done),
      .mshr_view_o       (mshr_view),
      .mshr_stale_o      (mshr_stale),
      .mshr_window_i     (mshr_window),
      .notice_starving_i (notice_starving),
      .probe_seen_valid_i(probe_seen_valid),
      .probe_seen_i      (probe_seen),
      .recalled_valid_i  (recalled_valid),
      .recalled_line_i   (recalled_line),
      .view_i            (view),
      .view_data_i       (view_data),
      .cmd_o             (cmd),
      .take_o            (take),
      .insert_hdr_o      (insert_hdr),
      .block_send_valid_o(send_valid),
      .block_send_ready_i(send_ready),
      .block_send_o      (send),
      .block_send_data_o (send_data),
      .sent_valid_i      (sent_valid),
      .sent_line_i       (sent_line),
      .rt_cfg_i          (rt_cfg),
      .events_o          (events)
  );

  // Behavioural ring: ring_hdr[s] is s stages downstream of the view
  slot_hdr_t ring_hdr[Stages];
  line_data_t ring_data[Stages];
  int ring_age[Stages];

  always_comb begin
    view.valid = 1'b1;
    view.parity_ok = 1'b1;
    view.hdr = ring_hdr[0];
    view_data = ring_data[0];
  end

  // Reference model of the remote world, per line
  typedef struct {
    bit owner_node;
    bit cached;
    line_data_t value;
    int nacks;
    int bads;
    bit drop_reply;
    bit reply_error;
    bit reply_late;
    bit unknown;
    int reply_delay;
  } line_world_t;

  // Reference model of one outstanding request
  typedef struct {
    msg_e first_msg;
    msg_e expect_msg;
    bit inserted;
    bit on_ring;
    int insert_cycle;
    int nacks;
    bit acked;
    bit expect_data;
    bit exclusive;
    bit stale;
    bit error;
    bit timeout;
    bit notice_due;
    line_state_e expect_state;
    bit expect_grant;
    line_data_t expect_value;
    bit filling;
    bit must_escalate;
    int inserts;
    int freed_at;
    int bypassed;
    int index;
    tag_t tag;
  } request_t;

  // An owner that hands its line back to the home after its core's fill: a
  // late reply written back, a lost reply that keeps the line, or an error
  // reply's notice. The MSHR must nack probes to the line until the
  // message has left the node and one window has passed.
  typedef struct {
    bit late;
    bit lost;
    bit arrived;
    bit error;
    bit unknown;
    int arrived_at;
    line_data_t value;
    tag_t tag;
    bit sent_msg;
    bit held;
    int cover_end;
    int freed;
  } line_return_t;

  line_return_t returns[line_addr_t];

  typedef struct {
    int due;
    line_addr_t line;
  } sent_item_t;

  sent_item_t sent_queue[$];
  int sent_delay_min;
  int sent_delay_max;
  int returns_done;

  line_world_t world[line_addr_t];
  request_t requests[line_addr_t];

  // Line of the last escalated insert of each parity
  bit last_escalated_valid[2];
  line_addr_t last_escalated_line[2];
  int most_escalated_streak;
  int escalated_streak;

  // Pending responses and replies of the remote agents
  typedef struct {
    int due;
    int stage;
    probe_resp_t resp;
  } pending_resp_t;

  typedef struct {
    int due;
    int stage;
    slot_hdr_t hdr;
    line_data_t data;
  } pending_block_t;

  line_addr_t fill_line_of[NumMshrs];
  // Own probes whose response trails in this slot, tracked by the testbench
  bit trail_expected[Stages];
  msg_e trail_msg[Stages];
  line_addr_t trail_line[Stages];
  pending_resp_t resp_queue[$];
  pending_block_t block_queue[$];
  pending_block_t inject_queue[$];

  int cycle;
  int errors;
  int fills_seen;
  int done_seen;
  int nacks_seen;
  int bad_seen;
  int unmatched_seen;
  int timeout_seen;
  int c2c_seen;
  int reissue_seen;
  int expect_reissues;
  int allocations;
  int merges;
  int expect_unmatched;
  int expect_bad;
  int expect_timeouts;
  int expect_c2c;
  int notices_seen;
  int expect_notices;
  int fill_ready_percent;
  logic fill_ready_draw;
  // A fill of sleep_line sleeps in the L2 until the fill of wake_line is taken
  bit sleep_on;
  line_addr_t sleep_line;
  line_addr_t wake_line;
  bit sleep_woken;
  int sleeps_reported;
  int sleep_phase;
  bit block_parity[2];
  bit grant_on;
  bit grant_withheld;
  int starving_run;
  int steady_skips;
  int reserved_left[2];
  bit starving_seen_loop;
  int grant_loop_cycle;
  int reserve_frame;
  bit reserve_other;
  line_data_t last_value;
  int recalls_sent;
  int open_frame;
  int done_delay_min;
  int done_delay_max;
  int most_bypassed;

  function automatic line_data_t random_line_data();
    line_data_t value;
    for (int w = 0; w < LineWidth / 32; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic void fail(string text);
    $error("%s", text);
    errors++;
  endfunction

  function automatic int home_stage(line_addr_t line);
    return line[1] ? HomeStage1 : HomeStage0;
  endfunction

  function automatic stop_id_t home_id(line_addr_t line);
    return home_stop_id(line_home(Cfg, line));
  endfunction

  // The owner's answer, from the owner table of the protocol specification
  function automatic void owner_answer(line_addr_t line, slot_hdr_t probe, int stage);
    pending_resp_t pending;
    pending_block_t block;
    line_world_t lw;
    lw = world[line];
    pending.due = cycle + 3;
    pending.stage = stage;
    pending.resp = RespNone;
    if (lw.nacks > 0) begin
      world[line].nacks--;
      pending.resp.nack = 1'b1;
      resp_queue.push_back(pending);
      return;
    end
    if (lw.bads > 0) begin
      world[line].bads--;
      pending.resp.nack = 1'b1;
      pending.resp.ack  = 1'b1;
      resp_queue.push_back(pending);
      return;
    end
    pending.resp.ack = 1'b1;
    block.hdr = '0;
    block.hdr.valid = 1'b1;
    block.hdr.msg = MsgDataReply;
    block.hdr.line = line;
    block.hdr.dest = Me;
    block.hdr.tag = probe.tag;
    block.hdr.error = lw.reply_error;
    block.data = lw.value;
    block.due = cycle + 4 + lw.reply_delay;
    block.stage = stage;
    if (lw.owner_node) begin
      block.hdr.source = OwnerNode;
      pending.resp.data_follows = 1'b1;
      if (probe.msg == MsgReadShared) begin
        block.hdr.update_home = 1'b1;
        block.hdr.dirty = 1'b1;
      end
    end else if (lw.unknown && probe.msg inside {MsgReadShared, MsgReadUnique, MsgUpgrade}) begin
      // A line whose state its home could not read: data_follows without
      // exclusive, and a reply with error, keep_shared and zero data
      block.hdr.source = home_id(line);
      block.hdr.error = 1'b1;
      block.hdr.keep_shared = 1'b1;
      block.data = '0;
      pending.resp.data_follows = 1'b1;
    end else begin
      block.hdr.source = home_id(line);
      if (probe.msg == MsgReadShared) begin
        pending.resp.exclusive = !lw.cached;
        block.hdr.exclusive = !lw.cached;
      end
      pending.resp.data_follows = probe.msg inside {MsgReadShared, MsgReadUnique};
    end
    if (probe.msg inside {MsgCleanLine, MsgFlushLine}) pending.resp.data_follows = 1'b0;
    resp_queue.push_back(pending);
    if (pending.resp.data_follows && !lw.drop_reply) block_queue.push_back(block);
  endfunction

  // Expected fill of an acked request, from the response it was given
  function automatic void predict_fill(line_addr_t line, probe_resp_t resp, msg_e msg);
    requests[line].acked = 1'b1;
    requests[line].expect_value = world[line].value;
    requests[line].expect_grant = !resp.data_follows && !(msg inside {MsgReadShared, MsgReadUnique});
    requests[line].exclusive = resp.exclusive || msg inside {MsgReadUnique, MsgUpgrade};
    if (msg inside {MsgCleanLine, MsgFlushLine}) requests[line].expect_state = LineI;
    else if (msg != MsgReadShared) requests[line].expect_state = LineM;
    else if (resp.exclusive) requests[line].expect_state = LineE;
    else requests[line].expect_state = LineS;
    // A timed-out owner answers its core with an error and keeps the line
    // until the reply comes, which it then writes back
    if ((world[line].drop_reply || world[line].reply_late) && resp.data_follows) begin
      requests[line].timeout = 1'b1;
      if (requests[line].exclusive) begin
        line_return_t ret;
        ret = '{default: 0, cover_end: -1, freed: -1};
        ret.late = 1'b1;
        ret.lost = world[line].drop_reply;
        ret.error = world[line].reply_error;
        ret.unknown = world[line].unknown;
        ret.value = world[line].value;
        ret.tag = requests[line].tag;
        returns[line] = ret;
      end
    end else if (world[line].unknown) begin
      requests[line].notice_due = 1'b0;
    end else if (world[line].reply_error) begin
      requests[line].notice_due = requests[line].exclusive;
    end
    if (!world[line].owner_node && msg == MsgReadShared && !resp.exclusive)
      world[line].cached = 1'b1;
  endfunction

  // L2 side
  typedef struct {
    miss_req_t req;
    int not_before;
  } miss_item_t;

  miss_item_t miss_queue[$];
  int done_delay_queue[$];
  mshr_index_t done_index_queue[$];

  task automatic queue_miss(msg_e msg, line_addr_t line, int not_before = 0);
    miss_item_t item;
    item.req = '0;
    item.req.msg = msg;
    item.req.line = line;
    item.req.op = msg == MsgReadShared ? CoreReadShared :
        msg == MsgUpgrade ? CoreUpgrade : CoreReadUnique;
    item.not_before = not_before;
    miss_queue.push_back(item);
  endtask

  task automatic set_world(line_addr_t line, bit owner_node = 0, bit cached = 0, int nacks = 0,
                           int bads = 0, bit drop_reply = 0, int reply_delay = 0);
    line_world_t lw;
    lw.owner_node = owner_node;
    lw.cached = cached;
    lw.value = random_line_data();
    lw.nacks = nacks;
    lw.bads = bads;
    lw.drop_reply = drop_reply;
    lw.reply_error = 1'b0;
    lw.reply_late = 1'b0;
    lw.unknown = 1'b0;
    lw.reply_delay = reply_delay;
    world[line] = lw;
  endtask

  function automatic void new_request(miss_req_t req);
    request_t r;
    r = '{default: 0, first_msg: MsgReadShared, expect_msg: MsgReadShared, expect_state: LineI};
    r.freed_at = -1;
    r.first_msg = req.msg;
    r.expect_msg = req.msg;
    requests[req.line] = r;
  endfunction

  // Miss driver, fill taker and fill done, with the model's readiness check
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      miss_valid <= 1'b0;
      miss <= '0;
      fill_ready_draw <= 1'b0;
      fill_done_valid <= 1'b0;
      fill_done <= '0;
    end else begin
      fill_ready_draw <= ($urandom_range(99) < fill_ready_percent);
      fill_done_valid <= 1'b0;
      if (miss_valid && miss_ready) begin
        if (!requests.exists(miss.line)) begin
          new_request(miss);
          allocations++;
        end else begin
          merges++;
        end
        if (requests[miss.line].first_msg == MsgReadShared && miss.msg == MsgReadUnique &&
                 !requests[miss.line].inserted) begin
          requests[miss.line].expect_msg = MsgReadUnique;
        end
      end
      if (!(miss_valid && !miss_ready) && miss_queue.size() > 0 &&
          miss_queue[0].not_before <= cycle) begin
        miss_valid <= 1'b1;
        miss <= miss_queue.pop_front().req;
      end else if (miss_valid && miss_ready) begin
        miss_valid <= 1'b0;
      end
      for (int i = 0; i < done_delay_queue.size(); i++) done_delay_queue[i]--;
      if (done_delay_queue.size() > 0 && done_delay_queue[0] <= 0) begin
        void'(done_delay_queue.pop_front());
        fill_done_valid <= 1'b1;
        fill_done.mshr  <= done_index_queue.pop_front();
      end
    end
  end

  // A sleeping fill is tried again every sixth cycle, and the L2 reports it
  // asleep for one cycle after each try
  logic fill_blocked;

  assign fill_blocked = sleep_on && fill_valid && fill.line == sleep_line && !sleep_woken;
  assign fill_ready = fill_ready_draw && !fill_blocked;
  assign fill_sleeping = fill_blocked && sleep_phase == 0;

  always @(posedge clk) begin
    sleep_phase <= (sleep_phase == 5) ? 0 : sleep_phase + 1;
    if (rst_n && fill_sleeping) sleeps_reported++;
    if (rst_n && sleep_on && fill_valid && fill_ready && fill.line == wake_line) sleep_woken = 1'b1;
  end

  // Readiness from the model: a new line is taken while an MSHR is free
  function automatic int busy_count();
    int busy;
    busy = 0;
    foreach (requests[line]) begin
      if (requests[line].freed_at < 0 || requests[line].freed_at >= cycle) busy++;
    end
    return busy;
  endfunction

  always @(negedge clk) begin
    if (rst_n && miss_valid && !requests.exists(miss.line) && returns.size() == 0) begin
      if (busy_count() < NumMshrs && !miss_ready) fail("miss not accepted with an MSHR free");
      if (busy_count() >= NumMshrs && miss_ready) fail("miss accepted with every MSHR busy");
    end
    if (rst_n && miss_valid && miss_ready && returns.exists(miss.line) &&
        !requests.exists(miss.line) && return_open(miss.line))
      fail($sformatf("miss of line %h taken while its MSHR still returns the line", miss.line));
  end

  // Fill check against the model
  always @(negedge clk) begin
    if (rst_n && fill_valid && fill_ready) begin
      line_addr_t line;
      line = fill.line;
      if (!requests.exists(line)) begin
        fail($sformatf("fill for line %h with no request", line));
      end else begin
        request_t r;
        line_state_e want;
        r = requests[line];
        want = r.expect_state;
        if (r.error || r.timeout) want = LineI;
        else if (want == LineS && r.stale) want = LineI;
        if (!r.acked) fail($sformatf("fill for line %h before its ack", line));
        if (fill.state != want)
          fail($sformatf("line %h filled in %s, expected %s", line, fill.state.name(), want.name()
               ));
        if (fill.error != (r.error || r.timeout))
          fail($sformatf("line %h fill error %0b", line, fill.error));
        if (!fill.error && fill.grant != r.expect_grant)
          fail($sformatf("line %h grant %0b", line, fill.grant));
        if (!fill.error && !fill.grant && fill.data != r.expect_value)
          fail($sformatf("line %h filled with wrong data", line));
        if (r.filling) fail($sformatf("line %h filled twice", line));
        requests[line].filling  = 1'b1;
        fill_line_of[fill.mshr] = line;
        done_delay_queue.push_back($urandom_range(done_delay_max, done_delay_min));
        done_index_queue.push_back(fill.mshr);
      end
      fills_seen++;
    end
  end

  // Line returns: the notice of an error reply once its error fill is done,
  // so that the L2 has dropped any older copy before the home can grant the
  // line elsewhere, and the write-back or notice of a late reply
  bit notice_owed[line_addr_t];

  function automatic bit return_open(line_addr_t line);
    if (returns[line].unknown) return !returns[line].arrived;
    return !returns[line].sent_msg || returns[line].held || cycle <= returns[line].cover_end;
  endfunction

  function automatic void schedule_sent(line_addr_t line);
    sent_item_t item;
    item.due  = cycle + $urandom_range(sent_delay_max, sent_delay_min);
    item.line = line;
    sent_queue.push_back(item);
    returns[line].sent_msg = 1'b1;
    returns[line].held = 1'b1;
  endfunction

  always @(negedge clk) begin
    if (rst_n && send_valid && send_ready) begin
      line_addr_t line;
      line = send.hdr.line;
      if (send.hdr.source != Me) fail("line return with a foreign source");
      if (requests.exists(line) && requests[line].notice_due) begin
        fail($sformatf("notice for line %h before its error fill was done", line));
      end else if (notice_owed.exists(line)) begin
        line_return_t ret;
        if (send.hdr.msg != MsgEvictNotice || !send.hdr.error)
          fail($sformatf("line %h error reply returned without an error notice", line));
        notice_owed.delete(line);
        ret = '{default: 0, cover_end: -1, freed: -1};
        ret.arrived = 1'b1;
        ret.error = 1'b1;
        returns[line] = ret;
        schedule_sent(line);
      end else if (returns.exists(line) && returns[line].arrived && !returns[line].sent_msg &&
                   !returns[line].unknown) begin
        if (returns[line].error) begin
          if (send.hdr.msg != MsgEvictNotice || !send.hdr.error)
            fail($sformatf("line %h late error reply returned without an error notice", line));
        end else begin
          if (send.hdr.msg != MsgWriteBack || send.hdr.error || !send.hdr.dirty ||
              send.hdr.dest != home_id(line))
            fail($sformatf("line %h late reply not written back to its home", line));
          if (send_data != returns[line].value)
            fail($sformatf("line %h written back with other data than its late reply", line));
        end
        schedule_sent(line);
      end else begin
        fail($sformatf("unexpected %s for line %h", send.hdr.msg.name(), line));
      end
      notices_seen++;
    end
  end

  // The node's insert of a returned line, after a wait in its send queue
  always @(posedge clk) begin
    #1;
    sent_valid = 1'b0;
    if (rst_n && sent_queue.size() > 0 && sent_queue[0].due <= cycle) begin
      sent_item_t item;
      item = sent_queue.pop_front();
      sent_valid = 1'b1;
      sent_line = item.line;
      returns[item.line].held = 1'b0;
      returns[item.line].cover_end = cycle + Stages + 1;
    end
  end

  // An MSHR that the snoop unit would count as the line's owner (rule 5)
  function automatic bit owner_view(line_addr_t line);
    for (int i = 0; i < NumMshrs; i++) begin
      if (mshr_view[i].valid && mshr_view[i].line == line &&
          mshr_view[i].phase inside {MshrWon, MshrFilling} &&
          (mshr_view[i].msg inside {MsgReadUnique, MsgUpgrade} ||
           (mshr_view[i].msg == MsgReadShared && mshr_view[i].exclusive)))
        return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic bit line_held(line_addr_t line);
    for (int i = 0; i < NumMshrs; i++) if (mshr_view[i].valid && mshr_view[i].line == line) return 1'b1;
    return 1'b0;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      line_addr_t done[$];
      done.delete();
      foreach (returns[line]) begin
        if (return_open(line) && !owner_view(line))
          fail($sformatf("a probe to line %h would pass unnacked while the line is returned", line));
        if (returns[line].unknown && returns[line].arrived &&
            cycle > returns[line].arrived_at + 4) begin
          if (!requests.exists(line) && line_held(line))
            fail($sformatf("MSHR of line %h not freed after a late reply that granted nothing",
                           line));
          done.push_back(line);
        end
        if (returns[line].sent_msg && !return_open(line) && cycle > returns[line].cover_end + 4) begin
          if (!requests.exists(line) && line_held(line))
            fail($sformatf("MSHR of line %h not freed after its line return", line));
          done.push_back(line);
        end
      end
      foreach (done[i]) begin
        returns.delete(done[i]);
        returns_done++;
      end
    end
  end

  task automatic wait_returns(int limit = 20000);
    int start;
    bit open;
    start = cycle;
    do begin
      @(posedge clk);
      open = 1'b0;
      foreach (returns[line]) if (!returns[line].lost) open = 1'b1;
    end while (open && cycle - start < limit);
    if (open) fail("a line return never finished");
  endtask

  // Fill done retires the request; done carries its reissues
  line_addr_t done_lines[$];

  always @(negedge clk) begin
    if (rst_n && events.done) begin
      if (done_lines.size() == 0) fail("done event without a fill done");
      else begin
        line_addr_t line;
        line = done_lines.pop_front();
        if (events.done_reissues != RetryCountWidth'(requests[line].nacks))
          fail($sformatf(
               "line %h done after %0d reissues, expected %0d",
               line,
               events.done_reissues,
               requests[line].nacks
               ));
        requests.delete(line);
      end
      done_seen++;
    end
    if (rst_n && fill_done_valid) begin
      line_addr_t line;
      line = fill_line_of[fill_done.mshr];
      if (!requests.exists(line) || !requests[line].filling) fail("fill done without a fill");
      else begin
        requests[line].freed_at = cycle;
        if (returns.exists(line) && returns[line].late) returns[line].freed = cycle;
        done_lines.push_back(line);
        if (requests[line].notice_due) notice_owed[line] = 1'b1;
        requests[line].notice_due = 1'b0;
      end
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      if (events.nack_received) nacks_seen++;
      if (events.bad_response) bad_seen++;
      if (events.unmatched_block) unmatched_seen++;
      if (events.fill_timeout) timeout_seen++;
      if (events.c2c_fill) c2c_seen++;
      if (events.reissue) reissue_seen++;
    end
  end

  // The registered header repeats the checked insert header a cycle later
  logic inserted;
  slot_hdr_t inserted_hdr;

  always @(negedge clk) begin
    if (!rst_n) begin
      inserted = 1'b0;
    end else begin
      if (inserted && insert_hdr != inserted_hdr)
        fail("registered insert header differs from the inserted one");
      inserted = cmd.insert;
      inserted_hdr = cmd.insert_hdr;
    end
  end

  // Ring step: the command is checked against the slot rules before the edge
  // and applied just after it, then the remote agents act and every slot moves
  stop_cmd_t cmd_snap;
  logic take_snap;

  always @(posedge clk) begin
    #1;
    if (rst_n) begin
      apply_cmd();
      remote_agents();
      rotate();
    end
  end

  always @(negedge clk) begin
    if (rst_n) begin
      slot_hdr_t h;
      h = ring_hdr[0];

      // Own probe coming back must be removed, and only that
      if (h.valid && is_probe_kind(h.kind) && h.source == Me && h.msg != MsgEvictNotice) begin
        if (ring_age[0] != Stages) fail($sformatf("own probe seen after %0d cycles", ring_age[0]));
        if (!cmd.remove) fail("own probe not removed after one loop");
      end else if (cmd.remove && is_probe_kind(h.kind)) begin
        fail("removed a probe slot that is not a returning own probe");
      end

      // Response read and clear
      if (cmd.resp_write && (!is_probe_kind(h.kind) || cmd.resp != RespNone))
        fail("bad response write");
      if (cmd.resp_write && !trail_expected[0])
        fail("response cleared in a slot that trails no own probe");
      if (!cmd.resp_write && trail_expected[0]) fail("response of an own probe not read");
      if (cmd.resp_write && trail_expected[0]) read_response();

      // Insertion
      if (cmd.insert) check_insert(h);
      else if (is_probe_kind(h.kind) && !h.valid && h.reserved && h.reserved_for == Me) begin
        reserved_left[h.kind==SlotProbeOdd]++;
        if (!escalation_open(h.kind == SlotProbeOdd) && starving_run < 2) begin
          foreach (requests[line]) begin
            if (line[0] == (h.kind == SlotProbeOdd) && requests[line].must_escalate &&
                !requests[line].on_ring && !requests[line].acked && requests[line].freed_at < 0)
              steady_skips++;
          end
        end
      end

      // Blocks addressed here
      if (h.valid && h.kind == SlotBlock && h.msg == MsgDataReply && h.dest == Me) check_block(h);
      else if (take || (cmd.remove && h.kind == SlotBlock))
        fail("take or remove of a block not addressed here");
      cmd_snap = cmd;
      take_snap = take;
      starving_run = cmd.starving ? starving_run + 1 : 0;
    end else begin
      cmd_snap  = StopCmdIdle;
      take_snap = 1'b0;
    end
  end



  // The model's escalation of one parity: sent once and not yet acked
  function automatic bit escalation_open(bit parity);
    line_addr_t last;
    last = last_escalated_line[parity];
    return last_escalated_valid[parity] && requests.exists(
        last
    ) && requests[last].must_escalate && !requests[last].acked && requests[last].freed_at < 0;
  endfunction

  function automatic void check_insert(slot_hdr_t h);
    slot_hdr_t  ins;
    line_addr_t line;
    ins  = cmd.insert_hdr;
    line = ins.line;
    if (!is_probe_kind(h.kind) || h.valid) fail("insert into a full slot or a block slot");
    if (h.kind != (line[0] ? SlotProbeOdd : SlotProbeEven))
      fail("probe in a slot of the wrong parity");
    if (h.reserved && h.reserved_for != Me) fail("insert into a slot reserved for another stop");
    if (ins.escalated && !(h.reserved && h.reserved_for == Me))
      fail("escalated probe outside a reserved slot");
    if (ins.source != Me) fail("probe with a foreign source");
    if (mshr_window[mshr_index_t'(ins.tag)]) fail("probe inserted while its own window is open");
    if (!requests.exists(line)) begin
      fail($sformatf("probe for line %h with no request", line));
    end else begin
      if (requests[line].on_ring) fail($sformatf("second probe for line %h on the ring", line));
      if (requests[line].acked) fail($sformatf("probe for line %h after its ack", line));
      if (ins.msg != requests[line].expect_msg)
        fail($sformatf(
             "line %h probe %s, expected %s", line, ins.msg.name(), requests[line].expect_msg.name()
             ));
      if (requests[line].must_escalate && !ins.escalated)
        fail($sformatf("line %h reissued past the retry limit without escalation", line));
      if (!requests[line].must_escalate && ins.escalated)
        fail($sformatf("line %h escalated before the retry limit", line));
      if (probe_seen_valid && probe_seen.line == line && ins.msg == MsgUpgrade)
        fail("Upgrade inserted in the commit cycle of an invalidating probe");
      // A held request keeps the reserved slot of its parity until it is
      // acked, even while its own window holds it back, so no other held
      // request goes out meanwhile. A starving notice of the node comes
      // before a new escalation and before any normal request.
      if (h.reserved && !ins.escalated && (notice_starving[line[0]] || escalation_open(line[0])))
        fail($sformatf(
             "line %h sent in a reserved slot kept for %s",
             line,
             notice_starving[line[0]] ? "a starving notice" : "an escalated request"
             ));
      if (ins.escalated) begin
        line_addr_t last;
        last = last_escalated_line[line[0]];
        if (escalation_open(line[0]) && last != line) begin
          fail($sformatf(
               "held line %h sent in the reserved slot while held line %h waits", line, last));
        end
        if (!escalation_open(line[0]) && notice_starving[line[0]])
          fail($sformatf("held line %h escalated ahead of a starving notice", line));
        // A new escalation waits until the request rides a slot that the
        // master's next decision sees, two cycles with the command register,
        // so the grant stays for its later passes
        if (!escalation_open(line[0]) && starving_run < 2)
          fail($sformatf(
               "held line %h escalated after only %0d cycles of starvation request",
               line,
               starving_run
               ));
        escalated_streak = last_escalated_valid[line[0]] && last == line ? escalated_streak + 1 : 1;
        if (escalated_streak > most_escalated_streak) most_escalated_streak = escalated_streak;
        last_escalated_valid[line[0]] = 1'b1;
        last_escalated_line[line[0]]  = line;
      end
      requests[line].index = int'(mshr_index_t'(ins.tag));
      requests[line].tag = ins.tag;
      requests[line].on_ring = 1'b1;
      requests[line].inserted = 1'b1;
      requests[line].inserts++;
      requests[line].insert_cycle = cycle;
      requests[line].bypassed = 0;
      // Issue order is round robin, so a waiting request of the same parity
      // is passed over at most once by each other MSHR
      if (!ins.escalated) begin
        foreach (requests[other]) begin
          if (other != line && other[0] == line[0] && !requests[other].on_ring &&
              !requests[other].acked && !requests[other].must_escalate &&
              requests[other].freed_at < 0 && !requests[other].filling) begin
            requests[other].bypassed++;
            if (requests[other].bypassed > most_bypassed) most_bypassed = requests[other].bypassed;
            if (requests[other].bypassed > NumMshrs - 1)
              fail($sformatf("line %h passed over %0d times", other, requests[other].bypassed));
          end
        end
      end
    end
  endfunction

  // Replies that granted nothing, by MSHR. From the second cycle after the
  // reply is taken, which is before the snoop unit decides on any probe that
  // passes behind it, the MSHR must not look like the line's owner, until
  // it frees.
  int voided_at[int];
  line_addr_t voided_line[int];
  int voided_seen;

  function automatic void mark_voided(slot_hdr_t h);
    int index;
    index = int'(mshr_index_t'(h.tag));
    voided_at[index] = cycle;
    voided_line[index] = h.line;
    voided_seen++;
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      int done[$];
      done.delete();
      foreach (voided_at[index]) begin
        if (cycle > voided_at[index] &&
            (!mshr_view[index].valid || mshr_view[index].line != voided_line[index])) begin
          done.push_back(index);
        end else if (cycle >= voided_at[index] + 2 && owner_view(voided_line[index])) begin
          fail($sformatf("line %h still owned by MSHR %0d after a reply that granted nothing",
                         voided_line[index], index));
          done.push_back(index);
        end
      end
      foreach (done[i]) begin
        voided_at.delete(done[i]);
        voided_line.delete(done[i]);
      end
    end
  end

  function automatic void check_block(slot_hdr_t h);
    bit matched;
    // A late reply stays on the ring while its error fill is with the L2
    // and is taken once the core has it
    if (returns.exists(h.line) && returns[h.line].late && !returns[h.line].arrived &&
        h.tag == returns[h.line].tag && !(h.update_home && h.requester_taken)) begin
      if (returns[h.line].freed >= 0 && returns[h.line].freed < cycle) begin
        if (!cmd.remove || take) fail($sformatf("line %h late reply not taken", h.line));
        returns[h.line].arrived = 1'b1;
        returns[h.line].arrived_at = cycle;
        if (h.error != returns[h.line].error) fail($sformatf("line %h late reply error", h.line));
        if (returns[h.line].unknown) mark_voided(h);
        // The slow owner has answered, so later requests are served at once
        world[h.line].reply_late = 1'b0;
        world[h.line].reply_error = 1'b0;
        world[h.line].unknown = 1'b0;
        world[h.line].reply_delay = 0;
      end else if (take || cmd.remove) begin
        fail($sformatf("line %h late reply taken before its error fill was done", h.line));
      end
      return;
    end
    matched = requests.exists(h.line) && requests[h.line].acked && !requests[h.line].timeout &&
        !requests[h.line].filling && !(h.update_home && h.requester_taken);
    if (h.update_home && h.requester_taken) begin
      if (take || cmd.remove) fail("block taken twice by the requester");
      return;
    end
    if ((!h.update_home || h.home_taken) && !cmd.remove)
      fail($sformatf("line %h reply not removed by its last taker", h.line));
    if (h.update_home && !h.home_taken && (!take || cmd.remove))
      fail($sformatf("line %h reply not taken for the home", h.line));
    if (matched) begin
      if (h.error) requests[h.line].error = 1'b1;
      if (h.error && h.keep_shared) mark_voided(h);
      if (h.source < stop_id_t'(HomeStopBase)) expect_c2c++;
    end else begin
      expect_unmatched++;
    end
  endfunction

  function automatic void apply_cmd();
    // The slot three stages upstream of the own probe trails it
    if (ring_hdr[0].valid && is_probe_kind(
            ring_hdr[0].kind
        ) && ring_hdr[0].source == Me && ring_hdr[0].msg != MsgEvictNotice) begin
      trail_expected[Stages-3] = 1'b1;
      trail_msg[Stages-3] = ring_hdr[0].msg;
      trail_line[Stages-3] = ring_hdr[0].line;
    end
    if (cmd_snap.remove) ring_hdr[0].valid = 1'b0;
    if (cmd_snap.resp_write && is_probe_kind(ring_hdr[0].kind)) ring_hdr[0].resp = cmd_snap.resp;
    if (cmd_snap.resp_write) trail_expected[0] = 1'b0;
    if (take_snap) ring_hdr[0].requester_taken = 1'b1;
    if (cmd_snap.starving || notice_starving != '0) begin
      ring_hdr[0].starving[Me] = 1'b1;
    end
    if (cmd_snap.insert && !ring_hdr[0].valid && is_probe_kind(ring_hdr[0].kind)) begin
      slot_hdr_t ins;
      ins = cmd_snap.insert_hdr;
      ring_hdr[0].valid = 1'b1;
      ring_hdr[0].msg = ins.msg;
      ring_hdr[0].line = ins.line;
      ring_hdr[0].source = ins.source;
      ring_hdr[0].tag = ins.tag;
      ring_hdr[0].escalated = ins.escalated;
      ring_age[0] = 0;
    end
  endfunction

  // Response of a returned own probe, as the model reads it
  function automatic void read_response();
    probe_resp_t r;
    line_addr_t  line;
    r = ring_hdr[0].resp;
    line = trail_line[0];
    if (requests.exists(line)) begin
      requests[line].on_ring = 1'b0;
      if (r.ack && !r.nack) begin
        predict_fill(line, r, trail_msg[0]);
      end else begin
        requests[line].nacks++;
        expect_reissues++;
        if (r.ack == r.nack) expect_bad++;
        if (requests[line].expect_msg == MsgUpgrade) requests[line].expect_msg = MsgReadUnique;
        if (requests[line].nacks >= int'(rt_cfg.retry_limit)) requests[line].must_escalate = 1'b1;
      end
    end
  endfunction

  function automatic void remote_agents();
    // Owners answer probes of this stop as they pass
    for (int s = 1; s < Stages; s++) begin
      slot_hdr_t h;
      h = ring_hdr[s];
      if (h.valid && is_probe_kind(h.kind) && h.source == Me && world.exists(h.line)) begin
        int stage;
        stage = world[h.line].owner_node ? OwnerStage : home_stage(h.line);
        if (s == stage) owner_answer(h.line, h, s);
      end
    end

    // Responses land in the trailing slot
    for (int i = resp_queue.size() - 1; i >= 0; i--) begin
      if (resp_queue[i].due == cycle) begin
        int s;
        s = resp_queue[i].stage;
        if (ring_hdr[s].resp == RespNone) ring_hdr[s].resp = resp_queue[i].resp;
        resp_queue.delete(i);
      end
    end

    // Replies wait for an empty, unreserved block slot at their sender
    for (int i = 0; i < block_queue.size(); i++) begin
      int s;
      s = block_queue[i].stage;
      if (block_queue[i].due <= cycle && ring_hdr[s].kind == SlotBlock && !ring_hdr[s].valid &&
          !ring_hdr[s].reserved) begin
        ring_hdr[s].valid = 1'b1;
        ring_hdr[s].msg = block_queue[i].hdr.msg;
        ring_hdr[s].line = block_queue[i].hdr.line;
        ring_hdr[s].source = block_queue[i].hdr.source;
        ring_hdr[s].tag = block_queue[i].hdr.tag;
        ring_hdr[s].dest = block_queue[i].hdr.dest;
        ring_hdr[s].update_home = block_queue[i].hdr.update_home;
        ring_hdr[s].dirty = block_queue[i].hdr.dirty;
        ring_hdr[s].exclusive = block_queue[i].hdr.exclusive;
        ring_hdr[s].error = block_queue[i].hdr.error;
        ring_hdr[s].keep_shared = block_queue[i].hdr.keep_shared;
        ring_hdr[s].requester_taken = 1'b0;
        ring_hdr[s].home_taken = 1'b0;
        ring_data[s] = block_queue[i].data;
        block_queue.delete(i);
        break;
      end
    end

    // Homes take their copy of dirty replies, the last taker removes
    for (int s = 1; s < Stages; s++) begin
      slot_hdr_t h;
      h = ring_hdr[s];
      if (h.valid && h.kind == SlotBlock && h.msg == MsgDataReply && h.update_home &&
          s == home_stage(
              h.line
          ) && !h.home_taken) begin
        if (h.requester_taken) ring_hdr[s].valid = 1'b0;
        else ring_hdr[s].home_taken = 1'b1;
      end
    end

    // Fillers of the blocked parities belong to another stop
    if (ring_hdr[FillerDropStage].valid && ring_hdr[FillerDropStage].source == Other &&
        ring_hdr[FillerDropStage].msg == MsgReadOnce) begin
      ring_hdr[FillerDropStage].valid = 1'b0;
    end

    // Master: starvation grant and reserved frames, and the fillers
    master_step();
  endfunction

  function automatic void master_step();
    slot_hdr_t h;
    h = ring_hdr[MasterStage];
    if (h.starving[Me]) starving_seen_loop = 1'b1;
    ring_hdr[MasterStage].starving = '0;
    if (h.kind == SlotBlock && h.frame == frame_t'(Cfg.num_frames - 1)) begin
      grant_on = starving_seen_loop && !grant_withheld;
      starving_seen_loop = 1'b0;
    end
    ring_hdr[MasterStage].reserved = 1'b0;
    ring_hdr[MasterStage].reserved_for = '0;
    if (h.frame == frame_t'(reserve_frame) && (grant_on || reserve_other)) begin
      ring_hdr[MasterStage].reserved = 1'b1;
      ring_hdr[MasterStage].reserved_for = grant_on ? Me : Other;
    end
    if (is_probe_kind(
            h.kind
        ) && !h.valid && block_parity[h.kind==SlotProbeOdd] && !ring_hdr[MasterStage].reserved &&
            int'(h.frame) != open_frame) begin
      ring_hdr[MasterStage].valid = 1'b1;
      ring_hdr[MasterStage].msg = MsgReadOnce;
      ring_hdr[MasterStage].source = Other;
      ring_hdr[MasterStage].line = '0;
    end
    // Injected blocks enter at the master
    if (inject_queue.size() > 0 && h.kind == SlotBlock && !h.valid && inject_queue[0].due <= cycle) begin
      pending_block_t b;
      b = inject_queue.pop_front();
      ring_hdr[MasterStage].valid = 1'b1;
      ring_hdr[MasterStage].msg = b.hdr.msg;
      ring_hdr[MasterStage].line = b.hdr.line;
      ring_hdr[MasterStage].source = b.hdr.source;
      ring_hdr[MasterStage].tag = b.hdr.tag;
      ring_hdr[MasterStage].dest = b.hdr.dest;
      ring_hdr[MasterStage].update_home = b.hdr.update_home;
      ring_hdr[MasterStage].requester_taken = 1'b0;
      ring_hdr[MasterStage].home_taken = 1'b0;
      ring_data[MasterStage] = b.data;
    end
  endfunction

  function automatic void rotate();
    slot_hdr_t last_hdr;
    line_data_t last_data;
    int last_age;
    bit last_trail;
    msg_e last_msg;
    line_addr_t last_line;
    last_hdr   = ring_hdr[Stages-1];
    last_data  = ring_data[Stages-1];
    last_age   = ring_age[Stages-1];
    last_trail = trail_expected[Stages-1];
    last_msg   = trail_msg[Stages-1];
    last_line  = trail_line[Stages-1];
    for (int s = Stages - 1; s > 0; s--) begin
      ring_hdr[s] = ring_hdr[s-1];
      ring_data[s] = ring_data[s-1];
      ring_age[s] = ring_age[s-1] + 1;
      trail_expected[s] = trail_expected[s-1];
      trail_msg[s] = trail_msg[s-1];
      trail_line[s] = trail_line[s-1];
    end
    ring_hdr[0] = last_hdr;
    ring_data[0] = last_data;
    ring_age[0] = last_age + 1;
    trail_expected[0] = last_trail;
    trail_msg[0] = last_msg;
    trail_line[0] = last_line;
  endfunction

  task automatic clear_ring();
    for (int s = 0; s < Stages; s++) begin
      ring_hdr[s] = '0;
      ring_hdr[s].kind = slot_kind_e'(s % 3);
      ring_hdr[s].frame = frame_t'(s / 3);
      ring_hdr[s].ring_ready = 1'b1;
      ring_data[s] = '0;
      ring_age[s] = 0;
      trail_expected[s] = 1'b0;
    end
    resp_queue.delete();
    block_queue.delete();
    inject_queue.delete();
    requests.delete();
    miss_queue.delete();
    done_delay_queue.delete();
    done_index_queue.delete();
    done_lines.delete();
    notice_owed.delete();
    returns.delete();
    sent_queue.delete();
    grant_on = 1'b0;
    starving_seen_loop = 1'b0;
  endtask

  // Foreign invalidating probe passing the node, as the snoop unit reports it
  task automatic foreign_probe(line_addr_t line, msg_e msg, bit nacked);
    @(posedge clk);
    #1;
    probe_seen_valid = 1'b1;
    probe_seen = '{line: line, msg: msg, source: Other, nacked: nacked};
    @(posedge clk);
    if (!nacked && requests.exists(line)) begin
      if (!requests[line].inserted && requests[line].expect_msg == MsgUpgrade)
        requests[line].expect_msg = MsgReadUnique;
      if (requests[line].inserted && !requests[line].filling) requests[line].stale = 1'b1;
    end
    #1;
    probe_seen_valid = 1'b0;
  endtask

  task automatic wait_idle(int limit = 20000);
    int start;
    start = cycle;
    while ((requests.size() > 0 || miss_queue.size() > 0 || miss_valid) && cycle - start < limit) begin
      @(posedge clk);
    end
    repeat (40) @(posedge clk);
    if (requests.size() > 0) fail($sformatf("%0d requests never completed", requests.size()));
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  // Watchdog
  int max_cycles;

  always @(posedge clk) begin
    if (cycle > max_cycles) $fatal(1, "watchdog: %0d cycles", cycle);
  end

  // Tests
  function automatic line_addr_t line_of(int n, bit parity, bit home);
    return line_addr_t'({n[15:0], home, parity});
  endfunction

  task automatic test_primary();
    line_addr_t a = line_of(1, 0, 0);
    line_addr_t b = line_of(2, 1, 1);
    line_addr_t c = line_of(3, 0, 1);
    line_addr_t d = line_of(4, 1, 0);
    line_addr_t e = line_of(5, 0, 0);
    line_addr_t f = line_of(6, 1, 1);
    set_world(a);
    set_world(b, 0, 1);
    set_world(c, 1);
    set_world(d);
    set_world(e, 1);
    set_world(f);
    queue_miss(MsgReadShared, a);
    queue_miss(MsgReadShared, b);
    queue_miss(MsgReadShared, c);
    queue_miss(MsgReadUnique, d);
    queue_miss(MsgUpgrade, e);
    queue_miss(MsgUpgrade, f);
    wait_idle();
    queue_miss(MsgFlushLine, a);
    wait_idle();
  endtask

  task automatic test_merge();
    line_addr_t a = line_of(7, 1, 0);
    line_addr_t b = line_of(8, 0, 1);
    set_world(a, 0, 0, 1, 0, 0, 30);
    set_world(b);
    queue_miss(MsgReadShared, a);
    queue_miss(MsgReadShared, a);
    queue_miss(MsgReadUnique, a);
    queue_miss(MsgReadShared, b);
    queue_miss(MsgReadShared, b, 5);
    queue_miss(MsgReadShared, b, 40);
    wait_idle();
    if (merges < 3) fail($sformatf("only %0d misses merged", merges));
  endtask

  task automatic test_all_busy();
    for (int n = 0; n < NumMshrs + 4; n++) begin
      set_world(line_of(20 + n, n[0], n[1]), n[2], 0, 0, 0, 0, 80);
      queue_miss(n[0] ? MsgReadUnique : MsgReadShared, line_of(20 + n, n[0], n[1]));
    end
    queue_miss(MsgReadShared, line_of(20, 0, 0));
    wait_idle();
  endtask

  task automatic test_nack();
    line_addr_t a = line_of(40, 0, 0);
    line_addr_t b = line_of(41, 1, 1);
    set_world(a, 0, 0, 3);
    set_world(b, 1, 0, 2, 1);
    queue_miss(MsgReadShared, a);
    queue_miss(MsgReadUnique, b);
    wait_idle();
  endtask

  task automatic test_upgrade_nack();
    line_addr_t a = line_of(42, 1, 0);
    line_addr_t b = line_of(43, 0, 1);
    set_world(a, 0, 1, 1);
    set_world(b, 1, 0, 2);
    queue_miss(MsgUpgrade, a);
    queue_miss(MsgUpgrade, b);
    wait_idle();
  endtask

  task automatic test_upgrade_convert();
    line_addr_t a = line_of(44, 0, 0);
    line_addr_t b = line_of(45, 0, 1);
    set_world(a, 0, 1);
    set_world(b, 0, 1);
    block_parity[0] = 1'b1;
    queue_miss(MsgUpgrade, a);
    queue_miss(MsgUpgrade, b);
    repeat (20) @(posedge clk);
    foreign_probe(a, MsgReadUnique, 1'b0);
    foreign_probe(b, MsgReadUnique, 1'b1);
    repeat (6) @(posedge clk);
    block_parity[0] = 1'b0;
    wait_idle();
  endtask

  task automatic test_stale();
    line_addr_t a = line_of(46, 1, 0);
    line_addr_t b = line_of(47, 0, 1);
    line_addr_t c = line_of(48, 1, 1);
    set_world(a, 0, 1);
    set_world(b, 0, 1);
    set_world(c, 0, 0);
    queue_miss(MsgReadShared, a);
    queue_miss(MsgReadShared, b);
    queue_miss(MsgReadShared, c);
    while (!(requests.exists(
        a
    ) && requests[a].on_ring && requests.exists(
        b
    ) && requests[b].on_ring && requests.exists(
        c
    ) && requests[c].on_ring))
      @(posedge clk);
    foreign_probe(a, MsgReadUnique, 1'b0);
    foreign_probe(b, MsgUpgrade, 1'b1);
    foreign_probe(c, MsgWriteFull, 1'b0);
    wait_idle();
  endtask

  task automatic test_delivery();
    line_addr_t a = line_of(50, 0, 0);
    line_addr_t b = line_of(51, 1, 1);
    set_world(a, 1);
    set_world(b, 1);
    queue_miss(MsgReadShared, a);
    queue_miss(MsgReadShared, b);
    wait_idle();
  endtask

  task automatic test_escalate();
    line_addr_t a = line_of(52, 0, 0);
    line_addr_t b = line_of(53, 1, 1);
    rt_cfg.retry_limit = 3;
    reserve_other = 1'b1;
    set_world(a, 0, 0, 4);
    set_world(b, 1, 0, 1);
    queue_miss(MsgReadShared, a);
    queue_miss(MsgUpgrade, b);
    wait_idle();
    // Waiting for a free slot of one parity also asks for the grant
    reserve_other   = 1'b0;
    block_parity[1] = 1'b1;
    set_world(line_of(54, 1, 0));
    queue_miss(MsgReadShared, line_of(54, 1, 0));
    wait_idle();
    block_parity[1] = 1'b0;
  endtask

  task automatic test_timeout();
    line_addr_t a = line_of(55, 0, 0);
    line_addr_t b = line_of(56, 1, 1);
    pending_block_t late;
    rt_cfg.fill_timeout = 16'd200;
    set_world(a, 0, 0, 0, 0, 1);
    set_world(b, 1, 0, 0, 0, 1);
    queue_miss(MsgReadUnique, a);
    queue_miss(MsgReadShared, b);
    expect_timeouts = 2;
    expect_notices  = 0;
    wait_idle();
    // The owner whose reply was lost keeps the line, and a reply of an
    // older generation that finally turns up matches nothing
    late.hdr = '0;
    late.hdr.msg = MsgDataReply;
    late.hdr.line = a;
    late.hdr.dest = Me;
    late.hdr.source = home_id(a);
    late.hdr.tag = '0;
    late.data = '0;
    late.due = cycle;
    inject_queue.push_back(late);
    repeat (3 * Stages) @(posedge clk);
    if (!owner_view(a)) fail("owner whose reply was lost gave its line up");
  endtask

  // Owners whose replies come after the fill timeout: the core gets an
  // error, the reply is taken once the error fill is done and written back,
  // or returned with an error notice if it carries an error, and the MSHR
  // nacks meanwhile. A later read of the line waits for the MSHR.
  task automatic test_late_reply();
    line_addr_t a = line_of(800, 0, 0);
    line_addr_t b = line_of(801, 1, 1);
    line_addr_t c = line_of(802, 0, 1);
    rt_cfg.fill_timeout = 16'd200;
    sent_delay_min = 1;
    sent_delay_max = 40;
    set_world(a, 1, 0, 0, 0, 0, 600);
    set_world(b, 0, 0, 0, 0, 0, 400);
    set_world(c, 1, 0, 0, 0, 0, 500);
    world[a].reply_late = 1'b1;
    world[b].reply_late = 1'b1;
    world[c].reply_late = 1'b1;
    world[c].reply_error = 1'b1;
    queue_miss(MsgReadUnique, a);
    queue_miss(MsgReadShared, b);
    queue_miss(MsgReadUnique, c);
    queue_miss(MsgReadShared, a, cycle + 350);
    expect_timeouts = 3;
    expect_notices  = 3;
    wait_idle();
    wait_returns();
    wait_idle();
    if (returns_done != 3) fail($sformatf("%0d line returns finished, expected 3", returns_done));
  endtask

  // Owners whose replies carry an error return the line with a notice, and
  // keep nacking until the notice has left the node and a window has passed
  task automatic test_error_cover();
    line_addr_t a = line_of(810, 0, 0);
    line_addr_t b = line_of(811, 1, 0);
    sent_delay_min = 20;
    sent_delay_max = 40;
    set_world(a);
    set_world(b);
    world[a].reply_error = 1'b1;
    world[b].reply_error = 1'b1;
    queue_miss(MsgReadUnique, a);
    queue_miss(MsgReadShared, b);
    expect_notices = 2;
    wait_idle();
    wait_returns();
    if (returns_done != 2) fail($sformatf("%0d line returns finished, expected 2", returns_done));
  endtask

  // A read that misses after an unnacked invalidating probe passed a
  // Read-Only MSHR of its line does not share that MSHR's fill
  task automatic test_stale_merge();
    for (int n = 0; n < 4; n++) begin
      line_addr_t line = line_of(820 + n, n[0], n[1]);
      int merges_before;
      int allocations_before;
      set_world(line, 0, 1, 0, 0, 0, 80);
      queue_miss(MsgReadShared, line);
      while (!(requests.exists(line) && (n < 2 ? requests[line].acked : requests[line].on_ring)))
        @(posedge clk);
      foreign_probe(line, MsgReadUnique, 1'b0);
      world[line].value = random_line_data();
      merges_before = merges;
      allocations_before = allocations;
      queue_miss(n[0] ? MsgReadUnique : MsgReadShared, line, cycle + 2);
      wait_idle();
      if (merges != merges_before)
        fail($sformatf("miss of line %h merged into a stale Read-Only fill", line));
      if (allocations != allocations_before + 1)
        fail($sformatf("miss of line %h after a stale fill not sent on its own", line));
    end
  endtask

  // Data replies with an error: the exclusive requests return the line with
  // a notice after their error fill is done, the S read does not
  task automatic test_error_reply();
    line_addr_t a = line_of(57, 0, 0);
    line_addr_t b = line_of(58, 1, 1);
    line_addr_t c = line_of(59, 0, 0);
    set_world(a);
    set_world(b);
    set_world(c, 0, 1);
    world[a].reply_error = 1'b1;
    world[b].reply_error = 1'b1;
    world[c].reply_error = 1'b1;
    queue_miss(MsgReadUnique, a);
    queue_miss(MsgReadShared, b);
    queue_miss(MsgReadShared, c);
    expect_notices = 2;
    wait_idle();
  endtask

  // Replies for lines whose state the home could not read carry error and
  // keep_shared and grant nothing. A ReadUnique and an Upgrade end with an
  // error fill and no notice, and their MSHRs free. Once the home reads the
  // lines well again, new requests to them go out on their own.
  task automatic test_unknown_reply();
    line_addr_t a = line_of(830, 0, 0);
    line_addr_t b = line_of(831, 1, 1);
    int allocations_before;
    set_world(a);
    set_world(b, 0, 1);
    world[a].unknown = 1'b1;
    world[b].unknown = 1'b1;
    queue_miss(MsgReadUnique, a);
    queue_miss(MsgUpgrade, b);
    wait_idle();
    if (voided_seen != 2) fail($sformatf("%0d unknown-line replies taken, expected 2", voided_seen));
    world[a].unknown = 1'b0;
    world[b].unknown = 1'b0;
    allocations_before = allocations;
    queue_miss(MsgReadUnique, a);
    queue_miss(MsgReadShared, b);
    wait_idle();
    if (allocations != allocations_before + 2)
      fail("requests after the unknown-line replies not sent on their own");
  endtask

  // The same replies after the fill timeout. The MSHR keeps nacking until
  // the reply comes, then frees with no notice or write-back, and a read
  // waiting for the line goes out.
  task automatic test_unknown_late();
    line_addr_t a = line_of(840, 0, 0);
    line_addr_t b = line_of(841, 1, 1);
    rt_cfg.fill_timeout = 16'd200;
    set_world(a, 0, 0, 0, 0, 0, 400);
    set_world(b, 0, 1, 0, 0, 0, 500);
    foreach (world[line]) begin
      world[line].reply_late = 1'b1;
      world[line].reply_error = 1'b1;
      world[line].unknown = 1'b1;
    end
    queue_miss(MsgReadUnique, a);
    queue_miss(MsgUpgrade, b);
    queue_miss(MsgReadShared, a, cycle + 300);
    queue_miss(MsgReadUnique, b, cycle + 300);
    expect_timeouts = 2;
    wait_idle();
    wait_returns();
    wait_idle();
    if (returns_done != 2) fail($sformatf("%0d late replies finished, expected 2", returns_done));
    if (voided_seen != 2) fail($sformatf("%0d unknown-line replies taken, expected 2", voided_seen));
  endtask

  // An error reply without keep_shared after a ReadUnique still returns the
  // line with exactly one error notice
  task automatic test_unknown_control();
    line_addr_t a = line_of(850, 0, 0);
    set_world(a);
    world[a].reply_error = 1'b1;
    queue_miss(MsgReadUnique, a);
    expect_notices = 1;
    wait_idle();
    wait_returns();
    if (returns_done != 1) fail($sformatf("%0d line returns finished, expected 1", returns_done));
    if (voided_seen != 0) fail("an error reply without keep_shared taken as granting nothing");
  endtask

  task automatic test_unmatched();
    pending_block_t b;
    for (int n = 0; n < 3; n++) begin
      b.hdr = '0;
      b.hdr.msg = MsgDataReply;
      b.hdr.line = line_of(60 + n, n[0], 0);
      b.hdr.dest = Me;
      b.hdr.source = OwnerNode;
      b.hdr.tag = tag_t'(n);
      b.hdr.update_home = n == 2;
      b.data = random_line_data();
      b.due = cycle + 10 * n;
      inject_queue.push_back(b);
    end
    repeat (4 * Stages) @(posedge clk);
    set_world(line_of(63, 1, 1));
    queue_miss(MsgReadShared, line_of(63, 1, 1));
    wait_idle();
  endtask

  task automatic random_traffic(int count);
    for (int n = 0; n < count; n++) begin
      line_addr_t line;
      int pick;
      pick = $urandom_range(5);
      line = line_of(100 + n, $urandom_range(1), $urandom_range(1));
      set_world(line, $urandom_range(2) == 0, $urandom_range(1), $urandom_range(3
                ) == 0 ? $urandom_range(3) : 0, $urandom_range(7) == 0, 0, $urandom_range(20));
      queue_miss(pick < 3 ? MsgReadShared : pick < 5 ? MsgReadUnique : MsgUpgrade, line,
                 cycle + $urandom_range(n * 6));
      if ($urandom_range(3) == 0) queue_miss(MsgReadShared, line, cycle + $urandom_range(n * 6));
    end
  endtask

  task automatic test_reset_mid();
    random_traffic(20);
    repeat ($urandom_range(150, 60)) @(posedge clk);
    #2;
    rst_n = 1'b0;
    clear_ring();
    probe_seen_valid = 1'b0;
    repeat (3) @(posedge clk);
    #2;
    fills_seen = 0;
    done_seen = 0;
    bad_seen = 0;
    expect_bad = 0;
    unmatched_seen = 0;
    expect_unmatched = 0;
    c2c_seen = 0;
    expect_c2c = 0;
    reissue_seen = 0;
    expect_reissues = 0;
    nacks_seen = 0;
    allocations = 0;
    merges = 0;
    set_world(line_of(90, 1, 0));
    // A miss waits on the port in the first cycle after reset
    queue_miss(MsgReadShared, line_of(90, 1, 0));
    rst_n = 1'b1;
    @(posedge clk);
    #1;
    if (!miss_valid || !miss_ready) fail("miss not taken in the first cycle after reset");
    wait_idle();
  endtask

  // One even slot a loop for eight requests that are each nacked three times
  task automatic test_fair_issue();
    block_parity[0] = 1'b1;
    open_frame = 2;
    for (int n = 0; n < NumMshrs; n++) begin
      set_world(line_of(200 + n, 0, n[0]), 0, 0, 3);
      queue_miss(MsgReadShared, line_of(200 + n, 0, n[0]));
    end
    wait_idle(40000);
    block_parity[0] = 1'b0;
    open_frame = -1;
    $display("most inserts ahead of a waiting request: %0d", most_bypassed);
    if (most_bypassed == 0) fail("no request ever waited behind another");
  endtask

  // The core takes its fills late, and the MSHR keeps showing the line as
  // owned and filling until fill done
  task automatic test_fill_held();
    line_addr_t a = line_of(210, 0, 0);
    line_addr_t b = line_of(211, 1, 1);
    int filled;
    int held;
    done_delay_min = 60;
    done_delay_max = 80;
    // A is written and B read from a home with cached clear, so both are owned
    set_world(a);
    set_world(b);
    queue_miss(MsgReadUnique, a);
    queue_miss(MsgReadShared, b);
    filled = 0;
    held   = 0;
    while ((requests.size() > 0 || miss_queue.size() > 0 || miss_valid) && held < 20000) begin
      @(negedge clk);
      held++;
      foreach (requests[line]) begin
        if (requests[line].filling && requests[line].freed_at < 0) begin
          bit shown;
          shown = 1'b0;
          for (int i = 0; i < NumMshrs; i++) begin
            if (mshr_view[i].valid && mshr_view[i].line == line &&
                mshr_view[i].phase == MshrFilling &&
                (mshr_view[i].msg == MsgReadUnique || mshr_view[i].exclusive)) begin
              shown = 1'b1;
            end
          end
          if (!shown) fail($sformatf("line %h not shown as owned while its fill is held", line));
          filled++;
        end
      end
    end
    wait_idle();
    if (filled < 100) fail($sformatf("fills held for only %0d cycles", filled));
  endtask

  // Rule 10: no probe goes out while the snoop unit reports the stop's own
  // window on its line, and it goes out once the window closes
  task automatic test_window_hold();
    line_addr_t a = line_of(220, 0, 0);
    line_addr_t b = line_of(221, 1, 1);
    int inserts_before;
    set_world(a);
    set_world(b);
    mshr_window = '1;
    queue_miss(MsgReadShared, a);
    queue_miss(MsgUpgrade, b);
    repeat (6 * Stages) @(posedge clk);
    inserts_before = requests.exists(a) && requests.exists(b) ?
        requests[a].inserts + requests[b].inserts : -1;
    if (inserts_before != 0)
      fail($sformatf("%0d probes inserted inside the window", inserts_before));
    // Change the input away from the clock edge, as the ring model does
    #2 mshr_window = '0;
    wait_idle();
  endtask

  // Two held requests of one parity: the first goes out in every reserved
  // slot until it is acked, then the second
  task automatic test_held_order();
    line_addr_t a = line_of(230, 0, 0);
    line_addr_t b = line_of(231, 0, 0);
    rt_cfg.retry_limit = 2;
    set_world(a, 0, 0, 6);
    set_world(b, 0, 0, 6);
    queue_miss(MsgReadShared, a);
    queue_miss(MsgReadUnique, b);
    wait_idle();
    if (most_escalated_streak < 3)
      fail($sformatf("at most %0d escalated sends of one line in a row", most_escalated_streak));
  endtask

  // The first escalated request keeps the reserved slot while its own
  // window holds it back, and a second held request of its parity waits
  task automatic test_held_window();
    line_addr_t a = line_of(240, 0, 0);
    line_addr_t b = line_of(241, 0, 1);
    int left_before;
    rt_cfg.retry_limit = 2;
    set_world(a, 0, 0, 5);
    set_world(b, 0, 0, 5);
    queue_miss(MsgReadShared, a);
    queue_miss(MsgReadUnique, b, 30);
    while (!(requests.exists(
        a
    ) && requests[a].inserts > 2 && !requests[a].on_ring && requests.exists(
        b
    ) && requests[b].must_escalate && !requests[b].on_ring))
      @(posedge clk);
    #2 mshr_window[requests[a].index] = 1'b1;
    left_before = reserved_left[0];
    repeat (8 * Stages) @(posedge clk);
    if (reserved_left[0] - left_before < 3)
      fail($sformatf(
           "only %0d reserved slots passed while A was held back", reserved_left[0] - left_before));
    if (requests[b].acked) fail("B acked while A kept the reserved slot");
    #2 mshr_window = '0;
    wait_idle();
  endtask

  // An escalated request keeps its count while it waits for the grant
  task automatic test_held_frozen();
    line_addr_t a = line_of(250, 1, 0);
    int inserts;
    rt_cfg.retry_limit = 2;
    grant_withheld = 1'b1;
    set_world(a, 0, 0, 4);
    queue_miss(MsgReadUnique, a);
    while (!(requests.exists(
        a
    ) && requests[a].must_escalate && !requests[a].on_ring))
      @(posedge clk);
    repeat (Stages) @(posedge clk);
    inserts = requests[a].inserts;
    for (int i = 0; i < 10 * Stages; i++) begin
      @(negedge clk);
      if (!cmd.starving) fail("held request without the starvation bit");
      if (mshr_view[requests[a].index].phase != MshrHeld || !mshr_view[requests[a].index].escalated)
        fail("held request not shown as held and escalated");
    end
    if (requests[a].inserts != inserts) fail("held request sent without the grant");
    grant_withheld = 1'b0;
    wait_idle();
  endtask

  // A starving notice of the node takes the reserved slots of its parity
  // ahead of normal requests and new escalations, and behind an open one
  task automatic test_notice_grant();
    line_addr_t a = line_of(260, 0, 0);
    line_addr_t b = line_of(261, 0, 1);
    line_addr_t c = line_of(262, 0, 0);
    line_addr_t first;
    line_addr_t second;
    int left_before;
    int inserts;
    // Only the reserved even slots are free
    block_parity[0] = 1'b1;
    set_world(a);
    set_world(b);
    queue_miss(MsgReadShared, a);
    queue_miss(MsgReadShared, b);
    #2 notice_starving[0] = 1'b1;
    left_before = reserved_left[0];
    repeat (8 * Stages) @(posedge clk);
    if (reserved_left[0] - left_before < 4)
      fail($sformatf("only %0d reserved slots left to the notice", reserved_left[0] - left_before));
    if (requests[a].inserted || requests[b].inserted)
      fail("normal request sent ahead of the notice");
    #2 notice_starving[0] = 1'b0;
    wait_idle();

    // An escalation that is open keeps its slot, a new one waits
    block_parity[0] = 1'b0;
    rt_cfg.retry_limit = 1;
    set_world(a, 0, 0, 4);
    set_world(c, 0, 0, 4);
    queue_miss(MsgReadUnique, a);
    queue_miss(MsgReadShared, c);
    while (!(escalation_open(
        0
    ) && requests.exists(
        a
    ) && requests.exists(
        c
    ) && requests[a].must_escalate && requests[c].must_escalate))
      @(posedge clk);
    first  = last_escalated_line[0];
    second = first == a ? c : a;
    #2 notice_starving[0] = 1'b1;
    block_parity[0] = 1'b1;
    inserts = requests[first].inserts;
    while (!requests[first].acked) @(posedge clk);
    if (requests[first].inserts == inserts)
      fail("escalated request not sent while the notice starved");
    left_before = reserved_left[0];
    repeat (6 * Stages) @(posedge clk);
    if (reserved_left[0] - left_before < 3)
      fail($sformatf(
           "only %0d reserved slots left to the notice after the escalation",
           reserved_left[0] - left_before
           ));
    if (requests[second].acked) fail("new escalation sent ahead of the starving notice");
    #2 notice_starving[0] = 1'b0;
    block_parity[0] = 1'b0;
    wait_idle();
  endtask

  // Escalations that follow each other, so that a request is often held
  // while the grant of an earlier one is ending
  task automatic test_escalation_mix();
    rt_cfg.retry_limit = 1;
    for (int n = 0; n < 40; n++) begin
      line_addr_t line;
      line = line_of(300 + n, $urandom_range(1), $urandom_range(1));
      set_world(line, $urandom_range(3) == 0, 0, $urandom_range(3, 1));
      queue_miss($urandom_range(1) ? MsgReadShared : MsgReadUnique, line, cycle + $urandom_range(
                 n * 20));
    end
    wait_idle(60000);
  endtask

  // A request held just after the node stops asking meets reserved slots of
  // a grant that is ending, and waits for a steady starvation request. The
  // grant is asked for by a starving notice, because a node rests after a
  // turn of escalations and would not ask in that time anyway.
  task automatic test_escalation_steady();
    rt_cfg.retry_limit = 1;
    for (int round = 0; round < Stages; round++) begin
      line_addr_t b = line_of(440 + round, 1, round % 2);
      set_world(b, 0, 0, 1);
      @(negedge clk);
      notice_starving[0] = 1'b1;
      while (!grant_on) @(posedge clk);
      repeat (Stages) @(posedge clk);
      @(negedge clk);
      notice_starving[0] = 1'b0;
      repeat (round) @(posedge clk);
      queue_miss(MsgReadShared, b);
      wait_idle();
    end
    $display("reserved slots passed over by a held request that was not yet steady: %0d",
             steady_skips);
    if (steady_skips == 0) fail("no held request met the reserved slot of an ending grant");
  endtask

  // A ReadUnique that merges into a ReadShared around the cycle it goes
  // out. The message changes only while the request is still off the
  // ring, so the fill matches the probe that was acked.
  task automatic test_merge_at_insert();
    for (int delay = 0; delay < 6; delay++) begin
      for (int offset = 1; offset < 5; offset++) begin
        line_addr_t line = line_of(520 + delay * 8 + offset, offset % 2, 0);
        set_world(line);
        repeat (delay) @(posedge clk);
        queue_miss(MsgReadShared, line, cycle + 2);
        queue_miss(MsgReadUnique, line, cycle + 2 + offset);
        wait_idle();
      end
    end
    if (merges < 12) fail($sformatf("only %0d misses merged", merges));
  endtask

  // A fill that sleeps in the L2 until the fill of another MSHR is taken,
  // as a fill does on a way protected for that MSHR's Upgrade. The Upgrade
  // is nacked once, so the sleeping fill is offered first.
  task automatic test_fill_sleep();
    line_addr_t a = line_of(600, 0, 0);
    line_addr_t b = line_of(601, 1, 1);
    line_addr_t c = line_of(602, 0, 1);
    set_world(a);
    set_world(b, 0, 1, 1);
    set_world(c, 0, 0, 0, 0, 0, 40);
    sleep_on = 1'b1;
    sleep_line = a;
    wake_line = b;
    sleep_woken = 1'b0;
    sleeps_reported = 0;
    fill_ready_percent = 100;
    queue_miss(MsgReadShared, a);
    queue_miss(MsgUpgrade, b);
    queue_miss(MsgReadShared, c);
    wait_idle(4000);
    if (!sleep_woken) fail("fill of the Upgrade's line never offered past the sleeping fill");
    if (sleeps_reported == 0) fail("the blocked fill was never offered first");
    $display("sleeps reported: %0d", sleeps_reported);
    sleep_on = 1'b0;
  endtask

  // Victim recalls of the L2 that meet a queued Upgrade of their line, at
  // each phase against the probe slots of its parity. Every such Upgrade
  // leaves as a ReadUnique, also when a free slot passes in the cycle after
  // the recall.
  task automatic test_recall_upgrade();
    int open_next;
    open_next = 0;
    for (int phase = 0; phase < 3; phase++) begin
      for (int offset = 0; offset < 3; offset++) begin
        for (int parity = 0; parity < 2; parity++) begin
          int n = 700 + phase * 8 + offset * 2 + parity;
          line_addr_t line = line_of(n, parity[0], offset[0]);
          line_addr_t other = line_of(n + 100, parity[0], 0);
          slot_hdr_t h;
          set_world(line, 0, 1);
          set_world(other, 0, 1);
          repeat (phase) @(posedge clk);
          queue_miss(MsgUpgrade, other, cycle + 1);
          queue_miss(MsgUpgrade, line, cycle + 1);
          while (!requests.exists(line)) @(posedge clk);
          repeat (offset) @(posedge clk);
          #1;
          if (!requests[line].inserted) begin
            recalled_valid = 1'b1;
            recalled_line = line;
            requests[line].expect_msg = MsgReadUnique;
            recalls_sent++;
          end
          @(posedge clk);
          #1 recalled_valid = 1'b0;
          @(negedge clk);
          h = ring_hdr[0];
          if (recalled_line == line && is_probe_kind(
                  h.kind
              ) && !h.valid && !h.reserved && (h.kind == SlotProbeOdd) == line[0])
            open_next++;
          wait_idle();
        end
      end
    end
    $display("recalls on a queued Upgrade: %0d, free slot in the next cycle: %0d", recalls_sent,
             open_next);
    if (recalls_sent < 6) fail($sformatf("only %0d recalls met a queued Upgrade", recalls_sent));
    if (open_next == 0) fail("no free slot passed while a recall match was in flight");
  endtask

  task automatic test_random();
    fill_ready_percent = 60;
    random_traffic(200);
    wait_idle(40000);
  endtask

  string test_name;

  initial begin
    errors = 0;
    cycle = 0;
    max_cycles = 200000;
    fill_ready_percent = 80;
    probe_seen_valid = 1'b0;
    probe_seen = '0;
    recalled_valid = 1'b0;
    recalled_line = '0;
    recalls_sent = 0;
    sleep_on = 1'b0;
    sleep_woken = 1'b0;
    sleeps_reported = 0;
    sleep_phase = 0;
    mshr_window = '0;
    notice_starving = '0;
    grant_withheld = 1'b0;
    starving_run = 0;
    steady_skips = 0;
    reserved_left = '{0, 0};
    send_ready = 1'b0;
    sent_valid = 1'b0;
    sent_line = '0;
    rt_cfg = '{
        retry_limit: RetryCountWidth'(Cfg.retry_limit_reset),
        fill_timeout: 16'(Cfg.fill_timeout_reset),
        resv_window: 8'd32,
        filter_enable: 1'b1
    };
    block_parity = '{0, 0};
    reserve_frame = 0;
    reserve_other = 1'b0;
    open_frame = -1;
    done_delay_min = 1;
    done_delay_max = 4;
    most_bypassed = 0;
    last_escalated_valid = '{0, 0};
    most_escalated_streak = 0;
    escalated_streak = 0;
    expect_timeouts = 0;
    expect_notices = 0;
    sent_delay_min = 1;
    sent_delay_max = 6;
    returns_done = 0;
    voided_seen = 0;
    clear_ring();
    if (!$value$plusargs("test=%s", test_name)) test_name = "primary";
    repeat (3) @(posedge clk);
    #2 rst_n = 1'b1;
    fork
      forever begin
        @(posedge clk);
        #1 send_ready = $urandom_range(1);
      end
    join_none
    case (test_name)
      "primary": test_primary();
      "merge": test_merge();
      "all_busy": test_all_busy();
      "nack": test_nack();
      "upgrade_nack": test_upgrade_nack();
      "upgrade_convert": test_upgrade_convert();
      "stale": test_stale();
      "delivery": test_delivery();
      "escalate": test_escalate();
      "timeout": test_timeout();
      "unmatched": test_unmatched();
      "error_reply": test_error_reply();
      "reset_mid": test_reset_mid();
      "random": test_random();
      "fair_issue": test_fair_issue();
      "fill_held": test_fill_held();
      "window_hold": test_window_hold();
      "held_order": test_held_order();
      "held_window": test_held_window();
      "held_frozen": test_held_frozen();
      "notice_grant": test_notice_grant();
      "escalation_mix": test_escalation_mix();
      "escalation_steady": test_escalation_steady();
      "merge_at_insert": test_merge_at_insert();
      "fill_sleep": test_fill_sleep();
      "recall_upgrade": test_recall_upgrade();
      "late_reply": test_late_reply();
      "error_cover": test_error_cover();
      "stale_merge": test_stale_merge();
      "unknown_reply": test_unknown_reply();
      "unknown_late": test_unknown_late();
      "unknown_control": test_unknown_control();
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    repeat (10) @(posedge clk);

    // Event counts against the model
    if (bad_seen != expect_bad)
      fail($sformatf("%0d bad responses counted, expected %0d", bad_seen, expect_bad));
    if (unmatched_seen != expect_unmatched)
      fail($sformatf("%0d unmatched blocks counted, expected %0d", unmatched_seen, expect_unmatched
           ));
    if (timeout_seen != expect_timeouts)
      fail($sformatf("%0d fill timeouts, expected %0d", timeout_seen, expect_timeouts));
    if (notices_seen != expect_notices)
      fail($sformatf("%0d notices, expected %0d", notices_seen, expect_notices));
    if (c2c_seen != expect_c2c)
      fail($sformatf("%0d c2c fills, expected %0d", c2c_seen, expect_c2c));
    if (reissue_seen != expect_reissues)
      fail($sformatf("%0d reissues counted, expected %0d", reissue_seen, expect_reissues));
    if (done_seen != fills_seen)
      fail($sformatf("%0d done events for %0d fills", done_seen, fills_seen));
    if (fills_seen != allocations)
      fail($sformatf("%0d fills for %0d requests", fills_seen, allocations));
    if (fills_seen == 0) fail("no fill at all");
    $display("test %s: %0d merges, %0d fills, %0d nacks, %0d reissues, %0d cycles", test_name,
             merges, fills_seen, nacks_seen, reissue_seen, cycle);
    if (errors == 0) $display("TEST PASSED");
    else $display("ERROR: %0d checks failed", errors);
    $finish;
  end

endmodule
