// Private L2 of a node, core side. One sequencer takes a release, a snoop
// command, a fill or a core request at a time, looks it up in the tags and
// finishes it, while misses wait in the request table and leave for the
// request engine, so hits go on under misses. Every change that a probe can
// see (installs, evictions, E to M) is taken in a hand-over cycle of the
// line's parity, and the L1 is recalled before a line it holds changes.
module lnc_l2 #(
  parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
  parameter lnc_pkg::stop_id_t StopId = '0,
  parameter type core_req_t = lnc_pkg::core_req_t,
  parameter type core_rsp_t = lnc_pkg::core_rsp_t,
  localparam int unsigned WbEntryWidth = (Cfg.wb_entries > 1) ? $clog2(Cfg.wb_entries) : 1
) (
  input  logic                        clk_i,
  // Assertions sample the reset in disable iff
  // verilator lint_off SYNCASYNCNET
  input  logic                        rst_ni,
  // verilator lint_on SYNCASYNCNET
  // Core port
  input  core_req_t                   core_req_i,
  output core_rsp_t                   core_rsp_o,
  // Misses to the request engine
  output logic                        miss_valid_o,
  input  logic                        miss_ready_i,
  output lnc_node_pkg::miss_req_t     miss_o,
  // Fills from the request engine
  input  logic                        fill_valid_i,
  output logic                        fill_ready_o,
  input  lnc_node_pkg::fill_t         fill_i,
  output logic                        fill_done_valid_o,
  output lnc_node_pkg::fill_done_t    fill_done_o,
  // Invalidating probes seen, for stale fills
  input  logic                        probe_seen_valid_i,
  // Only the line and the nack are needed here
  // verilator lint_off UNUSEDSIGNAL
  input  lnc_node_pkg::probe_seen_t   probe_seen_i,
  // verilator lint_on UNUSEDSIGNAL
  // Snoop side
  input  logic                        snoop_cmd_valid_i,
  output logic                        snoop_cmd_ready_o,
  input  lnc_node_pkg::snoop_cmd_t    snoop_cmd_i,
  output logic                        snoop_data_valid_o,
  input  logic                        snoop_data_ready_i,
  output lnc_node_pkg::snoop_data_t   snoop_data_o,
  output logic                        dir_update_valid_o,
  input  logic                        dir_update_ready_i,
  output lnc_node_pkg::dir_update_t   dir_update_o,
  // Hand-over cycles: bit 0 even half, bit 1 odd half
  input  logic                  [1:0] handover_i,
  // Write-backs and notices
  output logic                        block_send_valid_o,
  input  logic                        block_send_ready_i,
  output lnc_node_pkg::block_send_t   block_send_o,
  output lnc_pkg::line_data_t         block_send_data_o,
  // Nothing in progress
  output logic                        idle_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam int unsigned Sets = Cfg.l2_sets;
  localparam int unsigned Ways = Cfg.l2_ways;
  localparam int unsigned SetWidth = $clog2(Sets);
  localparam int unsigned L2WayWidth = $clog2(Ways);
  localparam int unsigned LineTagWidth = LineAddrWidth - SetWidth;
  localparam int unsigned Ids = 1 << CoreIdWidth;

  typedef logic [L2WayWidth-1:0] l2_way_t;
  typedef logic [SetWidth-1:0] set_t;

  typedef enum logic [1:0] {
    OpRelease = 2'd0,
    OpSnoop   = 2'd1,
    OpFill    = 2'd2,
    OpCore    = 2'd3
  } op_e;

  typedef enum logic [4:0] {
    StIdle,
    StLookup,
    StResult,
    StExcludeLookup,
    StExcludeResult,
    StRecall,
    StRecallWait,
    StRecallDone,
    StDataRead,
    StDataWait,
    StSnoopReply,
    StSnoopTag,
    StRespond,
    StTouch,
    StEvictWait,
    StHandover,
    StFillWrite,
    StInstall,
    StAnswer,
    StRelLookup,
    StRelResult,
    StRelWrite
  } state_e;

  // What the hand-over of the current step changes
  typedef enum logic [2:0] {
    HandUpgradeLine,
    HandEvict,
    HandClean,
    HandInstall,
    HandNoInstall
  } hand_e;

  // Recall follow-up
  typedef enum logic [1:0] {
    AfterSnoop,
    AfterEvict,
    AfterClean
  } after_e;

  // Core port
  core_request_t core_req;
  core_release_t core_rel;
  logic req_valid;
  logic rel_valid;
  logic rsp_ready;
  logic rcl_ready;

  assign core_req  = core_req_i.req;
  assign core_rel  = core_req_i.rel;
  assign req_valid = core_req_i.req_valid;
  assign rel_valid = core_req_i.rel_valid;
  assign rsp_ready = core_req_i.rsp_ready;
  assign rcl_ready = core_req_i.rcl_ready;

  state_e state_q;
  op_e op_q;

  // Tags
  logic tags_clear_busy;
  logic lookup_valid;
  logic lookup_ready;
  line_addr_t lookup_line;
  logic [Ways-1:0] lookup_exclude;
  logic result_valid;
  // Only some fields are read
  // verilator lint_off UNUSEDSIGNAL
  line_addr_t result_line;
  // verilator lint_on UNUSEDSIGNAL
  logic result_hit;
  l2_way_t result_hit_way;
  line_state_e result_hit_state;
  logic result_victim_valid;
  l2_way_t result_victim_way;
  logic [Ways-1:0][LineTagWidth-1:0] result_tags;
  line_state_e [Ways-1:0] result_states;
  logic [Ways-1:0] result_l1;
  logic tag_write_valid;
  // Only some fields are read
  // verilator lint_off UNUSEDSIGNAL
  logic tag_write_ready;
  // verilator lint_on UNUSEDSIGNAL
  line_addr_t tag_write_line;
  l2_way_t tag_write_way;
  line_state_e tag_write_state;
  logic tag_write_l1;
  logic tag_write_touch;

  // Outputs we have no use for are left open
  // verilator lint_off PINCONNECTEMPTY
  lnc_l2_tags #(
    .Cfg(Cfg)
  ) u_tags (
    .clk_i                (clk_i),
    .rst_ni               (rst_ni),
    .clear_i              (1'b0),
    .clear_busy_o         (tags_clear_busy),
    .clear_done_o         (),
    .lookup_valid_i       (lookup_valid),
    .lookup_ready_o       (lookup_ready),
    .lookup_line_i        (lookup_line),
    .lookup_touch_i       (1'b0),
    .lookup_exclude_i     (lookup_exclude),
    .result_valid_o       (result_valid),
    .result_line_o        (result_line),
    .result_hit_o         (result_hit),
    .result_hit_way_o     (result_hit_way),
    .result_hit_state_o   (result_hit_state),
    .result_victim_valid_o(result_victim_valid),
    .result_victim_way_o  (result_victim_way),
    .result_tags_o        (result_tags),
    .result_states_o      (result_states),
    .result_l1_o          (result_l1),
    .write_valid_i        (tag_write_valid),
    .write_ready_o        (tag_write_ready),
    .write_line_i         (tag_write_line),
    .write_way_i          (tag_write_way),
    .write_state_i        (tag_write_state),
    .write_l1_i           (tag_write_l1),
    .write_touch_i        (tag_write_touch)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Data
  logic data_valid;
  logic data_ready;
  logic data_write;
  set_t data_set;
  l2_way_t data_way;
  line_data_t data_wdata;
  logic data_rvalid;
  line_data_t data_rdata;

  // Outputs we have no use for are left open
  // verilator lint_off PINCONNECTEMPTY
  lnc_l2_data #(
    .Cfg(Cfg)
  ) u_data (
    .clk_i            (clk_i),
    .rst_ni           (rst_ni),
    .core_valid_i     (data_valid),
    .core_ready_o     (data_ready),
    .core_write_i     (data_write),
    .core_word_i      (1'b0),
    .core_set_i       (data_set),
    .core_way_i       (data_way),
    .core_wdata_i     (data_wdata),
    .core_word_index_i('0),
    .core_word_data_i ('0),
    .core_byte_enable_i('0),
    .core_rvalid_o    (data_rvalid),
    .core_rdata_o     (data_rdata),
    .snoop_valid_i    (1'b0),
    .snoop_set_i      ('0),
    .snoop_way_i      ('0),
    .snoop_rvalid_o   (),
    .snoop_rdata_o    (),
    .bank_conflict_o  ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Request table
  logic table_pick_valid;
  core_id_t table_pick_id;
  core_request_t table_pick_req;
  logic table_pick_take;
  logic table_done_valid;
  core_id_t table_done_id;
  logic table_replay_valid;
  core_id_t table_replay_id;
  logic table_miss_set;
  msg_e table_miss_msg;
  line_addr_t table_match_line;
  logic [Ids-1:0] table_match_waiting;
  logic [Ids-1:0] table_pending_upgrade;
  logic [Ids-1:0] table_valid;
  core_request_t [Ids-1:0] table_req;
  logic accept_ready;
  logic table_recheck;
  line_addr_t table_recheck_line;

  lnc_l2_table #(
    .Cfg(Cfg)
  ) u_table (
    .clk_i                  (clk_i),
    .rst_ni                 (rst_ni),
    .accept_valid_i         (req_valid && !tags_clear_busy),
    .accept_ready_o         (accept_ready),
    .accept_req_i           (core_req),
    .pick_valid_o           (table_pick_valid),
    .pick_id_o              (table_pick_id),
    .pick_req_o             (table_pick_req),
    .pick_take_i            (table_pick_take),
    .done_valid_i           (table_done_valid),
    .done_id_i              (table_done_id),
    .replay_valid_i         (table_replay_valid),
    .replay_id_i            (table_replay_id),
    .recheck_valid_i        (table_recheck),
    .recheck_line_i         (table_recheck_line),
    .miss_set_i             (table_miss_set),
    .miss_set_id_i          (table_done_id),
    .miss_set_msg_i         (table_miss_msg),
    .lost_valid_i           (probe_seen_valid_i && !probe_seen_i.nacked),
    .lost_line_i            (probe_seen_i.line),
    .match_line_i           (table_match_line),
    .match_waiting_o        (table_match_waiting),
    .pending_upgrade_o      (table_pending_upgrade),
    .valid_o                (table_valid),
    .req_o                  (table_req),
    .miss_valid_o           (miss_valid_o),
    .miss_ready_i           (miss_ready_i),
    .miss_o                 (miss_o)
  );

  // Line in hand and the line a hand-over changes
  line_data_t data_q;
  line_addr_t hand_line;

  // Write-back buffer and send queue
  typedef struct packed {
    logic                    notice;
    logic                    keep_shared;
    line_addr_t              line;
    logic [WbEntryWidth-1:0] entry;
  } send_item_t;

  logic wb_alloc_valid;
  logic wb_alloc_ready;
  logic [WbEntryWidth-1:0] wb_alloc_entry;
  // Only some fields are read
  // verilator lint_off UNUSEDSIGNAL
  line_addr_t wb_read_line;
  // verilator lint_on UNUSEDSIGNAL
  line_data_t wb_read_data;
  logic [Cfg.wb_entries-1:0] wb_valid;
  logic send_push;
  logic send_push_ready;
  send_item_t send_push_item;
  logic send_head_valid;
  send_item_t send_head;
  logic send_pop;

  // Outputs we have no use for are left open
  // verilator lint_off PINCONNECTEMPTY
  lnc_wb_buffer #(
    .Cfg       (Cfg),
    .NumLookups(1)
  ) u_wb_buffer (
    .clk_i         (clk_i),
    .rst_ni        (rst_ni),
    .alloc_valid_i (wb_alloc_valid),
    .alloc_ready_o (wb_alloc_ready),
    .alloc_line_i  (hand_line),
    .alloc_data_i  (data_q),
    .alloc_entry_o (wb_alloc_entry),
    .lookup_line_i ('0),
    .lookup_hit_o  (),
    .lookup_entry_o(),
    .read_entry_i  (send_head.entry),
    .read_line_o   (wb_read_line),
    .read_data_o   (wb_read_data),
    .free_valid_i  (send_pop && !send_head.notice),
    .free_entry_i  (send_head.entry),
    .valid_o       (wb_valid)
  );
  // verilator lint_on PINCONNECTEMPTY

  // Outputs we have no use for are left open
  // verilator lint_off PINCONNECTEMPTY
  lnc_fifo #(
    .Depth (Cfg.wb_entries + 1),
    .data_t(send_item_t)
  ) u_send_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (send_push),
    .in_ready_o (send_push_ready),
    .in_data_i  (send_push_item),
    .out_valid_o(send_head_valid),
    .out_ready_i(send_pop),
    .out_data_o (send_head),
    .count_o    ()
  );
  // verilator lint_on PINCONNECTEMPTY

  assign send_pop = send_head_valid && block_send_ready_i;
  assign block_send_valid_o = send_head_valid;
  always_comb begin
    block_send_o = '0;
    block_send_o.hdr.valid = 1'b1;
    block_send_o.hdr.msg = send_head.notice ? MsgEvictNotice : MsgWriteBack;
    block_send_o.hdr.line = send_head.line;
    block_send_o.hdr.source = StopId;
    block_send_o.hdr.dest = home_stop_id(line_home(Cfg, send_head.line));
    block_send_o.hdr.dirty = !send_head.notice;
    block_send_o.hdr.keep_shared = send_head.keep_shared;
  end
  assign block_send_data_o = send_head.notice ? '0 : wb_read_data;

  // Responses to the core
  logic rsp_push;
  logic rsp_push_ready;
  core_response_t rsp_push_data;
  logic rsp_out_valid;
  core_response_t rsp_out;
  logic [1:0] rsp_count;

  lnc_fifo #(
    .Depth (2),
    .data_t(core_response_t)
  ) u_rsp_queue (
    .clk_i      (clk_i),
    .rst_ni     (rst_ni),
    .in_valid_i (rsp_push),
    .in_ready_o (rsp_push_ready),
    .in_data_i  (rsp_push_data),
    .out_valid_o(rsp_out_valid),
    .out_ready_i(rsp_ready),
    .out_data_o (rsp_out),
    .count_o    (rsp_count)
  );

  // Sequencer registers
  line_addr_t line_q;
  core_id_t id_q;
  // Only some fields are read
  // verilator lint_off UNUSEDSIGNAL
  core_request_t req_q;
  // verilator lint_on UNUSEDSIGNAL
  // Only some fields are read
  // verilator lint_off UNUSEDSIGNAL
  snoop_cmd_t snoop_q;
  // verilator lint_on UNUSEDSIGNAL
  l2_way_t way_q;
  line_state_e line_state_q;
  logic l1_q;
  logic hit_q;
  logic victim_busy_q;
  line_addr_t victim_line_q;
  hand_e hand_q;
  after_e after_q;
  logic snoop_conflict_q;
  logic [Ids-1:0] answer_mask_q;
  line_state_e install_state_q;
  logic install_hit_q;
  logic fill_abort_q;

  // Fill buffer with its stale mark
  logic fill_held_q;
  fill_t fill_q;
  logic fill_stale_q;

  // Recall and its answer
  logic rcl_valid_q;
  core_recall_t rcl_q;
  logic rcl_dirty_q;
  logic rcl_dropped_q;
  line_data_t rcl_data_q;

  // Release being applied
  // Only some fields are read
  // verilator lint_off UNUSEDSIGNAL
  core_release_t rel_q;
  // verilator lint_on UNUSEDSIGNAL
  state_e rel_resume_q;

  // Misses decided before a fill or a snoop invalidation of their line look again
  assign table_recheck = fill_done_valid_o ||
      (state_q == StSnoopTag && snoop_q.action inside {SnoopInvalidate, SnoopGiveUp});
  assign table_recheck_line = fill_done_valid_o ? fill_q.line : line_q;

  // Interface strobes
  logic rel_take;
  logic snoop_take;
  logic fill_take;

  // Snoop command on the line in hand or on its victim
  logic snoop_conflict_now;
  assign snoop_conflict_now = snoop_cmd_valid_i && op_q != OpSnoop && state_q != StIdle &&
      (snoop_cmd_i.line == line_q || (victim_busy_q && snoop_cmd_i.line == victim_line_q));

  // Hand-over step
  logic hand_dir;
  logic hand_slot;
  logic hand_conflict;
  logic hand_fire;
  logic hand_resources;

  // A Read-Only fill found stale by its hand-over cycle is not kept
  hand_e hand_kind;
  logic fill_stale_now;
  assign fill_stale_now = !fill_q.grant && !fill_q.error && fill_q.state == LineS && fill_stale_q;
  assign hand_kind = (hand_q == HandInstall && op_q == OpFill && fill_stale_now) ? HandNoInstall :
      hand_q;
  assign hand_line = (hand_q == HandEvict) ? victim_line_q : line_q;
  assign hand_dir = !(hand_kind == HandNoInstall || (hand_kind == HandInstall && install_hit_q &&
      line_state_q == install_state_q));
  assign hand_slot = state_q == StHandover && handover_i[line_parity(hand_line)];
  assign hand_conflict = snoop_conflict_q || snoop_conflict_now;
  assign hand_resources = !(hand_q == HandEvict || hand_q == HandClean) ||
      ((line_state_q != LineM || wb_alloc_ready) && (line_state_q == LineS || send_push_ready));
  // A fill waits for a miss to its line that is already offered, so that the
  // miss merges into the filling MSHR rather than outliving it
  logic hand_miss_wait;
  assign hand_miss_wait = (hand_kind == HandInstall || hand_kind == HandNoInstall) &&
      miss_valid_o && miss_o.line == fill_q.line;
  assign hand_fire = hand_slot && !hand_conflict && hand_resources && !hand_miss_wait &&
      (!hand_dir || dir_update_ready_i);

  assign dir_update_valid_o = hand_slot && !hand_conflict && hand_resources && !hand_miss_wait &&
      hand_dir;
  always_comb begin
    dir_update_o = '{op: DirState, line: hand_line, way: way_t'(way_q), state: LineM};
    unique case (hand_q)
      HandEvict: dir_update_o = '{op: DirEvict, line: victim_line_q, way: way_t'(way_q),
                                  state: line_state_q};
      HandClean: dir_update_o.state = LineS;
      HandInstall: begin
        dir_update_o.op = install_hit_q ? DirState : DirFill;
        dir_update_o.state = install_state_q;
      end
      default: ;
    endcase
  end

  assign fill_done_valid_o = hand_fire && (hand_kind == HandInstall || hand_kind == HandNoInstall);
  assign fill_done_o = '{mshr: fill_q.mshr};

  // Answer of one waiting access to a fill
  core_id_t answer_id;
  // Only some fields are read
  // verilator lint_off UNUSEDSIGNAL
  core_request_t answer_req;
  // verilator lint_on UNUSEDSIGNAL
  logic answer_reply;
  core_response_t answer_rsp;

  always_comb begin
    answer_id = '0;
    for (int entry = Ids - 1; entry >= 0; entry--) begin
      if (answer_mask_q[entry]) begin
        answer_id = core_id_t'(entry);
      end
    end
  end

  assign answer_req = table_req[answer_id];

  always_comb begin
    answer_rsp = '{id: answer_req.id, kind: RspFill, state: LineS, sc_fail: 1'b0,
                   data: fill_q.grant ? data_q : fill_q.data};
    answer_reply = 1'b0;
    if (fill_q.error) begin
      answer_reply = 1'b1;
      answer_rsp.kind = RspError;
      answer_rsp.state = LineI;
    end else if (fill_abort_q) begin
      answer_reply = 1'b0;
    end else if (fill_q.grant && !install_hit_q) begin
      // Completion of a clean or flush sent to the ring
      answer_reply = answer_req.op inside {CoreCleanLine, CoreFlushLine};
      answer_rsp.kind = RspDone;
      answer_rsp.state = LineI;
    end else begin
      unique case (answer_req.op)
        CoreReadShared: begin
          answer_reply = 1'b1;
          answer_rsp.state = (install_state_q == LineI) ? LineI : LineS;
        end
        CoreReadUnique, CoreUpgrade: begin
          answer_reply = install_state_q == LineM;
          answer_rsp.state = LineM;
          answer_rsp.kind = (fill_q.grant && answer_req.op == CoreUpgrade) ? RspGrant : RspFill;
        end
        default: answer_reply = 1'b0;
      endcase
    end
  end

  // Core response of the op in hand
  core_response_t core_rsp;
  always_comb begin
    core_rsp = '{id: id_q, kind: RspFill, state: LineS, sc_fail: 1'b0, data: data_q};
    unique case (req_q.op)
      CoreReadShared: core_rsp.state = LineS;
      CoreReadUnique: core_rsp.state = LineM;
      CoreUpgrade: begin
        core_rsp.kind  = RspGrant;
        core_rsp.state = LineM;
      end
      CoreCleanLine, CoreFlushLine: begin
        core_rsp.kind  = RspDone;
        core_rsp.state = LineI;
      end
      default: begin
        core_rsp.kind  = RspError;
        core_rsp.state = LineI;
      end
    endcase
  end

  // Victims may not hold a line whose Upgrade is pending
  logic [Ways-1:0] exclude_q;
  assign table_match_line = line_q;

  logic [Ways-1:0][Ids-1:0] table_match_candidates;
  for (genvar way = 0; way < Ways; way++) begin : g_candidates
    for (genvar entry = 0; entry < Ids; entry++) begin : g_entries
      assign table_match_candidates[way][entry] =
          table_req[entry].addr[AddrWidth-1:LineOffsetWidth] ==
          {result_tags[way], result_line[SetWidth-1:0]};
    end
  end

  // Release of the L1 in hand
  logic release_is_answer;
  assign release_is_answer = core_rel.kind inside {ReleaseAck, ReleaseData};

  // Sequencer
  state_e next_state;

  always_comb begin
    lookup_valid = 1'b0;
    lookup_line = line_q;
    lookup_exclude = '0;
    tag_write_valid = 1'b0;
    tag_write_line = line_q;
    tag_write_way = way_q;
    tag_write_state = line_state_q;
    tag_write_l1 = l1_q;
    tag_write_touch = 1'b0;
    data_valid = 1'b0;
    data_write = 1'b0;
    data_set = line_q[SetWidth-1:0];
    data_way = way_q;
    data_wdata = data_q;
    rel_take = 1'b0;
    snoop_take = 1'b0;
    fill_take = 1'b0;
    table_pick_take = 1'b0;
    table_done_valid = 1'b0;
    table_done_id = id_q;
    table_replay_valid = 1'b0;
    table_replay_id = id_q;
    table_miss_set = 1'b0;
    table_miss_msg = MsgReadShared;
    rsp_push = 1'b0;
    rsp_push_data = core_rsp;
    wb_alloc_valid = 1'b0;
    send_push = 1'b0;
    send_push_item = '{notice: line_state_q == LineE, keep_shared: hand_q == HandClean,
                       line: hand_line, entry: wb_alloc_entry};
    snoop_data_valid_o = 1'b0;
    next_state = state_q;

    unique case (state_q)
      StIdle: begin
        if (tags_clear_busy) begin
          next_state = StIdle;
        end else if (rel_valid) begin
          rel_take = 1'b1;
          next_state = StRelLookup;
        end else if (snoop_cmd_valid_i) begin
          snoop_take = 1'b1;
          next_state = StLookup;
        end else if (fill_held_q || fill_valid_i) begin
          fill_take = !fill_held_q;
          next_state = StLookup;
        end else if (table_pick_valid) begin
          table_pick_take = 1'b1;
          next_state = StLookup;
        end
      end

      StLookup: begin
        lookup_valid = 1'b1;
        if (lookup_ready) next_state = StResult;
      end

      StResult: begin
        if (result_valid) begin
          next_state = StIdle;
          unique case (op_q)
            OpSnoop: begin
              if (!result_hit) begin
                next_state = snoop_q.need_data ? StSnoopReply : StIdle;
              end else if (result_l1[result_hit_way]) begin
                next_state = StRecall;
              end else begin
                next_state = snoop_q.need_data ? StDataRead : StSnoopTag;
              end
            end
            OpFill: begin
              if (fill_q.error || (fill_q.grant && !result_hit) ||
                  (!fill_q.grant && (fill_q.state == LineI || fill_stale_now))) begin
                next_state = StHandover;
              end else if (fill_q.grant) begin
                next_state = StDataRead;
              end else if (result_hit) begin
                next_state = StFillWrite;
              end else begin
                next_state = StExcludeLookup;
              end
            end
            OpCore: begin
              unique case (req_q.op)
                CoreReadShared: begin
                  if (result_hit) next_state = StDataRead;
                  else begin
                    table_miss_set = 1'b1;
                    table_miss_msg = MsgReadShared;
                  end
                end
                CoreReadUnique, CoreUpgrade: begin
                  if (!result_hit) begin
                    table_miss_set = 1'b1;
                    table_miss_msg = MsgReadUnique;
                  end else if (result_hit_state == LineS) begin
                    table_miss_set = 1'b1;
                    table_miss_msg = MsgUpgrade;
                  end else if (result_hit_state == LineE) begin
                    next_state = StHandover;
                  end else begin
                    next_state = (req_q.op == CoreUpgrade) ? StRespond : StDataRead;
                  end
                end
                CoreCleanLine: begin
                  if (!result_hit) begin
                    table_miss_set = 1'b1;
                    table_miss_msg = MsgCleanLine;
                  end else if (result_hit_state == LineM) begin
                    next_state = result_l1[result_hit_way] ? StRecall : StDataRead;
                  end else begin
                    next_state = StRespond;
                  end
                end
                CoreFlushLine: begin
                  if (!result_hit) begin
                    table_miss_set = 1'b1;
                    table_miss_msg = MsgFlushLine;
                  end else if (result_l1[result_hit_way]) begin
                    next_state = StRecall;
                  end else begin
                    next_state = (result_hit_state == LineM) ? StDataRead : StEvictWait;
                  end
                end
                default: next_state = StRespond;
              endcase
            end
            default: ;
          endcase
        end
      end

      StExcludeLookup: begin
        lookup_valid = 1'b1;
        lookup_exclude = exclude_q;
        if (lookup_ready) next_state = StExcludeResult;
      end

      StExcludeResult: begin
        if (result_valid) begin
          if (!result_victim_valid) begin
            next_state = StHandover;
          end else if (result_states[result_victim_way] == LineI) begin
            next_state = StFillWrite;
          end else if (result_l1[result_victim_way]) begin
            next_state = StRecall;
          end else begin
            next_state = (result_states[result_victim_way] == LineM) ? StDataRead : StEvictWait;
          end
        end
      end

      StRecall: begin
        if (rcl_valid_q && rcl_ready) next_state = StRecallWait;
      end

      StRecallWait: begin
        if (rel_valid) begin
          rel_take = 1'b1;
          if (!release_is_answer && core_rel.line != rcl_q.line) begin
            next_state = StRelLookup;
          end else if (release_is_answer) begin
            next_state = StRecallDone;
          end
        end
      end

      StRecallDone: begin
        // Dirty L1 data goes to the array first, so an abort later loses nothing
        data_valid = rcl_dirty_q;
        data_write = 1'b1;
        data_set = rcl_q.line[SetWidth-1:0];
        data_wdata = rcl_data_q;
        tag_write_valid = 1'b1;
        tag_write_line = rcl_q.line;
        tag_write_state = rcl_dirty_q ? LineM : line_state_q;
        tag_write_l1 = rcl_q.kind != RecallInvalidate && !rcl_dropped_q;
        if (!rcl_dirty_q || data_ready) begin
          unique case (after_q)
            AfterSnoop: next_state = snoop_q.need_data ? StDataRead : StSnoopTag;
            AfterClean: next_state = StDataRead;
            default: begin
              next_state = (line_state_q == LineM || rcl_dirty_q) ? StDataRead : StEvictWait;
            end
          endcase
        end
      end

      StDataRead: begin
        data_valid = 1'b1;
        data_write = 1'b0;
        if (victim_busy_q) data_set = victim_line_q[SetWidth-1:0];
        if (data_ready) next_state = StDataWait;
      end

      StDataWait: begin
        if (data_rvalid) begin
          unique case (op_q)
            OpSnoop: next_state = StSnoopReply;
            OpFill: next_state = victim_busy_q ? StEvictWait : StHandover;
            default: begin
              if (req_q.op == CoreFlushLine || req_q.op == CoreCleanLine) begin
                next_state = StEvictWait;
              end else begin
                next_state = StRespond;
              end
            end
          endcase
        end
      end

      StSnoopReply: begin
        snoop_data_valid_o = 1'b1;
        if (snoop_data_ready_i) next_state = hit_q ? StSnoopTag : StIdle;
      end

      StSnoopTag: begin
        tag_write_valid = 1'b1;
        unique case (snoop_q.action)
          SnoopShare: tag_write_state = LineS;
          SnoopFetch: tag_write_state = line_state_q;
          default: begin
            tag_write_state = LineI;
            tag_write_l1 = 1'b0;
          end
        endcase
        next_state = StIdle;
      end

      StRespond: begin
        rsp_push = 1'b1;
        if (rsp_push_ready) begin
          next_state = (hit_q && req_q.op inside {CoreReadShared, CoreReadUnique, CoreUpgrade}) ?
              StTouch : StIdle;
          table_done_valid = 1'b1;
        end
      end

      StTouch: begin
        tag_write_valid = 1'b1;
        tag_write_l1 = 1'b1;
        tag_write_touch = 1'b1;
        next_state = StIdle;
      end

      StEvictWait: begin
        next_state = StHandover;
      end

      StHandover: begin
        if (hand_conflict) begin
          next_state = StIdle;
          if (op_q == OpCore) begin
            table_replay_valid = 1'b1;
          end
        end else if (hand_fire) begin
          unique case (hand_kind)
            HandUpgradeLine: begin
              tag_write_valid = 1'b1;
              tag_write_state = LineM;
              tag_write_l1 = 1'b1;
              tag_write_touch = 1'b1;
              next_state = (req_q.op == CoreUpgrade) ? StRespond : StDataRead;
            end
            HandEvict, HandClean: begin
              tag_write_valid = 1'b1;
              tag_write_line = hand_line;
              tag_write_state = (hand_q == HandClean) ? LineS : LineI;
              tag_write_l1 = (hand_q == HandClean) && l1_q;
              wb_alloc_valid = line_state_q == LineM;
              send_push = line_state_q != LineS;
              if (op_q == OpFill) begin
                next_state = StFillWrite;
              end else if (req_q.op == CoreFlushLine && line_state_q == LineS) begin
                table_miss_set = 1'b1;
                table_miss_msg = MsgFlushLine;
                next_state = StIdle;
              end else begin
                next_state = StRespond;
              end
            end
            HandInstall: begin
              tag_write_valid = 1'b1;
              tag_write_state = install_state_q;
              tag_write_l1 = table_match_waiting != '0;
              tag_write_touch = 1'b1;
              next_state = StAnswer;
            end
            default: next_state = StAnswer;
          endcase
        end
      end

      StFillWrite: begin
        data_valid = 1'b1;
        data_write = 1'b1;
        data_wdata = fill_q.data;
        if (data_ready) next_state = StInstall;
      end

      StInstall: begin
        next_state = StHandover;
      end

      StAnswer: begin
        if (answer_mask_q == '0) begin
          next_state = StIdle;
        end else if (!answer_reply) begin
          table_replay_valid = 1'b1;
          table_replay_id = answer_id;
        end else begin
          rsp_push = 1'b1;
          rsp_push_data = answer_rsp;
          if (rsp_push_ready) begin
            table_done_valid = 1'b1;
            table_done_id = answer_id;
          end
        end
      end

      StRelLookup: begin
        lookup_valid = 1'b1;
        lookup_line = rel_q.line;
        if (lookup_ready) next_state = StRelResult;
      end

      StRelResult: begin
        if (result_valid) begin
          next_state = result_hit ? StRelWrite : rel_resume_q;
        end
      end

      StRelWrite: begin
        data_valid = rel_q.dirty;
        data_write = 1'b1;
        data_set = rel_q.line[SetWidth-1:0];
        data_way = result_hit_way;
        data_wdata = rel_q.data;
        tag_write_valid = 1'b1;
        tag_write_line = rel_q.line;
        tag_write_way = result_hit_way;
        tag_write_state = result_hit_state;
        tag_write_l1 = 1'b0;
        if (!rel_q.dirty || data_ready) next_state = rel_resume_q;
      end

      default: next_state = StIdle;
    endcase
  end

  // Data read of an eviction comes from the victim way
  // Registers of the sequencer
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q <= StIdle;
      op_q <= OpCore;
      fill_held_q <= 1'b0;
      fill_stale_q <= 1'b0;
      rcl_valid_q <= 1'b0;
      rcl_dirty_q <= 1'b0;
      rcl_dropped_q <= 1'b0;
      victim_busy_q <= 1'b0;
      snoop_conflict_q <= 1'b0;
      answer_mask_q <= '0;
      hit_q <= 1'b0;
      way_q <= '0;
      line_state_q <= LineI;
      l1_q <= 1'b0;
      install_hit_q <= 1'b0;
      install_state_q <= LineI;
      exclude_q <= '0;
      hand_q <= HandNoInstall;
      victim_line_q <= '0;
      after_q <= AfterSnoop;
      rel_resume_q <= StIdle;
      fill_abort_q <= 1'b0;
    end else begin
      state_q <= next_state;

      // Stale mark of the held fill
      if (fill_take) begin
        fill_held_q <= 1'b1;
        fill_stale_q <= probe_seen_valid_i && !probe_seen_i.nacked &&
            probe_seen_i.line == fill_i.line;
      end else if (fill_held_q && probe_seen_valid_i && !probe_seen_i.nacked &&
                   probe_seen_i.line == fill_q.line) begin
        fill_stale_q <= 1'b1;
      end

      if (snoop_conflict_now) snoop_conflict_q <= 1'b1;

      unique case (state_q)
        StIdle: begin
          snoop_conflict_q <= 1'b0;
          victim_busy_q <= 1'b0;
          fill_abort_q <= 1'b0;
          if (!tags_clear_busy && !rel_valid) begin
            if (snoop_cmd_valid_i) op_q <= OpSnoop;
            else if (fill_held_q || fill_valid_i) op_q <= OpFill;
            else if (table_pick_valid) op_q <= OpCore;
          end
          if (rel_valid && !tags_clear_busy) begin
            rel_resume_q <= StIdle;
          end
        end
        StResult: begin
          if (result_valid) begin
            hit_q <= result_hit;
            way_q <= result_hit_way;
            line_state_q <= result_hit_state;
            l1_q <= result_hit && result_l1[result_hit_way];
            install_hit_q <= result_hit;
            install_state_q <= fill_q.grant ? LineM :
                (fill_q.state == LineS && fill_stale_q) ? LineI : fill_q.state;
            hand_q <= HandUpgradeLine;
            after_q <= AfterSnoop;
            if (op_q == OpFill) begin
              hand_q <= HandInstall;
              if (fill_q.error || (fill_q.grant && !result_hit) ||
                  (!fill_q.grant && (fill_q.state == LineI || fill_stale_now))) begin
                hand_q <= HandNoInstall;
              end
            end
            if (op_q == OpCore && req_q.op == CoreCleanLine) begin
              hand_q <= HandClean;
              after_q <= AfterClean;
              victim_line_q <= line_q;
            end
            if (op_q == OpCore && req_q.op == CoreFlushLine) begin
              hand_q <= HandEvict;
              after_q <= AfterEvict;
              victim_line_q <= line_q;
            end
            for (int way = 0; way < Ways; way++) begin
              exclude_q[way] <= result_states[way] != LineI && |(table_pending_upgrade &
                  table_match_candidates[way]);
            end
          end
        end
        StExcludeResult: begin
          if (result_valid) begin
            if (!result_victim_valid) begin
              // No way can take the line, so the data serves the waiting accesses only
              hand_q <= HandNoInstall;
              install_state_q <= LineI;
              fill_abort_q <= fill_q.state != LineS;
            end else begin
              way_q <= result_victim_way;
              line_state_q <= result_states[result_victim_way];
              l1_q <= result_l1[result_victim_way];
              victim_line_q <= {result_tags[result_victim_way], line_q[SetWidth-1:0]};
              victim_busy_q <= result_states[result_victim_way] != LineI;
              hand_q <= (result_states[result_victim_way] != LineI) ? HandEvict : HandInstall;
              after_q <= AfterEvict;
            end
          end
        end
        StHandover: begin
          if (hand_fire && hand_q == HandEvict && op_q == OpFill) begin
            victim_busy_q <= 1'b0;
            hand_q <= HandInstall;
          end
          if (hand_fire && hand_q == HandUpgradeLine) begin
            line_state_q <= LineM;
          end
          if (hand_fire && (hand_kind == HandInstall || hand_kind == HandNoInstall)) begin
            fill_held_q <= 1'b0;
            answer_mask_q <= table_match_waiting;
          end
          if (hand_fire && hand_kind == HandNoInstall && hand_q == HandInstall) begin
            install_state_q <= LineI;
          end
        end
        StRecallWait: begin
          if (rel_valid && !release_is_answer && core_rel.line != rcl_q.line) begin
            rel_resume_q <= StRecallWait;
          end
        end
        StRecallDone: begin
          if (rcl_dirty_q) line_state_q <= LineM;
          l1_q <= rcl_q.kind != RecallInvalidate && !rcl_dropped_q;
        end
        StAnswer: begin
          if (answer_mask_q != '0 && (!answer_reply || rsp_push_ready)) begin
            answer_mask_q[answer_id] <= 1'b0;
          end
        end
        default: ;
      endcase

      if (state_q == StResult && result_valid && op_q == OpFill && fill_q.grant) begin
        // Waiting upgraders are answered with the array data
        victim_busy_q <= 1'b0;
      end

      // Recall out and its answer
      if (rcl_valid_q && rcl_ready) begin
        rcl_valid_q <= 1'b0;
      end else if (state_q == StRecall && !rcl_valid_q && rsp_count == '0 && !rsp_out_valid) begin
        rcl_valid_q <= 1'b1;
        rcl_dirty_q <= 1'b0;
        rcl_dropped_q <= 1'b0;
      end
      if (state_q == StRecallWait && rel_valid && core_rel.line == rcl_q.line &&
          (core_rel.kind == ReleaseData || core_rel.kind == ReleaseWriteBack) && core_rel.dirty) begin
        rcl_dirty_q <= 1'b1;
      end

      // An L1 eviction that crosses the recall leaves the L1 without the line
      if (state_q == StRecallWait && rel_valid && core_rel.line == rcl_q.line &&
          core_rel.kind inside {ReleaseEvict, ReleaseWriteBack}) begin
        rcl_dropped_q <= 1'b1;
      end
    end
  end

  // The line in hand is reset because the snoop unit steers its hand-over
  // ready by the line's parity even while nothing is offered.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_q <= '0;
    end else if (state_q == StIdle && !tags_clear_busy && !rel_valid) begin
      if (snoop_cmd_valid_i) begin
        line_q <= snoop_cmd_i.line;
      end else if (fill_held_q) begin
        line_q <= fill_q.line;
      end else if (fill_valid_i) begin
        line_q <= fill_i.line;
      end else if (table_pick_valid) begin
        line_q <= table_pick_req.addr[AddrWidth-1:LineOffsetWidth];
      end
    end
  end

  // Payload registers
  always_ff @(posedge clk_i) begin
    if (state_q == StIdle && !tags_clear_busy) begin
      if (rel_valid) begin
        rel_q <= core_rel;
      end else if (snoop_cmd_valid_i) begin
        snoop_q <= snoop_cmd_i;
      end else if (!fill_held_q && fill_valid_i) begin
        fill_q <= fill_i;
      end else if (table_pick_valid) begin
        req_q <= table_pick_req;
        id_q <= table_pick_id;
      end
    end
    if (state_q == StRecallWait && rel_valid && !release_is_answer && core_rel.line != rcl_q.line) begin
      rel_q <= core_rel;
    end
    if (state_q == StRecall && !rcl_valid_q) begin
      rcl_q.line <= victim_busy_q ? victim_line_q : line_q;
      unique case (after_q)
        AfterSnoop: begin
          unique case (snoop_q.action)
            SnoopShare: rcl_q.kind <= RecallShare;
            SnoopFetch: rcl_q.kind <= RecallFetch;
            default: rcl_q.kind <= RecallInvalidate;
          endcase
        end
        AfterClean: rcl_q.kind <= RecallShare;
        default: rcl_q.kind <= RecallInvalidate;
      endcase
    end
    if (state_q == StRecallWait && rel_valid && core_rel.line == rcl_q.line &&
        (core_rel.kind == ReleaseData || core_rel.kind == ReleaseWriteBack) && core_rel.dirty) begin
      rcl_data_q <= core_rel.data;
    end
    if (state_q == StDataWait && data_rvalid) begin
      data_q <= data_rdata;
    end
    if (state_q == StRecallDone && rcl_dirty_q) begin
      data_q <= rcl_data_q;
    end
    if (state_q == StResult && result_valid && op_q == OpSnoop && !result_hit) begin
      data_q <= '0;
    end
  end

  // Ports
  assign fill_ready_o = fill_take;
  assign snoop_cmd_ready_o = snoop_take;
  assign snoop_data_o = '{line: line_q, dirty: hit_q && line_state_q == LineM, data: data_q};

  always_comb begin
    core_rsp_o = '0;
    core_rsp_o.req_ready = accept_ready && !tags_clear_busy;
    core_rsp_o.rel_ready = rel_take;
    core_rsp_o.rsp_valid = rsp_out_valid;
    core_rsp_o.rsp = rsp_out;
    core_rsp_o.rcl_valid = rcl_valid_q;
    core_rsp_o.rcl = rcl_q;
  end

  assign idle_o = state_q == StIdle && !fill_held_q && table_valid == '0 && !send_head_valid &&
      wb_valid == '0;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Ways <= (1 << WayWidth))
    else $fatal(1, "lnc_l2: more ways than the directory way field holds");
  end

  // Handshakes held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_rsp_o.rsp_valid && !rsp_ready |=> core_rsp_o.rsp_valid && $stable(
      core_rsp_o.rsp
  ))
  else $error("lnc_l2: response dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_rsp_o.rcl_valid && !rcl_ready |=> core_rsp_o.rcl_valid && $stable(
      core_rsp_o.rcl
  ))
  else $error("lnc_l2: recall dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snoop_data_valid_o && !snoop_data_ready_i |=> snoop_data_valid_o && $stable(
      snoop_data_o
  ))
  else $error("lnc_l2: snoop data dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   block_send_valid_o && !block_send_ready_i |=> block_send_valid_o && $stable(
      {block_send_o, block_send_data_o}
  ))
  else $error("lnc_l2: block send dropped or changed before it was taken");

  // Directory updates only in the hand-over cycle of their line's parity
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dir_update_valid_o |-> handover_i[line_parity(dir_update_o.line)]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_done_valid_o |-> handover_i[line_parity(fill_q.line)]);

  // A recall waits for every earlier response to reach the core
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $rose(rcl_valid_q) |-> !rsp_out_valid);

  // One recall at a time, and its answer names its line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StRecallWait && rel_valid && release_is_answer |->
                   core_rel.line == rcl_q.line)
  else $error("lnc_l2: recall answer for line %h while %h is recalled", core_rel.line, rcl_q.line);

  // Dirty L1 data only for a line the L2 holds Read-Write
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StRelWrite && rel_q.dirty |-> result_hit_state == LineM)
  else $error("lnc_l2: dirty L1 write-back of line %h held %0d", rel_q.line, result_hit_state);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StRecallDone && rcl_dirty_q |-> line_state_q == LineM)
  else $error("lnc_l2: dirty recall answer for line %h held %0d", rcl_q.line, line_state_q);

  // Inclusion: every release names a line the L2 holds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StRelResult && result_valid |-> result_hit)
  else $error("lnc_l2: L1 release of line %h that the L2 does not hold", rel_q.line);

  // A snoop command names a line the L2 holds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StResult && result_valid && op_q == OpSnoop |-> result_hit)
  else $error("lnc_l2: snoop command for line %h that the L2 does not hold", line_q);

  // An Upgrade grant finds its line, and an owner fill finds a way
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StResult && result_valid && op_q == OpFill && fill_q.grant &&
                   !fill_q.error && fill_q.state != LineI |-> result_hit)
  else $error("lnc_l2: Upgrade grant for line %h that the L2 does not hold", line_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StExcludeResult && result_valid |->
                   result_victim_valid || fill_q.state == LineS)
  else $error("lnc_l2: no way can take owned line %h", line_q);

  // A data fill only ever lands on an absent line or on a Read-Only copy
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   state_q == StResult && result_valid && op_q == OpFill && !fill_q.grant &&
                   !fill_q.error && result_hit |-> result_hit_state == LineS)
  else $error("lnc_l2: data fill for line %h held in state %0d", line_q, result_hit_state);

  // Control known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {req_valid, rel_valid, rsp_ready, rcl_ready, fill_valid_i, snoop_cmd_valid_i,
       miss_ready_i, snoop_data_ready_i, dir_update_ready_i, block_send_ready_i, handover_i,
       probe_seen_valid_i}
  ));
`endif

endmodule
