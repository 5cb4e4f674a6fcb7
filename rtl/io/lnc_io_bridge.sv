// I/O-coherent bridge. The AXI front end cuts DMA bursts into line
// operations, and each one takes the table entry of its slot here, goes out
// as a ReadOnce, WriteFull or WritePartial probe and is reissued until it is
// acked. A read then waits for its DataReply. An acked write makes the bridge
// owner of the line until its DmaWrite is inserted, and its transfer window
// keeps nacking probes to the line until the DmaWrite has been gone a loop.
// A write acked with data_follows comes from a home that cannot read the
// line's state. The bridge then owns nothing, waits for the home's error reply
// like a read and ends the line in error without a DmaWrite.
module lnc_io_bridge #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type axi_req_t = lnc_pkg::axi_req_t,
    parameter type axi_rsp_t = lnc_pkg::axi_rsp_t
) (
    input  logic                    clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    // The parity flag is already folded into the view's valid
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::stop_view_t     view_i,
    // verilator lint_on UNUSEDSIGNAL
    input  lnc_pkg::line_data_t     view_data_i,
    output lnc_pkg::stop_cmd_t      cmd_o,
    output lnc_pkg::line_data_t     insert_data_o,
    output logic                    take_o,
    input  logic                    ready_i,
    // Only the retry limit and the fill timeout concern the bridge
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::rt_cfg_t        rt_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    input  axi_req_t                dma_req_i,
    output axi_rsp_t                dma_rsp_o,
    output lnc_pkg::bridge_events_t events_o
);

  import lnc_pkg::*;
  import lnc_io_pkg::*;

  localparam int unsigned NumSlots = Cfg.bridge_inflight;
  localparam int unsigned IndexWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned LoopCycles = 3 * Cfg.num_frames;
  localparam int unsigned TimerWidth = 16;
  localparam int unsigned LoopCountWidth = RetryCountWidth + 1;
  localparam stop_id_t StopId = stop_id_t'(IoStopId);
  localparam logic [TimerWidth-1:0] LostProbeCycles = TimerWidth'(LoopCycles + 2);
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
    StWaitData = 4'd5,
    StOwner    = 4'd6,
    StStaged   = 4'd7,
    StFinish   = 4'd8
  } state_e;

  // AXI front end
  logic           op_valid;
  logic           op_ready;
  // The AXI ID of an operation is for information only
  // verilator lint_off UNUSEDSIGNAL
  line_op_t       op;
  // verilator lint_on UNUSEDSIGNAL
  logic           done_valid_q;
  line_done_t     done_q;
  logic           buffer_read;
  slot_index_t    buffer_slot;
  line_write_t    buffer;
  bridge_events_t axi_events;

  lnc_io_axi #(
      .Cfg      (Cfg),
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_axi (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .init_done_i  (ready_i),
      .axi_req_i    (dma_req_i),
      .axi_rsp_o    (dma_rsp_o),
      .op_valid_o   (op_valid),
      .op_ready_i   (op_ready),
      .op_o         (op),
      .done_valid_i (done_valid_q),
      .done_i       (done_q),
      .buffer_read_i(buffer_read),
      .buffer_slot_i(buffer_slot),
      .buffer_o     (buffer),
      .events_o     (axi_events)
  );

  // Operation table
  state_e     [NumSlots-1:0]               state_q;
  line_addr_t [NumSlots-1:0]               line_q;
  msg_e       [NumSlots-1:0]               msg_q;
  logic       [NumSlots-1:0]               escalated_q;
  logic       [NumSlots-1:0]               issued_q;
  logic       [NumSlots-1:0]               acked_q;
  logic       [NumSlots-1:0]               error_q;
  retry_t     [NumSlots-1:0]               retries_q;
  timer_t     [NumSlots-1:0]               timer_q;
  logic       [NumSlots-1:0][NumSlots-1:0] window_wait_q;

  // Transfer windows, one per slot, outliving the operation that opened them
  logic       [NumSlots-1:0]               window_valid;
  line_addr_t [NumSlots-1:0]               window_line;

  // Slot classification
  logic                                    view_probe;
  logic                                    view_parity;
  logic                                    view_block;
  logic                                    slot_mine;
  logic                                    probe_open;
  logic                                    block_open;

  assign view_probe  = view_i.valid && is_probe_kind(view_i.hdr.kind);
  assign view_parity = view_i.hdr.kind == SlotProbeOdd;
  assign view_block  = view_i.valid && view_i.hdr.kind == SlotBlock;
  assign slot_mine   = view_i.hdr.reserved && view_i.hdr.reserved_for == StopId;
  assign probe_open  = view_probe && !view_i.hdr.valid && (!view_i.hdr.reserved || slot_mine);
  assign block_open  = view_block && !view_i.hdr.valid && (!view_i.hdr.reserved || slot_mine);

  // Operation intake
  index_t op_index;
  logic   accept_fire;
  logic   op_empty_write;

  assign op_index = index_t'(op.slot);
  // The front end's request register is not reset, so its slot is only
  // looked at while the request is valid
  assign op_ready = !op_valid || state_q[op_index] == StIdle;
  assign accept_fire = op_valid && op_ready;
  assign op_empty_write = op.write && op.mask == '0;

  // Probe candidates by parity, picked a cycle ahead and checked again on use
  logic [1:0][NumSlots-1:0] normal_ok;
  logic [1:0][NumSlots-1:0] held_ok;
  logic [1:0] normal_any_q;
  logic [1:0] held_any_q;
  index_t [1:0] normal_pick_q;
  index_t [1:0] held_pick_q;
  index_t [1:0] escalation_index_q;

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      for (int p = 0; p < 2; p++) begin
        normal_ok[p][i] = state_q[i] == StQueued && line_q[i][0] == p[0] && window_wait_q[i] == '0;
        held_ok[p][i]   = state_q[i] == StHeld && line_q[i][0] == p[0] && window_wait_q[i] == '0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      normal_any_q  <= '0;
      held_any_q    <= '0;
      normal_pick_q <= '0;
      held_pick_q   <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        normal_any_q[p] <= |normal_ok[p];
        held_any_q[p]   <= |held_ok[p];
        for (int i = NumSlots - 1; i >= 0; i--) begin
          if (normal_ok[p][i]) normal_pick_q[p] <= index_t'(i);
          if (held_ok[p][i]) held_pick_q[p] <= index_t'(i);
        end
        // Held slots take turns, starting above the last slot escalated in
        // the parity and wrapping to the lowest. Lowest first let a stream of
        // lower slots that kept becoming held starve a higher one.
        for (int i = NumSlots - 1; i >= 0; i--) begin
          if (held_ok[p][i] && index_t'(i) > escalation_index_q[p]) held_pick_q[p] <= index_t'(i);
        end
      end
    end
  end

  // Escalated operation of each parity. Once sent escalated it keeps every
  // reserved slot of its parity until it is acked, so a lower slot held later
  // cannot take the slot from it and restart its wait.
  logic   [1:0] escalation_valid_q;
  logic   [1:0] escalation_keep;
  index_t [1:0] held_index;
  logic   [1:0] held_ready;
  logic         turn_over_q;

  always_comb begin
    for (int p = 0; p < 2; p++) begin
      escalation_keep[p] = escalation_valid_q[p];
      held_index[p] = escalation_keep[p] ? escalation_index_q[p] : held_pick_q[p];
      held_ready[p] = (escalation_keep[p] || (held_any_q[p] && !turn_over_q)) &&
          held_ok[p][held_index[p]];
    end
  end

  // Probe insertion
  logic   normal_ready;
  logic   use_held;
  logic   probe_fire;
  index_t probe_index;

  assign normal_ready = normal_any_q[view_parity] &&
      normal_ok[view_parity][normal_pick_q[view_parity]];
  assign use_held = slot_mine && held_ready[view_parity];
  assign probe_fire = probe_open && (use_held || normal_ready);
  assign probe_index = use_held ? held_index[view_parity] : normal_pick_q[view_parity];

  slot_hdr_t probe_hdr;

  always_comb begin
    probe_hdr = '0;
    probe_hdr.valid = 1'b1;
    probe_hdr.msg = msg_q[probe_index];
    probe_hdr.line = line_q[probe_index];
    probe_hdr.source = StopId;
    probe_hdr.tag = tag_t'(probe_index);
    probe_hdr.escalated = use_held;
  end

  // Own probe coming back
  index_t return_index;
  logic   return_fire;

  assign return_index = index_t'(view_i.hdr.tag);
  assign return_fire = view_probe && view_i.hdr.valid && view_i.hdr.source == StopId &&
      view_i.hdr.msg != MsgEvictNotice && state_q[return_index] == StInFlight &&
      view_i.hdr.line == line_q[return_index];

  // Response read three cycles after the return
  logic [2:0] resp_pending_q;
  index_t [2:0] resp_index_q;
  logic resp_read;
  index_t resp_index;
  probe_resp_t resp;
  logic resp_ack;

  assign resp_read = resp_pending_q[2];
  assign resp_index = resp_index_q[2];
  assign resp = view_i.hdr.resp;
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

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      escalation_valid_q <= '0;
      escalation_index_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (probe_fire && use_held && view_parity == p[0]) begin
          escalation_valid_q[p] <= 1'b1;
          escalation_index_q[p] <= probe_index;
        end else if (resp_read && resp_ack && resp_index == escalation_index_q[p]) begin
          escalation_valid_q[p] <= 1'b0;
        end
      end
    end
  end

  // One turn of the grant
  // With operations arriving all the time the bridge would keep its bit up
  // and hold the grant for ever. Once an escalated operation has been acked
  // we start no new escalation, and when none is open we drop the request
  // for two loops, which always contain a whole window of the master.
  localparam int unsigned RestCycles = 2 * LoopCycles;
  localparam int unsigned RestWidth = $clog2(RestCycles + 1);

  logic escalation_acked;
  logic [RestWidth-1:0] rest_count_q;
  logic resting;

  assign escalation_acked = resp_read && resp_ack && (
      (escalation_valid_q[0] && resp_index == escalation_index_q[0]) ||
      (escalation_valid_q[1] && resp_index == escalation_index_q[1]));
  assign resting = rest_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_over_q  <= 1'b0;
      rest_count_q <= '0;
    end else if (resting) begin
      rest_count_q <= rest_count_q - 1'b1;
      if (rest_count_q == RestWidth'(1)) turn_over_q <= 1'b0;
    end else if (turn_over_q && escalation_valid_q == '0) begin
      rest_count_q <= RestWidth'(RestCycles);
    end else if (escalation_acked) begin
      turn_over_q <= 1'b1;
    end
  end

  // DataReply addressed to the bridge
  logic   block_for_us;
  logic   block_seen_before;
  logic   block_last_taker;
  index_t block_index;
  logic   block_line_match;
  logic   block_match;
  logic   block_early;
  logic   block_accept;
  logic   block_unmatched;

  assign block_for_us = view_block && view_i.hdr.valid && view_i.hdr.msg == MsgDataReply &&
      view_i.hdr.dest == StopId;
  assign block_seen_before = view_i.hdr.update_home && view_i.hdr.requester_taken;
  assign block_last_taker = !view_i.hdr.update_home || view_i.hdr.home_taken;
  assign block_index = index_t'(view_i.hdr.tag);
  assign block_line_match = {1'b0, view_i.hdr.tag} < (TagWidth + 1)'(NumSlots) &&
      line_q[block_index] == view_i.hdr.line;
  assign block_match = block_line_match && state_q[block_index] == StWaitData;
  assign block_early = block_line_match && state_q[block_index] inside {StInFlight, StResponse};
  assign block_accept = block_for_us && !block_seen_before && block_match;
  assign block_unmatched = block_for_us && !block_seen_before && !block_match && !block_early;

  // DmaWrite staging and transfer windows
  logic [NumSlots-1:0] owner_wait;
  logic staging_valid;
  slot_index_t staging_slot;
  index_t staging_index;
  slot_hdr_t staging_hdr;
  line_data_t staging_data;
  logic block_fire;
  logic block_starving;

  for (genvar i = 0; i < NumSlots; i++) begin : g_owner_wait
    assign owner_wait[i] = state_q[i] == StOwner;
  end

  lnc_io_bridge_dma_write #(
      .Cfg         (Cfg),
      .line_write_t(line_write_t)
  ) u_dma_write (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .view_i          (view_i),
      .block_open_i    (block_open),
      .owner_i         (owner_wait),
      .line_i          (line_q),
      .buffer_read_o   (buffer_read),
      .buffer_slot_o   (buffer_slot),
      .buffer_i        (buffer),
      .staging_valid_o (staging_valid),
      .staging_slot_o  (staging_slot),
      .staging_hdr_o   (staging_hdr),
      .staging_data_o  (staging_data),
      .block_fire_o    (block_fire),
      .block_starving_o(block_starving),
      .window_valid_o  (window_valid),
      .window_line_o   (window_line)
  );

  assign staging_index = index_t'(staging_slot);

  // Passing probes to a line the bridge owns or has just given up
  logic probe_seen;
  logic [NumSlots-1:0] owner_now;
  logic [NumSlots-1:0] seen_line_hit;
  logic [NumSlots-1:0] seen_owner_hit;
  logic [NumSlots-1:0] seen_window_hit;
  logic [2:0] seen_valid_q;
  logic [2:0][NumSlots-1:0] seen_line_q;
  logic [2:0][NumSlots-1:0] seen_owner_q;
  logic [2:0][NumSlots-1:0] seen_window_q;
  logic nack_fire;

  assign probe_seen = view_probe && view_i.hdr.valid && view_i.hdr.source != StopId &&
      view_i.hdr.msg != MsgEvictNotice;

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      owner_now[i] = state_q[i] inside {StOwner, StStaged};
      seen_line_hit[i] = line_q[i] == view_i.hdr.line;
      seen_owner_hit[i] = seen_line_hit[i] && owner_now[i];
      seen_window_hit[i] = window_valid[i] && window_line[i] == view_i.hdr.line;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_valid_q  <= '0;
      seen_line_q   <= '0;
      seen_owner_q  <= '0;
      seen_window_q <= '0;
    end else begin
      seen_valid_q  <= {seen_valid_q[1:0], probe_seen};
      seen_line_q   <= {seen_line_q[1:0], seen_line_hit};
      seen_owner_q  <= {seen_owner_q[1:0], seen_owner_hit};
      seen_window_q <= {seen_window_q[1:0], seen_window_hit};
    end
  end

  // An entry that was owner when the probe passed may have inserted its
  // DmaWrite since, and its window then opens after the probe was compared.
  // We nack on the earlier match too, which covers that gap.
  assign nack_fire = seen_valid_q[2] && view_probe && resp == RespNone &&
      (|seen_owner_q[2] || |seen_window_q[2] || |(seen_line_q[2] & owner_now));

  // Completion selection, zero-mask writes and timeouts after ring events
  logic [NumSlots-1:0] finish_ok;
  logic finish_any_q;
  index_t finish_pick_q;
  logic finish_fire;
  slot_index_t done_slot_q;
  logic done_error_q;
  line_data_t done_data_q;

  always_comb begin
    for (int i = 0; i < NumSlots; i++) finish_ok[i] = state_q[i] == StFinish;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      finish_any_q  <= 1'b0;
      finish_pick_q <= '0;
    end else begin
      finish_any_q <= |finish_ok;
      for (int i = NumSlots - 1; i >= 0; i--) begin
        if (finish_ok[i]) finish_pick_q <= index_t'(i);
      end
    end
  end

  assign finish_fire = finish_any_q && finish_ok[finish_pick_q] && !block_accept && !block_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
      done_slot_q  <= '0;
      done_error_q <= 1'b0;
    end else begin
      done_valid_q <= block_accept || block_fire || finish_fire;
      if (block_accept) begin
        done_slot_q  <= slot_index_t'(block_index);
        done_error_q <= view_i.hdr.error || msg_q[block_index] != MsgReadOnce;
      end else if (block_fire) begin
        done_slot_q  <= staging_slot;
        done_error_q <= 1'b0;
      end else if (finish_fire) begin
        done_slot_q  <= slot_index_t'(finish_pick_q);
        done_error_q <= error_q[finish_pick_q];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (block_accept) done_data_q <= view_data_i;
  end

  always_comb begin
    done_q = '0;
    done_q.slot = done_slot_q;
    done_q.error = done_error_q;
    done_q.data = done_data_q;
  end

  // Waiting for a free probe slot, counted in loops
  logic [$clog2(LoopCycles)-1:0] wait_cycles_q;
  logic [LoopCountWidth-1:0] wait_loops_q;
  logic wait_starving_q;
  logic any_waiting;

  always_comb begin
    any_waiting = 1'b0;
    for (int i = 0; i < NumSlots; i++) begin
      if (normal_ok[0][i] || normal_ok[1][i]) any_waiting = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles_q   <= '0;
      wait_loops_q    <= '0;
      wait_starving_q <= 1'b0;
    end else if (probe_fire || !any_waiting) begin
      wait_cycles_q   <= '0;
      wait_loops_q    <= '0;
      wait_starving_q <= 1'b0;
    end else begin
      if (wait_cycles_q == ($clog2(LoopCycles))'(LoopCycles - 1)) begin
        wait_cycles_q <= '0;
        if (wait_loops_q != '1) wait_loops_q <= wait_loops_q + 1'b1;
      end else begin
        wait_cycles_q <= wait_cycles_q + 1'b1;
      end
      if (wait_loops_q > LoopCountWidth'(rt_cfg_i.retry_limit)) wait_starving_q <= 1'b1;
    end
  end

  // Starvation request, kept up while an escalated operation is unresolved
  logic starving_q;
  logic starving_d;

  always_comb begin
    starving_d = wait_starving_q;
    for (int i = 0; i < NumSlots; i++) begin
      if (escalated_q[i] && state_q[i] inside {StHeld, StInFlight, StResponse}) starving_d = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) starving_q <= 1'b0;
    else starving_q <= starving_d && !resting;
  end

  // Stop command
  always_comb begin
    cmd_o = StopCmdIdle;
    take_o = 1'b0;
    cmd_o.insert_hdr = view_i.hdr.kind == SlotBlock ? staging_hdr : probe_hdr;
    cmd_o.insert = probe_fire || block_fire;
    if (return_fire) cmd_o.remove = 1'b1;
    if (resp_read) begin
      cmd_o.resp_write = 1'b1;
      cmd_o.resp = RespNone;
    end
    if (nack_fire) begin
      cmd_o.resp_write = 1'b1;
      cmd_o.resp = '{ack: 1'b0, nack: 1'b1, exclusive: 1'b0, data_follows: 1'b0};
    end
    if (block_accept || block_unmatched) begin
      if (block_last_taker) cmd_o.remove = 1'b1;
      else take_o = 1'b1;
    end
    cmd_o.starving = starving_q;
    cmd_o.block_starving = block_starving;
  end

  assign insert_data_o = staging_data;

  // Entry state
  logic [NumSlots-1:0] probe_lost;
  logic [NumSlots-1:0] fill_late;
  retry_t resp_retries;
  logic resp_hold;

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      probe_lost[i] = state_q[i] == StInFlight && timer_q[i] >= LostProbeCycles &&
          !(return_fire && return_index == index_t'(i));
      fill_late[i] = state_q[i] == StWaitData && timer_q[i] >= rt_cfg_i.fill_timeout &&
          !(block_accept && block_index == index_t'(i));
    end
  end

  assign resp_retries = (retries_q[resp_index] == RetryMax) ? RetryMax :
      retries_q[resp_index] + 1'b1;
  assign resp_hold = escalated_q[resp_index] || resp_retries >= rt_cfg_i.retry_limit;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      state_q       <= {NumSlots{StIdle}};
      line_q        <= '0;
      msg_q         <= {NumSlots{MsgReadOnce}};
      escalated_q   <= '0;
      issued_q      <= '0;
      acked_q       <= '0;
      error_q       <= '0;
      retries_q     <= '0;
      timer_q       <= '0;
      window_wait_q <= '0;
    end else begin
      for (int i = 0; i < NumSlots; i++) begin
        if (timer_q[i] != '1) timer_q[i] <= timer_q[i] + 1'b1;
        window_wait_q[i] <= window_wait_q[i] & window_valid;

        if (accept_fire && op_index == index_t'(i)) begin
          state_q[i]     <= op_empty_write ? StFinish : StQueued;
          line_q[i]      <= op.line;
          msg_q[i]       <= !op.write ? MsgReadOnce : (&op.mask ? MsgWriteFull : MsgWritePartial);
          escalated_q[i] <= 1'b0;
          issued_q[i]    <= 1'b0;
          acked_q[i]     <= 1'b0;
          error_q[i]     <= 1'b0;
          retries_q[i]   <= '0;
          for (int w = 0; w < NumSlots; w++) begin
            window_wait_q[i][w] <= window_valid[w] && window_line[w] == op.line;
          end
        end

        if (probe_fire && probe_index == index_t'(i)) begin
          state_q[i]  <= StInFlight;
          timer_q[i]  <= '0;
          issued_q[i] <= 1'b1;
          if (use_held) escalated_q[i] <= 1'b1;
        end

        if (return_fire && return_index == index_t'(i)) state_q[i] <= StResponse;

        // A probe lost to a parity error counts as a nack
        if (probe_lost[i]) begin
          if (escalated_q[i] || retries_q[i] + 1'b1 >= rt_cfg_i.retry_limit) begin
            state_q[i]     <= StHeld;
            escalated_q[i] <= 1'b1;
          end else begin
            state_q[i] <= StQueued;
          end
          if (retries_q[i] != RetryMax) retries_q[i] <= retries_q[i] + 1'b1;
        end

        if (resp_read && resp_index == index_t'(i)) begin
          if (resp_ack) begin
            acked_q[i] <= 1'b1;
            timer_q[i] <= '0;
            state_q[i] <= (msg_q[i] == MsgReadOnce || resp.data_follows) ? StWaitData : StOwner;
          end else begin
            retries_q[i] <= resp_retries;
            if (resp_hold) begin
              state_q[i]     <= StHeld;
              escalated_q[i] <= 1'b1;
            end else begin
              state_q[i] <= StQueued;
            end
          end
        end

        if (fill_late[i]) begin
          error_q[i] <= 1'b1;
          state_q[i] <= StFinish;
        end

        if (buffer_read && index_t'(buffer_slot) == index_t'(i)) state_q[i] <= StStaged;
        if (block_accept && block_index == index_t'(i)) state_q[i] <= StIdle;
        if (block_fire && staging_index == index_t'(i)) state_q[i] <= StIdle;
        if (finish_fire && finish_pick_q == index_t'(i)) state_q[i] <= StIdle;
      end
    end
  end

  // Events
  logic unmatched_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) unmatched_q <= 1'b0;
    else unmatched_q <= block_unmatched;
  end

  always_comb begin
    events_o = axi_events;
    events_o.unmatched_block = unmatched_q;
  end

  // Assertions

  initial begin
    assert (NumSlots >= 2 && NumSlots <= (1 << TagWidth))
    else $fatal(1, "lnc_io_bridge: %0d slots, expected 2 to %0d", NumSlots, 1 << TagWidth);
  end

  // Table bounds
  bridge_op_in_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    op_valid |-> {1'b0, op.slot} < (TagWidth + 1)'(NumSlots))
  else $error("lnc_io_bridge: operation outside the table");

  bridge_op_slot_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid |-> op_ready)
  else $error("lnc_io_bridge: operation offered for a busy slot");

  bridge_done_in_table :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    done_valid_q |-> {1'b0, done_q.slot} < (TagWidth + 1)'(NumSlots))
  else $error("lnc_io_bridge: completion outside the table");

  // One probe per operation on the ring
  bridge_probe_from_queue :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_fire |-> state_q[probe_index] inside {StQueued, StHeld})
  else $error("lnc_io_bridge: probe inserted for an operation already on the ring");

  bridge_held_in_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_fire && state_q[probe_index] == StHeld |-> slot_mine)
  else $error("lnc_io_bridge: held operation outside a reserved slot");

  // One escalated operation per parity, kept until its ack
  for (genvar p = 0; p < 2; p++) begin : g_escalation_checks
    bridge_escalation_live :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      escalation_valid_q[p] |-> escalated_q[escalation_index_q[p]] &&
          line_q[escalation_index_q[p]][0] == p[0] &&
          state_q[escalation_index_q[p]] inside {StHeld, StInFlight, StResponse})
    else $error("lnc_io_bridge: escalated operation of parity %0d left without an ack", p);

    bridge_escalation_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      probe_fire && use_held && view_parity == p[0] && escalation_valid_q[p] |->
          probe_index == escalation_index_q[p])
    else $error("lnc_io_bridge: reserved slot of parity %0d given to another operation", p);
  end

  // No new escalation after one has been acked in this turn
  bridge_turn_over :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_fire && use_held && !escalation_valid_q[view_parity] |-> !turn_over_q)
  else $error("lnc_io_bridge: new escalation after one was acked in this turn");

  // A held operation that is not being sent keeps its reissue count
  for (genvar i = 0; i < NumSlots; i++) begin : g_held_checks
    bridge_held_count_frozen :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      state_q[i] == StHeld && !(probe_fire && probe_index == index_t'(i)) |=>
          retries_q[i] == $past(
        retries_q[i]
    ))
    else $error("lnc_io_bridge: reissue count of held slot %0d changed while it waited", i);
  end

  bridge_probe_parity :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    probe_fire |-> line_q[probe_index][0] == view_parity)
  else $error("lnc_io_bridge: probe in a slot of the wrong parity");

  // A response read once per probe
  bridge_resp_follows_return :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    return_fire |-> ##3 resp_read && resp_index == $past(
      return_index, 3
  ))
  else $error("lnc_io_bridge: returned probe without its response read");

  bridge_resp_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    resp_read |-> state_q[resp_index] == StResponse && view_probe &&
        view_parity == line_q[resp_index][0])
  else $error("lnc_io_bridge: response read without a returned probe");

  bridge_nack_not_own :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(nack_fire && resp_read))
  else $error("lnc_io_bridge: nack written into the trailing slot of an own probe");

  // No completion without an ack
  bridge_done_acked :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_accept || block_fire |-> acked_q[block_accept ? block_index : staging_index])
  else $error("lnc_io_bridge: completion without an ack");

  // A write line takes a reply only as its error answer
  bridge_write_reply_error :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_accept && msg_q[block_index] != MsgReadOnce |-> view_i.hdr.error)
  else $error("lnc_io_bridge: reply without error for write line %h", view_i.hdr.line);

  bridge_finish_reason :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    finish_fire |-> error_q[finish_pick_q] || (!issued_q[finish_pick_q] &&
        msg_q[finish_pick_q] != MsgReadOnce))
  else $error("lnc_io_bridge: completion without an ack");

  bridge_one_block_event :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(block_accept && block_fire))
  else $error("lnc_io_bridge: reply taken and DmaWrite inserted in one slot");

  bridge_staging_owner :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    staging_valid |-> state_q[staging_index] == StStaged)
  else $error("lnc_io_bridge: staged DmaWrite without an owner entry");

endmodule
