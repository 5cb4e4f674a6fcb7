// Event counter bank of the register block.
// Every counter slot of the map holds a 32-bit saturating counter, or for the
// largest-reissue slots a running maximum, fed by the registered event pulses.
// A register write to a slot, or a clear of the whole bank, wins over the
// event of the same cycle.
module lnc_regs_counters #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
) (
    input  logic                      clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  lnc_pkg::node_events_t     node_events_i  [          Cfg.num_nodes],
    input  lnc_pkg::ring_events_t     ring_events_i,
    input  lnc_pkg::stop_events_t     stop_events_i  [lnc_pkg::num_stops(Cfg)],
    input  lnc_pkg::home_events_t     home_events_i  [          Cfg.num_homes],
    input  lnc_pkg::bridge_events_t   bridge_events_i,
    input  logic                      enable_i,
    input  logic                      clear_i,
    input  logic                      write_i,
    input  lnc_regs_pkg::slot_index_t write_slot_i,
    input  lnc_regs_pkg::word_t       write_data_i,
    input  lnc_regs_pkg::strb_t       write_strb_i,
    output lnc_regs_pkg::word_t       value_o        [ lnc_regs_pkg::NumSlots]
);

  import lnc_regs_pkg::*;

  localparam int unsigned RetryWidth = lnc_pkg::RetryCountWidth;
  localparam int unsigned NumStops = lnc_pkg::num_stops(Cfg);
  localparam int unsigned LowWidth = 8;

  // Fields that only the error status and records use
  logic unused_fields;
  assign unused_fields = ^{ring_events_i.parity_frame, bridge_events_i.decode_error,
                           bridge_events_i.slave_error};

  // Unmatched blocks of a node or of its stop in bypass
  logic [Cfg.num_nodes-1:0] node_unmatched;

  for (genvar node = 0; node < Cfg.num_nodes; node++) begin : g_node_unmatched
    localparam int unsigned Position = node_position(Cfg, node);

    assign node_unmatched[node] = node_events_i[node].unmatched_block ||
        stop_events_i[Position].unmatched_block;
  end

  // Increment of each counting slot
  step_t [NumSlots-1:0] step;

  always_comb begin
    step = '0;

    step[ParityErrorsSlot] = step_t'(ring_events_i.parity_error);
    for (int unsigned node = 0; node < Cfg.num_nodes; node++) begin
      step[FillTimeoutsSlot] += step_t'(node_events_i[node].fill_timeout);
      step[BadResponsesSlot] += step_t'(node_events_i[node].bad_response);
      step[UnmatchedBlocksSlot] += step_t'(node_unmatched[node]);
    end
    for (int unsigned home = 0; home < Cfg.num_homes; home++) begin
      step[UnmatchedBlocksSlot] += step_t'(home_events_i[home].unmatched_block);
    end
    if (Cfg.io_present) begin
      step[UnmatchedBlocksSlot] += step_t'(bridge_events_i.unmatched_block);
    end

    step[ProbeSlotsSlot] = step_t'(ring_events_i.probe_slot);
    step[ProbeBusySlot] = step_t'(ring_events_i.probe_busy);
    step[NoticeBusySlot] = step_t'(ring_events_i.notice_busy);
    step[BlockSlotsSlot] = step_t'(ring_events_i.block_slot);
    step[BlockBusySlot] = step_t'(ring_events_i.block_busy);
    step[GrantChangesSlot] = step_t'(ring_events_i.grant_change);
    step[BlockGrantChangesSlot] = step_t'(ring_events_i.block_grant_change);

    for (int unsigned position = 0; position < NumStops; position++) begin
      step[StopProbeSlotsSlot] += step_t'(stop_events_i[position].probe_slot);
      step[StopProbeBusySlot] += step_t'(stop_events_i[position].probe_busy);
      step[StopNoticeBusySlot] += step_t'(stop_events_i[position].notice_busy);
    end
    for (int unsigned home = 0; home < Cfg.num_homes; home++) begin
      step[home_link_slots_slot(home)] =
          step_t'(stop_events_i[home_position(Cfg, home)].block_slot);
      step[home_link_busy_slot(home)] = step_t'(stop_events_i[home_position(Cfg, home)].block_busy);
    end

    if (Cfg.io_present) begin
      step[DmaReadLinesSlot]  = step_t'(bridge_events_i.read_line);
      step[DmaWriteLinesSlot] = step_t'(bridge_events_i.write_line);
    end

    for (int unsigned home = 0; home < Cfg.num_homes; home++) begin
      step[HomeNacksSlot+home] = step_t'(home_events_i[home].nack_sent);
      step[home_slot(home, HomeReads)] = step_t'(home_events_i[home].read_line);
      step[home_slot(home, HomeWriteBacks)] = step_t'(home_events_i[home].write_back);
      step[home_slot(home, HomeNotices)] = step_t'(home_events_i[home].notice);
      step[home_slot(home, HomeDmaWrites)] = step_t'(home_events_i[home].dma_write);
      step[home_slot(home, HomeStateHits)] = step_t'(home_events_i[home].state_hit);
      step[home_slot(home, HomeStateMisses)] = step_t'(home_events_i[home].state_miss);
      step[home_slot(home, HomeNacksStateMiss)] = step_t'(home_events_i[home].nack_state_miss);
      step[home_slot(home, HomeNacksBusy)] = step_t'(home_events_i[home].nack_busy);
      step[home_slot(home, HomeNacksFull)] = step_t'(home_events_i[home].nack_full);
      step[home_slot(home, HomeNacksInit)] = step_t'(home_events_i[home].nack_init);
    end

    for (int unsigned node = 0; node < Cfg.num_nodes; node++) begin
      step[node_slot(node, NodeProbesSeen)] = step_t'(node_events_i[node].probe_seen);
      step[node_slot(node, NodeBankReads)] = step_t'(node_events_i[node].bank_read);
      step[node_slot(node, NodeNacksSent)] = step_t'(node_events_i[node].nack_sent);
      step[node_slot(node, NodeNacksReceived)] = step_t'(node_events_i[node].nack_received);
      step[node_slot(node, NodeReissues)] = step_t'(node_events_i[node].reissue);
      step[node_slot(node, NodeCompletions)] = step_t'(node_events_i[node].done);
      step[node_slot(node, NodeC2cFills)] = step_t'(node_events_i[node].c2c_fill);
      step[atomic_slot(node, NodeAmos)] = step_t'(node_events_i[node].amo_done);
      step[atomic_slot(node, NodeScSuccesses)] = step_t'(node_events_i[node].sc_success);
      step[atomic_slot(node, NodeScFailures)] = step_t'(node_events_i[node].sc_failure);
      step[atomic_slot(node, NodeResvNacks)] = step_t'(node_events_i[node].resv_nack);
    end
  end

  // Counters and maxima
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_slot
    localparam slot_kind_e Kind = slot_kind(Cfg, slot);

    if (Kind == SlotCount) begin : gen_count
      logic                           slot_write;
      word_t                          count_q;
      logic  [            LowWidth:0] low_sum;
      logic  [DataWidth-LowWidth-1:0] high_next;
      logic                           high_full;
      logic  [           DataWidth:0] sum;

      assign slot_write = write_i && write_slot_i == slot_index_t'(slot);

      // Carry select: the upper bits and their increment come from the
      // register alone, so only the low byte waits for the event sum
      assign low_sum = {1'b0, count_q[LowWidth-1:0]} + (LowWidth + 1)'(step[slot]);
      assign high_next = count_q[DataWidth-1:LowWidth] + 1'b1;
      assign high_full = &count_q[DataWidth-1:LowWidth];
      assign sum[LowWidth-1:0] = low_sum[LowWidth-1:0];
      assign sum[DataWidth-1:LowWidth] =
          low_sum[LowWidth] ? high_next : count_q[DataWidth-1:LowWidth];
      assign sum[DataWidth] = low_sum[LowWidth] && high_full;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          count_q <= '0;
        end else if (clear_i) begin
          count_q <= '0;
        end else if (slot_write) begin
          count_q <= merge_bytes(count_q, write_data_i, write_strb_i);
        end else if (enable_i && step[slot] != '0) begin
          count_q <= sum[DataWidth] ? '1 : sum[DataWidth-1:0];
        end
      end

      assign value_o[slot] = count_q;
    end else if (Kind == SlotMax) begin : gen_max
      localparam int unsigned Node = (slot - NodeSlotBase) / NodeSlotStride;

      logic                  slot_write;
      logic [RetryWidth-1:0] max_q;
      logic                  larger;

      assign slot_write = write_i && write_slot_i == slot_index_t'(slot);
      assign larger = node_events_i[Node].done && node_events_i[Node].done_reissues > max_q;

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          max_q <= '0;
        end else if (clear_i) begin
          max_q <= '0;
        end else if (slot_write) begin
          max_q <= RetryWidth'(merge_bytes(word_t'(max_q), write_data_i, write_strb_i));
        end else if (enable_i && larger) begin
          max_q <= node_events_i[Node].done_reissues;
        end
      end

      assign value_o[slot] = word_t'(max_q);
    end else begin : gen_absent
      assign value_o[slot] = '0;
    end
  end

`ifndef SYNTHESIS
  // Counts and maxima never go backwards, and counts stick at all ones
  localparam word_t AllOnes = '1;

  // The checks read a packed copy of the values, because Verilator samples
  // $past wrongly on a generate-local net driven from an unpacked port element.
  // Absent slots are not checked.
  // verilator lint_off UNUSEDSIGNAL
  word_t [NumSlots-1:0] values;
  logic  [NumSlots-1:0] untouched;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      values[slot] = value_o[slot];
      untouched[slot] = !clear_i && !(write_i && write_slot_i == slot_index_t'(slot));
    end
  end

  // verilog_format: off
  for (genvar slot = 0; slot < NumSlots; slot++) begin : gen_check
    if (slot_kind(Cfg, slot) != SlotAbsent) begin : gen_present
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        untouched[slot] |=> values[slot] >= $past(values[slot]));
    end
    if (slot_kind(Cfg, slot) == SlotCount) begin : gen_saturate
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        values[slot] == AllOnes && untouched[slot] |=> values[slot] == AllOnes);
      assert property (@(posedge clk_i) disable iff (!rst_ni)
        gen_slot[slot].gen_count.sum == {1'b0, values[slot]} + (DataWidth + 1)'(step[slot]));
    end
  end
  // verilog_format: on

  // A node and its stop in bypass never report an unmatched block together
  for (genvar node = 0; node < Cfg.num_nodes; node++) begin : gen_unmatched_check
    localparam int unsigned Position = node_position(Cfg, node);

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(node_events_i[node].unmatched_block &&
                       stop_events_i[Position].unmatched_block));
  end
`endif

endmodule
