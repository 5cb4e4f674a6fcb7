// Compare stage of the L2 pipeline. It takes the registered tag result of
// the operation in the stage and decides everything the operation does in
// its pass. Core requests are decided here, down to their outcome, and every
// other operation in lnc_l2_decide_line. The victim choice and the
// pseudo-LRU state sit in lnc_l2_victim.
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
    input logic c_valid_i,
    input lnc_l2_pkg::op_e c_op_i,
    input lnc_pkg::line_addr_t c_line_i,
    input lnc_pkg::core_id_t c_id_i,
    // The ordering bits are not read
    // verilator lint_off UNUSEDSIGNAL
    input lnc_pkg::core_request_t c_req_i,
    input lnc_node_pkg::snoop_cmd_t c_snoop_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic c_answer_i,
    input logic c_lost_i,
    // Tags of its set
    input logic result_hit_i,
    input logic [L2WayWidth-1:0] result_hit_way_i,
    input logic [Ways-1:0] result_match_i,
    input logic [Ways-1:0][LineTagWidth-1:0] result_tags_i,
    input lnc_pkg::line_state_e [Ways-1:0] result_states_i,
    input logic [Ways-1:0] result_l1_i,
    input logic [Ways-1:0] result_l1_dirty_i,
    input logic [Ways-1:0] result_epoch_i,
    // Snoop commands ahead of it and the snoop lock
    input logic a_snoop_valid_i,
    input lnc_pkg::line_addr_t a_snoop_line_i,
    input logic b_valid_i,
    input lnc_l2_pkg::op_e b_op_i,
    input lnc_pkg::line_addr_t b_line_i,
    input lnc_node_pkg::snoop_lock_t [1:0] snoop_lock_i,
    input logic [1:0] handover_i,
    input logic [L2WayWidth-1:0] walk_way_i,
    // Recall entries and reply slots of the line and set
    input logic [Ways-1:0] busy_ways_i,
    input logic [Ways-1:0] entry_ways_i,
    input logic line_locked_i,
    input logic answer_hit_i,
    input logic answer_sent_i,
    input logic answer_reply_i,
    input logic [lnc_l2_pkg::ReplySlotWidth-1:0] answer_slot_i,
    input lnc_pkg::recall_kind_e answer_kind_i,
    input lnc_pkg::recall_kind_e answer_action_i,
    input logic answer_dirty_i,
    input logic answer_inval_i,
    input logic answer_epoch_i,
    input logic answer_entry_i,
    input logic answer_crossed_i,
    input logic slot_hit_i,
    input logic cancel_hit_i,
    input logic epoch_i,
    input logic recall_room_i,
    input logic [lnc_l2_pkg::ReplySlotWidth-1:0] reply_tail_i,
    // Room and waiting work elsewhere
    input logic victim_upgrade_i,
    input logic rsp_room_i,
    input logic rsp_install_i,
    input logic line_waiting_i,
    input logic room_wb_i,
    input logic room_send_i,
    input logic fill_clear_i,
    input logic miss_valid_i,
    input lnc_pkg::line_addr_t miss_line_i,
    // Only the state, grant, error, index and line are read
    // verilator lint_off UNUSEDSIGNAL
    input lnc_node_pkg::fill_t fill_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [Mshrs-1:0] mshr_stale_i,
    input lnc_pkg::release_kind_e release_kind_i,
    input logic release_dirty_i,
    input logic dir_update_ready_i,
    // Atomics whose results are not written yet
    input lnc_l2_pkg::amo_busy_t amo_busy_i,
    input logic amo_calc_valid_i,
    input lnc_pkg::line_addr_t amo_calc_line_i,
    input logic amo_result_valid_i,
    input lnc_pkg::line_addr_t amo_result_line_i,
    // Decisions
    output logic [L2WayWidth-1:0] hit_way_o,
    output lnc_pkg::line_state_e hit_state_o,
    output lnc_pkg::line_addr_t victim_line_o,
    output logic tag_write_o,
    output lnc_pkg::line_addr_t tag_write_line_o,
    output logic [L2WayWidth-1:0] tag_write_way_o,
    output lnc_pkg::line_state_e tag_write_state_o,
    output logic tag_write_l1_o,
    output logic tag_write_l1_dirty_o,
    output logic tag_write_epoch_o,
    output logic data_valid_o,
    output logic data_write_o,
    output logic [L2WayWidth-1:0] data_way_o,
    output lnc_l2_pkg::data_sel_e data_wsel_o,
    output logic dir_update_valid_o,
    output lnc_node_pkg::dir_update_t dir_update_o,
    output lnc_l2_pkg::late_t c_late_o,
    output logic outcome_valid_o,
    output lnc_l2_pkg::outcome_e outcome_o,
    output lnc_pkg::msg_e outcome_msg_o,
    output logic upgrade_lost_o,
    output logic mark_valid_o,
    output logic mark_own_epoch_o,
    output logic mark_epoch_o,
    output logic slot_invalidate_o,
    output logic [L2WayWidth-1:0] mark_way_o,
    output logic unmark_valid_o,
    output logic unmark_epoch_o,
    output logic recall_valid_o,
    output lnc_pkg::line_addr_t recall_line_o,
    output logic [L2WayWidth-1:0] recall_way_o,
    output lnc_pkg::recall_kind_e recall_kind_o,
    output logic found_valid_o,
    output lnc_pkg::line_addr_t found_line_o,
    output logic [L2WayWidth-1:0] found_way_o,
    output logic found_epoch_o,
    output logic scan_done_o,
    output logic scan_keep_o,
    output logic answer_valid_o,
    output logic recall_cancel_o,
    output logic reply_alloc_o,
    output logic reply_park_o,
    output lnc_pkg::recall_kind_e reply_kind_o,
    output logic fill_check_o,
    output logic fill_take_o,
    output logic fill_sleep_o,
    output logic fill_mark_valid_o,
    output logic fill_mark_answer_o,
    output logic resv_clear_o,
    output lnc_pkg::line_addr_t resv_line_o,
    output logic release_take_o,
    output logic walk_next_o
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
  logic snoop_hazard;
  logic handover_ok;

  assign c_set = c_line_i[SetWidth-1:0];
  assign c_parity = line_parity(c_line_i);
  assign hit_l1 = result_l1_i[hit_way_o];
  assign hit_l1_dirty = result_l1_dirty_i[hit_way_o];
  assign handover_ok = handover_i[c_parity];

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
  line_state_e fill_state;

  assign c_core = c_valid_i && c_op_i == OpCore;

  // Atomics
  logic c_atomic;
  logic atomic_bad;
  logic owned;

  assign c_atomic = c_req_i.op inside {CoreAmo, CoreLoadReserved, CoreStoreConditional};
  assign atomic_bad = amo_misaligned(
      c_req_i.addr, c_req_i.double_word
  ) || !in_memory(
      Cfg, c_req_i.addr
  ) || in_state_region(
      Cfg, c_req_i.addr
  );
  assign owned = result_hit_i && hit_state_o inside {LineE, LineM};

  // An Upgrade whose L1 copy is gone, by a probe, a recall or an eviction
  // that crossed it, is answered with data
  assign upgrade_lost_o = c_lost_i || !result_hit_i || !hit_l1;

  // A read held by an installed fill that still finds its line is answered
  // as a hit, so that the L1 keeps the line until a probe recalls it
  logic answer_reread;

  assign answer_reread = c_req_i.op == CoreReadShared && !fill_i.error;

  // State a fill installs
  assign fill_state = fill_i.grant ? LineM : fill_i.state;

  lnc_l2_victim #(
      .Cfg(Cfg)
  ) u_victim (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (clear_i),
      .c_op_i            (c_op_i),
      .c_line_i          (c_line_i),
      .c_core_op_i       (c_req_i.op),
      .result_hit_i      (result_hit_i),
      .hit_way_i         (hit_way_o),
      .hit_state_i       (hit_state_o),
      .result_tags_i     (result_tags_i),
      .result_states_i   (result_states_i),
      .result_l1_i       (result_l1_i),
      .busy_ways_i       (busy_ways_i),
      .fill_state_i      (fill_state),
      .fill_error_i      (fill_i.error),
      .walk_way_i        (walk_way_i),
      .a_snoop_valid_i   (a_snoop_valid_i),
      .a_snoop_line_i    (a_snoop_line_i),
      .b_valid_i         (b_valid_i),
      .b_op_i            (b_op_i),
      .b_line_i          (b_line_i),
      .snoop_lock_i      (snoop_lock_i),
      .dir_update_valid_i(dir_update_valid_o),
      .plru_touch_i      (plru_touch),
      .plru_touch_way_i  (plru_touch_way),
      .zombies_o         (zombies),
      .victim_free_o     (victim_free),
      .victim_valid_o    (victim_valid),
      .victim_way_o      (victim_way),
      .victim_line_o     (victim_line_o),
      .snoop_hazard_o    (snoop_hazard),
      .victim_hazard_o   (victim_hazard),
      .walk_hazard_o     (walk_hazard),
      .dir_update_o      (dir_update_o)
  );

  // Tag write line
  // The line is picked from the operation and the victim, ahead of the
  // decision, because the tag array compares it with the next lookup and the
  // atomics unit with its reservation in the same cycle. Only a fill that
  // misses into a held way writes and clears its victim, and only the flush
  // walk the way it walks.
  line_addr_t tag_line;

  assign tag_line = (c_op_i == OpWalk) ? {result_tags_i[walk_way_i], c_set} :
      (c_op_i == OpFill && !result_hit_i && !victim_free[victim_way]) ? victim_line_o : c_line_i;

  assign tag_write_line_o = tag_line;
  assign resv_line_o = tag_line;

  // Snoop commands, releases, fills, recall scans and the flush walk
  logic line_tag_write;
  line_state_e line_tag_write_state;
  logic line_tag_write_l1;
  logic line_tag_write_l1_dirty;
  logic line_data_valid;
  logic line_dir_want;
  late_t line_late;
  logic line_recall_valid;
  logic line_plru_touch;
  logic line_resv_clear;

  lnc_l2_decide_line #(
      .Cfg(Cfg)
  ) u_line (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .c_valid_i           (c_valid_i),
      .c_op_i              (c_op_i),
      .c_line_i            (c_line_i),
      .c_snoop_i           (c_snoop_i),
      .result_hit_i        (result_hit_i),
      .result_hit_way_i    (result_hit_way_i),
      .result_match_i      (result_match_i),
      .result_tags_i       (result_tags_i),
      .result_states_i     (result_states_i),
      .result_l1_i         (result_l1_i),
      .result_l1_dirty_i   (result_l1_dirty_i),
      .result_epoch_i      (result_epoch_i),
      .zombies_i           (zombies),
      .victim_free_i       (victim_free),
      .victim_valid_i      (victim_valid),
      .victim_way_i        (victim_way),
      .victim_line_i       (victim_line_o),
      .snoop_hazard_i      (snoop_hazard),
      .victim_hazard_i     (victim_hazard),
      .walk_hazard_i       (walk_hazard),
      .handover_ok_i       (handover_ok),
      .walk_way_i          (walk_way_i),
      .busy_ways_i         (busy_ways_i),
      .entry_ways_i        (entry_ways_i),
      .line_locked_i       (line_locked_i),
      .answer_hit_i        (answer_hit_i),
      .answer_sent_i       (answer_sent_i),
      .answer_reply_i      (answer_reply_i),
      .answer_slot_i       (answer_slot_i),
      .answer_kind_i       (answer_kind_i),
      .answer_action_i     (answer_action_i),
      .answer_dirty_i      (answer_dirty_i),
      .answer_inval_i      (answer_inval_i),
      .answer_epoch_i      (answer_epoch_i),
      .answer_entry_i      (answer_entry_i),
      .answer_crossed_i    (answer_crossed_i),
      .slot_hit_i          (slot_hit_i),
      .cancel_hit_i        (cancel_hit_i),
      .epoch_i             (epoch_i),
      .recall_room_i       (recall_room_i),
      .reply_tail_i        (reply_tail_i),
      .victim_upgrade_i    (victim_upgrade_i),
      .room_wb_i           (room_wb_i),
      .room_send_i         (room_send_i),
      .fill_clear_i        (fill_clear_i),
      .miss_valid_i        (miss_valid_i),
      .miss_line_i         (miss_line_i),
      .fill_i              (fill_i),
      .mshr_stale_i        (mshr_stale_i),
      .fill_state_i        (fill_state),
      .release_kind_i      (release_kind_i),
      .release_dirty_i     (release_dirty_i),
      .dir_update_ready_i  (dir_update_ready_i),
      .amo_busy_i          (amo_busy_i),
      .hit_way_o           (hit_way_o),
      .hit_state_o         (hit_state_o),
      .tag_write_o         (line_tag_write),
      .tag_write_way_o     (tag_write_way_o),
      .tag_write_state_o   (line_tag_write_state),
      .tag_write_l1_o      (line_tag_write_l1),
      .tag_write_l1_dirty_o(line_tag_write_l1_dirty),
      .tag_write_epoch_o   (tag_write_epoch_o),
      .data_valid_o        (line_data_valid),
      .data_write_o        (data_write_o),
      .data_way_o          (data_way_o),
      .data_wsel_o         (data_wsel_o),
      .dir_want_o          (line_dir_want),
      .c_late_o            (line_late),
      .mark_valid_o        (mark_valid_o),
      .mark_own_epoch_o    (mark_own_epoch_o),
      .mark_epoch_o        (mark_epoch_o),
      .slot_invalidate_o   (slot_invalidate_o),
      .mark_way_o          (mark_way_o),
      .unmark_valid_o      (unmark_valid_o),
      .unmark_epoch_o      (unmark_epoch_o),
      .recall_valid_o      (line_recall_valid),
      .recall_line_o       (recall_line_o),
      .recall_way_o        (recall_way_o),
      .found_valid_o       (found_valid_o),
      .found_line_o        (found_line_o),
      .found_way_o         (found_way_o),
      .found_epoch_o       (found_epoch_o),
      .scan_done_o         (scan_done_o),
      .scan_keep_o         (scan_keep_o),
      .answer_valid_o      (answer_valid_o),
      .recall_cancel_o     (recall_cancel_o),
      .reply_alloc_o       (reply_alloc_o),
      .reply_park_o        (reply_park_o),
      .reply_kind_o        (reply_kind_o),
      .fill_check_o        (fill_check_o),
      .fill_take_o         (fill_take_o),
      .fill_sleep_o        (fill_sleep_o),
      .fill_mark_valid_o   (fill_mark_valid_o),
      .fill_mark_answer_o  (fill_mark_answer_o),
      .plru_touch_o        (line_plru_touch),
      .plru_touch_way_o    (plru_touch_way),
      .resv_clear_o        (line_resv_clear),
      .release_take_o      (release_take_o),
      .walk_next_o         (walk_next_o)
  );

  // Core requests
  // Every other operation keeps the decision of lnc_l2_decide_line, whose
  // outputs hold their idle values for a core request.
  always_comb begin
    tag_write_o = line_tag_write;
    tag_write_state_o = line_tag_write_state;
    tag_write_l1_o = line_tag_write_l1;
    tag_write_l1_dirty_o = line_tag_write_l1_dirty;
    data_valid_o = line_data_valid;
    c_dir_want = line_dir_want;
    c_late_o = line_late;
    c_late_o.rsp = '{id: c_id_i, kind: RspFill, state: LineS, sc_fail: 1'b0, data: '0};
    c_late_o.rsp_line = c_line_i;
    c_late_o.amo_req = '{
        op: c_req_i.op,
        amo: c_req_i.amo,
        double_word: c_req_i.double_word,
        offset: c_req_i.addr[LineOffsetWidth-1:0],
        operand: c_req_i.data,
        line: c_line_i
    };
    c_late_o.amo_way = way_t'(hit_way_o);
    outcome_valid_o = c_core;
    outcome_o = OutcomeRetry;
    outcome_msg_o = MsgReadShared;
    recall_valid_o = line_recall_valid;
    recall_kind_o = RecallInvalidate;
    plru_touch = line_plru_touch;
    resv_clear_o = line_resv_clear;

    if (c_valid_i) begin
      unique case (c_op_i)
        // Core requests: hits answer here, everything else goes back to the table
        OpCore: begin
          c_late_o.rsp.kind  = RspError;
          c_late_o.rsp.state = LineI;
          if (c_answer_i && !(answer_reread && result_hit_i)) begin
            c_late_o.data_sel = DataFill;
            outcome_o = OutcomeRespond;
            if (fill_i.error) begin
              c_late_o.rsp.kind = RspError;
            end else if (c_req_i.op inside {CoreCleanLine, CoreFlushLine}) begin
              c_late_o.rsp.kind = RspDone;
            end else if (c_req_i.op == CoreReadShared && !fill_i.grant) begin
              c_late_o.rsp.kind = RspFill;
            end else begin
              outcome_o = OutcomeRetry;
            end
            if (outcome_o == OutcomeRespond && !rsp_room_i) outcome_o = OutcomePark;
            c_late_o.resp   = outcome_o == OutcomeRespond;
            c_late_o.answer = 1'b1;
          end else if (c_atomic) begin
            c_late_o.rsp.kind = RspDone;
            outcome_msg_o = MsgReadUnique;
            if (atomic_bad) begin
              c_late_o.rsp.kind = RspError;
              outcome_o = rsp_room_i ? OutcomeRespond : OutcomePark;
            end else if (snoop_hazard || line_locked_i || rsp_install_i) begin
              outcome_o = OutcomePark;
            end else if (amo_busy_i.valid && !(amo_busy_i.joinable && amo_busy_i.line == c_line_i)) begin
              // One line at a time in the atomics unit, and a line only
              // while its earlier operation is still ahead of the unit
              outcome_o = OutcomeRetry;
            end else if (c_req_i.op == CoreStoreConditional && !owned) begin
              // No reservation lives on a line the node does not own, so the
              // unit fails the SC, and clears the reservation on its way
              if (rsp_room_i) begin
                outcome_o = OutcomeRespond;
                c_late_o.amo = 1'b1;
              end else begin
                outcome_o = OutcomePark;
              end
            end else if (!result_hit_i) begin
              outcome_o = OutcomeMiss;
            end else if (hit_state_o == LineS) begin
              outcome_o = OutcomeMiss;
              outcome_msg_o = MsgUpgrade;
            end else if (hit_l1) begin
              recall_valid_o = recall_room_i;
              outcome_o = OutcomePark;
            end else if (!rsp_room_i) begin
              outcome_o = OutcomePark;
            end else if (hit_state_o == LineE && c_req_i.op != CoreLoadReserved) begin
              // E to M is a state change that probes must see
              if (handover_ok) begin
                c_dir_want = 1'b1;
                if (dir_update_ready_i) outcome_o = OutcomeRespond;
              end
            end else begin
              outcome_o = OutcomeRespond;
            end
            if (outcome_o == OutcomeRespond && !atomic_bad && owned && !hit_l1) begin
              tag_write_o = hit_state_o == LineE && c_req_i.op != CoreLoadReserved;
              tag_write_state_o = LineM;
              data_valid_o = 1'b1;
              c_late_o.data_sel = DataArray;
              c_late_o.amo = 1'b1;
              plru_touch = 1'b1;
            end
            c_late_o.resp = outcome_o == OutcomeRespond && atomic_bad;
          end else if (amo_busy_i.valid && amo_busy_i.line == c_line_i) begin
            // The line's atomic result is not in the array yet
            outcome_o = OutcomeRetry;
          end else if (snoop_hazard || line_locked_i || rsp_install_i) begin
            // A fill or grant of the line that the core has not taken yet
            // parks the request too, so that the L1 is checked, and recalled,
            // only once that copy is in it
            outcome_o = OutcomePark;
          end else if (result_hit_i && hit_l1_dirty) begin
            // The L1 may hold the line modified, so its copy comes back first
            recall_valid_o = recall_room_i;
            recall_kind_o = (c_req_i.op inside {CoreReadShared, CoreCleanLine}) ?
                RecallShare : RecallInvalidate;
            outcome_o = OutcomePark;
          end else begin
            unique case (c_req_i.op)
              CoreReadShared: begin
                if (!result_hit_i) begin
                  outcome_o = OutcomeMiss;
                end else if (rsp_room_i) begin
                  outcome_o = OutcomeRespond;
                  c_late_o.rsp.kind = RspFill;
                  c_late_o.rsp.state = LineS;
                end else begin
                  outcome_o = OutcomePark;
                end
              end
              CoreReadUnique, CoreUpgrade: begin
                c_late_o.rsp.state = LineM;
                c_late_o.rsp.kind = (c_req_i.op == CoreUpgrade && !upgrade_lost_o) ? RspGrant : RspFill;
                outcome_msg_o = MsgReadUnique;
                if (!result_hit_i) begin
                  outcome_o = OutcomeMiss;
                end else if (hit_state_o == LineS) begin
                  outcome_o = OutcomeMiss;
                  outcome_msg_o = MsgUpgrade;
                end else if (!rsp_room_i) begin
                  outcome_o = OutcomePark;
                end else if (hit_state_o == LineM) begin
                  outcome_o = OutcomeRespond;
                end else if (handover_ok) begin
                  // E to M is a state change that probes must see
                  c_dir_want = 1'b1;
                  if (dir_update_ready_i) outcome_o = OutcomeRespond;
                end
              end
              CoreCleanLine: begin
                outcome_msg_o = MsgCleanLine;
                c_late_o.rsp.kind = RspDone;
                // A miss of the line that is still out would be filled first,
                // and the engine would then take this one for a line the L2
                // holds, so it parks and looks again after that fill
                if (!result_hit_i) begin
                  outcome_o = line_waiting_i ? OutcomePark : OutcomeMiss;
                end else if (!rsp_room_i) begin
                  outcome_o = OutcomePark;
                end else if (hit_state_o != LineM) begin
                  outcome_o = OutcomeRespond;
                end else if (!room_wb_i || !room_send_i) begin
                  outcome_o = OutcomePark;
                end else if (handover_ok) begin
                  c_dir_want = 1'b1;
                  if (dir_update_ready_i) outcome_o = OutcomeRespond;
                end
                if (outcome_o == OutcomeRespond && hit_state_o == LineM) begin
                  tag_write_o = 1'b1;
                  tag_write_state_o = LineS;
                  resv_clear_o = 1'b1;
                  data_valid_o = 1'b1;
                  c_late_o.evict = 1'b1;
                  c_late_o.evict_keep_shared = 1'b1;
                  c_late_o.data_sel = DataArray;
                end
              end
              CoreFlushLine: begin
                outcome_msg_o = MsgFlushLine;
                c_late_o.rsp.kind = RspDone;
                // Also a FlushLine of a line held S, which would leave as a
                // miss beside the other one's MSHR
                if (line_waiting_i) begin
                  outcome_o = OutcomePark;
                end else if (!result_hit_i) begin
                  outcome_o = OutcomeMiss;
                end else if (hit_l1) begin
                  recall_valid_o = recall_room_i;
                  outcome_o = OutcomePark;
                end else if (!rsp_room_i || (hit_state_o == LineM && !room_wb_i) ||
                             (hit_state_o != LineS && !room_send_i)) begin
                  outcome_o = OutcomePark;
                end else if (handover_ok) begin
                  c_dir_want = 1'b1;
                  if (dir_update_ready_i) begin
                    outcome_o = (hit_state_o == LineS) ? OutcomeMiss : OutcomeRespond;
                    tag_write_o = 1'b1;
                    tag_write_state_o = LineI;
                    tag_write_l1_o = 1'b0;
                    tag_write_l1_dirty_o = 1'b0;
                    data_valid_o = hit_state_o == LineM;
                    c_late_o.evict = hit_state_o != LineS;
                    c_late_o.evict_notice = hit_state_o == LineE;
                    c_late_o.data_sel = (hit_state_o == LineM) ? DataArray : DataNone;
                    resv_clear_o = 1'b1;
                  end
                end
              end
              default: begin
                outcome_o = rsp_room_i ? OutcomeRespond : OutcomePark;
              end
            endcase
            if (outcome_o == OutcomeRespond &&
                c_req_i.op inside {CoreReadShared, CoreReadUnique, CoreUpgrade}) begin
              tag_write_o = 1'b1;
              tag_write_l1_o = 1'b1;
              tag_write_l1_dirty_o = hit_l1_dirty || c_req_i.op != CoreReadShared;
              if (c_req_i.op != CoreReadShared) tag_write_state_o = LineM;
              data_valid_o = 1'b1;
              c_late_o.data_sel = DataArray;
              plru_touch = 1'b1;
            end
            c_late_o.resp = outcome_o == OutcomeRespond;
          end
        end

        // The other operations are decided in lnc_l2_decide_line
        default: ;
      endcase
    end

    // A state change offered to the snoop unit goes ahead only when taken
    c_dir_go = c_dir_want && dir_update_ready_i;
    if (c_core && c_dir_want && !c_dir_go && outcome_o == OutcomeRespond) outcome_o = OutcomeRetry;
    if (c_core && c_dir_want && outcome_o == OutcomeRetry && c_req_i.op != CoreReadShared) begin
      tag_write_o = 1'b0;
      data_valid_o = 1'b0;
      c_late_o.evict = 1'b0;
      c_late_o.resp = 1'b0;
      c_late_o.amo = 1'b0;
      resv_clear_o = 1'b0;
    end

    // Snoop reads of a line whose atomic result is still on its way
    c_late_o.forward_now  = amo_result_valid_i && amo_result_line_i == c_line_i;
    c_late_o.forward_calc = amo_calc_valid_i && amo_calc_line_i == c_line_i;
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
                   tag_write_o && tag_write_line_o != c_line_i |->
                   tag_write_state_o == LineI && !tag_write_l1_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c_valid_i && resv_clear_o && resv_line_o != c_line_i |-> tag_write_o);

  // Cover points
  cover_fill_exclusive_install :
  cover property (@(posedge clk_i) disable iff (!rst_ni)
                  c_valid_i && c_op_i == OpFill && fill_take_o && tag_write_state_o == LineE);
`endif

endmodule
