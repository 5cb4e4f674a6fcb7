// One parity half of the snoop pipeline. A probe seen at t reads its filter
// counter at t, the dual-tag bank at t+1 when the counter is nonzero, is
// decided at t+2 against the MSHR view and the half's windows and records,
// and commits at t+3 into the trailing slot, where the first response wins.
// Core-side hand-overs are taken only in the half's bank-read cycle so that
// nothing a decision reads changes before its commit.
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
    localparam int unsigned Mshrs = Cfg.num_mshrs,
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
    input  logic                             reservation_valid_i,
    input  lnc_pkg::line_addr_t              reservation_line_i,
    input  logic                             reply_free_i,
    output logic                             reply_reserve_o,
    output logic                             reply_release_o,
    // Hand-over, already steered to this half
    input  logic                             dir_update_valid_i,
    output logic                             dir_update_ready_o,
    input  dir_update_t                      dir_update_i,
    // Ownership message inserted by the node's ring port
    input  logic                             sent_valid_i,
    input  lnc_pkg::line_addr_t              sent_line_i,
    // Commit outputs
    output logic                             cmd_valid_o,
    output snoop_cmd_t                       cmd_o,
    output logic                             reply_push_o,
    output lnc_pkg::msg_e                    reply_msg_o,
    output lnc_pkg::line_addr_t              reply_line_o,
    output lnc_pkg::stop_id_t                reply_dest_o,
    output lnc_pkg::tag_t                    reply_tag_o,
    output logic                             reply_update_home_o,
    output logic                             reply_keep_shared_o,
    output logic                             probe_seen_valid_o,
    output probe_seen_t                      probe_seen_o,
    output logic                             invalidation_valid_o,
    output lnc_pkg::line_addr_t              invalidation_line_o,
    output logic                             windows_closed_o,
    // Events
    output logic                             lookup_o,
    output logic                             bank_read_o,
    output logic                             nack_sent_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam slot_kind_e ProbeKind = Parity ? SlotProbeOdd : SlotProbeEven;
  localparam int unsigned BankSetWidth = SetWidth - 1;
  localparam int unsigned WindowLength = ring_stages(Cfg) + 1;
  localparam int unsigned RecordLength = 3 * ring_stages(Cfg);
  localparam int unsigned WindowCountWidth = $clog2(WindowLength + 1);
  localparam int unsigned RecordCountWidth = $clog2(RecordLength + 1);
  localparam int unsigned WindowIndexWidth = $clog2(WindowEntries);
  localparam int unsigned RecordIndexWidth = $clog2(RecordEntries);

  typedef logic [BankSetWidth-1:0] bank_set_t;
  typedef logic [LineTagWidth-1:0] line_tag_t;
  typedef logic [WindowCountWidth-1:0] window_count_t;
  typedef logic [RecordCountWidth-1:0] record_count_t;
  typedef logic [WindowIndexWidth-1:0] window_index_t;
  typedef logic [RecordIndexWidth-1:0] record_index_t;

  localparam window_count_t WindowFull = window_count_t'(WindowLength);
  localparam record_count_t RecordFull = record_count_t'(RecordLength);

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

  // Transfer windows
  logic [WindowEntries-1:0] window_held_q;
  window_count_t [WindowEntries-1:0] window_count_q;
  line_addr_t [WindowEntries-1:0] window_line_q;
  logic [WindowEntries-1:0] window_live;
  logic [WindowEntries-1:0] window_free;

  for (genvar entry = 0; entry < WindowEntries; entry++) begin : g_window_live
    assign window_live[entry] = window_held_q[entry] || window_count_q[entry] != '0;
    assign window_free[entry] = !window_live[entry];
  end

  function automatic logic [WindowEntries-1:0] window_match(line_addr_t line);
    logic [WindowEntries-1:0] match;
    for (int entry = 0; entry < WindowEntries; entry++) begin
      match[entry] = window_live[entry] && window_line_q[entry] == line;
    end
    return match;
  endfunction

  // A line reuses its own entry, otherwise the lowest free one
  function automatic window_index_t window_slot(line_addr_t line);
    logic [WindowEntries-1:0] match;
    window_index_t index;
    match = window_match(line);
    index = '0;
    for (int entry = WindowEntries - 1; entry >= 0; entry--) begin
      if (window_free[entry]) index = window_index_t'(entry);
    end
    for (int entry = WindowEntries - 1; entry >= 0; entry--) begin
      if (match[entry]) index = window_index_t'(entry);
    end
    return index;
  endfunction

  // Escalation records
  logic [RecordEntries-1:0] record_valid;
  record_count_t [RecordEntries-1:0] record_count_q;
  line_addr_t [RecordEntries-1:0] record_line_q;
  stop_id_t [RecordEntries-1:0] record_source_q;
  record_index_t record_victim_q;

  for (genvar entry = 0; entry < RecordEntries; entry++) begin : g_record_valid
    assign record_valid[entry] = record_count_q[entry] != '0;
  end

  // Own ownership messages passing the stop
  logic own_pass;

  assign own_pass = view_i.valid && view_i.hdr.valid && view_i.hdr.source == StopId && line_parity(
      view_i.hdr.line
  ) == Parity && (view_i.hdr.msg inside {MsgWriteBack, MsgEvictNotice} ||
                  (view_i.hdr.msg == MsgDataReply && view_i.hdr.update_home));

  // Hand-over
  logic handover;
  logic handover_window;
  logic handover_valid_q;
  bank_set_t handover_set_q;
  way_t handover_way_q;
  line_tag_t handover_tag_q;
  line_state_e handover_state_q;
  line_state_e handover_new_state;
  logic handover_filter_q;
  logic handover_increment_q;
  line_addr_t handover_line_q;

  assign handover_window = dir_update_i.op == DirEvict && dir_update_i.state inside {LineE, LineM};
  assign dir_update_ready_o = read_slot_q && !clear_busy_o && bank_write_ready &&
      filter_update_ready && (!handover_window || |window_free ||
                              |window_match(
      dir_update_i.line
  ));
  assign handover = dir_update_valid_i && dir_update_ready_o;
  assign handover_new_state = dir_update_i.op == DirEvict ? LineI : dir_update_i.state;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handover_valid_q  <= 1'b0;
      handover_filter_q <= 1'b0;
    end else begin
      handover_valid_q  <= handover;
      handover_filter_q <= handover && dir_update_i.op != DirState;
    end
  end

  always_ff @(posedge clk_i) begin
    if (handover) begin
      handover_set_q <= bank_set_of(dir_update_i.line);
      handover_way_q <= dir_update_i.way;
      handover_tag_q <= tag_of(dir_update_i.line);
      handover_state_q <= handover_new_state;
      handover_increment_q <= dir_update_i.op == DirFill;
      handover_line_q <= dir_update_i.line;
    end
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
  line_tag_t [Ways-1:0] way_tag;
  logic [Ways-1:0] way_hit;
  decision_t decision;
  logic hit;
  logic owner;
  logic window_open;
  logic window_room;
  logic mshr_owner;
  logic mshr_upgrade;
  logic reserved_line;
  logic record_other;
  logic busy_nack;

  always_comb begin
    for (int way = 0; way < Ways; way++) begin
      way_state[way] = bank_read_q ? bank_states[way] : LineI;
      way_tag[way]   = bank_tags[way];
      if (handover_valid_q && handover_set_q == bank_set_of(
              s2_probe_q.line
          ) && handover_way_q == way_t'(way)) begin
        way_state[way] = handover_state_q;
        way_tag[way]   = handover_tag_q;
      end
      way_hit[way] = way_state[way] != LineI && way_tag[way] == tag_of(s2_probe_q.line);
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

  always_comb begin
    record_other = 1'b0;
    for (int entry = 0; entry < RecordEntries; entry++) begin
      if (record_valid[entry] && record_line_q[entry] == s2_probe_q.line &&
          record_source_q[entry] != s2_probe_q.source) begin
        record_other = 1'b1;
      end
    end
  end

  assign window_open = |window_match(s2_probe_q.line);
  assign window_room = |window_free || window_open;
  assign reserved_line = reservation_valid_i && reservation_line_i == s2_probe_q.line &&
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
    decision.window_index = window_slot(s2_probe_q.line);
    owner = hit && decision.state inside {LineE, LineM};
    decision.sharer_invalidate = hit && decision.state == LineS && is_invalidating(s2_probe_q.msg);

    // Owner action by message
    if (owner) begin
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
        MsgReadUnique, MsgUpgrade: begin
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

    // Rows 1 to 3 turn any answer into a bare nack
    busy_nack = owner && (reserved_line || record_other || (decision.reply && !reply_free_i) ||
                          (decision.window && !window_room));
    if (window_open || mshr_owner || busy_nack) begin
      decision.resp = '{ack: 1'b0, nack: 1'b1, exclusive: 1'b0, data_follows: 1'b0};
      decision.act  = 1'b0;
    end else if (!owner && decision.sharer_invalidate && mshr_upgrade) begin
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

  assign reply_push_o = act_taken && s3_decision_q.reply;
  assign reply_release_o = s3_valid_q && s3_decision_q.reply && !act_taken;
  assign reply_msg_o = s3_decision_q.reply_msg;
  assign reply_line_o = s3_probe_q.line;
  assign reply_dest_o = s3_probe_q.source;
  assign reply_tag_o = s3_probe_q.tag;
  assign reply_update_home_o = s3_decision_q.reply_update_home;
  assign reply_keep_shared_o = s3_decision_q.reply_keep_shared;

  always_comb begin
    cmd_valid_o = act_taken || invalidate_taken;
    cmd_o = '0;
    cmd_o.line = s3_probe_q.line;
    cmd_o.way = s3_decision_q.way;
    if (act_taken) begin
      cmd_o.action = s3_decision_q.action;
      cmd_o.need_data = s3_decision_q.need_data;
    end else begin
      cmd_o.action = SnoopInvalidate;
    end
  end

  assign commit_filter = (act_taken && s3_decision_q.new_state == LineI) || invalidate_taken;

  assign probe_seen_valid_o = s3_valid_q && is_invalidating(s3_probe_q.msg);
  always_comb begin
    probe_seen_o = '0;
    probe_seen_o.line = s3_probe_q.line;
    probe_seen_o.msg = s3_probe_q.msg;
    probe_seen_o.source = s3_probe_q.source;
    probe_seen_o.nacked = left_nacked;
  end

  assign invalidation_valid_o = s3_valid_q && s3_decision_q.sharer_invalidate;
  assign invalidation_line_o  = s3_probe_q.line;

  // Bank writes: the commit's in its own cycle, a hand-over's in the read cycle
  always_comb begin
    bank_write_valid = 1'b0;
    bank_write_line  = s3_probe_q.line;
    bank_write_way   = s3_decision_q.way;
    bank_write_state = LineI;
    if (handover) begin
      bank_write_valid = 1'b1;
      bank_write_line  = dir_update_i.line;
      bank_write_way   = dir_update_i.way;
      bank_write_state = handover_new_state;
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

  // Window table
  window_index_t handover_window_index;

  assign handover_window_index = window_slot(dir_update_i.line);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_held_q  <= '0;
      window_count_q <= '0;
    end else begin
      for (int entry = 0; entry < WindowEntries; entry++) begin
        if (window_count_q[entry] != '0 && !window_held_q[entry]) begin
          window_count_q[entry] <= window_count_q[entry] - 1'b1;
        end
        if (window_live[entry] && ((own_pass && window_line_q[entry] == view_i.hdr.line) ||
                                   (sent_valid_i && window_line_q[entry] == sent_line_i))) begin
          window_count_q[entry] <= WindowFull;
        end
        if (sent_valid_i && window_line_q[entry] == sent_line_i) begin
          window_held_q[entry] <= 1'b0;
        end
      end
      if (act_taken && s3_decision_q.window) begin
        window_count_q[s3_decision_q.window_index] <= WindowFull;
        window_held_q[s3_decision_q.window_index]  <= s3_decision_q.window_held;
      end
      if (handover && handover_window) begin
        window_count_q[handover_window_index] <= WindowFull;
        window_held_q[handover_window_index]  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (act_taken && s3_decision_q.window) begin
      window_line_q[s3_decision_q.window_index] <= s3_probe_q.line;
    end
    if (handover && handover_window) begin
      window_line_q[handover_window_index] <= dir_update_i.line;
    end
  end

  assign windows_closed_o = !(|window_live);

  // Escalation records, written at the commit of every escalated probe
  logic record_write;
  logic record_replace;
  record_index_t record_index;

  assign record_write = s3_valid_q && s3_probe_q.escalated;

  always_comb begin
    logic found;
    found = 1'b0;
    record_index = record_victim_q;
    for (int entry = RecordEntries - 1; entry >= 0; entry--) begin
      if (!record_valid[entry]) record_index = record_index_t'(entry);
    end
    for (int entry = RecordEntries - 1; entry >= 0; entry--) begin
      if (record_valid[entry] && record_line_q[entry] == s3_probe_q.line) begin
        record_index = record_index_t'(entry);
        found = 1'b1;
      end
    end
    record_replace = !found && &record_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_count_q  <= '0;
      record_victim_q <= '0;
    end else begin
      for (int entry = 0; entry < RecordEntries; entry++) begin
        if (record_count_q[entry] != '0) begin
          record_count_q[entry] <= record_count_q[entry] - 1'b1;
        end
      end
      if (record_write) begin
        record_count_q[record_index] <= RecordFull;
        if (record_replace) record_victim_q <= record_victim_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_write) begin
      record_line_q[record_index]   <= s3_probe_q.line;
      record_source_q[record_index] <= s3_probe_q.source;
    end
  end

  // Events
  assign lookup_o = lookup;
  assign bank_read_o = bank_read;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (WindowEntries >= 2 && (1 << WindowIndexWidth) == WindowEntries)
    else $fatal(1, "lnc_node_snoop_half: window entries must be a power of two");
    assert (RecordEntries >= 2 && (1 << RecordIndexWidth) == RecordEntries)
    else $fatal(1, "lnc_node_snoop_half: record entries must be a power of two");
  end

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

  // The commit's write and a hand-over never meet
  assert property (@(posedge clk_i) disable iff (!rst_ni) handover |-> !s3_valid_q)
  else $error("lnc_node_snoop_half: hand-over in a commit cycle");

  // A reply entry is reserved only while one is free
  assert property (@(posedge clk_i) disable iff (!rst_ni) reply_reserve_o |-> reply_free_i);

  // Hand-overs come in the half's own parity
  assert property (@(posedge clk_i) disable iff (!rst_ni) dir_update_valid_i |-> line_parity(
      dir_update_i.line
  ) == Parity);
`endif

endmodule
