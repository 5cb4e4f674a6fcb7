// Node agent of one ring stop. It joins the L2, the request engine and the
// snoop unit, and builds the one stop command of each cycle from the request
// engine's command, the snoop unit's response write and the send queue. The
// stop shows the slot on its incoming link, and the command for that slot
// leaves from a register in the next cycle, when the slot is in the stop's
// first register. Blocks and notices are staged in one block register and
// one notice register per parity, and each waits there for an empty slot.
module lnc_node #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter lnc_pkg::stop_id_t StopId = '0,
    parameter type core_req_t = lnc_pkg::core_req_t,
    parameter type core_rsp_t = lnc_pkg::core_rsp_t
) (
    input  logic                        clk_i,
    // Assertions sample the reset in disable iff, and the core port is gated by it
    // verilator lint_off SYNCASYNCNET
    input  logic                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  core_req_t                   core_req_i,
    output core_rsp_t                   core_rsp_o,
    input  lnc_pkg::stop_view_t         view_i,
    input  lnc_pkg::line_data_t         view_data_i,
    output lnc_pkg::stop_cmd_t          cmd_o,
    output lnc_pkg::line_data_t         insert_data_o,
    output logic                        take_o,
    input  logic                        ready_i,
    input  lnc_pkg::rt_cfg_t            rt_cfg_i,
    // Only drain, flush and cold_init are read here
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::node_power_ctrl_t   power_i,
    // verilator lint_on UNUSEDSIGNAL
    output lnc_pkg::node_power_status_t power_o,
    output lnc_pkg::node_events_t       events_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam int unsigned Mshrs = Cfg.num_mshrs;
  localparam int unsigned LoopCycles = ring_stages(Cfg);
  localparam int unsigned LoopCycleWidth = $clog2(LoopCycles);
  localparam int unsigned LoopCountWidth = RetryCountWidth + 1;
  localparam int unsigned NumSources = 3;
  localparam int unsigned SourceSnoop = 0;
  localparam int unsigned SourceL2 = 1;
  localparam int unsigned SourceRequest = 2;

  // Core port, closed until the ring and the homes are ready
  core_req_t l2_core_req;
  core_rsp_t l2_core_rsp;
  logic port_open;

  assign port_open = ready_i && rst_ni;

  always_comb begin
    l2_core_req = core_req_i;
    l2_core_req.req_valid = core_req_i.req_valid && ready_i;
    l2_core_req.rel_valid = core_req_i.rel_valid && ready_i;
    core_rsp_o = l2_core_rsp;
    core_rsp_o.req_ready = l2_core_rsp.req_ready && port_open;
    core_rsp_o.rel_ready = l2_core_rsp.rel_ready && port_open;
  end

  // Hand-over cycles follow the bank-read cycle of each half
  logic [1:0] handover_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      handover_q <= '0;
    end else begin
      handover_q[0] <= view_i.valid && view_i.hdr.kind == SlotProbeEven;
      handover_q[1] <= view_i.valid && view_i.hdr.kind == SlotProbeOdd;
    end
  end

  // Miss and fill
  logic miss_valid;
  logic miss_ready;
  miss_req_t miss;
  logic fill_valid;
  logic fill_ready;
  logic fill_sleeping;
  fill_t fill;
  logic fill_done_valid;
  fill_done_t fill_done;

  // Snoop side
  mshr_view_t [Mshrs-1:0] mshr_view;
  logic probe_seen_valid;
  probe_seen_t probe_seen;
  logic snoop_cmd_valid;
  logic snoop_cmd_ready;
  snoop_cmd_t snoop_cmd;
  logic snoop_data_valid;
  logic snoop_data_ready;
  snoop_data_t snoop_data;
  logic dir_update_valid;
  logic dir_update_ready;
  dir_update_t dir_update;
  logic snoop_resp_write;
  probe_resp_t snoop_resp;

  // Send sources
  logic [NumSources-1:0] source_valid;
  logic [NumSources-1:0] source_ready;
  block_send_t [NumSources-1:0] source_item;
  line_data_t [NumSources-1:0] source_data;

  // Inserts reported to the snoop unit's transfer windows
  logic sent_valid;
  line_addr_t sent_line;

  // Unit events
  node_events_t request_events;
  node_events_t snoop_events;

  // Request engine command
  stop_cmd_t request_cmd;
  logic request_take;
  slot_hdr_t request_hdr;

  // Staged notices past their wait limit, which the reserved slots serve
  logic [1:0] notice_starving_q;

  // Cold start: one tag walk per request, since a held clear restarts the walk
  logic cold_q;
  logic cold_start;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cold_q <= 1'b0;
    end else begin
      cold_q <= power_i.cold_init;
    end
  end

  assign cold_start = power_i.cold_init && !cold_q;

  // Power hooks
  logic l2_idle;
  logic l2_flushed;
  logic l2_cold_done;
  logic [Mshrs-1:0] mshr_stale;
  logic [Mshrs-1:0] mshr_window;
  logic snoop_clear_busy;
  logic windows_closed;
  logic replies_idle;

  // Snoop lock, reply room and reservation
  snoop_lock_t [1:0] snoop_lock;
  logic reply_room;
  owed_t owed;
  reservation_t reservation;
  logic amo_done;
  logic sc_success;
  logic sc_failure;

  // Victim recalls of the L2
  logic recalled_valid;
  line_addr_t recalled_line;

  // The request engine alone reads the invalidation hold
  // verilator lint_off UNUSEDSIGNAL
  logic invalidation_valid;
  line_addr_t invalidation_line;
  // verilator lint_on UNUSEDSIGNAL

  lnc_l2 #(
      .Cfg       (Cfg),
      .StopId    (StopId),
      .core_req_t(core_req_t),
      .core_rsp_t(core_rsp_t)
  ) u_l2 (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_req_i        (l2_core_req),
      .core_rsp_o        (l2_core_rsp),
      .miss_valid_o      (miss_valid),
      .miss_ready_i      (miss_ready),
      .miss_o            (miss),
      .fill_valid_i      (fill_valid),
      .fill_ready_o      (fill_ready),
      .fill_sleeping_o   (fill_sleeping),
      .fill_i            (fill),
      .mshr_stale_i      (mshr_stale),
      .fill_done_valid_o (fill_done_valid),
      .fill_done_o       (fill_done),
      .recalled_valid_o  (recalled_valid),
      .recalled_line_o   (recalled_line),
      .probe_seen_valid_i(probe_seen_valid),
      .probe_seen_i      (probe_seen),
      .snoop_cmd_valid_i (snoop_cmd_valid),
      .snoop_cmd_ready_o (snoop_cmd_ready),
      .snoop_cmd_i       (snoop_cmd),
      .snoop_lock_i      (snoop_lock),
      .reply_room_o      (reply_room),
      .owed_o            (owed),
      .snoop_data_valid_o(snoop_data_valid),
      .snoop_data_ready_i(snoop_data_ready),
      .snoop_data_o      (snoop_data),
      .dir_update_valid_o(dir_update_valid),
      .dir_update_ready_i(dir_update_ready),
      .dir_update_o      (dir_update),
      .handover_i        (handover_q),
      .block_send_valid_o(source_valid[SourceL2]),
      .block_send_ready_i(source_ready[SourceL2]),
      .block_send_o      (source_item[SourceL2]),
      .block_send_data_o (source_data[SourceL2]),
      .reservation_o     (reservation),
      .amo_done_o        (amo_done),
      .sc_success_o      (sc_success),
      .sc_failure_o      (sc_failure),
      .rt_cfg_i          (rt_cfg_i),
      .power_i           (power_i),
      .flushed_o         (l2_flushed),
      .cold_done_o       (l2_cold_done),
      .idle_o            (l2_idle)
  );

  // Transfer windows per MSHR hold requests back
  lnc_node_req #(
      .Cfg   (Cfg),
      .StopId(StopId)
  ) u_request (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .ready_i           (ready_i),
      .miss_valid_i      (miss_valid),
      .miss_ready_o      (miss_ready),
      .miss_i            (miss),
      .fill_valid_o      (fill_valid),
      .fill_ready_i      (fill_ready),
      .fill_sleeping_i   (fill_sleeping),
      .fill_o            (fill),
      .fill_done_valid_i (fill_done_valid),
      .fill_done_i       (fill_done),
      .mshr_view_o       (mshr_view),
      .mshr_stale_o      (mshr_stale),
      .mshr_window_i     (mshr_window),
      .notice_starving_i (notice_starving_q),
      .probe_seen_valid_i(probe_seen_valid),
      .probe_seen_i      (probe_seen),
      .recalled_valid_i  (recalled_valid),
      .recalled_line_i   (recalled_line),
      .view_i            (view_i),
      .view_data_i       (view_data_i),
      .cmd_o             (request_cmd),
      .take_o            (request_take),
      .insert_hdr_o      (request_hdr),
      .block_send_valid_o(source_valid[SourceRequest]),
      .block_send_ready_i(source_ready[SourceRequest]),
      .block_send_o      (source_item[SourceRequest]),
      .block_send_data_o (source_data[SourceRequest]),
      .sent_valid_i      (sent_valid),
      .sent_line_i       (sent_line),
      .rt_cfg_i          (rt_cfg_i),
      .events_o          (request_events)
  );

  lnc_node_snoop #(
      .Cfg   (Cfg),
      .StopId(StopId)
  ) u_snoop (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .rt_cfg_i            (rt_cfg_i),
      .clear_i             (cold_start),
      .clear_busy_o        (snoop_clear_busy),
      .view_i              (view_i),
      .view_data_i         (view_data_i),
      .resp_write_o        (snoop_resp_write),
      .resp_o              (snoop_resp),
      .mshr_view_i         (mshr_view),
      .mshr_window_o       (mshr_window),
      .miss_taken_i        (miss_valid && miss_ready),
      .miss_line_i         (miss.line),
      .probe_seen_valid_o  (probe_seen_valid),
      .probe_seen_o        (probe_seen),
      .invalidation_valid_o(invalidation_valid),
      .invalidation_line_o (invalidation_line),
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
      .block_send_valid_o  (source_valid[SourceSnoop]),
      .block_send_ready_i  (source_ready[SourceSnoop]),
      .block_send_o        (source_item[SourceSnoop]),
      .block_send_data_o   (source_data[SourceSnoop]),
      .sent_valid_i        (sent_valid),
      .sent_line_i         (sent_line),
      .windows_closed_o    (windows_closed),
      .replies_idle_o      (replies_idle),
      .events_o            (snoop_events)
  );

  // Staging registers of the send queue
  logic block_valid_q;
  slot_hdr_t block_hdr_q;
  line_data_t block_data_q;
  logic [1:0] notice_valid_q;
  slot_hdr_t [1:0] notice_hdr_q;

  // Source arbitration into free staging registers
  logic [NumSources-1:0] source_notice;
  logic [NumSources-1:0] source_request;
  logic [NumSources-1:0] source_grant;
  logic grant_valid;
  logic block_stage_free;
  logic [1:0] notice_stage_free;
  logic stage_load;
  slot_hdr_t load_hdr;

  // The snoop unit sends its owner replies as blocks only, so its reply
  // buffer never reaches the notice registers
  for (genvar source = 0; source < NumSources; source++) begin : g_sources
    assign source_notice[source] = source != SourceSnoop &&
        source_item[source].hdr.msg == MsgEvictNotice;
    assign source_request[source] = source_valid[source] && (source_notice[source] ?
        !notice_valid_q[line_parity(
        source_item[source].hdr.line
    )] : !block_valid_q);
  end

  // The grant index is not needed beside the one-hot grant
  // verilator lint_off PINCONNECTEMPTY
  lnc_rr_arbiter #(
      .NumRequesters(NumSources)
  ) u_source_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (source_request),
      .grant_o      (source_grant),
      .grant_index_o(),
      .valid_o      (grant_valid),
      .ready_i      (1'b1)
  );
  // verilator lint_on PINCONNECTEMPTY

  // The grant is one-hot, so the load is an AND-OR of the sources
  line_data_t load_data;
  slot_hdr_t notice_load_hdr;
  logic notice_load;

  always_comb begin
    load_hdr = '0;
    load_data = '0;
    notice_load_hdr = '0;
    for (int source = 0; source < NumSources; source++) begin
      if (source_grant[source]) begin
        load_hdr  = load_hdr | source_item[source].hdr;
        load_data = load_data | source_data[source];
      end
      if (source != SourceSnoop && source_grant[source]) begin
        notice_load_hdr = notice_load_hdr | source_item[source].hdr;
      end
    end
  end

  assign notice_load  = |(source_grant & source_notice);

  assign source_ready = source_grant;
  assign stage_load   = grant_valid;

  // Slot checks for the queue's inserts
  logic slot_free;
  logic block_insert;
  logic notice_insert;
  logic notice_parity;
  logic view_probe;

  assign view_probe = is_probe_kind(view_i.hdr.kind);
  assign notice_parity = view_i.hdr.kind == SlotProbeOdd;
  assign slot_free = view_i.valid && !view_i.hdr.valid &&
      (!view_i.hdr.reserved || view_i.hdr.reserved_for == StopId);
  assign block_insert = slot_free && view_i.hdr.kind == SlotBlock && block_valid_q;
  assign notice_insert = slot_free && view_probe && notice_valid_q[notice_parity] &&
      !request_cmd.insert;

  assign block_stage_free = !block_valid_q;
  assign notice_stage_free = ~notice_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_valid_q  <= 1'b0;
      notice_valid_q <= '0;
    end else begin
      if (block_insert) block_valid_q <= 1'b0;
      if (notice_insert) notice_valid_q[notice_parity] <= 1'b0;
      if (stage_load) begin
        if (notice_load) begin
          notice_valid_q[line_parity(notice_load_hdr.line)] <= 1'b1;
        end else begin
          block_valid_q <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (stage_load) begin
      if (notice_load) begin
        notice_hdr_q[line_parity(notice_load_hdr.line)] <= notice_load_hdr;
      end else begin
        block_hdr_q  <= load_hdr;
        block_data_q <= load_data;
      end
    end
  end

  assign sent_valid = block_insert || notice_insert;
  assign sent_line  = block_insert ? block_hdr_q.line : notice_hdr_q[notice_parity].line;

  // Wait for a slot
  // A notice asks for the probe grant after the retry limit in loops, the
  // staged block asks for the block grant after one loop. Each parity's
  // notice is counted on its own, so one insert does not restart the other.
  logic [1:0][LoopCycleWidth-1:0] wait_cycles_q;
  logic [1:0][LoopCountWidth-1:0] wait_loops_q;
  logic [LoopCycleWidth-1:0] block_wait_q;
  logic block_starving_q;

  for (genvar parity = 0; parity < 2; parity++) begin : g_notice_wait
    logic sent;

    assign sent = notice_insert && notice_parity == 1'(parity);

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        wait_cycles_q[parity]     <= '0;
        wait_loops_q[parity]      <= '0;
        notice_starving_q[parity] <= 1'b0;
      end else if (sent || !notice_valid_q[parity]) begin
        wait_cycles_q[parity]     <= '0;
        wait_loops_q[parity]      <= '0;
        notice_starving_q[parity] <= 1'b0;
      end else begin
        if (wait_cycles_q[parity] == LoopCycleWidth'(LoopCycles - 1)) begin
          wait_cycles_q[parity] <= '0;
          if (wait_loops_q[parity] != '1) wait_loops_q[parity] <= wait_loops_q[parity] + 1'b1;
        end else begin
          wait_cycles_q[parity] <= wait_cycles_q[parity] + 1'b1;
        end
        if (wait_loops_q[parity] > LoopCountWidth'(rt_cfg_i.retry_limit)) begin
          notice_starving_q[parity] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_wait_q     <= '0;
      block_starving_q <= 1'b0;
    end else if (block_insert || !block_valid_q) begin
      block_wait_q     <= '0;
      block_starving_q <= 1'b0;
    end else if (block_wait_q == LoopCycleWidth'(LoopCycles - 1)) begin
      block_starving_q <= 1'b1;
    end else begin
      block_wait_q <= block_wait_q + 1'b1;
    end
  end

  // Stop command, registered
  // The request engine's insert settles late, so no header goes into the
  // command register. The engine gives its own header a cycle later from its
  // MSHR registers, and a staged header is picked after the register. A
  // staging register takes nothing new until the cycle after its insert, so
  // it still holds the header and the block's data when the registered
  // command reaches the stop.
  stop_cmd_t cmd_d;
  stop_cmd_t cmd_q;
  logic take_q;
  logic block_sent_q;
  logic [1:0] notice_sent_q;

  always_comb begin
    cmd_d = request_cmd;
    cmd_d.insert_hdr = '0;
    cmd_d.starving = request_cmd.starving || notice_starving_q != '0;
    cmd_d.block_starving = block_starving_q;
    if (snoop_resp_write) begin
      cmd_d.resp_write = 1'b1;
      cmd_d.resp = snoop_resp;
    end
    if (block_insert || notice_insert) begin
      cmd_d.insert = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_q <= StopCmdIdle;
      take_q <= 1'b0;
      block_sent_q <= 1'b0;
      notice_sent_q <= '0;
    end else begin
      cmd_q <= cmd_d;
      take_q <= request_take;
      block_sent_q <= block_insert;
      notice_sent_q[0] <= notice_insert && !notice_parity;
      notice_sent_q[1] <= notice_insert && notice_parity;
    end
  end

  always_comb begin
    cmd_o = cmd_q;
    cmd_o.insert_hdr = request_hdr;
    if (block_sent_q) begin
      cmd_o.insert_hdr = block_hdr_q;
    end else if (notice_sent_q[0]) begin
      cmd_o.insert_hdr = notice_hdr_q[0];
    end else if (notice_sent_q[1]) begin
      cmd_o.insert_hdr = notice_hdr_q[1];
    end
  end

  assign insert_data_o = block_data_q;
  assign take_o = take_q;

  // Power status
  // A staged block or notice, a source's offer and a snoop reply not yet
  // offered are all owed on the ring. An owner's reply to a ReadUnique holds
  // no transfer window, so nothing else keeps the node on while it waits.
  logic mshrs_idle;
  logic send_waiting;

  assign send_waiting = block_valid_q || notice_valid_q != '0 || source_valid != '0 ||
      !replies_idle;

  always_comb begin
    mshrs_idle = 1'b1;
    for (int mshr = 0; mshr < Mshrs; mshr++) begin
      if (mshr_view[mshr].valid) mshrs_idle = 1'b0;
    end
  end

  assign power_o = '{
          drained: power_i.drain && l2_idle && mshrs_idle && !send_waiting,
          flushed: l2_flushed && !send_waiting,
          windows_closed: windows_closed,
          cold_done: l2_cold_done && !snoop_clear_busy && cold_q
      };

  always_comb begin
    events_o = request_events | snoop_events;
    events_o.amo_done = amo_done;
    events_o.sc_success = sc_success;
    events_o.sc_failure = sc_failure;
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (cfg_valid(Cfg))
    else $fatal(1, "lnc_node: invalid configuration");
  end

  // No snoop command reaches a line whose fill of M or grant the core has
  // not taken, because the snoop unit nacks every probe to it
  logic owed_hit;

  always_comb begin
    owed_hit = 1'b0;
    for (int entry = 0; entry < OwedEntries; entry++) begin
      if (owed[entry].valid && owed[entry].line == snoop_cmd.line) owed_hit = 1'b1;
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_cmd_valid |-> !owed_hit)
  else $error("lnc_node: snoop command for line %h while its core is owed it", snoop_cmd.line);

  // One writer of the response field per cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(snoop_resp_write && request_cmd.resp_write))
  else $error("lnc_node: request engine and snoop unit write one response field");

  // The queue fills only empty slots that the request engine does not use
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (block_insert || notice_insert) |-> !view_i.hdr.valid && !request_cmd.remove)
  else $error("lnc_node: send queue insert into a slot that is not empty");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(block_insert && notice_insert))
  else $error("lnc_node: block and notice inserted together");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   block_insert |-> request_cmd.insert == 1'b0)
  else $error("lnc_node: request engine inserts into a block slot");

  // Staged messages ride the right slot kind
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   block_valid_q |-> block_hdr_q.msg inside {MsgDataReply, MsgWriteBack})
  else $error("lnc_node: staged block holds message %0d", block_hdr_q.msg);
  for (genvar parity = 0; parity < 2; parity++) begin : g_notice_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     notice_valid_q[parity] |-> notice_hdr_q[parity].msg == MsgEvictNotice &&
                     line_parity(
        notice_hdr_q[parity].line
    ) == 1'(parity))
    else $error("lnc_node: staged notice in the wrong parity register");
  end

  // A starving notice gives way in its reserved slot only to an escalated
  // request
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_free && view_probe && view_i.hdr.reserved &&
                   notice_starving_q[notice_parity] && notice_valid_q[notice_parity] |->
                   notice_insert || request_cmd.insert_hdr.escalated)
  else $error("lnc_node: starving notice left out of its reserved slot");

  // A source is taken only into a free staging register
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stage_load |-> (notice_load ?
                   notice_stage_free[line_parity(
      notice_load_hdr.line
  )] : block_stage_free))
  else $error("lnc_node: send source taken into a full staging register");

  // The inserted block's data and header stay put for the registered command
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_insert |=> $stable(block_data_q))
  else $error("lnc_node: block data changed before the stop took it");
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_insert |=> $stable(block_hdr_q))
  else $error("lnc_node: block header changed before the stop took it");
  for (genvar parity = 0; parity < 2; parity++) begin : g_notice_sent_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     notice_insert && notice_parity == 1'(parity) |=> $stable(
        notice_hdr_q[parity]
    ))
    else $error("lnc_node: notice header changed before the stop took it");
  end

  // The snoop unit offers no notice
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   source_valid[SourceSnoop] |-> source_item[SourceSnoop].hdr.msg != MsgEvictNotice)
  else $error("lnc_node: notice from the snoop unit");

  // Hand-over strobes never overlap
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(&handover_q))
  else $error("lnc_node: both halves in their hand-over cycle");

  // Nothing accepted from the core before the ring is ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !ready_i |-> !core_rsp_o.req_ready && !core_rsp_o.rel_ready)
  else $error("lnc_node: core port open before the ring is ready");
`endif

endmodule
