// Node request engine. Every L2 miss gets an MSHR, or joins the live MSHR of
// its line, and goes out as one probe in a free slot of its line's parity.
// We remove the probe when it comes back, read its response from the trailing
// slot three cycles later, and then reissue, wait for the DataReply addressed
// to us, or hand a grant to the L2. Past the retry limit a request is held and
// sent escalated in the slots the master reserves for this stop. An owner
// whose reply misses the fill timeout answers its core with an error but
// keeps the line until the reply comes, and then writes it back.
module lnc_node_req #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter lnc_pkg::stop_id_t StopId = '0,
    parameter type miss_req_t = lnc_node_pkg::miss_req_t,
    parameter type fill_t = lnc_node_pkg::fill_t,
    parameter type fill_done_t = lnc_node_pkg::fill_done_t,
    parameter type mshr_view_t = lnc_node_pkg::mshr_view_t,
    parameter type probe_seen_t = lnc_node_pkg::probe_seen_t,
    parameter type block_send_t = lnc_node_pkg::block_send_t,
    localparam int unsigned NumMshrs = Cfg.num_mshrs
) (
    input  logic                                 clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                 ready_i,
    // Misses from the L2
    input  logic                                 miss_valid_i,
    output logic                                 miss_ready_o,
    // The L2 keeps the access details of every miss and answers them at the fill
    // verilator lint_off UNUSEDSIGNAL
    input  miss_req_t                            miss_i,
    // verilator lint_on UNUSEDSIGNAL
    // Fills to the L2
    output logic                                 fill_valid_o,
    input  logic                                 fill_ready_i,
    input  logic                                 fill_sleeping_i,
    output fill_t                                fill_o,
    input  logic                                 fill_done_valid_i,
    input  fill_done_t                           fill_done_i,
    // Snoop unit
    output mshr_view_t            [NumMshrs-1:0] mshr_view_o,
    output logic                  [NumMshrs-1:0] mshr_stale_o,
    input  logic                  [NumMshrs-1:0] mshr_window_i,
    // Staged notice of each parity past its wait limit
    input  logic                  [         1:0] notice_starving_i,
    input  logic                                 probe_seen_valid_i,
    // Only the line and the nack of a passing probe matter here, and the view's
    // valid already covers its parity check
    // verilator lint_off UNUSEDSIGNAL
    input  probe_seen_t                          probe_seen_i,
    // Victim recall of the L2, a cycle after its decision
    input  logic                                 recalled_valid_i,
    input  lnc_pkg::line_addr_t                  recalled_line_i,
    // Ring stop
    input  lnc_pkg::stop_view_t                  view_i,
    // verilator lint_on UNUSEDSIGNAL
    input  lnc_pkg::line_data_t                  view_data_i,
    output lnc_pkg::stop_cmd_t                   cmd_o,
    output logic                                 take_o,
    // Header of the probe inserted in the last cycle
    output lnc_pkg::slot_hdr_t                   insert_hdr_o,
    // Line returns to the send queue, and the node's inserts
    output logic                                 block_send_valid_o,
    input  logic                                 block_send_ready_i,
    output block_send_t                          block_send_o,
    output lnc_pkg::line_data_t                  block_send_data_o,
    input  logic                                 sent_valid_i,
    input  lnc_pkg::line_addr_t                  sent_line_i,
    // Settings and events; the window and filter settings belong to the snoop unit
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::rt_cfg_t                     rt_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    output lnc_pkg::node_events_t                events_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam int unsigned IndexWidth = MshrIndexWidth;
  localparam int unsigned LoopCycles = 3 * Cfg.num_frames;
  localparam int unsigned TimerWidth = Cfg.request_timer_width;
  localparam logic [TimerWidth-1:0] LostProbeCycles = TimerWidth'(LoopCycles + 2);
  localparam logic [TimerWidth-1:0] CoverCycles = TimerWidth'(LoopCycles + 1);
  localparam logic [RetryCountWidth-1:0] RetryMax = '1;

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [TimerWidth-1:0] timer_t;
  typedef logic [RetryCountWidth-1:0] retry_t;

  typedef enum logic [3:0] {
    StIdle     = 4'd0,
    StQueued   = 4'd1,
    StHeld     = 4'd2,
    StInFlight = 4'd3,
    StResponse = 4'd4,
    StWon      = 4'd5,
    StNotice   = 4'd6,
    StReady    = 4'd7,
    StFilling  = 4'd8,
    StLate     = 4'd9,
    StCover    = 4'd10
  } state_e;

  // MSHR registers
  state_e     [NumMshrs-1:0] state_q;
  line_addr_t [NumMshrs-1:0] line_q;
  msg_e       [NumMshrs-1:0] msg_q;
  logic       [NumMshrs-1:0] generation_q;
  logic       [NumMshrs-1:0] exclusive_q;
  logic       [NumMshrs-1:0] escalated_q;
  logic       [NumMshrs-1:0] stale_q;
  logic       [NumMshrs-1:0] acked_q;
  logic       [NumMshrs-1:0] error_q;
  logic       [NumMshrs-1:0] unknown_q;
  logic       [NumMshrs-1:0] issued_q;
  logic       [NumMshrs-1:0] has_data_q;
  logic       [NumMshrs-1:0] late_q;
  logic       [NumMshrs-1:0] cover_q;
  logic       [NumMshrs-1:0] cover_held_q;
  retry_t     [NumMshrs-1:0] retries_q;
  timer_t     [NumMshrs-1:0] timer_q;
  line_data_t [NumMshrs-1:0] data_q;
  msg_e       [NumMshrs-1:0] msg_now;

  // Slot classification
  logic                      view_probe;
  logic                      view_parity;
  logic                      view_block;
  logic                      slot_mine;

  assign view_probe  = view_i.valid && is_probe_kind(view_i.hdr.kind);
  assign view_parity = view_i.hdr.kind == SlotProbeOdd;
  assign view_block  = view_i.valid && view_i.hdr.kind == SlotBlock && view_i.hdr.valid;
  assign slot_mine   = view_i.hdr.reserved && view_i.hdr.reserved_for == StopId;

  // Tag of each MSHR: index with a generation bit on top
  function automatic tag_t mshr_tag(index_t index, logic generation);
    tag_t tag;
    tag = tag_t'(index);
    tag[TagWidth-1] = generation;
    return tag;
  endfunction

  // Probe issue
  logic [NumMshrs-1:0] queued;
  logic [NumMshrs-1:0] held;
  logic [NumMshrs-1:0] line_parity_bits;
  logic [NumMshrs-1:0] blocked;
  logic [NumMshrs-1:0] escalation_live;
  logic [NumMshrs-1:0] recalled_match_q;
  logic insert_fire;
  index_t insert_index;
  logic [NumMshrs-1:0] insert_select;
  logic use_held;
  logic starving_q;

  // Victim recall of the L2
  // The recalled line is compared with every MSHR's line into a register,
  // which keeps the compare off the issue pick. Every Upgrade therefore waits
  // in the cycle of a recall, and an Upgrade of the recalled line waits one
  // more, in which its message turns into ReadUnique.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      recalled_match_q <= '0;
    end else begin
      for (int i = 0; i < NumMshrs; i++) begin
        recalled_match_q[i] <= recalled_valid_i && state_q[i] inside {StQueued, StHeld} &&
            recalled_line_i == line_q[i];
      end
    end
  end

  // An Upgrade waits out the commit cycle of an invalidating probe to its
  // line, which may still turn it into a ReadUnique
  for (genvar i = 0; i < NumMshrs; i++) begin : g_issue_state
    assign queued[i] = state_q[i] == StQueued;
    assign held[i] = state_q[i] == StHeld;
    assign line_parity_bits[i] = line_q[i][0];
    assign blocked[i] = mshr_window_i[i] || (msg_now[i] == MsgUpgrade &&
        ((probe_seen_valid_i && probe_seen_i.line == line_q[i]) || recalled_valid_i ||
         recalled_match_q[i]));
    assign escalation_live[i] = escalated_q[i] && state_q[i] inside {StHeld, StInFlight, StResponse};
  end

  lnc_node_req_issue #(
      .Cfg   (Cfg),
      .StopId(StopId)
  ) u_issue (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .view_i            (view_i),
      .rt_cfg_i          (rt_cfg_i),
      .queued_i          (queued),
      .held_i            (held),
      .parity_i          (line_parity_bits),
      .blocked_i         (blocked),
      .escalation_live_i (escalation_live),
      .notice_starving_i (notice_starving_i),
      .insert_fire_o     (insert_fire),
      .insert_index_o    (insert_index),
      .insert_select_o   (insert_select),
      .insert_escalated_o(use_held),
      .starving_o        (starving_q)
  );

  slot_hdr_t insert_hdr;

  always_comb begin
    insert_hdr = '0;
    insert_hdr.valid = 1'b1;
    insert_hdr.msg = msg_now[insert_index];
    insert_hdr.line = line_q[insert_index];
    insert_hdr.source = StopId;
    insert_hdr.tag = mshr_tag(insert_index, generation_q[insert_index]);
    insert_hdr.escalated = use_held;
  end

  // Insert header, registered
  // The node's command register takes only the insert, and the header is
  // built again a cycle later from the MSHR that went out. That keeps the
  // probe pick off the select of the header's many bits. The MSHR's line,
  // generation and message stay as they were, because an Upgrade whose
  // message may still change is never inserted.
  index_t insert_index_q;
  logic   insert_escalated_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      insert_index_q     <= '0;
      insert_escalated_q <= 1'b0;
    end else if (insert_fire) begin
      insert_index_q     <= insert_index;
      insert_escalated_q <= use_held;
    end
  end

  always_comb begin
    insert_hdr_o = '0;
    insert_hdr_o.valid = 1'b1;
    insert_hdr_o.msg = msg_q[insert_index_q];
    insert_hdr_o.line = line_q[insert_index_q];
    insert_hdr_o.source = StopId;
    insert_hdr_o.tag = mshr_tag(insert_index_q, generation_q[insert_index_q]);
    insert_hdr_o.escalated = insert_escalated_q;
  end

  // Own probe coming back
  logic   return_fire;
  index_t return_index;
  logic   return_match;

  assign return_index = index_t'(view_i.hdr.tag);

  always_comb begin
    return_match = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (return_index == index_t'(i) && state_q[i] == StInFlight &&
          view_i.hdr.tag[TagWidth-1] == generation_q[i] && view_i.hdr.line == line_q[i]) begin
        return_match = 1'b1;
      end
    end
  end

  assign return_fire = view_probe && view_i.hdr.valid && view_i.hdr.source == StopId &&
      view_i.hdr.msg != MsgEvictNotice && return_match;

  // Response read three cycles after the return
  logic [2:0] resp_pending_q;
  index_t [2:0] resp_index_q;
  logic resp_read;
  index_t resp_index;
  probe_resp_t resp;
  logic resp_ack;
  logic resp_bad;

  assign resp_read = resp_pending_q[2];
  assign resp_index = resp_index_q[2];
  assign resp = view_i.hdr.resp;
  assign resp_bad = resp.ack == resp.nack;
  assign resp_ack = resp.ack && !resp.nack;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      resp_pending_q <= '0;
      resp_index_q   <= '0;
    end else begin
      resp_pending_q <= {resp_pending_q[1:0], return_fire};
      resp_index_q   <= {resp_index_q[1:0], return_index};
    end
  end

  // DataReply addressed to this stop
  logic   block_for_us;
  logic   block_seen_before;
  index_t block_index;
  logic   block_match;
  logic   block_early;
  logic   block_accept;
  logic   block_last_taker;
  logic   block_unknown;

  assign block_for_us = view_block && view_i.hdr.msg == MsgDataReply && view_i.hdr.dest == StopId;
  assign block_seen_before = view_i.hdr.update_home && view_i.hdr.requester_taken;
  assign block_index = index_t'(view_i.hdr.tag);
  assign block_last_taker = !view_i.hdr.update_home || view_i.hdr.home_taken;

  // The home answers for a line whose state it could not read with error
  // and keep_shared, and grants nothing
  assign block_unknown = view_i.hdr.error && view_i.hdr.keep_shared;

  always_comb begin
    block_match = 1'b0;
    block_early = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (block_index == index_t'(i) && view_i.hdr.tag[TagWidth-1] == generation_q[i] &&
          view_i.hdr.line == line_q[i]) begin
        block_match = state_q[i] inside {StWon, StLate};
        block_early = state_q[i] inside {StInFlight, StResponse} ||
            (late_q[i] && state_q[i] inside {StReady, StFilling});
      end
    end
  end

  assign block_accept = block_for_us && !block_seen_before && block_match;

  logic block_unmatched;

  assign block_unmatched = block_for_us && !block_seen_before && !block_match && !block_early;

  // An unmatched reply that the home still needs is only marked, so the
  // home keeps its copy of dirty data. A reply that comes early, or late
  // while its error fill is still with the L2, stays on the ring for
  // another loop.
  always_comb begin
    cmd_o = StopCmdIdle;
    take_o = 1'b0;
    cmd_o.insert_hdr = insert_hdr;
    cmd_o.insert = insert_fire;
    if (return_fire) cmd_o.remove = 1'b1;
    if (resp_read) begin
      cmd_o.resp_write = 1'b1;
      cmd_o.resp = RespNone;
    end
    if (block_accept || block_unmatched) begin
      if (block_last_taker) cmd_o.remove = 1'b1;
      else take_o = 1'b1;
    end
    cmd_o.starving = starving_q;
  end

  // Miss acceptance and merging
  // The L2 may turn an offered Upgrade into a ReadUnique late in the cycle.
  // Neither is a CleanLine or FlushLine, so the allocation never reads the
  // message, and the merge reads it only at the last gate.
  logic [NumMshrs-1:0] line_live;
  logic [NumMshrs-1:0] merge_shut;
  logic [NumMshrs-1:0] stale_shared;
  logic [NumMshrs-1:0] mergeable;
  logic [NumMshrs-1:0] free_select;
  logic any_live;
  logic any_mergeable;
  logic any_free;
  logic miss_maintenance;
  logic alloc_fire;
  logic merge_fire;

  assign miss_maintenance = miss_i.msg inside {MsgCleanLine, MsgFlushLine};

  // A miss accepted after an unnacked invalidating probe passed must not
  // share that read's fill, which may hold the data from before the write.
  // It waits for the MSHR to free and then goes out on its own. The terms
  // come from flops and meet the line compare only at the last gate.
  for (genvar i = 0; i < NumMshrs; i++) begin : g_merge_shut
    assign stale_shared[i] = stale_q[i] && !exclusive_q[i];
    assign merge_shut[i] = msg_now[i] inside {MsgCleanLine, MsgFlushLine} ||
        state_q[i] inside {StNotice, StFilling, StLate, StCover} || late_q[i] || stale_shared[i];
  end

  always_comb begin
    any_free = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      line_live[i] = miss_valid_i && state_q[i] != StIdle && line_q[i] == miss_i.line;
      mergeable[i] = line_live[i] && !merge_shut[i];
      free_select[i] = state_q[i] == StIdle && !any_free;
      if (state_q[i] == StIdle) any_free = 1'b1;
    end
    any_live = |line_live;
    any_mergeable = |mergeable && !miss_maintenance;
  end

  assign miss_ready_o = ready_i && (any_live ? any_mergeable : any_free);
  assign alloc_fire   = miss_valid_i && ready_i && any_free && !any_live;
  assign merge_fire   = miss_valid_i && miss_ready_o && any_live;

  // Message of the miss taken in the last cycle
  // The L2 settles a miss's message late in the cycle that offers it, so
  // the message is registered here and written into its MSHR a cycle after
  // the allocation or merge. Meanwhile msg_now shows it, from flops only.
  // The taken MSHR is kept as one flop per MSHR rather than an index,
  // because msg_now feeds the probe pick and an index decode there cost
  // the insert header its margin.
  logic [NumMshrs-1:0] taken_alloc_q;
  logic [NumMshrs-1:0] taken_merge_q;
  logic                taken_converted_q;
  msg_e                taken_msg_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_alloc_q     <= '0;
      taken_merge_q     <= '0;
      taken_converted_q <= 1'b0;
      taken_msg_q       <= MsgReadShared;
    end else begin
      for (int i = 0; i < NumMshrs; i++) begin
        taken_alloc_q[i] <= alloc_fire && free_select[i];
        taken_merge_q[i] <= merge_fire && mergeable[i];
      end
      taken_converted_q <= probe_seen_valid_i && !probe_seen_i.nacked &&
          probe_seen_i.line == miss_i.line;
      taken_msg_q <= miss_i.msg;
    end
  end

  // A merged ReadUnique turns a ReadShared that is not on the ring yet into
  // a ReadUnique
  msg_e taken_alloc_msg;

  assign taken_alloc_msg = (taken_msg_q == MsgUpgrade && taken_converted_q) ?
      MsgReadUnique : taken_msg_q;

  always_comb begin
    for (int i = 0; i < NumMshrs; i++) begin
      msg_now[i] = msg_q[i];
      if (taken_alloc_q[i]) begin
        msg_now[i] = taken_alloc_msg;
      end else if (taken_merge_q[i] && taken_msg_q == MsgReadUnique && msg_q[i] == MsgReadShared &&
                   state_q[i] inside {StQueued, StHeld}) begin
        msg_now[i] = MsgReadUnique;
      end
    end
  end

  // Fill offer
  logic [NumMshrs-1:0] ready_set;
  logic fill_fire;
  index_t fill_index;

  for (genvar i = 0; i < NumMshrs; i++) begin : g_ready_set
    assign ready_set[i] = state_q[i] == StReady;
  end

  lnc_node_req_fill #(
      .Cfg   (Cfg),
      .fill_t(fill_t)
  ) u_fill (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .ready_i        (ready_set),
      .line_i         (line_q),
      .msg_i          (msg_now),
      .exclusive_i    (exclusive_q),
      .error_i        (error_q),
      .has_data_i     (has_data_q),
      .stale_i        (stale_q),
      .data_i         (data_q),
      .fill_valid_o   (fill_valid_o),
      .fill_ready_i   (fill_ready_i),
      .fill_sleeping_i(fill_sleeping_i),
      .fill_o         (fill_o),
      .fill_fire_o    (fill_fire),
      .fill_index_o   (fill_index)
  );

  // Line returns
  logic [NumMshrs-1:0] notice_set;
  tag_t [NumMshrs-1:0] mshr_tags;
  logic notice_fire;
  index_t notice_index;

  for (genvar i = 0; i < NumMshrs; i++) begin : g_notice_set
    assign notice_set[i] = state_q[i] == StNotice;
    assign mshr_tags[i]  = mshr_tag(index_t'(i), generation_q[i]);
  end

  lnc_node_req_notice #(
      .Cfg         (Cfg),
      .StopId      (StopId),
      .block_send_t(block_send_t)
  ) u_notice (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .due_i             (notice_set),
      .line_i            (line_q),
      .tag_i             (mshr_tags),
      .error_i           (error_q),
      .data_i            (data_q),
      .block_send_valid_o(block_send_valid_o),
      .block_send_ready_i(block_send_ready_i),
      .block_send_o      (block_send_o),
      .block_send_data_o (block_send_data_o),
      .notice_fire_o     (notice_fire),
      .notice_index_o    (notice_index)
  );

  // Per-MSHR timers: lost probe while in flight, fill timeout while won
  logic [NumMshrs-1:0] probe_lost;
  logic [NumMshrs-1:0] fill_late;

  always_comb begin
    for (int i = 0; i < NumMshrs; i++) begin
      probe_lost[i] = state_q[i] == StInFlight && timer_q[i] >= LostProbeCycles &&
          !(return_fire && return_index == index_t'(i));
      fill_late[i] = state_q[i] == StWon && timer_q[i] >= rt_cfg_i.fill_timeout &&
          !(block_accept && block_index == index_t'(i));
    end
  end

  // Cover after a line return
  // An MSHR that sent its line back keeps nacking under rule 5 until the
  // message has left the node and one window has passed since it was last
  // seen, as the old owner's window of rule 4 would. The node's insert and
  // the message's pass are registered first, which only makes the cover a
  // cycle longer. An insert needs an empty slot, so the two never coincide.
  logic own_return_pass;
  logic restart_valid_q;
  line_addr_t restart_line_q;
  logic [NumMshrs-1:0] cover_restart;
  logic [NumMshrs-1:0] cover_done;

  assign own_return_pass = view_i.valid && view_i.hdr.valid && view_i.hdr.source == StopId &&
      view_i.hdr.msg inside {MsgWriteBack, MsgEvictNotice};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      restart_valid_q <= 1'b0;
    end else begin
      restart_valid_q <= sent_valid_i || own_return_pass;
    end
  end

  always_ff @(posedge clk_i) begin
    restart_line_q <= sent_valid_i ? sent_line_i : view_i.hdr.line;
  end

  for (genvar i = 0; i < NumMshrs; i++) begin : g_cover
    assign cover_restart[i] = cover_q[i] && restart_valid_q && restart_line_q == line_q[i];
    assign cover_done[i] = !cover_held_q[i] && !cover_restart[i] && timer_q[i] >= CoverCycles;
  end

  // MSHR state
  retry_t resp_retries;
  logic   resp_hold;
  logic   resp_wants_data;

  assign resp_retries = (retries_q[resp_index] == RetryMax) ? RetryMax :
      retries_q[resp_index] + 1'b1;
  assign resp_hold = escalated_q[resp_index] || resp_retries >= rt_cfg_i.retry_limit;
  assign resp_wants_data = resp.data_follows ||
      msg_now[resp_index] inside {MsgReadShared, MsgReadUnique};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q      <= {NumMshrs{StIdle}};
      line_q       <= '0;
      msg_q        <= {NumMshrs{MsgReadShared}};
      generation_q <= '0;
      exclusive_q  <= '0;
      escalated_q  <= '0;
      stale_q      <= '0;
      acked_q      <= '0;
      error_q      <= '0;
      unknown_q    <= '0;
      issued_q     <= '0;
      has_data_q   <= '0;
      late_q       <= '0;
      cover_q      <= '0;
      cover_held_q <= '0;
      retries_q    <= '0;
      timer_q      <= '0;
    end else begin
      for (int i = 0; i < NumMshrs; i++) begin
        if (timer_q[i] != '1) timer_q[i] <= timer_q[i] + 1'b1;
        msg_q[i] <= msg_now[i];

        // Copy lost before insertion, stale read fill
        if (probe_seen_valid_i && !probe_seen_i.nacked && probe_seen_i.line == line_q[i]) begin
          if (msg_now[i] == MsgUpgrade && state_q[i] inside {StQueued, StHeld}) begin
            msg_q[i] <= MsgReadUnique;
          end
          if (msg_now[i] == MsgReadShared &&
              state_q[i] inside {StInFlight, StResponse, StWon, StReady, StFilling}) begin
            stale_q[i] <= 1'b1;
          end
        end
        if (recalled_match_q[i] && msg_now[i] == MsgUpgrade && state_q[i] inside {StQueued, StHeld}) begin
          msg_q[i] <= MsgReadUnique;
        end

        if (return_fire && return_index == index_t'(i)) begin
          state_q[i] <= StResponse;
        end

        if (probe_lost[i]) begin
          if (escalated_q[i] || retries_q[i] + 1'b1 >= rt_cfg_i.retry_limit) begin
            state_q[i]     <= StHeld;
            escalated_q[i] <= 1'b1;
          end else begin
            state_q[i] <= StQueued;
          end
          if (retries_q[i] != RetryMax) retries_q[i] <= retries_q[i] + 1'b1;
          if (msg_now[i] == MsgUpgrade) msg_q[i] <= MsgReadUnique;
        end

        if (resp_read && resp_index == index_t'(i)) begin
          if (resp_ack) begin
            acked_q[i]     <= 1'b1;
            exclusive_q[i] <= resp.exclusive || msg_now[i] inside {MsgReadUnique, MsgUpgrade};
            timer_q[i]     <= '0;
            state_q[i]     <= resp_wants_data ? StWon : StReady;
          end else begin
            retries_q[i] <= resp_retries;
            if (msg_now[i] == MsgUpgrade) msg_q[i] <= MsgReadUnique;
            if (resp_hold) begin
              state_q[i]     <= StHeld;
              escalated_q[i] <= 1'b1;
            end else begin
              state_q[i] <= StQueued;
            end
          end
        end

        // A late reply goes back to the home with its data, unless it
        // granted nothing
        if (block_accept && block_index == index_t'(i)) begin
          has_data_q[i] <= 1'b1;
          error_q[i]    <= view_i.hdr.error;
          unknown_q[i]  <= block_unknown;
          if (state_q[i] == StLate) state_q[i] <= block_unknown ? StIdle : StNotice;
          else state_q[i] <= StReady;
        end

        // No ownership after an unknown-line reply
        // We clear the owner bits a cycle after the reply is taken, which
        // keeps them off the reply's decode. The snoop unit decides on a probe
        // two cycles after it passes, so a probe behind the reply already
        // finds the MSHR without ownership. The message turns into a
        // ReadOnce, which the snoop unit never counts as an owner.
        if (unknown_q[i]) begin
          exclusive_q[i] <= 1'b0;
          late_q[i]      <= 1'b0;
          if (state_q[i] != StIdle) msg_q[i] <= MsgReadOnce;
        end

        // A timed-out owner still holds the line, and its reply may still
        // carry the only current data, so it answers the core and waits
        if (fill_late[i]) begin
          error_q[i] <= 1'b1;
          late_q[i]  <= exclusive_q[i];
          state_q[i] <= StReady;
        end

        if (notice_fire && notice_index == index_t'(i)) begin
          cover_q[i]      <= 1'b1;
          cover_held_q[i] <= 1'b1;
          state_q[i]      <= StCover;
        end

        if (cover_restart[i]) begin
          cover_held_q[i] <= 1'b0;
          timer_q[i]      <= '0;
        end

        if (state_q[i] == StCover && cover_done[i]) begin
          state_q[i] <= StIdle;
        end

        // An owner whose fill failed returns the line only after the L2 has
        // dropped any older copy of it with the error fill. The home clears
        // cached on the notice and may then grant E to another node.
        if (fill_done_valid_i && fill_done_i.mshr == index_t'(i) && state_q[i] == StFilling) begin
          if (late_q[i]) state_q[i] <= StLate;
          else if (error_q[i] && exclusive_q[i]) state_q[i] <= StNotice;
          else state_q[i] <= StIdle;
        end

        // Allocation, insertion and the fill handshake come last, on top of
        // the other updates, because their selects settle late and the L2's
        // fill ready latest of all. They write an idle, a queued or held and
        // a ready MSHR, in which no other update of the same registers
        // applies, so the order changes nothing.
        if (alloc_fire && free_select[i]) begin
          state_q[i]      <= StQueued;
          line_q[i]       <= miss_i.line;
          generation_q[i] <= !generation_q[i];
          exclusive_q[i]  <= 1'b0;
          escalated_q[i]  <= 1'b0;
          stale_q[i]      <= 1'b0;
          acked_q[i]      <= 1'b0;
          error_q[i]      <= 1'b0;
          unknown_q[i]    <= 1'b0;
          issued_q[i]     <= 1'b0;
          has_data_q[i]   <= 1'b0;
          late_q[i]       <= 1'b0;
          cover_q[i]      <= 1'b0;
          cover_held_q[i] <= 1'b0;
          retries_q[i]    <= '0;
        end

        if (insert_fire && insert_select[i]) begin
          state_q[i]  <= StInFlight;
          timer_q[i]  <= '0;
          stale_q[i]  <= 1'b0;
          issued_q[i] <= 1'b1;
        end

        if (fill_fire && fill_index == index_t'(i)) begin
          state_q[i] <= StFilling;
        end
      end
    end
  end

  // Fill buffers load only when a reply is taken
  always_ff @(posedge clk_i) begin
    if (block_accept) data_q[block_index] <= view_data_i;
  end

  // MSHR view for the snoop unit
  always_comb begin
    for (int i = 0; i < NumMshrs; i++) begin
      mshr_view_o[i] = '0;
      mshr_view_o[i].valid = state_q[i] != StIdle;
      mshr_view_o[i].line = line_q[i];
      mshr_view_o[i].msg = msg_now[i];
      mshr_view_o[i].exclusive = exclusive_q[i];
      mshr_view_o[i].escalated = escalated_q[i];
      unique case (state_q[i])
        StQueued: mshr_view_o[i].phase = MshrQueued;
        StHeld: mshr_view_o[i].phase = MshrHeld;
        StInFlight, StResponse: mshr_view_o[i].phase = MshrInFlight;
        StWon, StNotice, StLate, StCover: mshr_view_o[i].phase = MshrWon;
        StReady, StFilling: mshr_view_o[i].phase = MshrFilling;
        default: mshr_view_o[i].phase = MshrIdle;
      endcase
    end
  end

  assign mshr_stale_o = stale_shared;

  // Events
  node_events_t events_d;
  logic done_fire;

  assign done_fire = fill_done_valid_i && state_q[fill_done_i.mshr] == StFilling;

  always_comb begin
    events_d = '0;
    events_d.nack_received = (resp_read && !resp_ack) || |probe_lost;
    events_d.bad_response = (resp_read && resp_bad) || |probe_lost;
    events_d.reissue = insert_fire && (issued_q & insert_select) != '0;
    events_d.done = done_fire;
    events_d.done_reissues = done_fire ? retries_q[fill_done_i.mshr] : '0;
    events_d.c2c_fill = block_accept && view_i.hdr.source < stop_id_t'(HomeStopBase) &&
        !late_q[block_index];
    events_d.fill_timeout = |fill_late;
    events_d.unmatched_block = block_unmatched;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) events_o <= '0;
    else events_o <= events_d;
  end

  // Assertions

  initial begin
    assert (NumMshrs >= 1 && NumMshrs <= MaxMshrs)
    else $fatal(1, "lnc_node_req: %0d MSHRs, at most %0d", NumMshrs, MaxMshrs);
    assert (IndexWidth < TagWidth)
    else $fatal(1, "lnc_node_req: no tag bit left for the generation");
  end

  // One probe per MSHR on the ring
  mshr_insert_from_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_fire |-> state_q[insert_index] inside {StQueued, StHeld})
  else $error("lnc_node_req: probe inserted for an MSHR already on the ring");

  // A held request goes out only in a slot reserved for this stop
  mshr_held_in_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_fire && state_q[insert_index] == StHeld |-> slot_mine && use_held)
  else $error("lnc_node_req: held request outside a reserved slot");

  // One escalated request of each parity on the ring or awaiting its answer
  for (genvar p = 0; p < 2; p++) begin : g_one_escalation
    logic [NumMshrs-1:0] escalated_out;

    for (genvar i = 0; i < NumMshrs; i++) begin : g_out
      assign escalated_out[i] = escalated_q[i] && line_q[i][0] == p[0] &&
          state_q[i] inside {StInFlight, StResponse};
    end

    mshr_one_escalation :
    assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(escalated_out) <= 1)
    else $error("lnc_node_req: two escalated requests of parity %0d out at once", p);

  end

  // Every returned probe has its response read exactly three cycles later
  mshr_resp_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_read |-> state_q[resp_index] == StResponse && view_probe &&
        view_parity == line_q[resp_index][0])
  else $error("lnc_node_req: response read without a returned probe");

  mshr_resp_follows_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    return_fire |-> ##3 resp_read && resp_index == $past(
      return_index, 3
  ))
  else $error("lnc_node_req: returned probe without its response read");

  // The L2 recalls no victim that an Upgrade on the ring still needs, and no
  // Upgrade of a recalled line leaves while its match is in flight
  for (genvar g = 0; g < NumMshrs; g++) begin : gen_recalled
    logic recalled;

    assign recalled = recalled_valid_i && recalled_line_i == line_q[g];

    mshr_recalled_not_sent :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      recalled && msg_now[g] == MsgUpgrade |-> !(state_q[g] inside {StInFlight, StResponse, StWon, StReady}))
    else $error("lnc_node_req: victim recall of line %h under a sent Upgrade", line_q[g]);

    mshr_recalled_converted :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      recalled && state_q[g] inside {StQueued, StHeld} |=> ##1 msg_now[g] != MsgUpgrade ||
        !(state_q[g] inside {StQueued, StHeld, StInFlight}))
    else $error("lnc_node_req: Upgrade of recalled line %h not turned into ReadUnique", line_q[g]);
  end

  mshr_upgrade_after_recall :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_fire && msg_now[insert_index] == MsgUpgrade |->
      !recalled_valid_i && !recalled_match_q[insert_index])
  else $error("lnc_node_req: Upgrade inserted while a victim recall of its line was matched");

  // No fill without an ack
  mshr_fill_acked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_o |-> acked_q[fill_index] && state_q[fill_index] == StReady)
  else $error("lnc_node_req: fill without an ack");

  mshr_block_acked :
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_accept |-> acked_q[block_index])
  else $error("lnc_node_req: reply taken without an ack");

  // The registered header is the one the pick chose
  mshr_insert_hdr_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_fire |=> insert_hdr_o == $past(
      insert_hdr
  ))
  else $error("lnc_node_req: registered insert header differs from the picked one");

  // MSHR count within bounds
  mshr_count_bound :
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> any_free)
  else $error("lnc_node_req: allocation with every MSHR busy");

  mshr_full_stalls :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !any_free && !any_live |-> !miss_ready_o)
  else $error("lnc_node_req: miss accepted with every MSHR busy");

  mshr_one_per_line :
  assert property (@(posedge clk_i) disable iff (!rst_ni) miss_valid_i |-> $countones(
      line_live
  ) <= 1)
  else $error("lnc_node_req: two MSHRs for one line");

  // Retry count frozen while held
  mshr_held_frozen :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    state_q[0] == StHeld |=> state_q[0] != StHeld || $stable(
      retries_q[0]
  ))
  else $error("lnc_node_req: retry count moved while held");

  for (genvar g = 1; g < NumMshrs; g++) begin : gen_frozen
    mshr_held_frozen_g :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[g] == StHeld |=> state_q[g] != StHeld || $stable(
        retries_q[g]
    ))
    else $error("lnc_node_req: retry count moved while held");
  end

  // Fill done only for a taken fill
  fill_done_expected :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_done_valid_i |-> state_q[fill_done_i.mshr] == StFilling)
  else $error("lnc_node_req: fill done for an MSHR that has no fill");

  // A late reply is waited for only by an owner, and a returned line is
  // covered until its message has left the node
  for (genvar g = 0; g < NumMshrs; g++) begin : gen_return
    mshr_late_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni) late_q[g] |-> exclusive_q[g])
    else $error("lnc_node_req: MSHR %0d waits for a late reply without owning the line", g);

    mshr_unknown_no_return :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      unknown_q[g] |-> !(state_q[g] inside {StNotice, StCover}))
    else $error("lnc_node_req: MSHR %0d returns a line that its reply did not grant", g);

    mshr_unknown_no_owner :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      unknown_q[g] && state_q[g] != StIdle |=> !exclusive_q[g] && !late_q[g] &&
        (state_q[g] == StIdle || msg_now[g] == MsgReadOnce))
    else $error("lnc_node_req: MSHR %0d still owns a line that its reply did not grant", g);

    mshr_cover_held :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      cover_held_q[g] && state_q[g] != StIdle |=> state_q[g] != StIdle)
    else $error("lnc_node_req: MSHR %0d freed before its line return left the node", g);
  end

  // The node inserts into empty slots only
  return_insert_apart :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(sent_valid_i && own_return_pass))
  else $error("lnc_node_req: insert reported in a slot that holds a message");

  mshr_late_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_fire |-> (mergeable & late_q) == '0)
  else $error("lnc_node_req: miss merged into a timed-out fill");

  mshr_stale_merge :
  assert property (@(posedge clk_i) disable iff (!rst_ni) merge_fire |-> (mergeable & stale_shared) == '0)
  else $error("lnc_node_req: miss merged into a stale Read-Only fill");

  miss_only_when_ready :
  assert property (@(posedge clk_i) disable iff (!rst_ni) miss_ready_o |-> ready_i)
  else $error("lnc_node_req: miss accepted before the ring is ready");

endmodule
