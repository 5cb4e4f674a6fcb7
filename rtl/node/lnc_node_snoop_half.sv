// One parity half of the snoop pipeline. A probe seen at t reads its filter
// counter at t, the dual-tag bank at t+1 when the counter is nonzero, is
// decided at t+2 against the MSHR view, the fills and grants that the L2
// owes its core, and the half's windows and records, and commits at t+3
// into the trailing slot, where the first response wins.
// The commit's command reaches the L2 at t+4, and an owner's line stays
// locked in the L2 from t+2 until then. Core-side hand-overs are taken only
// in the bank-read cycle, so nothing a decision reads changes before it.
module lnc_node_snoop_half #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter lnc_pkg::stop_id_t StopId = '0,
    parameter logic Parity = 1'b0,
    parameter int unsigned WindowEntries = 8,
    parameter int unsigned RecordEntries = 4,
    parameter type mshr_view_t = lnc_node_pkg::mshr_view_t,
    parameter type dir_update_t = lnc_node_pkg::dir_update_t,
    parameter type snoop_cmd_t = lnc_node_pkg::snoop_cmd_t,
    parameter type probe_seen_t = lnc_node_pkg::probe_seen_t,
    parameter type snoop_lock_t = lnc_node_pkg::snoop_lock_t,
    parameter type reservation_t = lnc_node_pkg::reservation_t,
    parameter type owed_t = lnc_node_pkg::owed_t,
    localparam int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned OwedEntries = lnc_node_pkg::OwedEntries,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Cfg.l2_sets),
    localparam int unsigned LineTagWidth = lnc_pkg::LineAddrWidth - SetWidth
) (
    input  logic                             clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Cold start
    input  logic                             clear_i,
    output logic                             clear_busy_o,
    // Stop view and response write. Parity is already folded into its valid bit.
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::stop_view_t              view_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                             filter_enable_i,
    output logic                             resp_write_o,
    output lnc_pkg::probe_resp_t             resp_o,
    // Decision sources
    input  mshr_view_t           [Mshrs-1:0] mshr_view_i,
    // Only the window and the line of the reservation matter here
    // verilator lint_off UNUSEDSIGNAL
    input  reservation_t                     reservation_i,
    // verilator lint_on UNUSEDSIGNAL
    // Fills of M and grants that the core has not taken yet
    input  owed_t                            owed_i,
    input  logic                             reply_free_i,
    input  logic                             reply_free_escalated_i,
    input  logic                             reply_room_i,
    output logic                             reply_pending_o,
    output logic                             reply_reserve_o,
    output logic                             reply_release_o,
    // Hand-over, already steered to this half
    input  logic                             dir_update_valid_i,
    output logic                             dir_update_ready_o,
    input  dir_update_t                      dir_update_i,
    // Ownership message inserted by the node's ring port
    input  logic                             sent_valid_i,
    input  lnc_pkg::line_addr_t              sent_line_i,
    // Commit outputs; the command is offered one cycle after the commit
    output logic                             cmd_valid_o,
    output snoop_cmd_t                       cmd_o,
    output snoop_lock_t                      lock_o,
    output logic                             reply_push_o,
    output lnc_pkg::msg_e                    reply_msg_o,
    output lnc_pkg::line_addr_t              reply_line_o,
    output lnc_pkg::stop_id_t                reply_dest_o,
    output lnc_pkg::tag_t                    reply_tag_o,
    output logic                             reply_update_home_o,
    output logic                             reply_keep_shared_o,
    output logic                             probe_seen_valid_o,
    output probe_seen_t                      probe_seen_o,
    output logic                             seen_nacked_o,
    output logic                             invalidation_valid_o,
    output lnc_pkg::line_addr_t              invalidation_line_o,
    output logic                             windows_closed_o,
    output logic                 [Mshrs-1:0] mshr_window_o,
    // Events
    output logic                             lookup_o,
    output logic                             bank_read_o,
    output logic                             nack_sent_o,
    output logic                             resv_nack_o,
    output logic                             protocol_error_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam slot_kind_e ProbeKind = Parity ? SlotProbeOdd : SlotProbeEven;
  localparam int unsigned BankSetWidth = SetWidth - 1;
  localparam int unsigned WindowIndexWidth = $clog2(WindowEntries);

  typedef logic [BankSetWidth-1:0] bank_set_t;
  typedef logic [LineTagWidth-1:0] line_tag_t;
  typedef logic [WindowIndexWidth-1:0] window_index_t;

  // The filter half holds half the sets and half the counters
  function automatic cfg_t half_cfg(cfg_t cfg);
    cfg_t half;
    half = cfg;
    half.l2_sets = cfg.l2_sets >> 1;
    half.filter_counters = cfg.filter_counters >> 1;
    return half;
  endfunction

  localparam cfg_t FilterCfg = half_cfg(Cfg);

  // Each picks its own bits of the line
  // verilator lint_off UNUSEDSIGNAL
  function automatic bank_set_t bank_set_of(line_addr_t line);
    return line[SetWidth-1:1];
  endfunction

  function automatic line_tag_t tag_of(line_addr_t line);
    return line[LineAddrWidth-1:SetWidth];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic logic is_probe_msg(msg_e msg);
    return msg inside {MsgReadShared, MsgReadUnique, MsgUpgrade, MsgReadOnce, MsgWriteFull,
                       MsgWritePartial, MsgCleanLine, MsgFlushLine};
  endfunction

  typedef struct packed {
    line_addr_t line;
    msg_e       msg;
    stop_id_t   source;
    tag_t       tag;
    logic       escalated;
  } probe_t;

  // Decision result carried from t+2 to t+3
  typedef struct packed {
    probe_resp_t   resp;
    logic          act;
    snoop_action_e action;
    logic          need_data;
    line_state_e   new_state;
    logic          reply;
    msg_e          reply_msg;
    logic          reply_update_home;
    logic          reply_keep_shared;
    logic          window;
    logic          window_held;
    way_t          way;
    line_state_e   state;
    logic          sharer_invalidate;
    logic          owner;
    logic          reserved;
    logic          protocol_error;
    window_index_t window_index;
  } decision_t;

  // Stage t: lookup
  logic   lookup;
  logic   my_slot;
  probe_t view_probe;

  assign my_slot = view_i.valid && view_i.hdr.kind == ProbeKind;
  assign lookup = my_slot && view_i.hdr.valid && is_probe_msg(
      view_i.hdr.msg
  ) && view_i.hdr.source != StopId;
  assign view_probe = '{
          line: view_i.hdr.line,
          msg: view_i.hdr.msg,
          source: view_i.hdr.source,
          tag: view_i.hdr.tag,
          escalated: view_i.hdr.escalated
      };

  logic s1_valid_q;
  logic s2_valid_q;
  logic s3_valid_q;
  logic read_slot_q;
  probe_t s1_probe_q;
  probe_t s2_probe_q;
  probe_t s3_probe_q;
  decision_t s3_decision_q;
  logic bank_read_q;

  // Presence filter half
  logic present;
  logic filter_update_valid;
  logic filter_update_ready;
  line_addr_t filter_update_line;
  logic filter_update_increment;
  logic filter_busy;
  // The walks are followed through their busy outputs
  // verilator lint_off UNUSEDSIGNAL
  logic filter_done;
  logic bank_done;
  // verilator lint_on UNUSEDSIGNAL

  lnc_presence_filter #(
      .Cfg(FilterCfg)
  ) u_filter (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .clear_busy_o      (filter_busy),
      .clear_done_o      (filter_done),
      .read_valid_i      (lookup),
      .read_line_i       (view_i.hdr.line >> 1),
      .present_o         (present),
      .update_valid_i    (filter_update_valid),
      .update_ready_o    (filter_update_ready),
      .update_line_i     (filter_update_line >> 1),
      .update_increment_i(filter_update_increment)
  );

  // Dual-tag bank
  logic bank_read;
  logic bank_write_valid;
  logic bank_write_ready;
  line_addr_t bank_write_line;
  way_t bank_write_way;
  line_state_e bank_write_state;
  line_tag_t [Ways-1:0] bank_tags;
  line_state_e [Ways-1:0] bank_states;
  logic bank_busy;

  assign bank_read = s1_valid_q && (present || !filter_enable_i);

  lnc_dual_tags_bank #(
      .Cfg(Cfg)
  ) u_bank (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .clear_i      (clear_i),
      .clear_busy_o (bank_busy),
      .clear_done_o (bank_done),
      .read_valid_i (bank_read),
      .read_set_i   (bank_set_of(s1_probe_q.line)),
      .read_tags_o  (bank_tags),
      .read_states_o(bank_states),
      .write_valid_i(bank_write_valid),
      .write_ready_o(bank_write_ready),
      .write_set_i  (bank_set_of(bank_write_line)),
      .write_way_i  (bank_write_way),
      .write_tag_i  (tag_of(bank_write_line)),
      .write_state_i(bank_write_state)
  );

  assign clear_busy_o = filter_busy || bank_busy;

  // Transfer windows and escalation records
  logic window_open;
  logic window_room;
  logic window_room_escalated;
  window_index_t window_index;
  logic record_other;
  logic handover_room;
  logic handover;
  logic handover_window;
  logic own_pass;
  logic commit_window;
  logic record_write;

  line_addr_t [Mshrs-1:0] mshr_lines;

  for (genvar index = 0; index < Mshrs; index++) begin : g_mshr_lines
    assign mshr_lines[index] = mshr_view_i[index].line;
  end

  lnc_node_snoop_windows #(
      .Cfg          (Cfg),
      .Mshrs        (Mshrs),
      .WindowEntries(WindowEntries),
      .RecordEntries(RecordEntries)
  ) u_windows (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .probe_line_i    (s2_probe_q.line),
      .probe_source_i  (s2_probe_q.source),
      .window_open_o   (window_open),
      .window_room_o   (window_room),
      .escalated_room_o(window_room_escalated),
      .window_index_o  (window_index),
      .record_other_o  (record_other),
      .commit_open_i   (commit_window),
      .commit_index_i  (s3_decision_q.window_index),
      .commit_held_i   (s3_decision_q.window_held),
      .commit_line_i   (s3_probe_q.line),
      .record_write_i  (record_write),
      .record_source_i (s3_probe_q.source),
      .handover_line_i (dir_update_i.line),
      .handover_room_o (handover_room),
      .handover_open_i (handover && handover_window),
      .own_pass_i      (own_pass),
      .own_pass_line_i (view_i.hdr.line),
      .sent_valid_i    (sent_valid_i),
      .sent_line_i     (sent_line_i),
      .mshr_line_i     (mshr_lines),
      .mshr_window_o   (mshr_window_o),
      .windows_closed_o(windows_closed_o)
  );

  // Own ownership messages passing the stop

  assign own_pass = view_i.valid && view_i.hdr.valid && view_i.hdr.source == StopId && line_parity(
      view_i.hdr.line
  ) == Parity && (view_i.hdr.msg inside {MsgWriteBack, MsgEvictNotice} ||
                  (view_i.hdr.msg == MsgDataReply && view_i.hdr.update_home));

  // Hand-over
  logic handover_valid_q;
  logic [Ways-1:0] handover_hit_q;
  way_t handover_way_q;
  line_tag_t handover_tag_q;
  line_state_e handover_state_q;
  line_state_e handover_new_state;
  logic handover_filter_q;
  logic handover_increment_q;
  line_addr_t handover_line_q;

  // A core-side clean of an M line is handed over as a change to S, and its
  // write-back carries ownership to the home, so it opens a held window
  // exactly like an eviction of an owned line.
  assign handover_window = (dir_update_i.op == DirEvict && dir_update_i.state inside {LineE, LineM}) ||
      (dir_update_i.op == DirState && dir_update_i.state == LineS);
  assign dir_update_ready_o = read_slot_q && !clear_busy_o && bank_write_ready &&
      filter_update_ready && (!handover_window || handover_room);
  assign handover = dir_update_valid_i && dir_update_ready_o;
  assign handover_new_state = dir_update_i.op == DirEvict ? LineI : dir_update_i.state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handover_valid_q  <= 1'b0;
      handover_filter_q <= 1'b0;
      handover_hit_q    <= '0;
    end else begin
      handover_valid_q  <= handover;
      handover_filter_q <= handover && dir_update_i.op != DirState;
      for (int way = 0; way < Ways; way++) begin
        handover_hit_q[way] <= handover && dir_update_i.way == way_t'(way) &&
            bank_set_of(dir_update_i.line) == bank_set_of(s1_probe_q.line);
      end
    end
  end

  // The payload is loaded in every cycle and read only with the valid bits
  // above. Its enable would otherwise wait for the ready, which comes late.
  always_ff @(posedge clk_i) begin
    handover_way_q <= dir_update_i.way;
    handover_tag_q <= tag_of(dir_update_i.line);
    handover_state_q <= handover_new_state;
    handover_increment_q <= dir_update_i.op == DirFill;
    handover_line_q <= dir_update_i.line;
  end

  // Pipeline registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q  <= 1'b0;
      s2_valid_q  <= 1'b0;
      s3_valid_q  <= 1'b0;
      read_slot_q <= 1'b0;
      bank_read_q <= 1'b0;
    end else begin
      s1_valid_q  <= lookup;
      s2_valid_q  <= s1_valid_q;
      s3_valid_q  <= s2_valid_q;
      read_slot_q <= my_slot;
      bank_read_q <= bank_read;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup) s1_probe_q <= view_probe;
    if (s1_valid_q) s2_probe_q <= s1_probe_q;
    if (s2_valid_q) s3_probe_q <= s2_probe_q;
  end

  // Decision at t+2
  line_state_e [Ways-1:0] way_state;
  logic [Ways-1:0] way_hit;
  logic handover_tag_hit;
  decision_t decision;
  logic hit;
  logic mshr_owner;
  logic mshr_upgrade;
  logic core_owed;
  logic reserved_line;
  logic reply_room;
  logic window_fit;
  logic busy_nack;

  // The hand-over's set and way were matched against this probe in the bank
  // read cycle, so a way takes either the bank's compare or the hand-over's
  // single tag compare.
  assign handover_tag_hit = handover_state_q != LineI && handover_tag_q == tag_of(s2_probe_q.line);

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      if (handover_hit_q[way]) begin
        way_state[way] = handover_state_q;
        way_hit[way]   = handover_tag_hit;
      end else begin
        way_state[way] = bank_read_q ? bank_states[way] : LineI;
        way_hit[way] = bank_read_q && bank_states[way] != LineI &&
            bank_tags[way] == tag_of(s2_probe_q.line);
      end
    end
  end

  always_comb begin
    mshr_owner   = 1'b0;
    mshr_upgrade = 1'b0;
    for (int index = 0; index < Mshrs; index++) begin
      if (mshr_view_i[index].valid && mshr_view_i[index].line == s2_probe_q.line) begin
        if (mshr_view_i[index].phase inside {MshrWon, MshrFilling} &&
            (mshr_view_i[index].msg inside {MsgReadUnique, MsgUpgrade} ||
             (mshr_view_i[index].msg == MsgReadShared && mshr_view_i[index].exclusive))) begin
          mshr_owner = 1'b1;
        end
        if (mshr_view_i[index].phase == MshrInFlight && mshr_view_i[index].msg == MsgUpgrade) begin
          mshr_upgrade = 1'b1;
        end
      end
    end
  end

  // Rule 5 also covers an answer that the L2 gave from its own E or M copy,
  // which has no MSHR, until the core takes it
  always_comb begin
    core_owed = 1'b0;
    for (int entry = 0; entry < OwedEntries; entry++) begin
      if (owed_i[entry].valid && owed_i[entry].line == s2_probe_q.line) core_owed = 1'b1;
    end
  end

  // An escalated probe finds room in the L2, in the reply buffer and in the
  // transfer windows that only escalated probes use, so it is never nacked
  // for lack of room
  assign reply_room = s2_probe_q.escalated ? reply_free_escalated_i : reply_free_i && reply_room_i;
  assign window_fit = s2_probe_q.escalated ? window_room_escalated : window_room;

  assign reserved_line = reservation_i.window && reservation_i.line == s2_probe_q.line &&
      !s2_probe_q.escalated;

  always_comb begin
    decision = '0;
    decision.action = SnoopInvalidate;
    decision.new_state = LineI;
    decision.reply_msg = MsgDataReply;
    hit = |way_hit;
    for (int way = 0; way < Ways; way++) begin
      if (way_hit[way]) begin
        decision.way   = way_t'(way);
        decision.state = way_state[way];
      end
    end
    decision.window_index = window_index;
    decision.owner = hit && decision.state inside {LineE, LineM};
    decision.sharer_invalidate = hit && decision.state == LineS && is_invalidating(s2_probe_q.msg);

    // Owner action by message
    if (decision.owner) begin
      decision.act = 1'b1;
      decision.window = 1'b1;
      decision.resp.ack = 1'b1;
      unique case (s2_probe_q.msg)
        MsgReadShared: begin
          decision.resp.data_follows = 1'b1;
          decision.action = SnoopShare;
          decision.need_data = 1'b1;
          decision.new_state = LineS;
          decision.reply = 1'b1;
          decision.reply_update_home = 1'b1;
          decision.window_held = 1'b1;
        end
        MsgReadUnique: begin
          decision.resp.data_follows = 1'b1;
          decision.action = SnoopGiveUp;
          decision.need_data = 1'b1;
          decision.reply = 1'b1;
        end
        MsgReadOnce: begin
          decision.resp.data_follows = 1'b1;
          decision.action = SnoopFetch;
          decision.need_data = 1'b1;
          decision.new_state = decision.state;
          decision.reply = 1'b1;
          decision.window = 1'b0;
        end
        MsgWritePartial: begin
          if (decision.state == LineM) begin
            decision.resp = '{ack: 1'b0, nack: 1'b1, exclusive: 1'b0, data_follows: 1'b0};
            decision.action = SnoopGiveUp;
            decision.need_data = 1'b1;
            decision.reply = 1'b1;
            decision.reply_msg = MsgWriteBack;
            decision.window_held = 1'b1;
          end
        end
        MsgCleanLine: begin
          if (decision.state == LineM) begin
            decision.action = SnoopShare;
            decision.need_data = 1'b1;
            decision.new_state = LineS;
            decision.reply = 1'b1;
            decision.reply_msg = MsgWriteBack;
            decision.reply_keep_shared = 1'b1;
            decision.window_held = 1'b1;
          end else begin
            decision.act = 1'b0;
            decision.window = 1'b0;
          end
        end
        MsgFlushLine: begin
          decision.action = SnoopGiveUp;
          decision.need_data = 1'b1;
          decision.reply = 1'b1;
          decision.reply_msg = MsgWriteBack;
          decision.window_held = 1'b1;
        end
        default: ;
      endcase
    end

    // Only the home answers an Upgrade, so one that finds a node owner is an
    // error. We nack it rather than hand over a line without data.
    decision.protocol_error = decision.owner && s2_probe_q.msg == MsgUpgrade && !window_open &&
        !mshr_owner && !core_owed;
    decision.reserved = decision.owner && reserved_line;

    // Rows 1 to 3 turn any answer into a bare nack
    busy_nack = decision.owner && (reserved_line || record_other ||
                                   (decision.need_data && !reply_room) ||
                                   (decision.window && !window_fit) ||
                                   s2_probe_q.msg == MsgUpgrade);
    if (window_open || mshr_owner || core_owed || busy_nack) begin
      decision.resp = '{ack: 1'b0, nack: 1'b1, exclusive: 1'b0, data_follows: 1'b0};
      decision.act  = 1'b0;
    end else if (!decision.owner && decision.sharer_invalidate && mshr_upgrade) begin
      decision.resp = '{ack: 1'b0, nack: 1'b1, exclusive: 1'b0, data_follows: 1'b0};
    end
    if (!decision.act) begin
      decision.reply = 1'b0;
      decision.window = 1'b0;
      decision.window_held = 1'b0;
    end
  end

  assign reply_reserve_o = s2_valid_q && decision.reply;

  always_ff @(posedge clk_i) begin
    if (s2_valid_q) s3_decision_q <= decision;
  end

  // Commit at t+3
  logic field_empty;
  logic field_nack;
  logic take;
  logic wrote_nack;
  logic left_nacked;
  logic act_taken;
  logic invalidate_taken;
  logic commit_filter;
  logic commit_filter_q;
  line_addr_t commit_line_q;

  assign field_empty = my_slot && view_i.hdr.resp == RespNone;
  assign field_nack = !my_slot || view_i.hdr.resp.nack || !view_i.hdr.resp.ack;
  assign take = s3_valid_q && field_empty;
  assign wrote_nack = take && s3_decision_q.resp.nack;
  assign left_nacked = (!field_empty && field_nack) || wrote_nack;
  assign act_taken = take && s3_decision_q.act;
  assign invalidate_taken = s3_valid_q && s3_decision_q.sharer_invalidate && !left_nacked;

  assign resp_write_o = take && s3_decision_q.resp != RespNone;
  assign resp_o = s3_decision_q.resp;
  assign nack_sent_o = resp_write_o && s3_decision_q.resp.nack;
  assign resv_nack_o = wrote_nack && s3_decision_q.reserved;
  assign protocol_error_o = s3_valid_q && s3_decision_q.protocol_error;

  assign reply_push_o = act_taken && s3_decision_q.reply;
  assign reply_release_o = s3_valid_q && s3_decision_q.reply && !act_taken;
  assign reply_pending_o = s3_valid_q && s3_decision_q.reply;
  assign reply_msg_o = s3_decision_q.reply_msg;
  assign reply_line_o = s3_probe_q.line;
  assign reply_dest_o = s3_probe_q.source;
  assign reply_tag_o = s3_probe_q.tag;
  assign reply_update_home_o = s3_decision_q.reply_update_home;
  assign reply_keep_shared_o = s3_decision_q.reply_keep_shared;

  // Command to the L2, registered so that the trailing field does not reach
  // the L2 arbiter in the commit cycle
  logic cmd_valid_q;
  logic cmd_owner_q;
  snoop_cmd_t cmd_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_owner_q <= 1'b0;
    end else begin
      cmd_valid_q <= act_taken || invalidate_taken;
      cmd_owner_q <= act_taken;
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_taken || invalidate_taken) begin
      cmd_q.line <= s3_probe_q.line;
      cmd_q.way <= s3_decision_q.way;
      cmd_q.action <= act_taken ? s3_decision_q.action : SnoopInvalidate;
      cmd_q.need_data <= act_taken && s3_decision_q.need_data;
    end
  end

  assign cmd_valid_o = cmd_valid_q;
  assign cmd_o = cmd_q;

  // Owner lock: the decision, the commit, and the cycle the command is offered
  // The lock at the decision is taken from registers and covers every probe
  // that can hit, that is one whose set was read or that meets a hand-over.
  // Driving it from the tag compare would put the decision in front of the
  // L2's hazard check in the same cycle.
  logic decision_lock_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decision_lock_q <= 1'b0;
    end else begin
      decision_lock_q <= bank_read || (s1_valid_q && handover);
    end
  end

  always_comb begin
    lock_o = '0;
    if (decision_lock_q) begin
      lock_o.valid = 1'b1;
      lock_o.line  = s2_probe_q.line;
    end else if (s3_valid_q && s3_decision_q.owner) begin
      lock_o.valid = 1'b1;
      lock_o.line  = s3_probe_q.line;
    end else if (cmd_valid_q && cmd_owner_q) begin
      lock_o.valid = 1'b1;
      lock_o.line  = cmd_q.line;
    end
  end

  assign commit_filter = (act_taken && s3_decision_q.new_state == LineI) || invalidate_taken;

  // The probe seen is taken from the decision like the Upgrade hold, and
  // only its nacked bit from the commit
  assign probe_seen_valid_o = s2_valid_q && is_invalidating(s2_probe_q.msg);
  assign seen_nacked_o = left_nacked;
  always_comb begin
    probe_seen_o = '0;
    probe_seen_o.line = s2_probe_q.line;
    probe_seen_o.msg = s2_probe_q.msg;
    probe_seen_o.source = s2_probe_q.source;
  end

  // Taken from the decision, so that the snoop unit can register the hold
  // for the commit cycle in one place for both halves
  assign invalidation_valid_o = s2_valid_q && decision.sharer_invalidate;
  assign invalidation_line_o  = s2_probe_q.line;

  // Bank writes: the commit's in its own cycle, a hand-over's from its
  // registers in the cycle after the read, when the decision's bypass covers it
  always_comb begin
    bank_write_valid = 1'b0;
    bank_write_line  = s3_probe_q.line;
    bank_write_way   = s3_decision_q.way;
    bank_write_state = LineI;
    if (handover_valid_q) begin
      bank_write_valid = 1'b1;
      bank_write_line  = handover_line_q;
      bank_write_way   = handover_way_q;
      bank_write_state = handover_state_q;
    end else if (act_taken && s3_decision_q.new_state != s3_decision_q.state) begin
      bank_write_valid = 1'b1;
      bank_write_state = s3_decision_q.new_state;
    end else if (invalidate_taken) begin
      bank_write_valid = 1'b1;
    end
  end

  // Counter updates one cycle after their commit or hand-over
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      commit_filter_q <= 1'b0;
    end else begin
      commit_filter_q <= commit_filter;
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_filter) commit_line_q <= s3_probe_q.line;
  end

  assign filter_update_valid = commit_filter_q || handover_filter_q;
  assign filter_update_line = commit_filter_q ? commit_line_q : handover_line_q;
  assign filter_update_increment = !commit_filter_q && handover_increment_q;

  // Window and record writes at the commit
  assign commit_window = act_taken && s3_decision_q.window;
  assign record_write = s3_valid_q && s3_probe_q.escalated;

  // Events
  assign lookup_o = lookup;
  assign bank_read_o = bank_read;

`ifndef SYNTHESIS
  // Assertions
  // One probe in flight per half
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {lookup, s1_valid_q, s2_valid_q}
  ) && $onehot0(
      {s1_valid_q, s2_valid_q, s3_valid_q}
  ))
  else $error("lnc_node_snoop_half: two probes of parity %0d in flight", Parity);

  // The bank is read at most once per frame
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_read |=> !bank_read ##1 !bank_read)
  else $error("lnc_node_snoop_half: bank %0d read twice in one frame", Parity);

  // First response wins
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   resp_write_o |-> my_slot && view_i.hdr.resp == RespNone)
  else $error("lnc_node_snoop_half: response written over another");

  // No owner action without writing the response
  assert property (@(posedge clk_i) disable iff (!rst_ni) act_taken |-> resp_write_o)
  else $error("lnc_node_snoop_half: owner action without a response");

  // Counter range: a filter update never leaves its set empty or overfull
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_filter_q && handover_filter_q))
  else $error("lnc_node_snoop_half: two counter updates in one cycle");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   filter_update_valid |-> filter_update_ready)
  else $error("lnc_node_snoop_half: counter update during the zeroing walk");

  // At most one way hits, and the bank never refuses a write
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |-> $onehot0(way_hit))
  else $error("lnc_node_snoop_half: line %h hits two ways", s2_probe_q.line);
  assert property (@(posedge clk_i) disable iff (!rst_ni) bank_write_valid |-> bank_write_ready)
  else $error("lnc_node_snoop_half: dual-tag write buffer full");

  // The commit's write and a hand-over's never meet
  assert property (@(posedge clk_i) disable iff (!rst_ni) handover_valid_q |-> !s3_valid_q)
  else $error("lnc_node_snoop_half: hand-over write in a commit cycle");

  // A reply entry is reserved only while one is free
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reply_reserve_o |-> s2_probe_q.escalated ? reply_free_escalated_i : reply_free_i);

  // The registered decision lock covers a probe whose set was read or that
  // meets a hand-over
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decision_lock_q == (s2_valid_q && (bank_read_q || handover_valid_q)));

  // The lock at the decision covers every owner the decision finds
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q && decision.owner |->
                   lock_o.valid && lock_o.line == s2_probe_q.line)
  else $error("lnc_node_snoop_half: owner decision without its lock");

  // The lock covers every owner action until its command is offered
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_o && cmd_owner_q |-> lock_o.valid && lock_o.line == cmd_o.line)
  else $error("lnc_node_snoop_half: owner command offered without its lock");

  // A shadow of the bank's valid ways checks that the L2 hands over only
  // changes to ways as the dual tags hold them. An eviction of a line that a
  // commit already invalidated would otherwise decrement its counter twice.
  logic [(Cfg.l2_sets/2)-1:0][Ways-1:0] shadow_valid_q;
  line_tag_t [(Cfg.l2_sets/2)-1:0][Ways-1:0] shadow_tag_q;
  logic shadow_holds;
  logic shadow_empty;
  bank_set_t shadow_set;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      shadow_valid_q <= '0;
    end else if (clear_i) begin
      shadow_valid_q <= '0;
    end else if (bank_write_valid) begin
      shadow_valid_q[bank_set_of(bank_write_line)][bank_write_way] <= bank_write_state != LineI;
      shadow_tag_q[bank_set_of(bank_write_line)][bank_write_way]   <= tag_of(bank_write_line);
    end
  end

  assign shadow_set = bank_set_of(dir_update_i.line);
  assign shadow_empty = !shadow_valid_q[shadow_set][dir_update_i.way];
  assign shadow_holds = !shadow_empty && shadow_tag_q[shadow_set][dir_update_i.way] == tag_of(
      dir_update_i.line
  );

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   handover && dir_update_i.op != DirFill |-> shadow_holds)
  else
    $error(
        "lnc_node_snoop_half: %s of line %h way %0d, which the dual tags do not hold",
        dir_update_i.op.name(),
        dir_update_i.line,
        dir_update_i.way
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   handover && dir_update_i.op == DirFill |->
                   shadow_empty)
  else
    $error(
        "lnc_node_snoop_half: fill of line %h into way %0d, which still holds a line",
        dir_update_i.line,
        dir_update_i.way
    );

  // The probe seen and the Upgrade hold, taken at the decision, belong to
  // the probe that commits in the next cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni) s2_valid_q |=> s3_valid_q && $past(
      probe_seen_valid_o
  ) == is_invalidating(
      s3_probe_q.msg
  ) && $past(
      invalidation_valid_o
  ) == s3_decision_q.sharer_invalidate);

  // Hand-overs come in the half's own parity
  assert property (@(posedge clk_i) disable iff (!rst_ni) dir_update_valid_i |-> line_parity(
      dir_update_i.line
  ) == Parity);
`endif

endmodule
