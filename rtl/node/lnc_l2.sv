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
    input  logic                                  clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Core port
    input  core_req_t                             core_req_i,
    output core_rsp_t                             core_rsp_o,
    // Misses to the request engine
    output logic                                  miss_valid_o,
    input  logic                                  miss_ready_i,
    output lnc_node_pkg::miss_req_t               miss_o,
    // Fills from the request engine
    input  logic                                  fill_valid_i,
    output logic                                  fill_ready_o,
    input  lnc_node_pkg::fill_t                   fill_i,
    input  logic                      [Mshrs-1:0] mshr_stale_i,
    output logic                                  fill_done_valid_o,
    output lnc_node_pkg::fill_done_t              fill_done_o,
    // Invalidating probes seen, for lost copies and the fill barrier
    input  logic                                  probe_seen_valid_i,
    // Only the line and the nack are needed here
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_node_pkg::probe_seen_t             probe_seen_i,
    // verilator lint_on UNUSEDSIGNAL
    // Snoop side
    input  logic                                  snoop_cmd_valid_i,
    output logic                                  snoop_cmd_ready_o,
    input  lnc_node_pkg::snoop_cmd_t              snoop_cmd_i,
    input  lnc_node_pkg::snoop_lock_t [      1:0] snoop_lock_i,
    output logic                                  reply_room_o,
    output logic                                  snoop_data_valid_o,
    input  logic                                  snoop_data_ready_i,
    output lnc_node_pkg::snoop_data_t             snoop_data_o,
    output logic                                  dir_update_valid_o,
    input  logic                                  dir_update_ready_i,
    output lnc_node_pkg::dir_update_t             dir_update_o,
    // Hand-over cycles: bit 0 even half, bit 1 odd half
    input  logic                      [      1:0] handover_i,
    // Write-backs and notices
    output logic                                  block_send_valid_o,
    input  logic                                  block_send_ready_i,
    output lnc_node_pkg::block_send_t             block_send_o,
    output lnc_pkg::line_data_t                   block_send_data_o,
    // Atomics: the reservation for the snoop unit, and counter events
    output lnc_node_pkg::reservation_t            reservation_o,
    output logic                                  amo_done_o,
    output logic                                  sc_success_o,
    output logic                                  sc_failure_o,
    // Only the window length is used
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::rt_cfg_t                      rt_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // Power hooks, of which drain, flush and cold_init are read here
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::node_power_ctrl_t             power_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                  flushed_o,
    output logic                                  cold_done_o,
    // Nothing in progress
    output logic                                  idle_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;
  import lnc_l2_pkg::*;

  localparam int unsigned Sets = Cfg.l2_sets;
  localparam int unsigned Ways = Cfg.l2_ways;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned L2WayWidth = $clog2(Ways);
  localparam int unsigned LineTagWidth = LineAddrWidth - SetWidth;
  localparam int unsigned ReplyEntries = 4;
  localparam int unsigned SlotWidth = ReplySlotWidth;
  localparam int unsigned RspDepth = 4;
  localparam int unsigned BlockLines = RspDepth + 4;
  localparam int unsigned NumSources = 5;
  localparam int unsigned SourceRelease = 0;
  localparam int unsigned SourceFill = 1;
  localparam int unsigned SourceCore = 2;
  localparam int unsigned SourceScan = 3;
  localparam int unsigned SourceWalk = 4;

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
  late_t d_late_q;
  // The forward marks are used in the data stage
  // verilator lint_off UNUSEDSIGNAL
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
  logic answer_left;
  logic fill_taken_valid;
  logic rsp_pop;
  core_id_t rsp_pop_id;
  logic [2:0] lost_valid;
  line_addr_t [2:0] lost_line;
  line_addr_t victim_line;
  logic victim_upgrade;
  logic table_empty;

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
      .victim_line_i     (victim_line),
      .victim_upgrade_o  (victim_upgrade),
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

  // Flush walk, one way of one set per pass
  logic walk_active_q;
  logic walk_done_q;
  set_t walk_set_q;
  l2_way_t walk_way_q;
  logic walk_valid;
  logic walk_next;

  assign walk_valid = walk_active_q && handover_last_q[line_parity(
      line_addr_t'(walk_set_q)
  )] && !(b_valid_q && b_op_q == OpWalk) && !(c_valid_q && c_op_q == OpWalk);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      walk_active_q <= 1'b0;
      walk_done_q <= 1'b0;
      walk_set_q <= '0;
      walk_way_q <= '0;
    end else if (!power_i.flush) begin
      walk_active_q <= 1'b0;
      walk_done_q <= 1'b0;
      walk_set_q <= '0;
      walk_way_q <= '0;
    end else begin
      if (!walk_active_q && !walk_done_q) walk_active_q <= 1'b1;
      if (walk_next) begin
        walk_way_q <= walk_way_q + 1'b1;
        if (walk_way_q == l2_way_t'(Ways - 1)) begin
          walk_set_q <= walk_set_q + 1'b1;
          if (walk_set_q == set_t'(Sets - 1)) begin
            walk_active_q <= 1'b0;
            walk_done_q   <= 1'b1;
          end
        end
      end
    end
  end

  assign flushed_o = walk_done_q && power_i.flush;

  // Admission: snoop commands first, the other sources in turn
  logic [NumSources-1:0] source_request;
  logic [NumSources-1:0] source_grant;
  logic [$clog2(NumSources)-1:0] source_index;
  logic source_any;
  logic fill_sleep_q;
  logic release_inflight;
  logic fill_inflight;
  assign release_inflight = (b_valid_q && b_op_q == OpRelease) || (c_valid_q && c_op_q == OpRelease);
  assign fill_inflight = (b_valid_q && b_op_q == OpFill) || (c_valid_q && c_op_q == OpFill);

  // Only snoop commands go in while an atomic result may need the data port
  // two cycles later, because the result is written through the compare
  // stage's port in a cycle that its own operation leaves free.
  logic amo_hold;

  assign source_request[SourceRelease] = core_req_i.rel_valid && !release_inflight && !amo_hold;
  assign source_request[SourceFill] = fill_valid_i && !fill_inflight && !fill_sleep_q &&
      !fill_answering_q && handover_last_q[line_parity(
      fill_i.line
  )] && !amo_hold;
  assign source_request[SourceCore] = pick_valid && !amo_hold;
  assign source_request[SourceScan] = scan_valid && !(b_valid_q && b_op_q == OpScan) &&
      !(c_valid_q && c_op_q == OpScan) && !amo_hold;
  assign source_request[SourceWalk] = walk_valid && !amo_hold;

  lnc_rr_arbiter #(
      .NumRequesters(NumSources)
  ) u_sources (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (tags_clear_busy ? '0 : source_request),
      .grant_o      (source_grant),
      .grant_index_o(source_index),
      .valid_o      (source_any),
      .ready_i      (!snoop_cmd_valid_i)
  );

  assign snoop_cmd_ready_o = 1'b1;
  assign a_valid = snoop_cmd_valid_i || source_any;
  assign pick_take = !snoop_cmd_valid_i && source_grant[SourceCore];

  // The lookup address takes the one-hot grant, not the encoded index,
  // because it is the admission's critical path
  line_addr_t [NumSources-1:0] source_line;

  assign source_line[SourceRelease] = core_rel.line;
  assign source_line[SourceFill] = fill_i.line;
  assign source_line[SourceCore] = pick_req.addr[AddrWidth-1:LineOffsetWidth];
  assign source_line[SourceScan] = line_addr_t'(scan_set);
  assign source_line[SourceWalk] = line_addr_t'(walk_set_q);

  always_comb begin
    a_op   = OpNone;
    a_line = '0;
    if (snoop_cmd_valid_i) begin
      a_op   = OpSnoop;
      a_line = snoop_cmd_i.line;
    end else begin
      for (int source = 0; source < NumSources; source++) begin
        if (source_grant[source]) a_line = a_line | source_line[source];
      end
      if (source_any) begin
        unique case (source_index)
          3'(SourceRelease): a_op = OpRelease;
          3'(SourceFill): a_op = OpFill;
          3'(SourceCore): a_op = OpCore;
          3'(SourceScan): a_op = OpScan;
          default: a_op = OpWalk;
        endcase
      end
    end
  end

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
  end


  // Room for responses and evictions
  logic d_resp;
  logic r_resp;
  logic [1:0] inflight_wb;
  logic [1:0] inflight_send;
  logic room_wb;
  logic room_send;
  logic [$clog2(RspDepth+1)-1:0] rsp_count;
  logic rsp_room;

  // Atomics in flight, declared here for the compare stage
  typedef struct packed {
    line_addr_t line;
    l2_way_t    way;
    core_id_t   id;
    core_op_e   op;
  } amo_track_t;

  logic d_valid_q;
  logic r_valid_q;
  logic resv_clear_valid;
  logic d_amo;
  logic r_amo;
  logic amo_calc_valid_q;
  logic amo_result_valid_q;
  amo_track_t amo_calc_q;
  amo_track_t amo_result_q;
  amo_busy_t amo_busy;
  logic amo_write_want;
  logic amo_write_go;
  line_addr_t amo_write_line;
  l2_way_t amo_write_way;
  line_data_t amo_write_data;
  line_data_t amo_line_data_q;
  logic r_forward;

  assign d_amo = d_valid_q && d_late_q.amo;
  assign r_amo = r_valid_q && r_late_q.amo;
  // Responses on their way to the queue are counted from flops of their
  // own, so that the room check does not wait for the stage valids' fan-out
  logic [1:0] d_claim_q;
  logic [1:0] r_claim_q;

  assign rsp_room = 32'(rsp_count) + 32'(d_claim_q[0]) + 32'(d_claim_q[1]) + 32'(r_claim_q[0]) +
      32'(r_claim_q[1]) + 32'(amo_calc_valid_q) + 32'(amo_result_valid_q) < RspDepth;

  // Compare stage
  logic c_core;
  logic fill_take;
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

  lnc_l2_decide #(
      .Cfg(Cfg)
  ) u_decide (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .clear_i           (tags_clear_busy),
      .c_valid_q         (c_valid_q),
      .c_op_q            (c_op_q),
      .c_line_q          (c_line_q),
      .c_id_q            (c_id_q),
      .c_req_q           (c_req_q),
      .c_snoop_q         (c_snoop_q),
      .c_answer_q        (c_answer_q),
      .c_lost_q          (c_lost_q),
      .result_hit        (result_hit),
      .result_hit_way    (result_hit_way),
      .result_match      (result_match),
      .result_tags       (result_tags),
      .result_states     (result_states),
      .result_l1         (result_l1),
      .result_l1_dirty   (result_l1_dirty),
      .result_epoch      (result_epoch),
      .a_snoop_valid     (snoop_cmd_valid_i),
      .a_snoop_line      (snoop_cmd_i.line),
      .b_valid_q         (b_valid_q),
      .b_op_q            (b_op_q),
      .b_line_q          (b_line_q),
      .snoop_lock_i      (snoop_lock_i),
      .handover_i        (handover_i),
      .walk_way_q        (walk_way_q),
      .busy_ways         (busy_ways),
      .entry_ways        (entry_ways),
      .line_locked       (line_locked),
      .answer_hit        (answer_hit),
      .answer_sent       (answer_sent),
      .answer_reply      (answer_reply),
      .answer_slot       (answer_slot),
      .answer_kind       (answer_kind),
      .answer_action     (answer_action),
      .answer_dirty      (answer_dirty),
      .answer_inval      (answer_inval),
      .answer_epoch      (answer_epoch),
      .slot_hit          (slot_hit),
      .cancel_hit        (cancel_hit),
      .epoch             (epoch),
      .recall_room       (recall_room),
      .reply_tail        (reply_tail),
      .victim_upgrade    (victim_upgrade),
      .rsp_room          (rsp_room),
      .room_wb           (room_wb),
      .room_send         (room_send),
      .fill_clear        (fill_clear),
      .miss_valid_o      (miss_valid_o),
      .miss_line         (miss_o.line),
      .fill_i            (fill_i),
      .mshr_stale_i      (mshr_stale_i),
      .release_kind      (core_rel.kind),
      .release_dirty     (core_rel.dirty),
      .dir_update_ready_i(dir_update_ready_i),
      .amo_busy          (amo_busy),
      .amo_calc_valid    (amo_calc_valid_q),
      .amo_calc_line     (amo_calc_q.line),
      .amo_result_valid  (amo_write_want),
      .amo_result_line   (amo_write_line),
      .hit_way           (hit_way),
      .hit_state         (hit_state),
      .victim_line       (victim_line),
      .tag_write         (tag_write),
      .tag_write_line    (tag_write_line),
      .tag_write_way     (tag_write_way),
      .tag_write_state   (tag_write_state),
      .tag_write_l1      (tag_write_l1),
      .tag_write_l1_dirty(tag_write_l1_dirty),
      .tag_write_epoch   (tag_write_epoch),
      .data_valid        (data_valid),
      .data_write        (data_write),
      .data_way          (data_way),
      .data_wsel         (data_wsel),
      .dir_update_valid_o(dir_update_valid_o),
      .dir_update_o      (dir_update_o),
      .c_late            (c_late),
      .outcome_valid     (outcome_valid),
      .outcome           (outcome),
      .outcome_msg       (outcome_msg),
      .upgrade_lost      (upgrade_lost),
      .mark_valid        (mark_valid),
      .mark_own_epoch    (mark_own_epoch),
      .mark_epoch        (mark_epoch),
      .slot_invalidate   (slot_invalidate),
      .mark_way          (mark_way),
      .unmark_valid      (unmark_valid),
      .unmark_epoch      (unmark_epoch),
      .recall_valid      (recall_valid),
      .recall_line       (recall_line),
      .recall_way        (recall_way),
      .recall_kind       (recall_kind),
      .found_valid       (found_valid),
      .found_line        (found_line),
      .found_way         (found_way),
      .found_epoch       (found_epoch),
      .scan_done         (scan_done),
      .scan_keep         (scan_keep),
      .answer_valid      (answer_valid),
      .recall_cancel     (recall_cancel),
      .reply_alloc       (reply_alloc),
      .reply_park        (reply_park),
      .reply_kind        (reply_kind),
      .fill_check        (fill_check),
      .fill_take         (fill_take),
      .fill_sleep        (fill_sleep),
      .fill_mark_valid   (fill_mark_valid),
      .fill_mark_answer  (fill_mark_answer),
      .resv_clear        (resv_clear),
      .resv_line         (resv_line),
      .release_take      (release_take),
      .walk_next         (walk_next)
  );


  // Data array, one line access per cycle from the compare stage
  logic data_ready;
  logic data_rvalid;
  line_data_t data_rdata;
  line_data_t data_wdata;

  logic array_valid;
  logic array_write;
  set_t array_set;
  l2_way_t array_way;

  // An atomic result takes the port in a cycle the compare stage leaves free
  assign amo_write_go = amo_write_want && !data_valid;
  assign array_valid = data_valid || amo_write_go;
  assign array_write = data_valid ? data_write : 1'b1;
  assign array_set = data_valid ? c_line_q[SetWidth-1:0] : amo_write_line[SetWidth-1:0];
  assign array_way = data_valid ? data_way : amo_write_way;
  assign data_wdata = !data_valid ? amo_write_data :
      (data_wsel == DataFill) ? fill_i.data : core_rel.data;

  // The snoop port and word writes are not used by the pipeline
  // verilator lint_off PINCONNECTEMPTY
  lnc_l2_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_valid_i      (array_valid),
      .core_ready_o      (data_ready),
      .core_write_i      (array_write),
      .core_word_i       (1'b0),
      .core_set_i        (array_set),
      .core_way_i        (array_way),
      .core_wdata_i      (data_wdata),
      .core_word_index_i ('0),
      .core_word_data_i  ('0),
      .core_byte_enable_i('0),
      .core_rvalid_o     (data_rvalid),
      .core_rdata_o      (data_rdata),
      .snoop_valid_i     (1'b0),
      .snoop_set_i       ('0),
      .snoop_way_i       ('0),
      .snoop_rvalid_o    (),
      .snoop_rdata_o     (),
      .bank_conflict_o   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Data and response stages
  line_data_t d_rel_data_q;
  line_data_t r_rel_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
      d_late_q  <= '0;
      r_late_q  <= '0;
      d_claim_q <= '0;
      r_claim_q <= '0;
    end else begin
      d_valid_q <= c_valid_q && (c_late.resp || c_late.reply || c_late.evict || c_late.amo);
      r_valid_q <= d_valid_q;
      d_late_q  <= c_late;
      r_late_q  <= d_late_q;
      d_claim_q <= {c_valid_q && c_late.amo, c_valid_q && c_late.resp};
      r_claim_q <= d_claim_q;
    end
  end

  always_ff @(posedge clk_i) begin
    d_rel_data_q <= core_rel.data;
    r_rel_data_q <= d_rel_data_q;
  end

  assign d_resp = d_valid_q && d_late_q.resp;
  assign r_resp = r_valid_q && r_late_q.resp;

  always_comb begin
    unique case (r_late_q.data_sel)
      DataRelease: late_data = r_rel_data_q;
      DataFill: late_data = fill_i.data;
      DataArray: late_data = r_forward ? amo_line_data_q : data_rdata;
      default: late_data = '0;
    endcase
  end

  assign reply_fill = r_valid_q && r_late_q.reply;

  // Atomics unit, fed from the response stage with the line just read
  amo_rsp_t amo_rsp;
  logic amo_rsp_valid;
  logic amo_rsp_push;
  core_response_t amo_rsp_data;
  logic amo_result_write;
  logic amo_pending_q;
  line_addr_t amo_pending_line_q;
  l2_way_t amo_pending_way_q;
  logic d_forward;
  logic r_forward_q;

  lnc_node_amo #(
      .Cfg(Cfg)
  ) u_amo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_valid_i   (r_amo),
      .op_i         (r_late_q.amo_req),
      .op_data_i    (data_rdata),
      .rsp_valid_o  (amo_rsp_valid),
      .rsp_o        (amo_rsp),
      .clear_valid_i(resv_clear_valid),
      .clear_line_i (resv_line),
      .reservation_o(reservation_o),
      .rt_cfg_i     (rt_cfg_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_calc_valid_q <= 1'b0;
      amo_result_valid_q <= 1'b0;
      amo_pending_q <= 1'b0;
      r_forward_q <= 1'b0;
    end else begin
      amo_calc_valid_q <= r_amo;
      amo_result_valid_q <= amo_calc_valid_q;
      amo_pending_q <= amo_write_want && !amo_write_go;
      r_forward_q <= d_forward;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_amo) begin
      amo_calc_q <= '{
          line: r_late_q.amo_req.line,
          way: l2_way_t'(r_late_q.amo_way),
          id: r_late_q.rsp.id,
          op: r_late_q.amo_req.op
      };
    end
    if (amo_calc_valid_q) amo_result_q <= amo_calc_q;
    if (amo_result_write) begin
      amo_line_data_q <= amo_rsp.data;
      amo_pending_line_q <= amo_result_q.line;
      amo_pending_way_q <= amo_result_q.way;
    end
  end

  // A result waits in the line register until the port is free, and a later
  // result of the same line replaces it, because it was computed on it
  assign amo_result_write = amo_result_valid_q && amo_rsp.write;
  assign amo_write_want = amo_result_write || amo_pending_q;
  assign amo_write_line = amo_result_write ? amo_result_q.line : amo_pending_line_q;
  assign amo_write_way = amo_result_write ? amo_result_q.way : amo_pending_way_q;
  assign amo_write_data = amo_result_write ? amo_rsp.data : amo_line_data_q;

  // Every atomic in flight is on one line. An SC that fails for want of
  // ownership carries no line data, so nothing may join behind it.
  always_comb begin
    amo_busy.valid = d_amo || r_amo || amo_calc_valid_q || amo_result_valid_q || amo_pending_q;
    amo_busy.joinable = !(amo_calc_valid_q || amo_result_valid_q || amo_pending_q) &&
        !(d_amo && d_late_q.data_sel == DataNone) && !(r_amo && r_late_q.data_sel == DataNone);
    if (d_amo) amo_busy.line = d_late_q.amo_req.line;
    else if (r_amo) amo_busy.line = r_late_q.amo_req.line;
    else if (amo_calc_valid_q) amo_busy.line = amo_calc_q.line;
    else if (amo_result_valid_q) amo_busy.line = amo_result_q.line;
    else amo_busy.line = amo_pending_line_q;
  end

  assign amo_hold = r_amo || amo_calc_valid_q || amo_result_valid_q || amo_pending_q;

  // A snoop read that passed the compare stage before the result was written
  // takes the line register instead of the array
  assign d_forward = d_valid_q && (d_late_q.forward_now || (d_late_q.forward_calc &&
      amo_result_write && amo_result_q.line == d_late_q.rsp_line));
  assign r_forward = r_forward_q && r_valid_q;

  // Response and counter events
  assign amo_rsp_push = amo_result_valid_q;
  assign amo_rsp_data = '{
          id: amo_result_q.id,
          kind: RspDone,
          state: LineI,
          sc_fail: amo_rsp.sc_fail,
          data: line_data_t'(amo_rsp.old)
      };
  assign amo_done_o = amo_result_valid_q && amo_result_q.op == CoreAmo;
  assign sc_success_o = amo_result_valid_q && amo_result_q.op == CoreStoreConditional &&
      !amo_rsp.sc_fail;
  assign sc_failure_o = amo_result_valid_q && amo_result_q.op == CoreStoreConditional &&
      amo_rsp.sc_fail;

  // Evictions
  logic evict_idle;

  always_comb begin
    inflight_wb   = '0;
    inflight_send = '0;
    if (d_valid_q && d_late_q.evict) begin
      inflight_send = inflight_send + 1'b1;
      if (!d_late_q.evict_notice) inflight_wb = inflight_wb + 1'b1;
    end
    if (r_valid_q && r_late_q.evict) begin
      inflight_send = inflight_send + 1'b1;
      if (!r_late_q.evict_notice) inflight_wb = inflight_wb + 1'b1;
    end
  end

  lnc_l2_evict #(
      .Cfg   (Cfg),
      .StopId(StopId)
  ) u_evict (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .inflight_wb_i      (inflight_wb),
      .inflight_send_i    (inflight_send),
      .room_wb_o          (room_wb),
      .room_send_o        (room_send),
      .evict_valid_i      (r_valid_q && r_late_q.evict),
      .evict_line_i       (r_late_q.evict_line),
      .evict_notice_i     (r_late_q.evict_notice),
      .evict_keep_shared_i(r_late_q.evict_keep_shared),
      .evict_data_i       (late_data),
      .block_send_valid_o (block_send_valid_o),
      .block_send_ready_i (block_send_ready_i),
      .block_send_o       (block_send_o),
      .block_send_data_o  (block_send_data_o),
      .idle_o             (evict_idle)
  );

  // Responses to the core, with their lines for the recall order check
  core_response_t [RspDepth-1:0] rsp_q;
  line_addr_t [RspDepth-1:0] rsp_line_q;
  logic [$clog2(RspDepth)-1:0] rsp_head_q;
  logic [$clog2(RspDepth)-1:0] rsp_tail_q;
  logic rsp_push;
  core_response_t rsp_push_data;
  logic rsp_valid;
  logic [1:0] rsp_pushes;
  logic [$clog2(RspDepth)-1:0] rsp_push_slot;

  // An atomic's response and a later operation's can arrive together, and
  // the atomic, being older, goes first
  assign rsp_push = r_resp;
  assign rsp_pushes = 2'(rsp_push) + 2'(amo_rsp_push);
  assign rsp_push_slot = rsp_tail_q + $bits(rsp_tail_q)'(amo_rsp_push);
  always_comb begin
    rsp_push_data = r_late_q.rsp;
    rsp_push_data.data = late_data;
  end

  assign rsp_valid = rsp_count != '0;
  assign rsp_pop = rsp_valid && core_req_i.rsp_ready;
  assign rsp_pop_id = rsp_q[rsp_head_q].id;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_head_q <= '0;
      rsp_tail_q <= '0;
      rsp_count  <= '0;
    end else begin
      rsp_tail_q <= rsp_tail_q + $bits(rsp_tail_q)'(rsp_pushes);
      if (rsp_pop) rsp_head_q <= rsp_head_q + 1'b1;
      rsp_count <= rsp_count + $bits(rsp_count)'(rsp_pushes) - $bits(rsp_count)'(rsp_pop);
    end
  end

  always_ff @(posedge clk_i) begin
    if (amo_rsp_push) begin
      rsp_q[rsp_tail_q] <= amo_rsp_data;
      rsp_line_q[rsp_tail_q] <= amo_result_q.line;
    end
    if (rsp_push) begin
      rsp_q[rsp_push_slot] <= rsp_push_data;
      rsp_line_q[rsp_push_slot] <= r_late_q.rsp_line;
    end
  end

  // A recall never overtakes a response of its line
  logic [RspDepth-1:0] rsp_used_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_used_q <= '0;
    end else begin
      for (int entry = 0; entry < RspDepth; entry++) begin
        if ((amo_rsp_push && rsp_tail_q == 2'(entry)) ||
            (rsp_push && rsp_push_slot == 2'(entry))) begin
          rsp_used_q[entry] <= 1'b1;
        end else if (rsp_pop && rsp_head_q == 2'(entry)) begin
          rsp_used_q[entry] <= 1'b0;
        end
      end
    end
  end

  // Lines with a response on its way to the core, which no recall may pass
  assign block_valid = {rsp_used_q, amo_busy.valid, r_claim_q[0], d_claim_q[0], c_core};
  assign block_line = {rsp_line_q, amo_busy.line, r_late_q.rsp_line, d_late_q.rsp_line, c_line_q};

  // Lost L1 copies
  assign lost_valid[0] = probe_seen_valid_i;
  assign lost_line[0] = probe_seen_i.line;
  assign lost_valid[1] = send_lost;
  assign lost_line[1] = core_rsp_o.rcl.line;
  assign lost_valid[2] = c_valid_q && c_op_q == OpRelease &&
      core_rel.kind inside {ReleaseEvict, ReleaseWriteBack};
  assign lost_line[2] = c_line_q;

  // Fills held by the request engine
  logic answer_inflight;

  assign answer_inflight = (b_valid_q && b_op_q == OpCore && b_answer_q) ||
      (c_core && c_answer_q) || (d_valid_q && d_late_q.answer && d_late_q.data_sel == DataFill) ||
      (r_valid_q && r_late_q.answer && r_late_q.data_sel == DataFill);

  assign fill_ready_o = fill_take ||
      (fill_answering_q && !answer_left && !answer_inflight && !fill_mark_valid);
  assign fill_taken_valid = fill_ready_o;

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
  always_comb begin
    core_rsp_o.req_ready = table_ready && !power_i.drain && !tags_clear_busy;
    core_rsp_o.rel_ready = release_take;
    core_rsp_o.rsp_valid = rsp_valid;
    core_rsp_o.rsp = rsp_q[rsp_head_q];
  end

  assign idle_o = table_empty && recall_idle && evict_idle && !fill_answering_q &&
      !b_valid_q && !c_valid_q && !d_valid_q && !r_valid_q && rsp_count == '0 && !amo_hold;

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

  // The response claims match the data and response stages
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d_claim_q == {d_amo, d_resp} && r_claim_q == {r_amo, r_resp})
  else $error("lnc_l2: response claims differ from the stages");

  // Handshakes held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_rsp_o.rsp_valid && !core_req_i.rsp_ready |=> core_rsp_o.rsp_valid &&
                   $stable(
      core_rsp_o.rsp
  ))
  else $error("lnc_l2: response dropped or changed before it was taken");

  // The compare stage always has its tags, and the data array never refuses
  assert property (@(posedge clk_i) disable iff (!rst_ni) c_valid_q |-> result_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) array_valid |-> data_ready)
  else $error("lnc_l2: data array refused an access");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q && r_late_q.data_sel ==
                   DataArray && (r_late_q.resp || r_late_q.reply || (r_late_q.evict &&
                   !r_late_q.evict_notice)) |-> data_rvalid)
  else $error("lnc_l2: data stage without its read");

  // Room for responses was reserved at the compare stage
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(rsp_count) + 32'(rsp_pushes) <= RspDepth + 32'(rsp_pop))
  else $error("lnc_l2: response queue overflow");


  // Atomics: the unit keeps pace with the tracking registers, a result
  // written waits at most while snoop reads hold the port, and a successful
  // SC was on a line the node owns
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_rsp_valid == amo_result_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amo_pending_q |-> !(c_valid_q && c_op_q != OpSnoop))
  else $error("lnc_l2: atomic result waits behind a non-snoop operation");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amo_pending_q && amo_result_write |-> amo_result_q.line == amo_pending_line_q)
  else $error("lnc_l2: two lines of atomic results wait for the port");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_amo && r_late_q.amo_req.op == CoreStoreConditional && r_late_q.data_sel == DataNone
                   |-> !(reservation_o.valid && reservation_o.line == r_late_q.amo_req.line))
  else $error("lnc_l2: reservation on line %h that the node does not own", r_late_q.amo_req.line);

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
