// Private L2 of a node, core side, as a pipeline. An arbiter admits one
// operation a cycle (snoop commands first, then releases, fills, core
// requests and recall scans in turn), and every operation reads the tags,
// compares them and decides in its third cycle, where it writes the tags,
// starts its data access and leaves its response or hand-off two cycles
// later. An operation that cannot finish goes back to its source and is
// admitted again: core requests to the request table, fills to the request
// engine, which holds them. Snoop commands and releases always finish.
module lnc_l2 #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter lnc_pkg::stop_id_t StopId = '0,
    parameter type core_req_t = lnc_pkg::core_req_t,
    parameter type core_rsp_t = lnc_pkg::core_rsp_t,
    localparam int unsigned Mshrs = Cfg.num_mshrs
) (
    input  logic                                   clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Core port
    input  core_req_t                              core_req_i,
    output core_rsp_t                              core_rsp_o,
    // Misses to the request engine
    output logic                                   miss_valid_o,
    input  logic                                   miss_ready_i,
    output lnc_node_pkg::miss_req_t                miss_o,
    // Fills from the request engine
    input  logic                                   fill_valid_i,
    output logic                                   fill_ready_o,
    output logic                                   fill_sleeping_o,
    input  lnc_node_pkg::fill_t                    fill_i,
    input  logic                       [Mshrs-1:0] mshr_stale_i,
    output logic                                   fill_done_valid_o,
    output lnc_node_pkg::fill_done_t               fill_done_o,
    // Victim recalls, for Upgrades not yet on the ring
    output logic                                   recalled_valid_o,
    output lnc_pkg::line_addr_t                    recalled_line_o,
    // Invalidating probes seen, for lost copies and the fill barrier
    input  logic                                   probe_seen_valid_i,
    // Only the line and the nack are needed here
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_node_pkg::probe_seen_t              probe_seen_i,
    // verilator lint_on UNUSEDSIGNAL
    // Snoop side
    input  logic                                   snoop_cmd_valid_i,
    output logic                                   snoop_cmd_ready_o,
    input  lnc_node_pkg::snoop_cmd_t               snoop_cmd_i,
    input  lnc_node_pkg::snoop_lock_t  [      1:0] snoop_lock_i,
    output logic                                   reply_room_o,
    output lnc_node_pkg::owed_t                    owed_o,
    output logic                                   snoop_data_valid_o,
    input  logic                                   snoop_data_ready_i,
    output lnc_node_pkg::snoop_data_t              snoop_data_o,
    output logic                                   dir_update_valid_o,
    input  logic                                   dir_update_ready_i,
    output lnc_node_pkg::dir_update_t              dir_update_o,
    // Hand-over cycles: bit 0 even half, bit 1 odd half
    input  logic                       [      1:0] handover_i,
    // Write-backs and notices
    output logic                                   block_send_valid_o,
    input  logic                                   block_send_ready_i,
    output lnc_node_pkg::block_send_t              block_send_o,
    output lnc_pkg::line_data_t                    block_send_data_o,
    // Atomics: the reservation for the snoop unit, and counter events
    output lnc_node_pkg::reservation_t             reservation_o,
    output logic                                   amo_done_o,
    output logic                                   sc_success_o,
    output logic                                   sc_failure_o,
    // Only the window length is used
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::rt_cfg_t                       rt_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // Power hooks, of which drain, flush and cold_init are read here
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::node_power_ctrl_t              power_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                   flushed_o,
    output logic                                   cold_done_o,
    // Nothing in progress
    output logic                                   idle_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;
  import lnc_l2_pkg::*;

  localparam int unsigned Sets = Cfg.l2_sets;
  localparam int unsigned Ways = Cfg.l2_ways;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned L2WayWidth = $clog2(Ways);
  localparam int unsigned LineTagWidth = LineAddrWidth - SetWidth;
  localparam int unsigned ReplyEntries = Cfg.reply_entries + 2;
  localparam int unsigned SlotWidth = ReplySlotWidth;
  localparam int unsigned RspDepth = lnc_node_pkg::CoreRspDepth;
  localparam int unsigned BlockLines = RspDepth + 4;

  typedef logic [L2WayWidth-1:0] l2_way_t;
  typedef logic [SetWidth-1:0] set_t;


  // Core port
  core_request_t core_req;
  core_release_t core_rel;

  assign core_req = core_req_i.req;
  assign core_rel = core_req_i.rel;

  // Cold start clears the tags once per request
  logic cold_q;
  logic tags_clear_busy;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cold_q <= 1'b0;
    end else begin
      cold_q <= power_i.cold_init;
    end
  end

  assign cold_done_o = power_i.cold_init && cold_q && !tags_clear_busy;

  // Pipeline registers
  l2_way_t hit_way;
  line_state_e hit_state;
  logic fill_answering_q;
  logic a_valid;
  op_e a_op;
  line_addr_t a_line;
  // Only the answer marks and the reply fields of the late stages are read here
  // verilator lint_off UNUSEDSIGNAL
  late_t d_late_q;
  late_t r_late_q;
  // verilator lint_on UNUSEDSIGNAL
  logic b_valid_q;
  logic c_valid_q;
  op_e b_op_q;
  op_e c_op_q;
  line_addr_t b_line_q;
  line_addr_t c_line_q;
  core_id_t b_id_q;
  core_id_t c_id_q;
  core_request_t b_req_q;
  // Only the operation is read at the compare stage
  // verilator lint_off UNUSEDSIGNAL
  core_request_t c_req_q;
  logic b_answer_q;
  logic c_answer_q;
  logic b_lost_q;
  logic c_lost_q;
  snoop_cmd_t b_snoop_q;
  snoop_cmd_t c_snoop_q;
  // verilator lint_on UNUSEDSIGNAL
  release_kind_e b_release_kind_q;
  release_kind_e c_release_kind_q;
  logic b_release_dirty_q;
  logic c_release_dirty_q;

  // Handover one frame later is the one three cycles ago
  logic [1:0] handover_last_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handover_last_q <= '0;
    end else begin
      handover_last_q <= handover_i;
    end
  end

  // Request table
  logic table_ready;
  logic pick_valid;
  core_id_t pick_id;
  core_request_t pick_req;
  logic pick_answer;
  logic pick_lost;
  logic pick_take;
  logic outcome_valid;
  outcome_e outcome;
  msg_e outcome_msg;
  logic upgrade_lost;
  logic wake_q;
  logic fill_mark_valid;
  logic fill_mark_answer;
  logic fill_take;
  logic answer_left;
  logic fill_taken_valid;
  logic rsp_pop;
  core_id_t rsp_pop_id;
  logic [2:0] lost_valid;
  line_addr_t [2:0] lost_line;
  line_addr_t victim_line;
  logic victim_upgrade;
  logic table_empty;
  logic line_waiting;

  lnc_l2_table #(
      .Cfg    (Cfg),
      .NumLost(3)
  ) u_table (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .accept_valid_i    (core_req_i.req_valid && !power_i.drain && !tags_clear_busy),
      .accept_ready_o    (table_ready),
      .accept_req_i      (core_req),
      .align_i           (handover_last_q),
      .pick_valid_o      (pick_valid),
      .pick_id_o         (pick_id),
      .pick_req_o        (pick_req),
      .pick_answer_o     (pick_answer),
      .pick_lost_o       (pick_lost),
      .pick_take_i       (pick_take),
      .outcome_valid_i   (outcome_valid),
      .outcome_id_i      (c_id_q),
      .outcome_i         (outcome),
      .outcome_msg_i     (outcome_msg),
      .outcome_lost_i    (upgrade_lost),
      .wake_i            (wake_q),
      .fill_mark_valid_i (fill_mark_valid),
      .fill_mark_line_i  (fill_i.line),
      .fill_mark_mshr_i  (fill_i.mshr),
      .fill_mark_answer_i(fill_mark_answer),
      .fill_mark_install_i(fill_take),
      .answer_left_o     (answer_left),
      .hold_valid_i      (fill_answering_q),
      .hold_line_i       (fill_i.line),
      .fill_taken_valid_i(fill_taken_valid),
      .fill_taken_mshr_i (fill_i.mshr),
      .fill_done_valid_o (fill_done_valid_o),
      .fill_done_o       (fill_done_o),
      .pop_valid_i       (rsp_pop),
      .pop_id_i          (rsp_pop_id),
      .lost_valid_i      (lost_valid),
      .lost_line_i       (lost_line),
      .recalled_valid_i  (recalled_valid_o),
      .recalled_line_i   (recalled_line_o),
      .victim_line_i     (victim_line),
      .victim_upgrade_o  (victim_upgrade),
      .query_line_i      (c_line_q),
      .next_line_i       (b_line_q),
      .line_waiting_o    (line_waiting),
      .miss_valid_o      (miss_valid_o),
      .miss_ready_i      (miss_ready_i),
      .miss_o            (miss_o),
      .empty_o           (table_empty)
  );

  // Recalls and owner replies
  logic [Ways-1:0] busy_ways;
  logic [Ways-1:0] entry_ways;
  logic scan_keep;
  logic line_locked;
  logic answer_hit;
  logic answer_sent;
  logic answer_reply;
  logic [SlotWidth-1:0] answer_slot;
  recall_kind_e answer_kind;
  recall_kind_e answer_action;
  logic answer_dirty;
  logic answer_inval;
  logic answer_epoch;
  logic answer_entry;
  logic answer_crossed;
  logic slot_hit;
  logic slot_invalidate;
  logic mark_own_epoch;
  logic mark_epoch;
  logic epoch;
  logic recall_room;
  logic mark_valid;
  l2_way_t mark_way;
  logic unmark_valid;
  logic unmark_epoch;
  logic recall_valid;
  line_addr_t recall_line;
  l2_way_t recall_way;
  recall_kind_e recall_kind;
  logic found_valid;
  line_addr_t found_line;
  l2_way_t found_way;
  logic found_epoch;
  logic scan_done;
  logic answer_valid;
  logic recall_cancel;
  logic cancel_hit;
  logic reply_alloc;
  logic reply_park;
  recall_kind_e reply_kind;
  logic [SlotWidth-1:0] reply_tail;
  logic reply_fill;
  line_data_t late_data;
  logic scan_valid;
  set_t scan_set;
  logic fill_check;
  logic fill_clear;
  logic [BlockLines-1:0] block_valid;
  line_addr_t [BlockLines-1:0] block_line;
  logic send_lost;
  logic recall_idle;

  lnc_l2_recall #(
      .Cfg         (Cfg),
      .ReplyEntries(ReplyEntries),
      .BlockLines  (BlockLines)
  ) u_recall (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .query_set_i(c_line_q[SetWidth-1:0]),
      .busy_ways_o(busy_ways),
      .entry_ways_o(entry_ways),
      .query_line_i(c_line_q),
      .next_line_i(b_line_q),
      .line_locked_o(line_locked),
      .answer_hit_o(answer_hit),
      .answer_sent_o(answer_sent),
      .answer_reply_o(answer_reply),
      .answer_slot_o(answer_slot),
      .answer_kind_o(answer_kind),
      .answer_action_o(answer_action),
      .answer_dirty_o(answer_dirty),
      .answer_inval_o(answer_inval),
      .answer_epoch_o(answer_epoch),
      .answer_entry_o(answer_entry),
      .answer_crossed_o(answer_crossed),
      .slot_hit_o(slot_hit),
      .slot_invalidate_i(slot_invalidate),
      .mark_own_epoch_i(mark_own_epoch),
      .mark_epoch_i(mark_epoch),
      .epoch_o(epoch),
      .room_o(recall_room),
      .mark_valid_i(mark_valid),
      .mark_line_i(c_line_q),
      .mark_way_i(mark_way),
      .unmark_valid_i(unmark_valid),
      .unmark_epoch_i(unmark_epoch),
      .recall_valid_i(recall_valid),
      .recall_line_i(recall_line),
      .recall_way_i(recall_way),
      .recall_kind_i(recall_kind),
      .found_valid_i(found_valid),
      .found_line_i(found_line),
      .found_way_i(found_way),
      .found_epoch_i(found_epoch),
      .scan_done_valid_i(scan_done),
      .scan_done_set_i(c_line_q[SetWidth-1:0]),
      .scan_keep_i(scan_keep),
      .answer_valid_i(answer_valid),
      .cancel_i(recall_cancel),
      .cross_i(lost_valid[2]),
      .cancel_hit_o(cancel_hit),
      .reply_alloc_i(reply_alloc),
      .reply_park_i(reply_park),
      .reply_line_i(c_line_q),
      .reply_way_i(hit_way),
      .reply_dirty_i(hit_state == LineM),
      .reply_kind_i(reply_kind),
      .reply_tail_o(reply_tail),
      .reply_room_o(reply_room_o),
      .reply_coming_i({
        b_valid_q && b_op_q == OpSnoop && b_snoop_q.need_data,
        c_valid_q && c_op_q == OpSnoop && c_snoop_q.need_data
      }),
      .reply_fill_valid_i(reply_fill),
      .reply_fill_slot_i(r_late_q.reply_slot),
      .reply_fill_data_i(late_data),
      .reply_fill_dirty_i(r_late_q.reply_dirty),
      .snoop_data_valid_o(snoop_data_valid_o),
      .snoop_data_ready_i(snoop_data_ready_i),
      .snoop_data_o(snoop_data_o),
      .scan_valid_o(scan_valid),
      .scan_set_o(scan_set),
      .scan_take_i(a_valid && a_op == OpScan),
      .probe_seen_i(probe_seen_valid_i),
      .fill_check_i(fill_check),
      .fill_clear_o(fill_clear),
      .fill_taken_i(fill_ready_o),
      .rcl_valid_o(core_rsp_o.rcl_valid),
      .rcl_ready_i(core_req_i.rcl_ready),
      .rcl_o(core_rsp_o.rcl),
      .block_valid_i(block_valid),
      .block_line_i(block_line),
      .send_lost_o(send_lost),
      .idle_o(recall_idle)
  );

  // Admission and the flush walk
  l2_way_t walk_way_q;
  logic walk_next;
  logic walk_done;
  logic fill_sleep_q;
  logic amo_hold;

  lnc_l2_admit #(
      .Cfg(Cfg)
  ) u_admit (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .snoop_valid_i  (snoop_cmd_valid_i),
      .snoop_line_i   (snoop_cmd_i.line),
      .release_valid_i(core_req_i.rel_valid),
      .release_line_i (core_rel.line),
      .fill_valid_i   (fill_valid_i),
      .fill_line_i    (fill_i.line),
      .fill_hold_i    (fill_sleep_q || fill_answering_q),
      .pick_valid_i   (pick_valid),
      .pick_line_i    (pick_req.addr[AddrWidth-1:LineOffsetWidth]),
      .pick_take_o    (pick_take),
      .scan_valid_i   (scan_valid),
      .scan_set_i     (scan_set),
      .flush_i        (power_i.flush),
      .walk_next_i    (walk_next),
      .walk_way_o     (walk_way_q),
      .walk_done_o    (walk_done),
      .handover_last_i(handover_last_q),
      .b_valid_i      (b_valid_q),
      .b_op_i         (b_op_q),
      .c_valid_i      (c_valid_q),
      .c_op_i         (c_op_q),
      .amo_hold_i     (amo_hold),
      .clear_busy_i   (tags_clear_busy),
      .a_valid_o      (a_valid),
      .a_op_o         (a_op),
      .a_line_o       (a_line)
  );

  assign snoop_cmd_ready_o = 1'b1;
  assign flushed_o = walk_done && power_i.flush;

  // Tags
  logic result_valid;
  logic result_hit;
  l2_way_t result_hit_way;
  // The hit state is taken from the state vector
  // verilator lint_off UNUSEDSIGNAL
  line_addr_t result_line;
  line_state_e result_hit_state;
  // verilator lint_on UNUSEDSIGNAL
  logic [Ways-1:0] result_match;
  logic [Ways-1:0][LineTagWidth-1:0] result_tags;
  line_state_e [Ways-1:0] result_states;
  logic [Ways-1:0] result_l1;
  logic [Ways-1:0] result_l1_dirty;
  logic [Ways-1:0] result_epoch;
  logic tag_write;
  line_addr_t tag_write_line;
  l2_way_t tag_write_way;
  line_state_e tag_write_state;
  logic tag_write_l1;
  logic tag_write_l1_dirty;
  logic tag_write_epoch;

  // The walk is ready whenever lookups are, and writes during it are refused
  // verilator lint_off PINCONNECTEMPTY
  lnc_l2_tags #(
      .Cfg(Cfg)
  ) u_tags (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (power_i.cold_init && !cold_q),
      .clear_busy_o      (tags_clear_busy),
      .clear_done_o      (),
      .lookup_valid_i    (a_valid),
      .lookup_ready_o    (),
      .lookup_line_i     (a_line),
      .result_valid_o    (result_valid),
      .result_line_o     (result_line),
      .result_hit_o      (result_hit),
      .result_hit_way_o  (result_hit_way),
      .result_hit_state_o(result_hit_state),
      .result_match_o    (result_match),
      .result_tags_o     (result_tags),
      .result_states_o   (result_states),
      .result_l1_o       (result_l1),
      .result_l1_dirty_o (result_l1_dirty),
      .result_epoch_o    (result_epoch),
      .write_valid_i     (tag_write),
      .write_ready_o     (),
      .write_line_i      (tag_write_line),
      .write_way_i       (tag_write_way),
      .write_state_i     (tag_write_state),
      .write_l1_i        (tag_write_l1),
      .write_l1_dirty_i  (tag_write_l1_dirty),
      .write_epoch_i     (tag_write_epoch)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      b_valid_q <= 1'b0;
      c_valid_q <= 1'b0;
      b_op_q <= OpNone;
      c_op_q <= OpNone;
      b_line_q <= '0;
      c_line_q <= '0;
    end else begin
      b_valid_q <= a_valid;
      c_valid_q <= b_valid_q;
      b_op_q <= a_valid ? a_op : OpNone;
      c_op_q <= b_op_q;
      b_line_q <= a_line;
      c_line_q <= b_line_q;
    end
  end

  always_ff @(posedge clk_i) begin
    b_id_q <= pick_id;
    b_req_q <= pick_req;
    b_answer_q <= pick_answer;
    b_lost_q <= pick_lost;
    b_snoop_q <= snoop_cmd_i;
    c_id_q <= b_id_q;
    c_req_q <= b_req_q;
    c_answer_q <= b_answer_q;
    c_lost_q <= b_lost_q || (probe_seen_valid_i && probe_seen_i.line == b_line_q);
    c_snoop_q <= b_snoop_q;
    // The release rides along, so that the decision reads no port
    b_release_kind_q <= core_rel.kind;
    c_release_kind_q <= b_release_kind_q;
    b_release_dirty_q <= core_rel.dirty;
    c_release_dirty_q <= b_release_dirty_q;
  end


  // Room for responses and evictions, and atomics not yet written
  logic rsp_room;
  logic rsp_install;
  logic room_wb;
  logic room_send;
  logic d_valid_q;
  logic r_valid_q;
  logic resv_clear_valid;
  logic amo_calc_valid;
  line_addr_t amo_calc_line;
  amo_busy_t amo_busy;
  logic amo_write_want;
  line_addr_t amo_write_line;

  // Compare stage
  logic c_core;
  logic fill_sleep;
  logic data_valid;
  logic data_write;
  l2_way_t data_way;
  data_sel_e data_wsel;
  late_t c_late;
  logic resv_clear;
  line_addr_t resv_line;
  logic release_take;

  assign c_core = c_valid_q && c_op_q == OpCore;

  // A fill waits while a miss of its line is offered, so that the miss merges
  // into the fill's MSHR. A CleanLine or FlushLine never merges, nor does any
  // miss into a CleanLine's or FlushLine's MSHR, whose fill is a grant of
  // state I, nor into a Read-Only MSHR with the stale mark. The request
  // engine takes such a miss only once the MSHR is done, so the fill must
  // not wait for it.
  logic miss_apart;
  logic miss_merging;

  assign miss_apart = miss_o.msg inside {MsgCleanLine, MsgFlushLine} ||
      (fill_i.grant && fill_i.state == LineI) || mshr_stale_i[fill_i.mshr];
  assign miss_merging = miss_valid_o && !miss_apart;

  lnc_l2_decide #(
      .Cfg(Cfg)
  ) u_decide (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .clear_i             (tags_clear_busy),
      .c_valid_i           (c_valid_q),
      .c_op_i              (c_op_q),
      .c_line_i            (c_line_q),
      .c_id_i              (c_id_q),
      .c_req_i             (c_req_q),
      .c_snoop_i           (c_snoop_q),
      .c_answer_i          (c_answer_q),
      .c_lost_i            (c_lost_q),
      .result_hit_i        (result_hit),
      .result_hit_way_i    (result_hit_way),
      .result_match_i      (result_match),
      .result_tags_i       (result_tags),
      .result_states_i     (result_states),
      .result_l1_i         (result_l1),
      .result_l1_dirty_i   (result_l1_dirty),
      .result_epoch_i      (result_epoch),
      .a_snoop_valid_i     (snoop_cmd_valid_i),
      .a_snoop_line_i      (snoop_cmd_i.line),
      .b_valid_i           (b_valid_q),
      .b_op_i              (b_op_q),
      .b_line_i            (b_line_q),
      .snoop_lock_i        (snoop_lock_i),
      .handover_i          (handover_i),
      .walk_way_i          (walk_way_q),
      .busy_ways_i         (busy_ways),
      .entry_ways_i        (entry_ways),
      .line_locked_i       (line_locked),
      .answer_hit_i        (answer_hit),
      .answer_sent_i       (answer_sent),
      .answer_reply_i      (answer_reply),
      .answer_slot_i       (answer_slot),
      .answer_kind_i       (answer_kind),
      .answer_action_i     (answer_action),
      .answer_dirty_i      (answer_dirty),
      .answer_inval_i      (answer_inval),
      .answer_epoch_i      (answer_epoch),
      .answer_entry_i      (answer_entry),
      .answer_crossed_i    (answer_crossed),
      .slot_hit_i          (slot_hit),
      .cancel_hit_i        (cancel_hit),
      .epoch_i             (epoch),
      .recall_room_i       (recall_room),
      .reply_tail_i        (reply_tail),
      .victim_upgrade_i    (victim_upgrade),
      .rsp_room_i          (rsp_room),
      .rsp_install_i       (rsp_install),
      .line_waiting_i      (line_waiting),
      .room_wb_i           (room_wb),
      .room_send_i         (room_send),
      .fill_clear_i        (fill_clear),
      .miss_valid_i        (miss_merging),
      .miss_line_i         (miss_o.line),
      .fill_i              (fill_i),
      .mshr_stale_i        (mshr_stale_i),
      .release_kind_i      (c_release_kind_q),
      .release_dirty_i     (c_release_dirty_q),
      .dir_update_ready_i  (dir_update_ready_i),
      .amo_busy_i          (amo_busy),
      .amo_calc_valid_i    (amo_calc_valid),
      .amo_calc_line_i     (amo_calc_line),
      .amo_result_valid_i  (amo_write_want),
      .amo_result_line_i   (amo_write_line),
      .hit_way_o           (hit_way),
      .hit_state_o         (hit_state),
      .victim_line_o       (victim_line),
      .tag_write_o         (tag_write),
      .tag_write_line_o    (tag_write_line),
      .tag_write_way_o     (tag_write_way),
      .tag_write_state_o   (tag_write_state),
      .tag_write_l1_o      (tag_write_l1),
      .tag_write_l1_dirty_o(tag_write_l1_dirty),
      .tag_write_epoch_o   (tag_write_epoch),
      .data_valid_o        (data_valid),
      .data_write_o        (data_write),
      .data_way_o          (data_way),
      .data_wsel_o         (data_wsel),
      .dir_update_valid_o  (dir_update_valid_o),
      .dir_update_o        (dir_update_o),
      .c_late_o            (c_late),
      .outcome_valid_o     (outcome_valid),
      .outcome_o           (outcome),
      .outcome_msg_o       (outcome_msg),
      .upgrade_lost_o      (upgrade_lost),
      .mark_valid_o        (mark_valid),
      .mark_own_epoch_o    (mark_own_epoch),
      .mark_epoch_o        (mark_epoch),
      .slot_invalidate_o   (slot_invalidate),
      .mark_way_o          (mark_way),
      .unmark_valid_o      (unmark_valid),
      .unmark_epoch_o      (unmark_epoch),
      .recall_valid_o      (recall_valid),
      .recall_line_o       (recall_line),
      .recall_way_o        (recall_way),
      .recall_kind_o       (recall_kind),
      .found_valid_o       (found_valid),
      .found_line_o        (found_line),
      .found_way_o         (found_way),
      .found_epoch_o       (found_epoch),
      .scan_done_o         (scan_done),
      .scan_keep_o         (scan_keep),
      .answer_valid_o      (answer_valid),
      .recall_cancel_o     (recall_cancel),
      .reply_alloc_o       (reply_alloc),
      .reply_park_o        (reply_park),
      .reply_kind_o        (reply_kind),
      .fill_check_o        (fill_check),
      .fill_take_o         (fill_take),
      .fill_sleep_o        (fill_sleep),
      .fill_mark_valid_o   (fill_mark_valid),
      .fill_mark_answer_o  (fill_mark_answer),
      .resv_clear_o        (resv_clear),
      .resv_line_o         (resv_line),
      .release_take_o      (release_take),
      .walk_next_o         (walk_next)
  );


  // Data and response stages
  logic late_idle;

  lnc_l2_late #(
      .Cfg     (Cfg),
      .StopId  (StopId),
      .RspDepth(RspDepth)
  ) u_late (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .c_valid_i         (c_valid_q),
      .c_op_i            (c_op_q),
      .c_line_i          (c_line_q),
      .c_core_i          (c_core),
      .c_late_i          (c_late),
      .data_valid_i      (data_valid),
      .data_write_i      (data_write),
      .data_way_i        (data_way),
      .data_wsel_i       (data_wsel),
      .fill_data_i       (fill_i.data),
      .release_data_i    (core_rel.data),
      .resv_clear_valid_i(resv_clear_valid),
      .resv_line_i       (resv_line),
      .rt_cfg_i          (rt_cfg_i),
      .d_valid_o         (d_valid_q),
      .d_late_o          (d_late_q),
      .r_valid_o         (r_valid_q),
      .r_late_o          (r_late_q),
      .late_data_o       (late_data),
      .rsp_room_o        (rsp_room),
      .room_wb_o         (room_wb),
      .room_send_o       (room_send),
      .amo_busy_o        (amo_busy),
      .amo_hold_o        (amo_hold),
      .amo_calc_valid_o  (amo_calc_valid),
      .amo_calc_line_o   (amo_calc_line),
      .amo_write_want_o  (amo_write_want),
      .amo_write_line_o  (amo_write_line),
      .block_valid_o     (block_valid),
      .block_line_o      (block_line),
      .rsp_install_o     (rsp_install),
      .owed_o            (owed_o),
      .rsp_valid_o       (core_rsp_o.rsp_valid),
      .rsp_ready_i       (core_req_i.rsp_ready),
      .rsp_o             (core_rsp_o.rsp),
      .rsp_pop_o         (rsp_pop),
      .rsp_pop_id_o      (rsp_pop_id),
      .block_send_valid_o(block_send_valid_o),
      .block_send_ready_i(block_send_ready_i),
      .block_send_o      (block_send_o),
      .block_send_data_o (block_send_data_o),
      .reservation_o     (reservation_o),
      .amo_done_o        (amo_done_o),
      .sc_success_o      (sc_success_o),
      .sc_failure_o      (sc_failure_o),
      .idle_o            (late_idle)
  );

  assign reply_fill = r_valid_q && r_late_q.reply;

  // Lost L1 copies
  assign lost_valid[0] = probe_seen_valid_i;
  assign lost_line[0] = probe_seen_i.line;
  assign lost_valid[1] = send_lost;
  assign lost_line[1] = core_rsp_o.rcl.line;
  assign lost_valid[2] = c_valid_q && c_op_q == OpRelease &&
      c_release_kind_q inside {ReleaseEvict, ReleaseWriteBack};
  assign lost_line[2] = c_line_q;

  // A victim's recall reaches the core some cycles after its decision, and
  // an Upgrade of the line can take its MSHR meanwhile. We pass the decision
  // to the table and the request engine a cycle later, before that Upgrade
  // can be inserted, so that it leaves as a ReadUnique. It is registered
  // because it settles late in the compare stage.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recalled_valid_o <= 1'b0;
      recalled_line_o  <= '0;
    end else begin
      recalled_valid_o <= recall_valid && c_op_q == OpFill;
      recalled_line_o  <= recall_line;
    end
  end

  // Fills held by the request engine
  logic answer_inflight;

  assign answer_inflight = (b_valid_q && b_op_q == OpCore && b_answer_q) ||
      (c_core && c_answer_q) || (d_valid_q && d_late_q.answer && d_late_q.data_sel == DataFill) ||
      (r_valid_q && r_late_q.answer && r_late_q.data_sel == DataFill);

  assign fill_ready_o = (fill_take && !fill_mark_answer) ||
      (fill_answering_q && !answer_left && !answer_inflight && !fill_mark_valid);
  assign fill_taken_valid = fill_ready_o;

  // No pass of the fill is in the pipeline while it sleeps, and none is
  // admitted, so the request engine may offer another fill in its place
  assign fill_sleeping_o = fill_sleep_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_answering_q <= 1'b0;
      fill_sleep_q <= 1'b0;
      wake_q <= 1'b0;
    end else begin
      if (fill_mark_valid && fill_mark_answer) fill_answering_q <= 1'b1;
      else if (fill_ready_o) fill_answering_q <= 1'b0;
      if (fill_sleep) fill_sleep_q <= 1'b1;
      else if (wake_q) fill_sleep_q <= 1'b0;
      wake_q <= (c_valid_q && c_op_q inside {OpSnoop, OpRelease}) || rsp_pop ||
          block_send_ready_i || fill_ready_o || snoop_lock_i[0].valid || snoop_lock_i[1].valid ||
          (c_valid_q && c_op_q == OpFill) || (c_core && outcome != OutcomePark);
    end
  end

  // Reservation clear
  assign resv_clear_valid = c_valid_q && resv_clear && (tag_write || reply_park || slot_invalidate);

  // Ports
  assign core_rsp_o.req_ready = table_ready && !power_i.drain && !tags_clear_busy;
  assign core_rsp_o.rel_ready = release_take;

  assign idle_o = table_empty && recall_idle && late_idle && !fill_answering_q && !b_valid_q &&
      !c_valid_q;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Ways <= (1 << WayWidth))
    else $fatal(1, "lnc_l2: more ways than the directory way field holds");
  end

  // Snoop commands are taken in the cycle they are offered, and never during the walk
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_cmd_ready_o)
  else $error("lnc_l2: snoop command refused");
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_cmd_valid_i |-> !tags_clear_busy)
  else $error("lnc_l2: snoop command during the tag walk");

  // The compare stage always has its tags
  assert property (@(posedge clk_i) disable iff (!rst_ni) c_valid_q |-> result_valid);

  // A release is held on the port from its admission until the compare stage
  // takes it, so the kind and dirty bit carried along the pipeline are the port's
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c_valid_q && c_op_q == OpRelease |-> core_req_i.rel_valid &&
                   core_rel.kind == c_release_kind_q && core_rel.dirty == c_release_dirty_q)
  else $error("lnc_l2: release changed on the port before it was taken");

  // A fill in the pipeline is still offered
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (c_valid_q && c_op_q == OpFill) || fill_answering_q |-> fill_valid_i)
  else $error("lnc_l2: fill withdrawn while the L2 uses it");

  // Control known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        core_req_i.req_valid,
        core_req_i.rel_valid,
        core_req_i.rsp_ready,
        core_req_i.rcl_ready,
        fill_valid_i,
        snoop_cmd_valid_i,
        miss_ready_i,
        snoop_data_ready_i,
        dir_update_ready_i,
        block_send_ready_i,
        handover_i,
        probe_seen_valid_i
      }
  ));
`endif

endmodule
