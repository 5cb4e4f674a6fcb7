// Unit testbench of the node snoop unit: scripted or random ring view, a
// behavioural L2 and request engine, and reference decisions checked every cycle
module tb_lnc_node_snoop;

  import lnc_pkg::*;
  import lnc_node_pkg::*;
  import tb_lnc_node_snoop_ref::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam stop_id_t StopId = 4'd2;
  localparam int unsigned Mshrs = Cfg.num_mshrs;
  localparam int unsigned Watchdog = 200000;

  // Clock and reset
  logic clk = 1'b0;
  logic rst_n = 1'b0;
  always #1 clk = ~clk;

  // DUT ports
  rt_cfg_t rt_cfg;
  logic clear;
  logic clear_busy;
  stop_view_t view;
  logic resp_write;
  probe_resp_t resp;
  mshr_view_t [Mshrs-1:0] mshr_view;
  logic miss_taken;
  line_addr_t miss_line;
  logic probe_seen_valid;
  probe_seen_t probe_seen;
  logic invalidation_valid;
  line_addr_t invalidation_line;
  logic [Mshrs-1:0] mshr_window;
  reservation_t reservation;
  logic reply_room;
  owed_t owed;
  snoop_lock_t [1:0] snoop_lock;
  logic snoop_cmd_valid;
  logic snoop_cmd_ready;
  snoop_cmd_t snoop_cmd;
  logic snoop_data_valid;
  logic snoop_data_ready;
  snoop_data_t snoop_data;
  logic dir_update_valid;
  logic dir_update_ready;
  dir_update_t dir_update;
  logic block_send_valid;
  logic block_send_ready;
  block_send_t block_send;
  line_data_t block_send_data;
  logic sent_valid;
  line_addr_t sent_line;
  logic sent_owner;
  logic windows_closed;
  logic replies_idle;
  node_events_t events;

  lnc_node_snoop #(
      .Cfg   (Cfg),
      .StopId(StopId)
  ) dut (
      .clk_i               (clk),
      .rst_ni              (rst_n),
      .rt_cfg_i            (rt_cfg),
      .clear_i             (clear),
      .clear_busy_o        (clear_busy),
      .view_i              (view),
      .view_data_i         ('0),
      .resp_write_o        (resp_write),
      .resp_o              (resp),
      .mshr_view_i         (mshr_view),
      .probe_seen_valid_o  (probe_seen_valid),
      .probe_seen_o        (probe_seen),
      .invalidation_valid_o(invalidation_valid),
      .invalidation_line_o (invalidation_line),
      .mshr_window_o       (mshr_window),
      .miss_taken_i        (miss_taken),
      .miss_line_i         (miss_line),
      .reservation_i       (reservation),
      .snoop_cmd_valid_o   (snoop_cmd_valid),
      .snoop_cmd_ready_i   (snoop_cmd_ready),
      .snoop_cmd_o         (snoop_cmd),
      .snoop_lock_o        (snoop_lock),
      .reply_room_i        (reply_room),
      .owed_i              (owed),
      .snoop_data_valid_i  (snoop_data_valid),
      .snoop_data_ready_o  (snoop_data_ready),
      .snoop_data_i        (snoop_data),
      .dir_update_valid_i  (dir_update_valid),
      .dir_update_ready_o  (dir_update_ready),
      .dir_update_i        (dir_update),
      .block_send_valid_o  (block_send_valid),
      .block_send_ready_i  (block_send_ready),
      .block_send_o        (block_send),
      .block_send_data_o   (block_send_data),
      .sent_valid_i        (sent_valid),
      .sent_line_i         (sent_line),
      .windows_closed_o    (windows_closed),
      .replies_idle_o      (replies_idle),
      .events_o            (events)
  );

  // Settings
  string mode;
  string case_name;
  int unsigned cycles_limit;
  int unsigned reset_at;
  int errors = 0;
  int covered_acks = 0;
  int covered_nacks = 0;
  int covered_actions = 0;
  int covered_blocks = 0;
  int covered_handovers = 0;
  int covered_invalidations = 0;
  int covered_locks = 0;
  int covered_room_nacks = 0;
  int covered_resv_nacks = 0;
  int covered_protocol_errors = 0;
  int covered_owed_nacks = 0;
  int checks = 0;
  int n = 0;
  int since_reset = 0;

  // Reference state
  line_state_e ref_state[line_addr_t];
  int ref_way[line_addr_t];
  bit ref_dirty[line_addr_t];
  int window_until[line_addr_t];
  logic [Mshrs-1:0] window_hold;
  bit window_held[line_addr_t];
  int record_until[line_addr_t];
  stop_id_t record_source[line_addr_t];
  int counter[2][int unsigned];
  int reply_used;
  probe_t pipe[int];
  decision_t decided[int];
  bit expect_bank_read[int];

  typedef struct {
    int apply_at;
    int half;
    int unsigned index;
    int delta;
  } counter_update_t;
  counter_update_t counter_updates[$];

  typedef struct {
    snoop_cmd_t cmd;
    logic dirty;
    int due;
  } expected_cmd_t;

  // Expected owner lock of each half by cycle, and the cycle of the last
  // commit whose command needs data
  line_addr_t expected_lock[2][int];
  line_addr_t allowed_lock[2][int];
  int data_cmd_commit = -10;
  expected_cmd_t expected_cmds[$];

  typedef struct {
    reply_kind_e kind;
    line_addr_t line;
    stop_id_t dest;
    tag_t tag;
    logic update_home;
  } expected_block_t;
  expected_block_t expected_blocks[$];
  logic expected_block_dirty[$];

  typedef struct {
    int at;
    snoop_data_t data;
  } data_return_t;
  data_return_t data_returns[$];

  // The node stages one of the unit's blocks at a time, and the L2's
  // write-backs and notices of a line wait behind a staged block of it
  typedef struct {
    int at;
    line_addr_t line;
    msg_e msg;
    bit owner;
  } sent_t;
  sent_t sent_queue[$];
  sent_t pass_queue[$];
  sent_t stage;
  bit stage_valid = 1'b0;
  int insert_delay = -1;

  // Directed script
  probe_t script_probe[int];
  probe_resp_t script_field[int];
  stop_view_t script_block[int];
  int observed_cmd_cycle[$];
  snoop_cmd_t observed_cmd[$];
  int handover_cycle[$];
  bit bank_read_seen[int];
  dir_update_t offer;
  bit offer_valid = 1'b0;
  int offer_from = 0;

  function automatic line_addr_t make_line(int unsigned tag, int unsigned set, bit parity);
    return line_addr_t'({26'(tag), 7'(set), parity});
  endfunction

  function automatic line_data_t data_of(line_addr_t line);
    return {16{line[31:0] ^ 32'h5a3c_0000}};
  endfunction

  function automatic logic window_live(line_addr_t line, int cycle);
    return window_until.exists(line) && (window_held[line] || window_until[line] >= cycle);
  endfunction

  task automatic fail(string text);
    errors++;
    $display("ERROR cycle %0d: %s", n, text);
  endtask

  task automatic check(logic condition, string text);
    checks++;
    if (!condition) fail(text);
  endtask

  function automatic int free_way(line_addr_t line);
    bit [7:0] used;
    used = '0;
    foreach (ref_state[other]) begin
      if (set_index(other) == set_index(line)) used[ref_way[other]] = 1'b1;
    end
    for (int way = 0; way < 8; way++) if (!used[way]) return way;
    return -1;
  endfunction

  task automatic reset_model();
    ref_state.delete();
    ref_way.delete();
    ref_dirty.delete();
    window_until.delete();
    window_hold = '0;
    window_held.delete();
    record_until.delete();
    record_source.delete();
    counter[0].delete();
    counter[1].delete();
    counter_updates.delete();
    reply_used = 0;
    pipe.delete();
    decided.delete();
    expect_bank_read.delete();
    expected_cmds.delete();
    expected_blocks.delete();
    expected_block_dirty.delete();
    data_returns.delete();
    sent_queue.delete();
    pass_queue.delete();
    stage_valid = 1'b0;
    expected_lock[0].delete();
    expected_lock[1].delete();
    allowed_lock[0].delete();
    allowed_lock[1].delete();
    data_cmd_commit = -10;
  endtask

  task automatic count_update(line_addr_t line, int delta, int apply_at);
    counter_updates.push_back('{apply_at, int'(line[0]), counter_index(line), delta});
  endtask

  function automatic logic foreign_probe(stop_view_t slot);
    return slot.valid && is_probe_kind(slot.hdr.kind) && slot.hdr.valid &&
        slot.hdr.msg <= MsgFlushLine && slot.hdr.source != StopId;
  endfunction

  // One cycle of the reference, run on the values the DUT saw in cycle n
  task automatic reference_step();
    probe_t probe;
    decision_t decision;
    inputs_t in;
    logic trail_ok, empty, field_nack, take, wrote_nack, left_nacked, act;
    logic exp_write, exp_seen, exp_invalidation;
    int half;

    // Windows as they stood during the cycle
    begin
      logic any_live;
      any_live = 1'b0;
      foreach (window_until[line]) if (window_live(line, n)) any_live = 1'b1;
      check(windows_closed == !any_live, $sformatf("windows_closed %0b", windows_closed));
      // Rule 10: the request engine holds a request while its own window is
      // open. The hold is registered, and a miss taken in a cycle holds every
      // free MSHR in the next one if its line is in a window, because the
      // request engine puts it into one of them.
      for (int index = 0; index < Mshrs; index++) begin
        check(mshr_window[index] == window_hold[index], $sformatf(
              "MSHR %0d window %0b for line %h", index, mshr_window[index], mshr_view[index].line));
        window_hold[index] = window_live(mshr_view[index].line, n) ||
            (miss_taken && window_live(miss_line, n) && !mshr_view[index].valid);
      end
    end

    // Counter updates that reads of this cycle see
    for (int index = counter_updates.size() - 1; index >= 0; index--) begin
      if (counter_updates[index].apply_at <= n) begin
        half = counter_updates[index].half;
        if (!counter[half].exists(counter_updates[index].index)) begin
          counter[half][counter_updates[index].index] = 0;
        end
        counter[half][counter_updates[index].index] += counter_updates[index].delta;
        check(counter[half][counter_updates[index].index] inside {[0 : 8]},
              "reference counter out of range");
        counter_updates.delete(index);
      end
    end

    // Lookup and bank read
    check(events.probe_seen == foreign_probe(view), "probe_seen event");
    if (foreign_probe(view)) begin
      probe = '{
          1'b1,
          view.hdr.msg,
          view.hdr.line,
          view.hdr.source,
          view.hdr.tag,
          view.hdr.escalated
      };
      pipe[n] = probe;
      half = int'(view.hdr.line[0]);
      expect_bank_read[n+1] = !rt_cfg.filter_enable ||
          (counter[half].exists(counter_index(probe.line)) &&
           counter[half][counter_index(probe.line)] != 0);
    end
    bank_read_seen[n] = events.bank_read;
    check(events.bank_read == (expect_bank_read.exists(n) && expect_bank_read[n]), $sformatf(
          "bank_read event %0b", events.bank_read));

    // Ownership messages inserted or coming round. A data reply without
    // update_home carries no ownership and leaves the window alone.
    if (sent_valid && sent_owner && window_live(sent_line, n)) begin
      window_held[sent_line]  = 1'b0;
      window_until[sent_line] = n + WindowCycles;
    end
    if (view.valid && view.hdr.valid && view.hdr.source == StopId &&
        (view.hdr.msg inside {MsgWriteBack, MsgEvictNotice} ||
         (view.hdr.msg == MsgDataReply && view.hdr.update_home)) &&
        window_live(
            view.hdr.line, n
        )) begin
      window_until[view.hdr.line] = n + WindowCycles;
    end

    // Decision of the probe seen two cycles ago
    if (pipe.exists(n - 2)) begin
      probe = pipe[n-2];
      in.state = ref_state.exists(probe.line) ? ref_state[probe.line] : LineI;
      in.window_open = window_live(probe.line, n);
      in.owner_mshr = 1'b0;
      in.upgrade_in_flight = 1'b0;
      in.owed = 1'b0;
      foreach (owed[entry]) if (owed[entry].valid && owed[entry].line == probe.line) in.owed = 1'b1;
      for (int index = 0; index < Mshrs; index++) begin
        if (mshr_view[index].valid && mshr_view[index].line == probe.line) begin
          if (mshr_view[index].phase inside {MshrWon, MshrFilling} &&
              (mshr_view[index].msg inside {MsgReadUnique, MsgUpgrade} ||
               (mshr_view[index].msg == MsgReadShared && mshr_view[index].exclusive))) begin
            in.owner_mshr = 1'b1;
          end
          if (mshr_view[index].phase == MshrInFlight && mshr_view[index].msg == MsgUpgrade) begin
            in.upgrade_in_flight = 1'b1;
          end
        end
      end
      in.reserved = reservation.window && reservation.line == probe.line && !probe.escalated;
      in.record_other = record_until.exists(probe.line) && record_until[probe.line] >= n &&
          record_source[probe.line] != probe.source;
      // The L2's room counts a reply of the other half only from the cycle
      // after the command is offered
      in.reply_free = reply_used < ReplyEntries;
      in.reply_room = reply_room && !(decided.exists(n - 3) && decided[n-3].reply != ReplyNone) &&
          data_cmd_commit != n - 1;
      // An escalated probe is never nacked for lack of room: the L2 keeps a
      // place for it, and the reply buffer one entry per half
      if (probe.escalated) begin
        in.reply_free = reply_used < ReplyEntries + 2;
        in.reply_room = 1'b1;
      end
      in.held = 1'b0;
      decision = decide(probe, in);
      decided[n-2] = decision;
      if (decision.reply != ReplyNone) reply_used++;
      // The decision's lock comes from registers, so it may also cover a
      // probe that finds no owner, but only that probe's line
      allowed_lock[probe.line[0]][n] = probe.line;
      if (decision.owner) begin
        expected_lock[probe.line[0]][n]   = probe.line;
        expected_lock[probe.line[0]][n+1] = probe.line;
      end
      if (decision.owner && !in.reply_room && in.reply_free && decision.resp == Nack) begin
        covered_room_nacks++;
      end
      if (decision.owner && in.owed && !in.owner_mshr && !in.window_open) covered_owed_nacks++;
    end

    // Commit of the probe seen three cycles ago
    exp_write = 1'b0;
    exp_seen = 1'b0;
    exp_invalidation = 1'b0;
    left_nacked = 1'b0;
    if (pipe.exists(n - 3)) begin
      probe = pipe[n-3];
      decision = decided[n-3];
      trail_ok = view.valid && view.hdr.kind == (probe.line[0] ? SlotProbeOdd : SlotProbeEven);
      empty = trail_ok && view.hdr.resp == RespNone;
      field_nack = !trail_ok || view.hdr.resp.nack || !view.hdr.resp.ack;
      take = empty;
      wrote_nack = take && decision.resp.nack;
      left_nacked = (!empty && field_nack) || wrote_nack;
      act = take && decision.act;
      exp_write = take && decision.resp != RespNone;
      check(resp_write == exp_write, $sformatf(
            "line %h %s: resp_write %0b, expected %0b",
            probe.line,
            probe.msg.name(),
            resp_write,
            exp_write
            ));
      if (exp_write) begin
        check(resp == decision.resp, $sformatf(
              "line %h %s: response %b, expected %b",
              probe.line,
              probe.msg.name(),
              resp,
              decision.resp
              ));
      end
      if (exp_write && decision.resp.ack) covered_acks++;
      if (exp_write && decision.resp.nack) covered_nacks++;
      if (act) covered_actions++;
      if (exp_write && decision.resp.nack && decision.reserved) covered_resv_nacks++;
      if (decision.protocol_error) covered_protocol_errors++;
      check(events.resv_nack == (exp_write && decision.resp.nack && decision.reserved),
            "resv_nack event");
      check(events.bad_response == decision.protocol_error, "protocol error event");
      if (!act && decision.sharer_invalidate && !left_nacked) covered_invalidations++;
      if (act) begin
        expected_cmds.push_back('{
                                '{
                                    action: decision.action,
                                    line: probe.line,
                                    way: way_t'(ref_way[probe.line]),
                                    need_data: decision.need_data
                                },
                                ref_dirty[probe.line], n + 1});
        expected_lock[probe.line[0]][n+1] = probe.line;
        if (decision.need_data) data_cmd_commit = n;
        if (decision.reply != ReplyNone) begin
          expected_blocks.push_back('{decision.reply, probe.line, probe.source, probe.tag,
                                    decision.update_home});
          expected_block_dirty.push_back(ref_dirty[probe.line]);
        end
        if (decision.window) begin
          window_until[probe.line] = n + WindowCycles;
          window_held[probe.line]  = decision.window_held;
        end
        if (decision.new_state == LineI) begin
          ref_state.delete(probe.line);
          count_update(probe.line, -1, n + 2);
        end else begin
          if (decision.new_state == LineS) ref_dirty[probe.line] = 1'b0;
          ref_state[probe.line] = decision.new_state;
        end
      end else begin
        if (decision.reply != ReplyNone) reply_used--;
        if (decision.sharer_invalidate && !left_nacked) begin
          expected_cmds.push_back('{
                                  '{
                                      action: SnoopInvalidate,
                                      line: probe.line,
                                      way: way_t'(ref_way[probe.line]),
                                      need_data: 1'b0
                                  },
                                  1'b0, n + 1});
          ref_state.delete(probe.line);
          count_update(probe.line, -1, n + 2);
        end
      end
      if (probe.escalated) begin
        record_until[probe.line]  = n + RecordCycles;
        record_source[probe.line] = probe.source;
      end
      exp_seen = is_invalidating(probe.msg);
      exp_invalidation = decision.sharer_invalidate;
      pipe.delete(n - 3);
      decided.delete(n - 3);
    end else begin
      check(!resp_write, "response written without a probe");
      check(!events.resv_nack && !events.bad_response, "commit events without a probe");
    end

    // Owner locks, one per half
    for (int lock_half = 0; lock_half < 2; lock_half++) begin
      bit want;
      bit allowed;
      want = expected_lock[lock_half].exists(n);
      allowed = allowed_lock[lock_half].exists(n);
      if (want) begin
        check(
            snoop_lock[lock_half].valid &&
              snoop_lock[lock_half].line == expected_lock[lock_half][n],
            $sformatf(
            "half %0d lock %0b line %h, expected line %h",
            lock_half,
            snoop_lock[lock_half].valid,
            snoop_lock[lock_half].line,
            expected_lock[lock_half][n]
            ));
        covered_locks++;
        expected_lock[lock_half].delete(n);
      end else if (allowed) begin
        check(
            !snoop_lock[lock_half].valid ||
              snoop_lock[lock_half].line == allowed_lock[lock_half][n],
            $sformatf(
            "half %0d lock of line %h while deciding %h",
            lock_half,
            snoop_lock[lock_half].line,
            allowed_lock[lock_half][n]
            ));
      end else begin
        check(!snoop_lock[lock_half].valid, $sformatf(
              "half %0d lock of line %h, expected none", lock_half, snoop_lock[lock_half].line));
      end
      if (allowed) allowed_lock[lock_half].delete(n);
    end
    check(events.nack_sent == (resp_write && resp.nack), "nack_sent event");
    check(probe_seen_valid == exp_seen, "probe_seen valid");
    if (exp_seen && probe_seen_valid) begin
      check(
          probe_seen.line == probe.line && probe_seen.nacked == left_nacked &&
            probe_seen.source == probe.source && probe_seen.msg == probe.msg,
          $sformatf(
          "probe_seen for %h nacked %0b, expected %0b", probe.line, probe_seen.nacked, left_nacked
          ));
    end
    check(invalidation_valid == exp_invalidation, "invalidation hold valid");
    if (exp_invalidation) check(invalidation_line == probe.line, "invalidation hold line");

    // Hand-over
    if (dir_update_valid && dir_update_ready) begin
      handover_cycle.push_back(n);
      covered_handovers++;
      check(n % 3 == (int'(dir_update.line[0]) + 1) % 3, "hand-over outside its bank-read cycle");
      case (dir_update.op)
        DirFill: begin
          ref_state[dir_update.line] = dir_update.state;
          ref_way[dir_update.line]   = int'(dir_update.way);
          ref_dirty[dir_update.line] = dir_update.state == LineM;
          count_update(dir_update.line, 1, n + 2);
        end
        DirEvict: begin
          if (dir_update.state inside {LineE, LineM}) begin
            window_until[dir_update.line] = n + WindowCycles;
            window_held[dir_update.line]  = 1'b1;
            sent_queue.push_back('{n + 2 + $urandom_range(0, 40), dir_update.line,
                                 dir_update.state == LineM ? MsgWriteBack : MsgEvictNotice, 1'b1});
          end
          ref_state.delete(dir_update.line);
          count_update(dir_update.line, -1, n + 2);
        end
        default: begin
          ref_state[dir_update.line] = dir_update.state;
          if (dir_update.state == LineM) ref_dirty[dir_update.line] = 1'b1;
          // A clean of an M line writes back and gives ownership to the home
          if (dir_update.state == LineS) begin
            ref_dirty[dir_update.line] = 1'b0;
            window_until[dir_update.line] = n + WindowCycles;
            window_held[dir_update.line] = 1'b1;
            sent_queue.push_back('{n + 2 + $urandom_range(0, 40), dir_update.line, MsgWriteBack,
                                 1'b1});
          end
        end
      endcase
    end

    // Core-side commands, in commit order, each in the cycle after its commit
    if (expected_cmds.size() != 0 && expected_cmds[0].due < n) begin
      fail($sformatf(
           "snoop command for %h not offered at cycle %0d",
           expected_cmds[0].cmd.line,
           expected_cmds[0].due
           ));
      void'(expected_cmds.pop_front());
    end
    if (snoop_cmd_valid) begin
      observed_cmd.push_back(snoop_cmd);
      observed_cmd_cycle.push_back(n);
      if (expected_cmds.size() == 0) begin
        fail($sformatf("unexpected snoop command %s for %h", snoop_cmd.action.name(), snoop_cmd.line
             ));
      end else begin
        check(n == expected_cmds[0].due, $sformatf(
              "snoop command for %h at cycle %0d, due %0d", snoop_cmd.line, n, expected_cmds[0].due
              ));
        check(snoop_cmd == expected_cmds[0].cmd, $sformatf(
              "snoop command %s %h way %0d data %0b, expected %s %h way %0d data %0b",
              snoop_cmd.action.name(),
              snoop_cmd.line,
              snoop_cmd.way,
              snoop_cmd.need_data,
              expected_cmds[0].cmd.action.name(),
              expected_cmds[0].cmd.line,
              expected_cmds[0].cmd.way,
              expected_cmds[0].cmd.need_data
              ));
        if (expected_cmds[0].cmd.need_data) begin
          data_returns.push_back('{n + 1 + $urandom_range(0, 6),
                                 '{
                                     line: expected_cmds[0].cmd.line,
                                     dirty: expected_cmds[0].dirty,
                                     data: data_of(expected_cmds[0].cmd.line)
                                 }
                                 });
        end
        void'(expected_cmds.pop_front());
      end
    end
    if (snoop_data_valid && snoop_data_ready) void'(data_returns.pop_front());

    // Owner replies, write-backs and notices
    if (block_send_valid && block_send_ready) begin
      if (expected_blocks.size() == 0) begin
        fail("unexpected block send");
      end else begin
        expected_block_t block;
        logic dirty;
        msg_e msg;
        block = expected_blocks.pop_front();
        dirty = expected_block_dirty.pop_front();
        case (block.kind)
          ReplyData: msg = MsgDataReply;
          default:   msg = MsgWriteBack;
        endcase
        check(
            block_send.hdr.valid && block_send.hdr.msg == msg &&
              block_send.hdr.line == block.line && block_send.hdr.source == StopId,
            $sformatf(
            "block %s %h, expected %s %h",
            block_send.hdr.msg.name(),
            block_send.hdr.line,
            msg.name(),
            block.line
            ));
        if (msg == MsgDataReply) begin
          check(
              block_send.hdr.dest == block.dest && block_send.hdr.tag == block.tag &&
                block_send.hdr.update_home == block.update_home &&
                block_send.hdr.dirty == dirty,
              "data reply fields");
        end
        // An owner's give-up is a write-back even when the line is clean, so
        // that no owner reply waits for a probe slot
        if (msg == MsgWriteBack) begin
          check(
              block_send.hdr.kind == SlotBlock && block_send.hdr.dirty == dirty &&
                  block_send.hdr.keep_shared == (block.kind == ReplyClean),
              "write-back fields");
        end
        check(block_send_data == data_of(block.line), "reply data");
        reply_used--;
        covered_blocks++;
        check(!stage_valid, "block sent while the node stages another");
        stage = '{
            n + 1 + (insert_delay >= 0 ? insert_delay : $urandom_range(0, 30)),
            block.line,
            msg,
            msg != MsgDataReply || block.update_home
        };
        stage_valid = 1'b1;
      end
    end

  endtask

  // Random request engine view, reservation and upstream answers
  line_addr_t pool[2][$];
  bit random_traffic = 1'b0;

  function automatic probe_resp_t random_field();
    int pick;
    pick = $urandom_range(0, 99);
    if (pick < 50) return RespNone;
    if (pick < 75) return Ack;
    if (pick < 95) return Nack;
    return '{ack: 1'b1, nack: 1'b1, exclusive: 1'b0, data_follows: 1'b0};
  endfunction

  function automatic stop_id_t random_source();
    stop_id_t source;
    do source = stop_id_t'($urandom_range(0, 10)); while (source == StopId);
    return source;
  endfunction

  function automatic msg_e random_probe_msg();
    return msg_e'($urandom_range(0, 7));
  endfunction

  // Stimulus for cycle n+1
  // An MSHR that can still go out, which the random traffic shows only for
  // a line that the node neither owns nor holds a window on. In the node
  // the L2 misses only on lines it does not own, and the request engine's
  // own hold covers the window.
  function automatic bit mshr_may_issue(line_addr_t line);
    foreach (mshr_view[index]) begin
      if (mshr_view[index].valid && mshr_view[index].line == line &&
          mshr_view[index].phase inside {MshrQueued, MshrHeld}) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  task automatic drive_next();
    bit stage_busy;
    bit fill_owned;
    line_addr_t fill_line;
    int next;
    int phase;
    stop_view_t slot;
    probe_t probe;
    next = n + 1;
    phase = next % 3;
    fill_owned = 1'b0;
    fill_line = '0;
    slot = '0;
    slot.valid = 1'b1;
    slot.parity_ok = 1'b1;
    slot.hdr.ring_ready = 1'b1;
    slot.hdr.kind = slot_kind_e'(phase);
    slot.hdr.frame = frame_t'((next / 3) % 8);

    if (random_traffic) begin
      if (phase < 2) begin
        if (pipe.exists(next - 3)) slot.hdr.resp = random_field();
        if ($urandom_range(0, 99) < 45) begin
          slot.hdr.valid = 1'b1;
          slot.hdr.msg = random_probe_msg();
          slot.hdr.line = pool[phase][$urandom_range(0, pool[phase].size()-1)];
          slot.hdr.source = random_source();
          slot.hdr.tag = tag_t'($urandom);
          // Escalated probes stay on four lines, within the unit's records
          slot.hdr.escalated = $urandom_range(0, 9) == 0 && slot.hdr.line == pool[phase][0] ||
              slot.hdr.line == pool[phase][1] && $urandom_range(0, 9) == 0;
        end else if ($urandom_range(0, 19) == 0) begin
          slot.hdr.valid = 1'b1;
          slot.hdr.msg = MsgEvictNotice;
          slot.hdr.line = pool[phase][$urandom_range(0, pool[phase].size()-1)];
          slot.hdr.source = random_source();
        end
      end else if (pass_queue.size() != 0 && pass_queue[0].at <= next) begin
        sent_t pass;
        pass = pass_queue.pop_front();
        slot.hdr.valid = 1'b1;
        slot.hdr.msg = pass.msg;
        slot.hdr.line = pass.line;
        slot.hdr.source = StopId;
        slot.hdr.update_home = pass.msg == MsgDataReply && pass.owner;
      end
      if ($urandom_range(0, 199) == 0) slot.valid = 1'b0;
    end else begin
      if (script_probe.exists(next)) begin
        probe = script_probe[next];
        slot.hdr.valid = 1'b1;
        slot.hdr.msg = probe.msg;
        slot.hdr.line = probe.line;
        slot.hdr.source = probe.source;
        slot.hdr.tag = probe.tag;
        slot.hdr.escalated = probe.escalated;
      end
      if (script_field.exists(next)) slot.hdr.resp = script_field[next];
      if (script_block.exists(next)) slot = script_block[next];
    end
    view <= slot;

    // Inserts reported by the node's ring port
    // A block is taken only from the cycle after the staged one is inserted
    stage_busy = stage_valid;
    sent_valid <= 1'b0;
    sent_owner <= 1'b0;
    begin
      sent_t sent;
      bit insert;
      insert = 1'b0;
      if (stage_valid && stage.at <= next) begin
        sent = stage;
        stage_valid = 1'b0;
        insert = 1'b1;
      end else if (sent_queue.size() != 0 && sent_queue[0].at <= next &&
                   !(stage_valid && stage.line == sent_queue[0].line)) begin
        sent   = sent_queue.pop_front();
        insert = 1'b1;
      end
      if (insert) begin
        sent_valid <= 1'b1;
        sent_line  <= sent.line;
        sent_owner <= sent.owner;
        if (sent.msg != MsgEvictNotice && $urandom_range(0, 1)) begin
          pass_queue.push_back('{next + 24, sent.line, sent.msg, sent.owner});
        end
      end
    end

    // L2 side
    snoop_cmd_ready <= 1'b1;
    if (random_traffic && $urandom_range(0, 15) == 0) reply_room <= $urandom_range(0, 2) != 0;
    block_send_ready <= !stage_busy && (random_traffic ? $urandom_range(0, 99) < 60 : 1'b1);
    snoop_data_valid <= 1'b0;
    // No data during a reset, whose release the DUT's checks see at once
    if (rst_n && data_returns.size() != 0 && data_returns[0].at <= next) begin
      snoop_data_valid <= 1'b1;
      snoop_data <= data_returns[0].data;
    end

    // Hand-overs: scripted ones wait for ready, random ones are offered in
    // the bank-read cycle only, from the state of that moment
    dir_update_valid <= 1'b0;
    if (offer_valid && next >= offer_from) begin
      dir_update_valid <= 1'b1;
      dir_update <= offer;
    end else if (random_traffic && phase != 0 && $urandom_range(0, 99) < 35) begin
      line_addr_t line;
      int way;
      line = pool[phase-1][$urandom_range(0, pool[phase-1].size()-1)];
      if (ref_state.exists(line)) begin
        if (ref_state[line] == LineE && $urandom_range(0, 1)) begin
          dir_update_valid <= 1'b1;
          dir_update <= '{op: DirState, line: line, way: way_t'(ref_way[line]), state: LineM};
        end else if (ref_state[line] == LineM && $urandom_range(0, 2) == 0) begin
          dir_update_valid <= 1'b1;
          dir_update <= '{op: DirState, line: line, way: way_t'(ref_way[line]), state: LineS};
        end else begin
          dir_update_valid <= 1'b1;
          dir_update <= '{
              op: DirEvict,
              line: line,
              way: way_t'(ref_way[line]),
              state: ref_state[line]
          };
        end
      end else if (!window_live(line, next)) begin
        line_state_e state;
        way   = free_way(line);
        state = line_state_e'($urandom_range(1, 3));
        if (state != LineS && mshr_may_issue(line)) state = LineS;
        if (way >= 0) begin
          dir_update_valid <= 1'b1;
          dir_update <= '{op: DirFill, line: line, way: way_t'(way), state: state};
          fill_owned = state != LineS;
          fill_line  = line;
        end
      end
    end

    if (random_traffic) begin
      miss_taken <= $urandom_range(0, 7) == 0;
      miss_line  <= pool[$urandom_range(0, 1)][$urandom_range(0, 5)];
    end
    if (random_traffic && $urandom_range(0, 15) == 0) begin
      int index;
      mshr_view_t entry;
      index = $urandom_range(0, Mshrs - 1);
      entry = '0;
      entry.valid = $urandom_range(0, 1);
      entry.line = pool[$urandom_range(0, 1)][$urandom_range(0, 5)];
      entry.msg = msg_e'($urandom_range(0, 2));
      entry.phase = mshr_phase_e'($urandom_range(0, 5));
      entry.exclusive = $urandom_range(0, 1);
      if (entry.valid && entry.phase inside {MshrQueued, MshrHeld} && ((ref_state.exists(
              entry.line
          ) && ref_state[entry.line] inside {LineE, LineM}) ||
              (fill_owned && fill_line == entry.line) || window_live(
              entry.line, next
          ) || window_live(
              entry.line, next + 1
          ))) begin
        entry.phase = MshrInFlight;
      end
      mshr_view[index] <= entry;
    end
    // The L2 owes its core a fill of M or a grant of a line it holds E or M
    if (random_traffic && $urandom_range(0, 15) == 0) begin
      int entry;
      line_addr_t line;
      entry = $urandom_range(0, OwedEntries - 1);
      line  = pool[$urandom_range(0, 1)][$urandom_range(0, 5)];
      owed[entry] <= '{
          valid:
          ref_state.exists
          (
              line
          ) &&
          ref_state[line]
          inside {
          LineE
          ,
          LineM
          } && $urandom_range(
              0, 1
          ),
          line: line
      };
    end
    if (random_traffic && $urandom_range(0, 63) == 0) begin
      reservation.valid  <= $urandom_range(0, 2) == 0;
      reservation.window <= $urandom_range(0, 1);
      reservation.line   <= pool[$urandom_range(0, 1)][$urandom_range(0, 5)];
    end
  endtask

  // Named checks read what the monitor saw at a cycle
  probe_resp_t seen_resp[int];
  bit seen_write[int];
  bit seen_lookup[int];
  bit seen_lock[2][int];
  line_addr_t seen_lock_line[2][int];
  bit seen_protocol_error[int];
  bit seen_closed[int];
  bit seen_hold[int];
  int sent_cycle = -1;
  bit seen_resv_nack[int];

  // Request-engine hold and probe_seen as seen by the named checks
  int hold_cycle = -1;
  int accept_delay = 0;
  int free_at = -1;
  line_addr_t free_line;
  line_addr_t hold_line;
  int seen_cycle = -1;
  bit seen_nacked;

  // Cycle loop, with what the named checks read
  always @(posedge clk) begin
    if (rst_n) begin
      seen_write[n]  = resp_write;
      seen_lookup[n] = events.probe_seen;
      seen_resp[n]   = resp;
      for (int half = 0; half < 2; half++) begin
        seen_lock[half][n] = snoop_lock[half].valid;
        seen_lock_line[half][n] = snoop_lock[half].line;
      end
      seen_protocol_error[n] = events.bad_response;
      seen_closed[n] = windows_closed;
      seen_hold[n] = mshr_window[3];
      if (sent_valid && sent_owner) sent_cycle = n;
      seen_resv_nack[n] = events.resv_nack;
      if (invalidation_valid) begin
        hold_cycle = n;
        hold_line  = invalidation_line;
      end
      if (probe_seen_valid) begin
        seen_cycle  = n;
        seen_nacked = probe_seen.nacked;
      end
      reference_step();
      since_reset++;
      // The request engine frees the MSHR of a filled line once the core
      // has accepted the fill, accept_delay cycles after the install
      if (offer_valid && dir_update_valid && dir_update_ready) begin
        offer_valid = 1'b0;
        free_line = offer.line;
        free_at = n + accept_delay;
      end
      if (free_at >= 0 && n >= free_at) begin
        for (int index = 0; index < Mshrs; index++) begin
          if (mshr_view[index].line == free_line) mshr_view[index] <= '0;
        end
        free_at = -1;
      end
    end
    drive_next();
    n++;
    if (n > Watchdog) $fatal(1, "watchdog: cycle %0d", n);
  end

  // Directed helpers
  task automatic wait_until(int cycle);
    while (n < cycle) @(posedge clk);
    #0.1;
  endtask

  task automatic put_probe(int cycle, msg_e msg, line_addr_t line, stop_id_t source = 4'd6,
                           bit escalated = 1'b0);
    script_probe[cycle] = '{1'b1, msg, line, source, tag_t'(cycle), escalated};
  endtask

  task automatic install(line_addr_t line, int way, line_state_e state);
    int start;
    start = n;
    offer = '{op: DirFill, line: line, way: way_t'(way), state: state};
    offer_from = n + 1;
    offer_valid = 1'b1;
    while (offer_valid) begin
      @(posedge clk);
      if (n > start + 30) $fatal(1, "hand-over of %h never taken", line);
    end
    #0.1;
  endtask

  // First cycle at or after from whose view shows the even probe slot
  function automatic int even_slot(int from);
    return from + (3 - from % 3) % 3;
  endfunction

  task automatic named(logic condition, string what);
    checks++;
    if (!condition) fail({case_name, ": ", what});
  endtask

  // Cycles in which half 0 held its lock on a line, from first to last
  function automatic bit locked_exactly(line_addr_t line, int first, int last);
    for (int cycle = first - 1; cycle <= last + 1; cycle++) begin
      bit want;
      want = cycle >= first && cycle <= last;
      if ((seen_lock[0].exists(
              cycle
          ) && seen_lock[0][cycle] && seen_lock_line[0][cycle] == line) != want) begin
        return 1'b0;
      end
    end
    return 1'b1;
  endfunction

  function automatic int cmd_cycle(snoop_action_e action, line_addr_t line);
    foreach (observed_cmd[index]) begin
      if (observed_cmd[index].action == action && observed_cmd[index].line == line) begin
        return observed_cmd_cycle[index];
      end
    end
    return -1;
  endfunction

  function automatic bit cmd_seen(snoop_action_e action, line_addr_t line, bit need_data);
    foreach (observed_cmd[index]) begin
      if (observed_cmd[index].action == action && observed_cmd[index].line == line &&
          observed_cmd[index].need_data == need_data) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  // Directed cases
  task automatic run_case();
    line_addr_t a, b, c;
    int t;
    int first;
    a = make_line(26'h00011, 7'h05, 1'b0);
    b = make_line(26'h00001, 7'h09, 1'b0);
    c = make_line(26'h00040, 7'h09, 1'b0);
    case (case_name)
      "fill_in_read_cycle_owner": begin
        mshr_view[0] <= '{
            valid: 1'b1,
            line: a,
            msg: MsgReadUnique,
            phase: MshrFilling,
            exclusive: 1'b0,
            escalated: 1'b0
        };
        t = even_slot(n + 6);
        put_probe(t, MsgReadShared, a);
        offer = '{op: DirFill, line: a, way: 3'd2, state: LineM};
        offer_from = t + 1;
        offer_valid = 1'b1;
        wait_until(t + 12);
        named(handover_cycle.size() != 0 && handover_cycle[$] == t + 1, "fill taken at t+1");
        named(!bank_read_seen[t+1], "no bank read at t+1");
        named(seen_write[t+3] && seen_resp[t+3] == AckData, "ack with data at t+3");
        named(cmd_seen(SnoopShare, a, 1'b1), "SnoopShare with data");
        named(ref_state.exists(a) && ref_state[a] == LineS && window_live(a, t + 4),
              "A in S, window open");
      end
      "fill_in_read_cycle_sharer": begin
        t = even_slot(n + 6);
        put_probe(t, MsgReadUnique, b);
        offer = '{op: DirFill, line: b, way: 3'd1, state: LineS};
        offer_from = t + 1;
        offer_valid = 1'b1;
        wait_until(t + 20);
        named(handover_cycle[$] == t + 1, "install taken at t+1");
        named(!seen_write[t+3], "no response at t+3");
        named(cmd_seen(SnoopInvalidate, b, 1'b0), "SnoopInvalidate for B");
        // B must be gone from the dual tags: a later ReadUnique finds nothing
        put_probe(t + 21, MsgReadUnique, b);
        wait_until(t + 30);
        named(observed_cmd.size() == 1, "no second command for B");
      end
      "fill_between_decision_and_commit_2", "fill_between_decision_and_commit_3",
      "fill_between_decision_and_commit_1": begin
        int ready;
        ready = case_name == "fill_between_decision_and_commit_1" ? 1 :
            case_name == "fill_between_decision_and_commit_2" ? 2 : 3;
        mshr_view[0] <= '{
            valid: 1'b1,
            line: a,
            msg: MsgReadUnique,
            phase: MshrWon,
            exclusive: 1'b0,
            escalated: 1'b0
        };
        t = even_slot(n + 6);
        put_probe(t, MsgReadUnique, a, 4'd6);
        put_probe(t + 3, MsgReadUnique, a, 4'd7);
        offer = '{op: DirFill, line: a, way: 3'd0, state: LineM};
        offer_from = t + ready;
        offer_valid = 1'b1;
        wait_until(t + 12);
        if (ready == 1) begin
          named(handover_cycle[$] == t + 1, "install at t+1");
          named(seen_write[t+3] && seen_resp[t+3] == AckData, "t+3 ack with data");
          named(seen_write[t+6] && seen_resp[t+6] == Nack, "t+6 nack from the window");
          named(cmd_seen(SnoopGiveUp, a, 1'b1), "give-up with data");
        end else begin
          named(handover_cycle[$] == t + 4, "install at t+4");
          named(seen_write[t+3] && seen_resp[t+3] == Nack, "t+3 nack");
          named(seen_write[t+6] && seen_resp[t+6] == AckData, "t+6 ack with data");
          named(cmd_seen(SnoopGiveUp, a, 1'b1), "give-up with data");
        end
        named(!ref_state.exists(a), "A invalid");
      end
      "counter_update_at_hand_over": begin
        install(b, 0, LineS);
        t = even_slot(n + 6);
        put_probe(t, MsgWritePartial, b);
        put_probe(t + 3, MsgReadShared, b);
        offer = '{op: DirFill, line: c, way: 3'd1, state: LineS};
        offer_from = t + 4;
        offer_valid = 1'b1;
        put_probe(t + 6, MsgReadUnique, c);
        wait_until(t + 14);
        named(handover_cycle[$] == t + 4, "install of C at t+4");
        named(bank_read_seen[t+7], "bank read at t+7");
        named(!seen_write[t+9], "no response at t+9");
        named(cmd_seen(SnoopInvalidate, b, 1'b0) && cmd_seen(SnoopInvalidate, c, 1'b0),
              "B and C invalidated");
      end
      "commit_write_before_hand_over": begin
        install(b, 0, LineS);
        for (int way = 1; way < 8; way++)
        install(make_line(26'h100 + way, 7'h09, 1'b0), way, LineS);
        t = even_slot(n + 6);
        put_probe(t, MsgUpgrade, b);
        offer = '{op: DirFill, line: c, way: 3'd0, state: LineS};
        offer_from = t + 4;
        offer_valid = 1'b1;
        put_probe(t + 6, MsgReadUnique, c);
        wait_until(t + 14);
        named(handover_cycle[$] == t + 4, "install of C at t+4");
        named(cmd_seen(SnoopInvalidate, c, 1'b0), "SnoopInvalidate for C at t+9");
      end
      "upgrade_behind_invalidation_ack", "upgrade_behind_invalidation_nack": begin
        bit acked;
        acked = case_name == "upgrade_behind_invalidation_ack";
        install(a, 4, LineS);
        mshr_view[1] <= '{
            valid: 1'b1,
            line: a,
            msg: MsgUpgrade,
            phase: MshrQueued,
            exclusive: 1'b0,
            escalated: 1'b0
        };
        t = even_slot(n + 6);
        put_probe(t, MsgReadUnique, a);
        script_field[t+3] = acked ? Ack : Nack;
        wait_until(t + 10);
        named(ref_state.exists(a) == !acked, acked ? "A invalidated" : "A kept");
        named(cmd_seen(SnoopInvalidate, a, 1'b0) == acked, "invalidate command");
        named(hold_cycle == t + 3 && hold_line == a, "Upgrade held at t+3");
        named(seen_nacked == !acked && seen_cycle == t + 3, "probe_seen nacked flag");
      end
      "counter_update_order": begin
        line_addr_t lines [8];
        line_addr_t ninth;
        for (int way = 0; way < 8; way++) begin
          lines[way] = make_line(26'h00001 + (way << 12) + (way << 18), 7'h09, 1'b0);
        end
        ninth = make_line(26'h00001 + (26'h3 << 6) + (26'h3 << 12), 7'h09, 1'b0);
        for (int way = 0; way < 8; way++) install(lines[way], way, LineS);
        t = even_slot(n + 6);
        put_probe(t, MsgReadUnique, lines[3]);
        offer = '{op: DirFill, line: ninth, way: 3'd3, state: LineS};
        offer_from = t + 4;
        offer_valid = 1'b1;
        put_probe(t + 6, MsgReadUnique, ninth);
        wait_until(t + 14);
        named(handover_cycle[$] == t + 4, "install of the ninth line at t+4");
        named(bank_read_seen[t+7], "bank read at t+7");
        named(cmd_seen(SnoopInvalidate, ninth, 1'b0), "SnoopInvalidate for the ninth line");
      end
      "lock_owner_ack": begin
        install(a, 2, LineM);
        t = even_slot(n + 6);
        put_probe(t, MsgReadUnique, a);
        wait_until(t + 12);
        named(seen_write[t+3] && seen_resp[t+3] == AckData, "ack with data at t+3");
        named(cmd_cycle(SnoopGiveUp, a) == t + 4, "give-up offered at t+4");
        named(locked_exactly(a, t + 2, t + 4), "A locked from t+2 to t+4");
      end
      "lock_owner_nacked": begin
        install(a, 2, LineM);
        t = even_slot(n + 6);
        put_probe(t, MsgReadUnique, a);
        script_field[t+3] = Nack;
        wait_until(t + 12);
        named(!seen_write[t+3], "nothing written over the nack");
        named(observed_cmd.size() == 0, "no command");
        named(locked_exactly(a, t + 2, t + 3), "A locked at t+2 and t+3 only");
        named(ref_state[a] == LineM, "A kept in M");
      end
      "reply_room_nack": begin
        install(a, 2, LineM);
        reply_room <= 1'b0;
        t = even_slot(n + 6);
        put_probe(t, MsgReadShared, a);
        put_probe(t + 3, MsgReadOnce, a);
        wait_until(t + 12);
        named(seen_write[t+3] && seen_resp[t+3] == Nack, "ReadShared nacked for lack of room");
        named(seen_write[t+6] && seen_resp[t+6] == Nack, "ReadOnce nacked for lack of room");
        named(observed_cmd.size() == 0 && expected_blocks.size() == 0, "no command, no reply");
        named(locked_exactly(a, t + 2, t + 3), "lock ends at the commit");
        named(ref_state[a] == LineM, "A kept in M");
        // An owner action without data needs no room
        put_probe(t + 15, MsgWriteFull, a);
        wait_until(t + 24);
        named(seen_write[t+18] && seen_resp[t+18] == Ack, "WriteFull acked without room");
        named(cmd_cycle(SnoopInvalidate, a) == t + 19, "invalidation offered at t+19");
        named(!ref_state.exists(a), "A invalid");
      end
      "reservation_window": begin
        install(a, 2, LineM);
        reservation <= '{valid: 1'b1, window: 1'b1, line: a};
        t = even_slot(n + 6);
        put_probe(t, MsgReadUnique, a, 4'd6);
        put_probe(t + 3, MsgReadUnique, a, 4'd7, 1'b1);
        wait_until(t + 12);
        named(seen_write[t+3] && seen_resp[t+3] == Nack && seen_resv_nack[t+3],
              "plain probe nacked for the reservation");
        named(seen_write[t+6] && seen_resp[t+6] == AckData && !seen_resv_nack[t+6],
              "escalated probe acked with data");
        named(cmd_cycle(SnoopGiveUp, a) == t + 7, "give-up offered at t+7");
      end
      "reservation_closed": begin
        install(a, 2, LineM);
        reservation <= '{valid: 1'b1, window: 1'b0, line: a};
        t = even_slot(n + 6);
        put_probe(t, MsgReadShared, a);
        wait_until(t + 12);
        named(seen_write[t+3] && seen_resp[t+3] == AckData && !seen_resv_nack[t+3],
              "acked while the window is low");
        named(cmd_cycle(SnoopShare, a) == t + 4, "share offered at t+4");
      end
      "upgrade_node_owner": begin
        install(a, 2, LineE);
        t = even_slot(n + 6);
        put_probe(t, MsgUpgrade, a);
        wait_until(t + 12);
        named(seen_write[t+3] && seen_resp[t+3] == Nack, "Upgrade nacked");
        named(seen_protocol_error[t+3], "protocol error counted at t+3");
        named(observed_cmd.size() == 0 && expected_blocks.size() == 0, "no command, no reply");
        named(ref_state[a] == LineE, "A kept in E");
      end
      "saturated_sharer_invalidation": begin
        line_addr_t lines[6];
        reply_room <= 1'b0;
        for (int index = 0; index < 6; index++) begin
          lines[index] = make_line(26'h00200 + index, 7'h11, 1'(index % 2));
          install(lines[index], index / 2, LineS);
        end
        t = even_slot(n + 6);
        // Two a frame, acked upstream except the last pair
        for (int index = 0; index < 6; index++) begin
          put_probe(t + 3 * (index / 2) + index % 2, MsgReadUnique, lines[index]);
          if (index < 4) script_field[t+3*(index/2)+index%2+3] = Ack;
        end
        wait_until(t + 20);
        for (int index = 0; index < 6; index++) begin
          int commit;
          commit = t + 3 * (index / 2) + index % 2 + 3;
          named(cmd_cycle(SnoopInvalidate, lines[index]) == commit + 1, $sformatf(
                "line %0d invalidated in the cycle after its commit", index));
          named(!ref_state.exists(lines[index]), $sformatf("line %0d gone", index));
        end
        named(observed_cmd.size() == 6, "six commands");
      end
      "fill_held_by_core": begin
        // The line is installed at t+1, but the core takes the fill only
        // twelve cycles later, and rule 5 holds until then
        mshr_view[0] <= '{
            valid: 1'b1,
            line: a,
            msg: MsgReadUnique,
            phase: MshrFilling,
            exclusive: 1'b1,
            escalated: 1'b0
        };
        accept_delay = 12;
        t = even_slot(n + 6);
        put_probe(t, MsgReadShared, a);
        put_probe(t + 3, MsgReadUnique, a);
        put_probe(t + 9, MsgReadShared, a);
        put_probe(t + 15, MsgReadShared, a);
        offer = '{op: DirFill, line: a, way: 3'd2, state: LineM};
        offer_from = t + 1;
        offer_valid = 1'b1;
        wait_until(t + 24);
        named(handover_cycle[$] == t + 1, "fill installed at t+1");
        named(seen_resp[t+3] == Nack && seen_resp[t+6] == Nack && seen_resp[t+12] == Nack,
              "nacked while the core has not taken the fill");
        named(seen_write[t+18] && seen_resp[t+18] == AckData, "acked once the MSHR is free");
        named(cmd_cycle(SnoopShare, a) == t + 19, "share offered at t+19");
      end
      "owed_grant": begin
        // The L2 answered the core's Upgrade from its E copy, and the grant
        // waits for the core. Every probe to the line is nacked until the
        // core takes it, and the next WriteFull is acked.
        install(a, 2, LineM);
        owed[3] <= '{valid: 1'b1, line: a};
        t = even_slot(n + 6);
        put_probe(t, MsgWriteFull, a);
        put_probe(t + 3, MsgReadShared, a);
        put_probe(t + 6, MsgUpgrade, a);
        put_probe(t + 9, MsgReadUnique, a, 4'd6, 1'b1);
        wait_until(t + 13);
        owed[3] <= '{valid: 1'b0, line: a};
        put_probe(t + 15, MsgWriteFull, a);
        wait_until(t + 24);
        named(seen_write[t+3] && seen_resp[t+3] == Nack, "WriteFull nacked");
        named(seen_write[t+6] && seen_resp[t+6] == Nack, "ReadShared nacked");
        named(seen_write[t+9] && seen_resp[t+9] == Nack && !seen_protocol_error[t+9],
              "Upgrade nacked without a protocol error");
        named(seen_write[t+12] && seen_resp[t+12] == Nack, "escalated ReadUnique nacked");
        named(seen_write[t+18] && seen_resp[t+18] == Ack, "WriteFull acked once the core has it");
        named(cmd_cycle(SnoopInvalidate, a) == t + 19, "invalidation offered at t+19");
        named(observed_cmd.size() == 1, "no command while owed");
        named(!ref_state.exists(a), "A invalid");
      end
      "clean_hand_over_window": begin
        // The core cleans A, which the node holds in M: the write-back
        // carries ownership to the home, so the node nacks until a loop
        // after the write-back was inserted
        install(a, 2, LineM);
        t = even_slot(n + 3);
        offer = '{op: DirState, line: a, way: 3'd2, state: LineS};
        offer_from = t + 1;
        offer_valid = 1'b1;
        put_probe(t + 3, MsgReadShared, a);
        wait_until(t + 9);
        named(handover_cycle[$] == t + 1, "clean taken at t+1");
        named(seen_write[t+6] && seen_resp[t+6] == Nack, "ReadShared nacked in the window");
        wait_until(t + 80);
        named(sent_cycle > t + 1, "write-back inserted");
        named(!seen_closed[sent_cycle] && !seen_closed[sent_cycle+WindowCycles-2],
              "window open until a loop after the write-back was inserted");
        named(seen_closed[sent_cycle+WindowCycles+2], "window closed after that loop");
        named(ref_state[a] == LineS, "A kept in S");
      end
      "own_request_in_window": begin
        // The node gives A up to a reader and its core then stores to A:
        // the Upgrade waits until a loop after the data reply left
        install(a, 2, LineE);
        t = even_slot(n + 6);
        put_probe(t, MsgReadShared, a);
        // The miss is taken one cycle before its MSHR shows, as in the
        // request engine
        wait_until(t + 6);
        miss_taken <= 1'b1;
        miss_line  <= a;
        @(posedge clk);
        #0.1;
        miss_taken <= 1'b0;
        first = n + 1;
        mshr_view[3] <= '{
            valid: 1'b1,
            line: a,
            msg: MsgUpgrade,
            phase: MshrQueued,
            exclusive: 1'b0,
            escalated: 1'b0
        };
        wait_until(t + 80);
        named(seen_write[t+3] && seen_resp[t+3] == AckData, "ReadShared acked with data");
        named(sent_cycle > t + 3, "data reply inserted");
        named(seen_hold[first] && seen_hold[first+1] && seen_hold[sent_cycle+WindowCycles-2],
              "request held in the window from the MSHR's first cycle");
        named(!seen_hold[sent_cycle+WindowCycles+2], "request free a loop after the reply left");
      end
      "reply_room_escalated": begin
        // With the L2 out of room a plain ReadShared is nacked, and an
        // escalated one from the same requester is acked with data
        install(a, 2, LineM);
        reply_room <= 1'b0;
        t = even_slot(n + 6);
        put_probe(t, MsgReadShared, a, 4'd6);
        put_probe(t + 3, MsgReadShared, a, 4'd6, 1'b1);
        wait_until(t + 14);
        named(seen_write[t+3] && seen_resp[t+3] == Nack, "plain probe nacked for lack of room");
        named(seen_write[t+6] && seen_resp[t+6] == AckData, "escalated probe acked with data");
        named(cmd_cycle(SnoopShare, a) == t + 7, "share offered at t+7");
      end
      "read_once_ahead_of_owner_reply": begin
        // A ReadOnce reply leaves ahead of the ReadShared reply that carries
        // ownership, and each waits 40 cycles for its slot. The window stays
        // held until the second one is inserted, so a ReadUnique that comes
        // a loop after the first insert is still nacked.
        install(a, 2, LineE);
        insert_delay = 40;
        t = even_slot(n + 6);
        put_probe(t, MsgReadOnce, a, 4'd6);
        put_probe(t + 3, MsgReadShared, a, 4'd7);
        put_probe(t + 81, MsgReadUnique, a, 4'd8);
        wait_until(t + 88);
        named(seen_write[t+3] && seen_resp[t+3] == AckData, "ReadOnce acked with data");
        named(seen_write[t+6] && seen_resp[t+6] == AckData, "ReadShared acked with data");
        named(seen_write[t+84] && seen_resp[t+84] == Nack,
              "ReadUnique nacked while the owner reply waits");
        wait_until(t + 170);
        named(sent_cycle > t + 84, "owner reply inserted after the ReadUnique passed");
        named(!seen_closed[sent_cycle+WindowCycles-2], "window open a loop after the insert");
        named(seen_closed[sent_cycle+WindowCycles+2], "window closed after that loop");
        named(ref_state[a] == LineS, "A kept in S");
      end
      "escalation_record_three_loops": begin
        // Escalated ReadUniques to A and C from node 6, nacked upstream, so
        // the owner only records them. A loop is 24 cycles. Node 7's
        // ReadShared to C is nacked inside three loops and acked after
        // them. A is sent again two loops later, which restarts its record,
        // so node 7 is nacked until three loops after that pass.
        install(a, 2, LineM);
        install(c, 3, LineM);
        t = even_slot(n + 6);
        put_probe(t, MsgReadUnique, a, 4'd6, 1'b1);
        script_field[t+3] = Nack;
        put_probe(t + 3, MsgReadUnique, c, 4'd6, 1'b1);
        script_field[t+6] = Nack;
        put_probe(t + 69, MsgReadShared, c, 4'd7);
        put_probe(t + 48, MsgReadUnique, a, 4'd6, 1'b1);
        script_field[t+51] = Nack;
        put_probe(t + 93, MsgReadShared, a, 4'd7);
        put_probe(t + 117, MsgReadShared, a, 4'd7);
        put_probe(t + 84, MsgReadShared, c, 4'd7);
        put_probe(t + 129, MsgReadShared, a, 4'd7);
        wait_until(t + 140);
        named(seen_write[t+72] && seen_resp[t+72] == Nack,
              "C nacked for node 7 inside three loops");
        named(seen_write[t+87] && seen_resp[t+87] == AckData,
              "C acked for node 7 after three loops");
        named(seen_write[t+96] && seen_resp[t+96] == Nack,
              "A nacked for node 7 past three loops of the first pass");
        named(seen_write[t+120] && seen_resp[t+120] == Nack,
              "A nacked for node 7 inside three loops of the second pass");
        named(seen_write[t+132] && seen_resp[t+132] == AckData,
              "A acked for node 7 after three loops of the second pass");
      end
      default: $fatal(1, "unknown case %s", case_name);
    endcase
  endtask

  task automatic do_reset(int hold);
    rst_n <= 1'b0;
    repeat (hold) @(posedge clk);
    reset_model();
    mshr_view   <= '0;
    owed        <= '0;
    miss_taken  <= 1'b0;
    reservation <= '0;
    reply_room  <= 1'b1;
    offer_valid = 1'b0;
    rst_n <= 1'b1;
    since_reset = 0;
  endtask

  initial begin
    if (!$value$plusargs("mode=%s", mode)) mode = "random";
    if (!$value$plusargs("case=%s", case_name)) case_name = "";
    if (!$value$plusargs("cycles=%d", cycles_limit)) cycles_limit = 20000;
    if (!$value$plusargs("reset_at=%d", reset_at)) reset_at = 0;
    rt_cfg = '0;
    rt_cfg.filter_enable = !$test$plusargs("filter_off");
    clear = 1'b0;
    view = '0;
    mshr_view = '0;
    owed = '0;
    miss_taken = 1'b0;
    miss_line = '0;
    reservation = '0;
    reply_room = 1'b1;
    snoop_cmd_ready = 1'b1;
    snoop_data_valid = 1'b0;
    snoop_data = '0;
    dir_update_valid = 1'b0;
    dir_update = '0;
    block_send_ready = 1'b1;
    sent_valid = 1'b0;
    sent_line = '0;
    sent_owner = 1'b0;
    for (int half = 0; half < 2; half++) begin
      for (int index = 0; index < 6; index++) begin
        // Four lines share set 3 and two hashes, two sit in set 12
        pool[half].push_back(make_line(
                             index < 4 ? 26'h40 * (index / 2) + 26'h1 + index % 2 : 26'h7 + index,
                             index < 4 ? 7'd3 : 7'd12,
                             1'(half)
                             ));
      end
    end
    reset_model();
    repeat (3) @(posedge clk);
    do_reset(1);
    wait_until(2);
    while (clear_busy) @(posedge clk);
    wait_until(n + 2);

    if (mode == "directed") begin
      run_case();
      wait_until(n + 40);
    end else begin
      random_traffic = 1'b1;
      while (since_reset < cycles_limit) begin
        @(posedge clk);
        #0.1;
        if (reset_at != 0 && n >= reset_at) begin
          int hold;
          int first;
          // Reset in mid-traffic, then a probe in the first cycle out of reset
          hold = 3 + (3 - (n + 3) % 3) % 3;
          random_traffic = 1'b0;
          script_probe.delete();
          first = n + hold;
          put_probe(first, MsgReadUnique, pool[0][0], 4'd5);
          do_reset(hold);
          @(posedge clk);
          #0.1;
          wait_until(first + 5);
          named(seen_lookup.exists(first) && seen_lookup[first],
                "probe in the first cycle after reset");
          random_traffic = 1'b1;
          reset_at = 0;
        end
      end
      random_traffic = 1'b0;
      wait_until(n + 200);
      check(expected_cmds.size() == 0, "commands still expected at the end");
      check(expected_blocks.size() == 0, "blocks still expected at the end");
      $display(
          "acks %0d, nacks %0d, owner actions %0d, sharer invalidations %0d, blocks %0d, hand-overs %0d",
          covered_acks, covered_nacks, covered_actions, covered_invalidations, covered_blocks,
          covered_handovers);
      $display("locked cycles %0d, room nacks %0d, reservation nacks %0d, protocol errors %0d",
               covered_locks, covered_room_nacks, covered_resv_nacks, covered_protocol_errors);
      $display("owner decisions on a line owed to the core %0d", covered_owed_nacks);
      check(
          covered_acks > 20 && covered_nacks > 20 && covered_actions > 20 &&
            covered_invalidations > 5 && covered_blocks > 10 && covered_handovers > 50 &&
            covered_locks > 40 && covered_room_nacks > 2 && covered_protocol_errors > 2 &&
            covered_owed_nacks > 2,
          "random stream covered too few cases");
    end

    if (errors == 0 && checks > 100) begin
      $display("checks: %0d", checks);
      $display("TEST PASSED");
    end else begin
      $error("%0d errors in %0d checks", errors, checks);
    end
    $finish;
  end

endmodule
