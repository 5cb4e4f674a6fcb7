// Snoop unit of a node. The even and odd halves each run the four-cycle
// probe pipeline on their own dual-tag bank and filter half, one cycle
// apart, so their commits never share a cycle. Each half offers its
// core-side command to the L2 the cycle after its commit, and the L2 takes
// it at once. Owner replies wait in a small in-order buffer until the L2
// returns their data, then leave through the block send channel. Only the
// node's inserts of ownership messages reach the halves' transfer windows.
module lnc_node_snoop #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter lnc_pkg::stop_id_t StopId = '0,
    parameter int unsigned ReplyEntries = Cfg.reply_entries,
    parameter type mshr_view_t = lnc_node_pkg::mshr_view_t,
    parameter type dir_update_t = lnc_node_pkg::dir_update_t,
    parameter type snoop_cmd_t = lnc_node_pkg::snoop_cmd_t,
    parameter type snoop_data_t = lnc_node_pkg::snoop_data_t,
    parameter type probe_seen_t = lnc_node_pkg::probe_seen_t,
    parameter type block_send_t = lnc_node_pkg::block_send_t,
    parameter type snoop_lock_t = lnc_node_pkg::snoop_lock_t,
    parameter type reservation_t = lnc_node_pkg::reservation_t,
    parameter type owed_t = lnc_node_pkg::owed_t,
    localparam int unsigned Mshrs = Cfg.num_mshrs
) (
    input  logic                              clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Only the filter enable is read here
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::rt_cfg_t                  rt_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // Cold start of the dual tags and the filter
    input  logic                              clear_i,
    output logic                              clear_busy_o,
    // Stop view and response write
    input  lnc_pkg::stop_view_t               view_i,
    // The snoop unit takes no data from the ring
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::line_data_t               view_data_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                              resp_write_o,
    output lnc_pkg::probe_resp_t              resp_o,
    // Request engine
    input  mshr_view_t            [Mshrs-1:0] mshr_view_i,
    output logic                              probe_seen_valid_o,
    output probe_seen_t                       probe_seen_o,
    output logic                              invalidation_valid_o,
    output lnc_pkg::line_addr_t               invalidation_line_o,
    output logic                  [Mshrs-1:0] mshr_window_o,
    input  logic                              miss_taken_i,
    input  lnc_pkg::line_addr_t               miss_line_i,
    // LR reservation
    input  reservation_t                      reservation_i,
    // L2
    output logic                              snoop_cmd_valid_o,
    // The L2 takes every command when offered, which an assertion checks
    // verilator lint_off UNUSEDSIGNAL
    input  logic                              snoop_cmd_ready_i,
    // verilator lint_on UNUSEDSIGNAL
    output snoop_cmd_t                        snoop_cmd_o,
    output snoop_lock_t           [      1:0] snoop_lock_o,
    input  logic                              reply_room_i,
    input  owed_t                             owed_i,
    input  logic                              snoop_data_valid_i,
    output logic                              snoop_data_ready_o,
    input  snoop_data_t                       snoop_data_i,
    input  logic                              dir_update_valid_i,
    output logic                              dir_update_ready_o,
    input  dir_update_t                       dir_update_i,
    // Node's block send queue and its insert report
    output logic                              block_send_valid_o,
    input  logic                              block_send_ready_i,
    output block_send_t                       block_send_o,
    output lnc_pkg::line_data_t               block_send_data_o,
    input  logic                              sent_valid_i,
    input  lnc_pkg::line_addr_t               sent_line_i,
    // Power manager and counters
    output logic                              windows_closed_o,
    output logic                              replies_idle_o,
    output lnc_pkg::node_events_t             events_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam int unsigned NumHalves = 2;
  // One more entry per half serves escalated probes only, which are never
  // nacked for lack of room
  localparam int unsigned ReplyDepth = ReplyEntries + NumHalves;
  localparam int unsigned ReplyCountWidth = $clog2(ReplyDepth + 1);

  typedef logic [ReplyCountWidth-1:0] reply_count_t;

  typedef struct packed {
    msg_e       msg;
    line_addr_t line;
    stop_id_t   dest;
    tag_t       tag;
    logic       update_home;
    logic       keep_shared;
  } reply_t;

  // Halves
  logic [NumHalves-1:0] clear_busy;
  logic [NumHalves-1:0] resp_write;
  probe_resp_t [NumHalves-1:0] resp;
  logic [NumHalves-1:0] reply_reserve;
  logic [NumHalves-1:0] reply_release;
  logic [NumHalves-1:0] reply_pending;
  logic [NumHalves-1:0] reply_room;
  logic [NumHalves-1:0] dir_update_valid;
  logic [NumHalves-1:0] dir_update_ready;
  logic [NumHalves-1:0] cmd_valid;
  snoop_cmd_t [NumHalves-1:0] cmd;
  logic [NumHalves-1:0] reply_push;
  reply_t [NumHalves-1:0] reply;
  logic [NumHalves-1:0] probe_seen_valid;
  probe_seen_t [NumHalves-1:0] probe_seen;
  logic [NumHalves-1:0] seen_nacked;
  logic [NumHalves-1:0] invalidation_valid;
  line_addr_t [NumHalves-1:0] invalidation_line;
  logic [NumHalves-1:0] windows_closed;
  logic [NumHalves-1:0][Mshrs:0] mshr_window;
  logic [NumHalves-1:0] lookup;
  logic [NumHalves-1:0] bank_read;
  logic [NumHalves-1:0] nack_sent;
  logic [NumHalves-1:0] resv_nack;
  logic [NumHalves-1:0] protocol_error;
  logic reply_free;
  logic reply_free_escalated;
  logic sent_owner;

  // The halves look up one more line beside the MSHRs: the miss that the
  // request engine takes in this cycle, as an entry without valid, so that a
  // new MSHR's registered window hold is right from its first cycle
  function automatic cfg_t lookup_cfg(cfg_t cfg);
    cfg_t wider;
    wider = cfg;
    wider.num_mshrs = cfg.num_mshrs + 1;
    return wider;
  endfunction

  localparam cfg_t LookupCfg = lookup_cfg(Cfg);

  mshr_view_t [Mshrs:0] lookup_view;

  always_comb begin
    lookup_view = '0;
    lookup_view[Mshrs-1:0] = mshr_view_i;
    lookup_view[Mshrs].line = miss_line_i;
  end

  for (genvar half = 0; half < NumHalves; half++) begin : g_halves
    // The L2 shows a command in reply_room_i from the cycle after it takes
    // it, so a decision also counts the other half's reply that is committing
    // or being offered in this cycle.
    assign reply_room[half] = reply_room_i && !reply_pending[1-half] &&
        !(cmd_valid[1-half] && cmd[1-half].need_data);

    assign dir_update_valid[half] = dir_update_valid_i && line_parity(
        dir_update_i.line
    ) == 1'(half);

    lnc_node_snoop_half #(
        .Cfg          (LookupCfg),
        .StopId       (StopId),
        .Parity       (1'(half)),
        .mshr_view_t  (mshr_view_t),
        .dir_update_t (dir_update_t),
        .snoop_cmd_t  (snoop_cmd_t),
        .probe_seen_t (probe_seen_t),
        .snoop_lock_t (snoop_lock_t),
        .reservation_t(reservation_t),
        .owed_t       (owed_t)
    ) u_half (
        .clk_i                 (clk_i),
        .rst_ni                (rst_ni),
        .clear_i               (clear_i),
        .clear_busy_o          (clear_busy[half]),
        .view_i                (view_i),
        .filter_enable_i       (rt_cfg_i.filter_enable),
        .resp_write_o          (resp_write[half]),
        .resp_o                (resp[half]),
        .mshr_view_i           (lookup_view),
        .reservation_i         (reservation_i),
        .owed_i                (owed_i),
        .reply_free_i          (reply_free),
        .reply_free_escalated_i(reply_free_escalated),
        .reply_room_i          (reply_room[half]),
        .reply_pending_o       (reply_pending[half]),
        .reply_reserve_o       (reply_reserve[half]),
        .reply_release_o       (reply_release[half]),
        .dir_update_valid_i    (dir_update_valid[half]),
        .dir_update_ready_o    (dir_update_ready[half]),
        .dir_update_i          (dir_update_i),
        .sent_valid_i          (sent_owner),
        .sent_line_i           (sent_line_i),
        .cmd_valid_o           (cmd_valid[half]),
        .cmd_o                 (cmd[half]),
        .lock_o                (snoop_lock_o[half]),
        .reply_push_o          (reply_push[half]),
        .reply_msg_o           (reply[half].msg),
        .reply_line_o          (reply[half].line),
        .reply_dest_o          (reply[half].dest),
        .reply_tag_o           (reply[half].tag),
        .reply_update_home_o   (reply[half].update_home),
        .reply_keep_shared_o   (reply[half].keep_shared),
        .probe_seen_valid_o    (probe_seen_valid[half]),
        .probe_seen_o          (probe_seen[half]),
        .seen_nacked_o         (seen_nacked[half]),
        .invalidation_valid_o  (invalidation_valid[half]),
        .invalidation_line_o   (invalidation_line[half]),
        .windows_closed_o      (windows_closed[half]),
        .mshr_window_o         (mshr_window[half]),
        .lookup_o              (lookup[half]),
        .bank_read_o           (bank_read[half]),
        .nack_sent_o           (nack_sent[half]),
        .resv_nack_o           (resv_nack[half]),
        .protocol_error_o      (protocol_error[half])
    );
  end

  assign clear_busy_o = |clear_busy;
  assign dir_update_ready_o = dir_update_ready[line_parity(dir_update_i.line)];
  assign windows_closed_o = &windows_closed;

  // Window hold, registered
  // The request engine reads it in the next cycle. A window opens at a commit
  // or a hand-over several cycles before a miss of its line can reach an
  // MSHR, and a miss taken now is looked up now for the free MSHR that it
  // will occupy, so the register never lets a request through a window.
  logic [Mshrs-1:0] mshr_window_q;
  logic [Mshrs-1:0] mshr_free;
  logic miss_window;

  for (genvar index = 0; index < Mshrs; index++) begin : g_mshr_free
    assign mshr_free[index] = !mshr_view_i[index].valid;
  end

  assign miss_window = miss_taken_i && (mshr_window[0][Mshrs] || mshr_window[1][Mshrs]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mshr_window_q <= '0;
    end else begin
      mshr_window_q <= mshr_window[0][Mshrs-1:0] | mshr_window[1][Mshrs-1:0] |
          (miss_window ? mshr_free : '0);
    end
  end

  assign mshr_window_o = mshr_window_q;

  // Commits of the two halves never share a cycle, so outputs are merged by OR
  logic commit_odd;
  logic commit_even;

  assign commit_odd = resp_write[1] || reply_push[1];
  assign commit_even = resp_write[0] || reply_push[0];
  assign resp_write_o = |resp_write;
  assign resp_o = resp_write[1] ? resp[1] : resp[0];

  // Upgrade hold and probe seen for the commit cycle, each from one register
  // for both halves. Only the nacked bit is left to the committing half.
  logic invalidation_valid_q;
  line_addr_t invalidation_line_q;
  logic seen_valid_q;
  logic seen_odd_q;
  probe_seen_t seen_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q <= 1'b0;
      seen_odd_q   <= 1'b0;
    end else begin
      seen_valid_q <= |probe_seen_valid;
      seen_odd_q   <= probe_seen_valid[1];
    end
  end

  always_ff @(posedge clk_i) begin
    if (|probe_seen_valid) seen_q <= probe_seen_valid[1] ? probe_seen[1] : probe_seen[0];
  end

  assign probe_seen_valid_o = seen_valid_q;
  always_comb begin
    probe_seen_o = seen_q;
    probe_seen_o.nacked = seen_nacked[seen_odd_q];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      invalidation_valid_q <= 1'b0;
    end else begin
      invalidation_valid_q <= |invalidation_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (|probe_seen_valid) begin
      invalidation_line_q <= probe_seen_valid[1] ? invalidation_line[1] : invalidation_line[0];
    end
  end

  assign invalidation_valid_o = invalidation_valid_q;
  assign invalidation_line_o = invalidation_line_q;

  // Core-side commands, at most one a cycle
  assign snoop_cmd_valid_o = |cmd_valid;
  assign snoop_cmd_o = cmd_valid[1] ? cmd[1] : cmd[0];

  // Room is checked by assertion only
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(ReplyDepth+1)-1:0] reply_count;
  // verilator lint_on UNUSEDSIGNAL

  // Reply buffer: an entry is reserved at the decision and pushed at the commit
  reply_count_t reply_used;
  logic reply_free_q;
  logic reply_free_escalated_q;
  logic reply_in;
  logic reply_in_ready;
  logic reply_out_valid;
  logic reply_out;
  reply_t reply_head;

  assign reply_in = |reply_push;

  lnc_fifo #(
      .Depth (ReplyDepth),
      .data_t(reply_t)
  ) u_reply_fifo (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (reply_in),
      .in_ready_o (reply_in_ready),
      .in_data_i  (reply_push[1] ? reply[1] : reply[0]),
      .out_valid_o(reply_out_valid),
      .out_ready_i(reply_out),
      .out_data_o (reply_head),
      .count_o    (reply_count)
  );

  assign block_send_valid_o = reply_out_valid && snoop_data_valid_i;
  assign snoop_data_ready_o = reply_out_valid && block_send_ready_i;
  assign reply_out = block_send_valid_o && block_send_ready_i;

  // Reservation count and its room flags for the next decision
  // A reservation is counted from the committing half's pending bit, a cycle
  // after its decision, because the decision settles too late in its cycle
  // to feed the count. The flags are registered for both values of that bit
  // and picked by it, so the next decision still sees its own room.
  reply_count_t reply_settled_q;
  reply_count_t reply_settled;
  logic reply_taken;
  logic reply_free_taken_q;
  logic reply_free_escalated_taken_q;

  assign reply_taken = |reply_pending;
  assign reply_used = reply_settled_q + reply_count_t'(reply_taken);
  assign reply_settled = reply_used - reply_count_t'(|reply_release) - reply_count_t'(reply_out);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reply_settled_q <= '0;
      reply_free_q <= ReplyEntries != 0;
      reply_free_escalated_q <= 1'b1;
      reply_free_taken_q <= ReplyEntries > 1;
      reply_free_escalated_taken_q <= ReplyDepth > 1;
    end else begin
      reply_settled_q <= reply_settled;
      reply_free_q <= reply_settled < reply_count_t'(ReplyEntries);
      reply_free_escalated_q <= reply_settled < reply_count_t'(ReplyDepth);
      reply_free_taken_q <= 32'(reply_settled) + 1 < ReplyEntries;
      reply_free_escalated_taken_q <= 32'(reply_settled) + 1 < ReplyDepth;
    end
  end

  assign reply_free = reply_taken ? reply_free_taken_q : reply_free_q;

  // No reply decided and not yet handed to the send queue
  assign replies_idle_o = reply_used == '0;
  assign reply_free_escalated = reply_taken ? reply_free_escalated_taken_q : reply_free_escalated_q;

  // Block header
  // An owner that gives a clean line up still sends a write-back rather than
  // a notice. Replies leave in command order, and a notice at the head would
  // hold every block reply behind it until a probe slot came free, which the
  // block-slot grant does not bound.
  always_comb begin
    block_send_o = '0;
    block_send_o.hdr.kind = SlotBlock;
    block_send_o.hdr.valid = 1'b1;
    block_send_o.hdr.line = reply_head.line;
    block_send_o.hdr.source = StopId;
    block_send_o.hdr.dirty = snoop_data_i.dirty;
    if (reply_head.msg == MsgDataReply) begin
      block_send_o.hdr.msg = MsgDataReply;
      block_send_o.hdr.tag = reply_head.tag;
      block_send_o.hdr.dest = reply_head.dest;
      block_send_o.hdr.update_home = reply_head.update_home;
    end else begin
      block_send_o.hdr.msg = MsgWriteBack;
      block_send_o.hdr.keep_shared = reply_head.keep_shared;
    end
  end

  assign block_send_data_o = snoop_data_i.data;

  // Replies that carry no ownership
  // The node reports every insert by line only. A data reply without
  // update_home (ReadOnce, ReadUnique) must not restart or release the
  // line's window, so we remember the one we handed over and skip its
  // insert. The node stages one block at a time, so the next insert of that
  // line is this reply or, if a notice of the line overtakes it, an earlier
  // ownership message, which only makes the window longer.
  logic plain_valid_q;
  line_addr_t plain_line_q;
  logic plain_out;
  logic plain_sent;

  assign plain_out = reply_out && block_send_o.hdr.msg == MsgDataReply &&
      !block_send_o.hdr.update_home;
  assign plain_sent = sent_valid_i && plain_valid_q && sent_line_i == plain_line_q;
  assign sent_owner = sent_valid_i && !plain_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      plain_valid_q <= 1'b0;
    end else if (plain_out) begin
      plain_valid_q <= 1'b1;
    end else if (plain_sent) begin
      plain_valid_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (plain_out) plain_line_q <= reply_head.line;
  end

  // Events
  always_comb begin
    events_o = '0;
    events_o.probe_seen = |lookup;
    events_o.bank_read = |bank_read;
    events_o.nack_sent = |nack_sent;
    events_o.resv_nack = |resv_nack;
    events_o.bad_response = |protocol_error;
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (cfg_valid(Cfg))
    else $fatal(1, "lnc_node_snoop: invalid configuration");
    assert (Mshrs <= MaxMshrs)
    else $fatal(1, "lnc_node_snoop: more MSHRs than the view carries");
  end

  // The halves commit in different cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      resp_write
  ) && $onehot0(
      cmd_valid
  ) && $onehot0(
      resv_nack
  ) && $onehot0(
      reply_push
  ) && $onehot0(
      probe_seen_valid
  ) && $onehot0(
      reply_reserve
  ) && $onehot0(
      reply_release
  ) && !(commit_odd && commit_even))
  else $error("lnc_node_snoop: both halves commit in one cycle");

  // The L2 takes every command in the cycle it is offered, so no command
  // ever waits behind the pipeline
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_cmd_valid_o |-> snoop_cmd_ready_i)
  else
    $error(
        "lnc_node_snoop: L2 not ready for snoop command %s of line %h",
        snoop_cmd_o.action.name(),
        snoop_cmd_o.line
    );

  // The reply buffer and its reservations never overflow
  assert property (@(posedge clk_i) disable iff (!rst_ni) reply_in |-> reply_in_ready)
  else $error("lnc_node_snoop: reply buffer full at a commit");
  assert property (@(posedge clk_i) disable iff (!rst_ni) reply_used <= reply_count_t'(ReplyDepth))
  else $error("lnc_node_snoop: reply buffer over-reserved");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reply_free == (reply_used < reply_count_t'(ReplyEntries)) &&
                   reply_free_escalated == (reply_used < reply_count_t'(ReplyDepth)))
  else $error("lnc_node_snoop: reply room flags disagree with the count");

  // Reply data arrives in command order
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snoop_data_valid_i && reply_out_valid |-> snoop_data_i.line == reply_head.line)
  else
    $error(
        "lnc_node_snoop: reply data for line %h, expected %h", snoop_data_i.line, reply_head.line
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_data_valid_i |-> reply_out_valid)
  else $error("lnc_node_snoop: reply data without a waiting reply");

  // The node takes a new block only once the last one is inserted
  assert property (@(posedge clk_i) disable iff (!rst_ni) plain_out |-> !plain_valid_q)
  else
    $error(
        "lnc_node_snoop: reply for line %h handed over before the last one left", reply_head.line
    );

  // Handshakes hold their payload
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   block_send_valid_o && !block_send_ready_i |=> block_send_valid_o &&
                   $stable(
      block_send_o
  ))
  else $error("lnc_node_snoop: block send withdrawn");
  // Each half locks lines of its own parity only
  for (genvar half = 0; half < NumHalves; half++) begin : g_lock_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     snoop_lock_o[half].valid |-> line_parity(
        snoop_lock_o[half].line
    ) == 1'(half))
    else $error("lnc_node_snoop: lock of line %h in half %0d", snoop_lock_o[half].line, half);
  end

  // The registered window hold is never a cycle late for an MSHR that could
  // go out. A window opens at a commit or a hand-over, several cycles before
  // a miss of its line can reach an MSHR, and a miss taken in a cycle is
  // looked up in that cycle.
  for (genvar index = 0; index < Mshrs; index++) begin : g_hold_checks
    window_hold_in_time :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     mshr_view_i[index].valid &&
                     mshr_view_i[index].phase inside {MshrQueued, MshrHeld} &&
                     (mshr_window[0][index] || mshr_window[1][index]) |-> mshr_window_q[index])
    else
      $error(
          "lnc_node_snoop: MSHR %0d of line %h not held in the first cycle of its window",
          index,
          mshr_view_i[index].line
      );
  end
`endif

endmodule
