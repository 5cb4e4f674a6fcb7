// Compare stage of the L2 pipeline. It takes the registered tag result of
// the operation in the stage and decides everything the operation does in
// its pass: the tag write, the data access, the directory update, the
// outcome of a core request, recall and reply bookkeeping, and whether a
// fill installs, evicts or waits. The pseudo-LRU state lives here too.
module lnc_l2_decide #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Cfg.l2_sets),
    localparam int unsigned L2WayWidth = $clog2(Ways),
    localparam int unsigned LineTagWidth = lnc_pkg::LineAddrWidth - SetWidth,
    localparam int unsigned Mshrs = Cfg.num_mshrs
) (
    input logic clk_i,
    input logic rst_ni,
    input logic clear_i,
    // Operation in the stage
    input logic c_valid_q,
    input lnc_l2_pkg::op_e c_op_q,
    input lnc_pkg::line_addr_t c_line_q,
    input lnc_pkg::core_id_t c_id_q,
    // The ordering bits are not read
    // verilator lint_off UNUSEDSIGNAL
    input lnc_pkg::core_request_t c_req_q,
    input lnc_node_pkg::snoop_cmd_t c_snoop_q,
    // verilator lint_on UNUSEDSIGNAL
    input logic c_answer_q,
    input logic c_lost_q,
    // Tags of its set
    input logic result_hit,
    input logic [L2WayWidth-1:0] result_hit_way,
    input logic [Ways-1:0] result_match,
    input logic [Ways-1:0][LineTagWidth-1:0] result_tags,
    input lnc_pkg::line_state_e [Ways-1:0] result_states,
    input logic [Ways-1:0] result_l1,
    input logic [Ways-1:0] result_l1_dirty,
    input logic [Ways-1:0] result_epoch,
    // Snoop commands ahead of it and the snoop lock
    input logic a_snoop_valid,
    input lnc_pkg::line_addr_t a_snoop_line,
    input logic b_valid_q,
    input lnc_l2_pkg::op_e b_op_q,
    input lnc_pkg::line_addr_t b_line_q,
    input lnc_node_pkg::snoop_lock_t [1:0] snoop_lock_i,
    input logic [1:0] handover_i,
    input logic [L2WayWidth-1:0] walk_way_q,
    // Recall entries and reply slots of the line and set
    input logic [Ways-1:0] busy_ways,
    input logic [Ways-1:0] entry_ways,
    input logic line_locked,
    input logic answer_hit,
    input logic answer_sent,
    input logic answer_reply,
    input logic [lnc_l2_pkg::ReplySlotWidth-1:0] answer_slot,
    input lnc_pkg::recall_kind_e answer_kind,
    input lnc_pkg::recall_kind_e answer_action,
    input logic answer_dirty,
    input logic answer_inval,
    input logic answer_epoch,
    input logic slot_hit,
    input logic cancel_hit,
    input logic epoch,
    input logic recall_room,
    input logic [lnc_l2_pkg::ReplySlotWidth-1:0] reply_tail,
    // Room and waiting work elsewhere
    input logic victim_upgrade,
    input logic rsp_room,
    input logic room_wb,
    input logic room_send,
    input logic fill_clear,
    input logic miss_valid_o,
    input lnc_pkg::line_addr_t miss_line,
    // Only the state, grant, error, index and line are read
    // verilator lint_off UNUSEDSIGNAL
    input lnc_node_pkg::fill_t fill_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [Mshrs-1:0] mshr_stale_i,
    input lnc_pkg::release_kind_e release_kind,
    input logic release_dirty,
    input logic dir_update_ready_i,
    // Atomics whose results are not written yet
    input lnc_l2_pkg::amo_busy_t amo_busy,
    input logic amo_calc_valid,
    input lnc_pkg::line_addr_t amo_calc_line,
    input logic amo_result_valid,
    input lnc_pkg::line_addr_t amo_result_line,
    // Decisions
    output logic [L2WayWidth-1:0] hit_way,
    output lnc_pkg::line_state_e hit_state,
    output lnc_pkg::line_addr_t victim_line,
    output logic tag_write,
    output lnc_pkg::line_addr_t tag_write_line,
    output logic [L2WayWidth-1:0] tag_write_way,
    output lnc_pkg::line_state_e tag_write_state,
    output logic tag_write_l1,
    output logic tag_write_l1_dirty,
    output logic tag_write_epoch,
    output logic data_valid,
    output logic data_write,
    output logic [L2WayWidth-1:0] data_way,
    output lnc_l2_pkg::data_sel_e data_wsel,
    output logic dir_update_valid_o,
    output lnc_node_pkg::dir_update_t dir_update_o,
    output lnc_l2_pkg::late_t c_late,
    output logic outcome_valid,
    output lnc_l2_pkg::outcome_e outcome,
    output lnc_pkg::msg_e outcome_msg,
    output logic upgrade_lost,
    output logic mark_valid,
    output logic mark_own_epoch,
    output logic mark_epoch,
    output logic slot_invalidate,
    output logic [L2WayWidth-1:0] mark_way,
    output logic unmark_valid,
    output logic unmark_epoch,
    output logic recall_valid,
    output lnc_pkg::line_addr_t recall_line,
    output logic [L2WayWidth-1:0] recall_way,
    output lnc_pkg::recall_kind_e recall_kind,
    output logic found_valid,
    output lnc_pkg::line_addr_t found_line,
    output logic [L2WayWidth-1:0] found_way,
    output logic found_epoch,
    output logic scan_done,
    output logic scan_keep,
    output logic answer_valid,
    output logic recall_cancel,
    output logic reply_alloc,
    output logic reply_park,
    output lnc_pkg::recall_kind_e reply_kind,
    output logic fill_check,
    output logic fill_take,
    output logic fill_sleep,
    output logic fill_mark_valid,
    output logic fill_mark_answer,
    output logic resv_clear,
    output lnc_pkg::line_addr_t resv_line,
    output logic release_take,
    output logic walk_next
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;
  import lnc_l2_pkg::*;

  typedef logic [L2WayWidth-1:0] l2_way_t;
  typedef logic [SetWidth-1:0] set_t;

  // Compare-stage view of the set
  set_t c_set;
  logic c_parity;
  logic hit_l1;
  logic hit_l1_dirty;
  logic [Ways-1:0] zombies;
  logic zombie_match;
  l2_way_t match_way;
  logic snoop_hazard;
  logic handover_ok;

  assign c_set = c_line_q[SetWidth-1:0];
  assign c_parity = line_parity(c_line_q);
  assign hit_way = result_hit_way;
  assign hit_state = result_hit ? result_states[hit_way] : LineI;
  assign hit_l1 = result_l1[hit_way];
  assign hit_l1_dirty = result_l1_dirty[hit_way];
  assign handover_ok = handover_i[c_parity];

  assign zombie_match = (result_match & zombies) != '0;

  always_comb begin
    match_way = '0;
    for (int way = Ways - 1; way >= 0; way--) begin
      if (result_match[way]) match_way = l2_way_t'(way);
    end
  end

  // Victim, hazards and the directory payload
  logic victim_hazard;
  logic walk_hazard;
  logic [Ways-1:0] victim_free;
  logic victim_valid;
  l2_way_t victim_way;
  logic plru_touch;
  l2_way_t plru_touch_way;

  // Compare stage decisions
  logic c_core;
  logic c_dir_want;
  logic c_dir_go;
  logic no_install;
  line_state_e fill_state;
  logic walk_hold;

  assign c_core = c_valid_q && c_op_q == OpCore;

  // Atomics
  logic c_atomic;
  logic atomic_bad;
  logic owned;

  assign c_atomic = c_req_q.op inside {CoreAmo, CoreLoadReserved, CoreStoreConditional};
  assign atomic_bad = amo_misaligned(c_req_q.addr, c_req_q.double_word) ||
      !in_memory(Cfg, c_req_q.addr) || in_state_region(Cfg, c_req_q.addr);
  assign owned = result_hit && hit_state inside {LineE, LineM};

  // An Upgrade whose L1 copy is gone, by a probe, a recall or an eviction
  // that crossed it, is answered with data
  assign upgrade_lost = c_lost_q || !result_hit || !hit_l1;
  assign no_install = fill_i.error ||
      (!fill_i.grant && (fill_i.state == LineI ||
                         (fill_i.state == LineS && mshr_stale_i[fill_i.mshr]))) ||
      (fill_i.grant && !result_hit);
  assign fill_state = fill_i.grant ? LineM : fill_i.state;

  lnc_l2_victim #(
      .Cfg(Cfg)
  ) u_victim (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .c_op_q            (c_op_q),
      .c_line_q          (c_line_q),
      .c_core_op_i       (c_req_q.op),
      .result_hit        (result_hit),
      .hit_way           (hit_way),
      .hit_state         (hit_state),
      .result_tags       (result_tags),
      .result_states     (result_states),
      .result_l1         (result_l1),
      .busy_ways         (busy_ways),
      .fill_state        (fill_state),
      .walk_way_q        (walk_way_q),
      .a_snoop_valid     (a_snoop_valid),
      .a_snoop_line      (a_snoop_line),
      .b_valid_q         (b_valid_q),
      .b_op_q            (b_op_q),
      .b_line_q          (b_line_q),
      .snoop_lock_i      (snoop_lock_i),
      .dir_update_valid_i(dir_update_valid_o),
      .plru_touch        (plru_touch),
      .plru_touch_way    (plru_touch_way),
      .zombies           (zombies),
      .victim_free       (victim_free),
      .victim_valid      (victim_valid),
      .victim_way        (victim_way),
      .victim_line       (victim_line),
      .snoop_hazard      (snoop_hazard),
      .victim_hazard     (victim_hazard),
      .walk_hazard       (walk_hazard),
      .dir_update_o      (dir_update_o)
  );

  // Tag write line
  // The line is picked from the operation and the victim, ahead of the
  // decision, because the tag array compares it with the next lookup and the
  // atomics unit with its reservation in the same cycle. Only a fill that
  // misses into a held way writes and clears its victim, and only the flush
  // walk the way it walks.
  line_addr_t tag_line;

  assign tag_line = (c_op_q == OpWalk) ? {result_tags[walk_way_q], c_set} :
      (c_op_q == OpFill && !result_hit && !victim_free[victim_way]) ? victim_line : c_line_q;

  always_comb begin
    tag_write = 1'b0;
    tag_write_line = tag_line;
    tag_write_way = hit_way;
    tag_write_state = hit_state;
    tag_write_l1 = hit_l1;
    tag_write_l1_dirty = hit_l1_dirty;
    tag_write_epoch = result_epoch[hit_way];
    data_valid = 1'b0;
    data_write = 1'b0;
    data_way = hit_way;
    data_wsel = DataRelease;
    c_dir_want = 1'b0;
    c_late = '0;
    c_late.rsp = '{id: c_id_q, kind: RspFill, state: LineS, sc_fail: 1'b0, data: '0};
    c_late.rsp_line = c_line_q;
    c_late.reply_slot = reply_tail;
    c_late.evict_line = c_line_q;
    c_late.amo_req = '{
        op: c_req_q.op,
        amo: c_req_q.amo,
        double_word: c_req_q.double_word,
        offset: c_req_q.addr[LineOffsetWidth-1:0],
        operand: c_req_q.data,
        line: c_line_q
    };
    c_late.amo_way = way_t'(hit_way);
    outcome_valid = c_core;
    outcome = OutcomeRetry;
    outcome_msg = MsgReadShared;
    mark_valid = 1'b0;
    mark_own_epoch = 1'b0;
    mark_epoch = 1'b0;
    slot_invalidate = 1'b0;
    mark_way = hit_way;
    unmark_valid = 1'b0;
    unmark_epoch = 1'b0;
    recall_valid = 1'b0;
    recall_line = c_line_q;
    recall_way = hit_way;
    recall_kind = RecallInvalidate;
    found_valid = 1'b0;
    found_line = c_line_q;
    found_way = '0;
    found_epoch = 1'b0;
    scan_done = 1'b0;
    scan_keep = 1'b0;
    answer_valid = 1'b0;
    recall_cancel = 1'b0;
    reply_alloc = 1'b0;
    reply_park = 1'b0;
    reply_kind = RecallInvalidate;
    fill_check = 1'b0;
    fill_take = 1'b0;
    fill_sleep = 1'b0;
    fill_mark_valid = 1'b0;
    fill_mark_answer = 1'b0;
    plru_touch = 1'b0;
    plru_touch_way = hit_way;
    resv_clear = 1'b0;
    resv_line = tag_line;
    release_take = 1'b0;
    walk_next = 1'b0;
    walk_hold = 1'b0;

    if (c_valid_q) begin
      unique case (c_op_q)
        // Snoop commands finish here; only a reply that needs the L1's data waits
        OpSnoop: begin
          if (!c_snoop_q.need_data && slot_hit) begin
            // The line's owner reply still waits for the L1, so the
            // invalidation is applied when the reply leaves
            slot_invalidate = 1'b1;
            resv_clear = 1'b1;
          end else if (!c_snoop_q.need_data) begin
            tag_write = result_hit;
            tag_write_state = LineI;
            tag_write_l1_dirty = 1'b0;
            tag_write_epoch = epoch;
            mark_valid = result_hit && hit_l1;
            resv_clear = 1'b1;
          end else begin
            reply_alloc = 1'b1;
            unique case (c_snoop_q.action)
              SnoopShare: reply_kind = RecallShare;
              SnoopFetch: reply_kind = RecallFetch;
              default: reply_kind = RecallInvalidate;
            endcase
            // An L1 write-back that crossed a recall of the line still out
            // has cleared l1_dirty, but the reply must still wait for that
            // answer, or it would drop the line the answer writes
            if (result_hit && ((hit_l1 && hit_l1_dirty) || (answer_hit && answer_sent))) begin
              reply_park = 1'b1;
              resv_clear = c_snoop_q.action != SnoopFetch;
            end else begin
              data_valid = result_hit;
              c_late.reply = 1'b1;
              c_late.reply_dirty = hit_state == LineM;
              c_late.data_sel = result_hit ? DataArray : DataNone;
              unique case (c_snoop_q.action)
                SnoopShare: begin
                  tag_write = result_hit;
                  tag_write_state = LineS;
                  resv_clear = 1'b1;
                end
                SnoopFetch: ;
                default: begin
                  tag_write = result_hit;
                  tag_write_state = LineI;
                  tag_write_l1_dirty = 1'b0;
                  tag_write_epoch = epoch;
                  mark_valid = result_hit && hit_l1;
                  resv_clear = 1'b1;
                end
              endcase
            end
          end
        end

        // Releases write their line in their own pass
        OpRelease: begin
          release_take = 1'b1;
          tag_write_way = match_way;
          data_way = match_way;
          tag_write_state = result_states[match_way];
          tag_write_l1 = result_l1[match_way];
          tag_write_l1_dirty = result_l1_dirty[match_way];
          tag_write_epoch = result_epoch[match_way];
          if (release_kind inside {ReleaseAck, ReleaseData} ||
              (cancel_hit && !(result_states[match_way] == LineI && result_l1[match_way]))) begin
            // A recall answer, or an L1 eviction that makes a recall not yet
            // sent unnecessary, settles the recall and any reply waiting on it
            answer_valid = 1'b1;
            recall_cancel = !(release_kind inside {ReleaseAck, ReleaseData});
            tag_write = result_match != '0;
            if (release_dirty && result_states[match_way] != LineI) begin
              tag_write_state = LineM;
            end
            unique case (answer_kind)
              RecallShare: tag_write_l1_dirty = 1'b0;
              RecallFetch: ;
              default: begin
                tag_write_l1 = 1'b0;
                tag_write_l1_dirty = 1'b0;
              end
            endcase
            if (recall_cancel) begin
              tag_write_l1 = 1'b0;
              tag_write_l1_dirty = 1'b0;
            end
            if (answer_reply) begin
              // The owner reply that waited for this answer leaves now. A
              // sharer invalidation that came in meanwhile keeps the line invalid.
              c_late.reply = 1'b1;
              c_late.reply_slot = answer_slot;
              c_late.reply_dirty = answer_dirty || result_states[match_way] == LineM ||
                  release_dirty;
              if (answer_action == RecallShare && result_states[match_way] != LineI) begin
                tag_write_state = LineS;
              end
              if (answer_action == RecallInvalidate) begin
                tag_write_state = LineI;
                tag_write_l1 = 1'b0;
                resv_clear = 1'b1;
              end
              // A copy the L1 keeps after the answer now owes a recall,
              // counted in the reply's epoch
              if (answer_inval) begin
                tag_write_state = LineI;
                tag_write_epoch = answer_epoch;
                mark_valid = tag_write_l1;
                mark_own_epoch = 1'b1;
                mark_epoch = answer_epoch;
                mark_way = match_way;
                resv_clear = 1'b1;
              end
              if (release_dirty) begin
                data_valid = tag_write_state != LineI;
                data_write = 1'b1;
                c_late.data_sel = DataRelease;
                c_late.answer = 1'b1;
              end else begin
                data_valid = 1'b1;
                c_late.data_sel = DataArray;
              end
            end else if (release_dirty) begin
              data_valid = 1'b1;
              data_write = 1'b1;
            end
          end else if (result_states[match_way] == LineI && result_l1[match_way]) begin
            // An L1 eviction crossing the recall of an invalidated copy. Its
            // data still goes to the array, where an owner reply that waits
            // for a recall of the line will read it.
            data_valid = release_dirty;
            data_write = 1'b1;
            if (!(answer_hit && answer_sent)) begin
              tag_write = 1'b1;
              tag_write_l1 = 1'b0;
              unmark_valid = 1'b1;
              unmark_epoch = result_epoch[match_way];
            end
          end else begin
            // An eviction that crosses a sent RecallInvalidate keeps the L1 bit
            // until the answer clears it. A snoop invalidation meanwhile then still
            // marks the way, and the ReleaseAck finds it. Other recall kinds leave
            // the bit set after their answer, so they drop it here as before.
            tag_write = result_match != '0;
            tag_write_l1 = result_l1[match_way] && answer_hit && answer_sent &&
                answer_kind == RecallInvalidate;
            tag_write_l1_dirty = 1'b0;
            data_valid = release_kind == ReleaseWriteBack && release_dirty;
            data_write = 1'b1;
          end
        end

        // Fills install in a hand-over cycle, after any eviction of their way
        OpFill: begin
          fill_check = 1'b1;
          if (!fill_clear || (miss_valid_o && miss_line == fill_i.line)) begin
            fill_sleep = 1'b1;
          end else if (no_install) begin
            fill_mark_valid  = 1'b1;
            fill_mark_answer = 1'b1;
          end else if (!handover_ok || snoop_hazard || zombie_match) begin
            fill_sleep = 1'b1;
          end else if (amo_busy.valid && amo_busy.line == victim_line && !result_hit &&
                       victim_valid && !victim_free[victim_way]) begin
            fill_sleep = 1'b1;
          end else if (result_hit) begin
            c_dir_want = fill_state != hit_state;
            if (!c_dir_want || dir_update_ready_i) begin
              fill_take = 1'b1;
              tag_write = 1'b1;
              tag_write_state = fill_state;
              tag_write_l1_dirty = 1'b0;
              data_valid = !fill_i.grant;
              data_write = 1'b1;
              data_wsel = DataFill;
              plru_touch = 1'b1;
            end
          end else if (!victim_valid) begin
            fill_sleep = 1'b1;
          end else if (victim_free[victim_way]) begin
            c_dir_want = 1'b1;
            if (dir_update_ready_i) begin
              fill_take = 1'b1;
              tag_write = 1'b1;
              tag_write_way = victim_way;
              tag_write_state = fill_state;
              tag_write_l1 = 1'b0;
              tag_write_l1_dirty = 1'b0;
              data_valid = 1'b1;
              data_write = 1'b1;
              data_way = victim_way;
              data_wsel = DataFill;
              plru_touch = 1'b1;
              plru_touch_way = victim_way;
            end
          end else if (victim_upgrade) begin
            plru_touch = 1'b1;
            plru_touch_way = victim_way;
            fill_sleep = 1'b1;
          end else if (result_l1[victim_way]) begin
            recall_valid = recall_room;
            recall_line  = victim_line;
            recall_way   = victim_way;
            fill_sleep   = 1'b1;
          end else if (!victim_hazard && (result_states[victim_way] != LineM || room_wb) &&
                       (result_states[victim_way] == LineS || room_send)) begin
            c_dir_want = 1'b1;
            if (dir_update_ready_i) begin
              tag_write = 1'b1;
              tag_write_way = victim_way;
              tag_write_state = LineI;
              tag_write_l1 = 1'b0;
              tag_write_l1_dirty = 1'b0;
              data_valid = result_states[victim_way] == LineM;
              data_way = victim_way;
              c_late.evict = result_states[victim_way] != LineS;
              c_late.evict_line = victim_line;
              c_late.evict_notice = result_states[victim_way] == LineE;
              c_late.data_sel = DataArray;
              resv_clear = 1'b1;
            end
          end else begin
            fill_sleep = 1'b1;
          end
          if (fill_take) begin
            fill_mark_valid = 1'b1;
          end
        end

        // Core requests: hits answer here, everything else goes back to the table
        OpCore: begin
          c_late.rsp.kind  = RspError;
          c_late.rsp.state = LineI;
          if (c_answer_q) begin
            c_late.data_sel = DataFill;
            outcome = OutcomeRespond;
            if (fill_i.error) begin
              c_late.rsp.kind = RspError;
            end else if (c_req_q.op inside {CoreCleanLine, CoreFlushLine}) begin
              c_late.rsp.kind = RspDone;
            end else if (c_req_q.op == CoreReadShared && !fill_i.grant) begin
              c_late.rsp.kind = RspFill;
            end else begin
              outcome = OutcomeRetry;
            end
            if (outcome == OutcomeRespond && !rsp_room) outcome = OutcomePark;
            c_late.resp   = outcome == OutcomeRespond;
            c_late.answer = 1'b1;
          end else if (c_atomic) begin
            c_late.rsp.kind = RspDone;
            outcome_msg = MsgReadUnique;
            if (atomic_bad) begin
              c_late.rsp.kind = RspError;
              outcome = rsp_room ? OutcomeRespond : OutcomePark;
            end else if (snoop_hazard || line_locked) begin
              outcome = OutcomePark;
            end else if (amo_busy.valid && !(amo_busy.joinable && amo_busy.line == c_line_q)) begin
              // One line at a time in the atomics unit, and a line only
              // while its earlier operation is still ahead of the unit
              outcome = OutcomeRetry;
            end else if (c_req_q.op == CoreStoreConditional && !owned) begin
              // No reservation lives on a line the node does not own, so the
              // unit fails the SC, and clears the reservation on its way
              if (rsp_room) begin
                outcome = OutcomeRespond;
                c_late.amo = 1'b1;
              end else begin
                outcome = OutcomePark;
              end
            end else if (!result_hit) begin
              outcome = OutcomeMiss;
            end else if (hit_state == LineS) begin
              outcome = OutcomeMiss;
              outcome_msg = MsgUpgrade;
            end else if (hit_l1) begin
              recall_valid = recall_room;
              outcome = OutcomePark;
            end else if (!rsp_room) begin
              outcome = OutcomePark;
            end else if (hit_state == LineE && c_req_q.op != CoreLoadReserved) begin
              // E to M is a state change that probes must see
              if (handover_ok) begin
                c_dir_want = 1'b1;
                if (dir_update_ready_i) outcome = OutcomeRespond;
              end
            end else begin
              outcome = OutcomeRespond;
            end
            if (outcome == OutcomeRespond && !atomic_bad && owned && !hit_l1) begin
              tag_write = hit_state == LineE && c_req_q.op != CoreLoadReserved;
              tag_write_state = LineM;
              data_valid = 1'b1;
              c_late.data_sel = DataArray;
              c_late.amo = 1'b1;
              plru_touch = 1'b1;
            end
            c_late.resp = outcome == OutcomeRespond && atomic_bad;
          end else if (amo_busy.valid && amo_busy.line == c_line_q) begin
            // The line's atomic result is not in the array yet
            outcome = OutcomeRetry;
          end else if (snoop_hazard || line_locked || (result_hit && hit_l1_dirty)) begin
            // A request for a line the L1 may hold modified follows an L1
            // write-back that has not reached the L2 yet, so it waits for it
            outcome = OutcomePark;
          end else begin
            unique case (c_req_q.op)
              CoreReadShared: begin
                if (!result_hit) begin
                  outcome = OutcomeMiss;
                end else if (rsp_room) begin
                  outcome = OutcomeRespond;
                  c_late.rsp.kind = RspFill;
                  c_late.rsp.state = LineS;
                end else begin
                  outcome = OutcomePark;
                end
              end
              CoreReadUnique, CoreUpgrade: begin
                c_late.rsp.state = LineM;
                c_late.rsp.kind = (c_req_q.op == CoreUpgrade && !upgrade_lost) ? RspGrant : RspFill;
                outcome_msg = MsgReadUnique;
                if (!result_hit) begin
                  outcome = OutcomeMiss;
                end else if (hit_state == LineS) begin
                  outcome = OutcomeMiss;
                  outcome_msg = MsgUpgrade;
                end else if (!rsp_room) begin
                  outcome = OutcomePark;
                end else if (hit_state == LineM) begin
                  outcome = OutcomeRespond;
                end else if (handover_ok) begin
                  // E to M is a state change that probes must see
                  c_dir_want = 1'b1;
                  if (dir_update_ready_i) outcome = OutcomeRespond;
                end
              end
              CoreCleanLine: begin
                outcome_msg = MsgCleanLine;
                c_late.rsp.kind = RspDone;
                if (!result_hit) begin
                  outcome = OutcomeMiss;
                end else if (!rsp_room) begin
                  outcome = OutcomePark;
                end else if (hit_state != LineM) begin
                  outcome = OutcomeRespond;
                end else if (hit_l1_dirty) begin
                  recall_valid = recall_room;
                  recall_kind = RecallShare;
                  outcome = OutcomePark;
                end else if (!room_wb || !room_send) begin
                  outcome = OutcomePark;
                end else if (handover_ok) begin
                  c_dir_want = 1'b1;
                  if (dir_update_ready_i) outcome = OutcomeRespond;
                end
                if (outcome == OutcomeRespond && hit_state == LineM) begin
                  tag_write = 1'b1;
                  tag_write_state = LineS;
                  resv_clear = 1'b1;
                  data_valid = 1'b1;
                  c_late.evict = 1'b1;
                  c_late.evict_keep_shared = 1'b1;
                  c_late.data_sel = DataArray;
                end
              end
              CoreFlushLine: begin
                outcome_msg = MsgFlushLine;
                c_late.rsp.kind = RspDone;
                if (!result_hit) begin
                  outcome = OutcomeMiss;
                end else if (hit_l1) begin
                  recall_valid = recall_room;
                  outcome = OutcomePark;
                end else if (!rsp_room || (hit_state == LineM && !room_wb) ||
                             (hit_state != LineS && !room_send)) begin
                  outcome = OutcomePark;
                end else if (handover_ok) begin
                  c_dir_want = 1'b1;
                  if (dir_update_ready_i) begin
                    outcome = (hit_state == LineS) ? OutcomeMiss : OutcomeRespond;
                    tag_write = 1'b1;
                    tag_write_state = LineI;
                    tag_write_l1 = 1'b0;
                    tag_write_l1_dirty = 1'b0;
                    data_valid = hit_state == LineM;
                    c_late.evict = hit_state != LineS;
                    c_late.evict_notice = hit_state == LineE;
                    c_late.data_sel = (hit_state == LineM) ? DataArray : DataNone;
                    resv_clear = 1'b1;
                  end
                end
              end
              default: begin
                outcome = rsp_room ? OutcomeRespond : OutcomePark;
              end
            endcase
            if (outcome == OutcomeRespond &&
                c_req_q.op inside {CoreReadShared, CoreReadUnique, CoreUpgrade}) begin
              tag_write = 1'b1;
              tag_write_l1 = 1'b1;
              tag_write_l1_dirty = hit_l1_dirty || c_req_q.op != CoreReadShared;
              if (c_req_q.op != CoreReadShared) tag_write_state = LineM;
              data_valid = 1'b1;
              c_late.data_sel = DataArray;
              plru_touch = 1'b1;
            end
            c_late.resp = outcome == OutcomeRespond;
          end
        end

        // A scan fetches one mark that found no recall entry. The set stays
        // marked while a mark waits behind a reply or more marks remain.
        OpScan: begin
          scan_done = 1'b1;
          for (int way = Ways - 1; way >= 0; way--) begin
            if (zombies[way] && !busy_ways[way]) begin
              found_valid = recall_room;
              found_way   = l2_way_t'(way);
              found_line  = {result_tags[way], c_set};
              found_epoch = result_epoch[way];
            end
          end
          for (int way = 0; way < Ways; way++) begin
            if (zombies[way] && !entry_ways[way] && !(found_valid && found_way == l2_way_t'(way))) begin
              scan_keep = 1'b1;
            end
          end
        end

        // Flush walk: recall, then write back, notice or drop one way
        OpWalk: begin
          walk_hold = 1'b1;
          if (result_states[walk_way_q] == LineI) begin
            walk_hold = zombies[walk_way_q];
          end else if (result_l1[walk_way_q]) begin
            recall_valid = recall_room && !busy_ways[walk_way_q];
            recall_line  = {result_tags[walk_way_q], c_set};
            recall_way   = walk_way_q;
          end else if (handover_ok && !walk_hazard &&
                       !(amo_busy.valid && amo_busy.line == {result_tags[walk_way_q], c_set}) &&
                       (result_states[walk_way_q] != LineM || room_wb) &&
                       (result_states[walk_way_q] == LineS || room_send)) begin
            c_dir_want = 1'b1;
            if (dir_update_ready_i) begin
              walk_hold = 1'b0;
              tag_write = 1'b1;
              tag_write_way = walk_way_q;
              tag_write_state = LineI;
              tag_write_l1 = 1'b0;
              tag_write_l1_dirty = 1'b0;
              data_valid = result_states[walk_way_q] == LineM;
              data_way = walk_way_q;
              c_late.evict = result_states[walk_way_q] != LineS;
              c_late.evict_line = {result_tags[walk_way_q], c_set};
              c_late.evict_notice = result_states[walk_way_q] == LineE;
              c_late.data_sel = DataArray;
              resv_clear = 1'b1;
            end
          end
          walk_next = !walk_hold;
        end

        default: ;
      endcase
    end

    // A state change offered to the snoop unit goes ahead only when taken
    c_dir_go = c_dir_want && dir_update_ready_i;
    if (c_core && c_dir_want && !c_dir_go && outcome == OutcomeRespond) outcome = OutcomeRetry;
    if (c_core && c_dir_want && outcome == OutcomeRetry && c_req_q.op != CoreReadShared) begin
      tag_write = 1'b0;
      data_valid = 1'b0;
      c_late.evict = 1'b0;
      c_late.resp = 1'b0;
      c_late.amo = 1'b0;
      resv_clear = 1'b0;
    end

    // Snoop reads of a line whose atomic result is still on its way
    c_late.forward_now = amo_result_valid && amo_result_line == c_line_q;
    c_late.forward_calc = amo_calc_valid && amo_calc_line == c_line_q;
  end

  // Every branch that wants a directory update has checked its line for a
  // pending snoop command and its hand-over cycle already
  assign dir_update_valid_o = c_dir_want;

`ifndef SYNTHESIS
  // Assertions
  // Directory updates only in the hand-over cycle of their line's parity
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dir_update_valid_o |-> handover_i[line_parity(
      dir_update_o.line
  )]);

  // Only an invalidation writes a line other than the one decided on, and a
  // reservation clear of another line comes with it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tag_write && tag_write_line != c_line_q |->
                   tag_write_state == LineI && !tag_write_l1);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c_valid_q && resv_clear && resv_line != c_line_q |-> tag_write);

  // Snoop commands name lines the L2 holds, releases lines the L1 holds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c_valid_q && c_op_q == OpSnoop |-> result_hit &&
                   way_t'(hit_way) == c_snoop_q.way)
  else
    $error(
        "lnc_l2_decide: snoop command for line %h that the L2 does not hold", $sampled(c_line_q)
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c_valid_q && c_op_q == OpRelease |-> $onehot(
      result_match
  ))
  else $error("lnc_l2_decide: L1 release of line %h that the L2 does not hold", $sampled(c_line_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c_valid_q && c_op_q == OpRelease && release_dirty |->
                   result_states[match_way] == LineM || answer_reply || line_locked)
  else
    $error(
        "lnc_l2_decide: dirty L1 data (release %0d) for line %h held %0d with L1 bit %b",
        $sampled(
            release_kind
        ),
        $sampled(
            c_line_q
        ),
        $sampled(
            result_states[match_way]
        ),
        $sampled(
            result_l1[match_way]
        )
    );
`endif

endmodule
