// Slot pool of the DMA port. Each slot carries one line operation from
// allocation to its completion (and, for a read, until its data has left on
// R). Slots are issued to the ring side round robin once every older
// conflicting operation on the same line has completed, so the ring side never
// holds a write and another operation to one line at the same time.
module lnc_io_axi_slots #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type line_op_t = lnc_io_pkg::line_op_t,
    parameter type line_done_t = lnc_io_pkg::line_done_t,
    localparam int unsigned NumSlots = Cfg.bridge_inflight
) (
    input  logic                                   clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Read allocation, taken whenever granted
    input  logic                                   read_alloc_req_i,
    input  logic                                   read_start_i,
    input  logic                                   read_hold_i,
    input  lnc_pkg::line_addr_t                    read_alloc_line_i,
    input  lnc_pkg::axi_id_t                       read_alloc_id_i,
    output logic                                   read_alloc_grant_o,
    output lnc_io_pkg::slot_index_t                read_alloc_slot_o,
    // Write allocation, taken only with a W beat
    input  logic                                   write_alloc_req_i,
    input  logic                                   write_alloc_take_i,
    input  logic                                   write_start_i,
    input  logic                                   write_hold_i,
    input  lnc_pkg::line_addr_t                    write_alloc_line_i,
    input  lnc_pkg::axi_id_t                       write_alloc_id_i,
    output logic                                   write_alloc_grant_o,
    output lnc_io_pkg::slot_index_t                write_alloc_slot_o,
    // Write data complete, and the per-ID order of write slots
    input  logic                                   write_filled_i,
    input  lnc_io_pkg::slot_index_t                write_filled_slot_i,
    input  logic                    [NumSlots-1:0] write_allowed_i,
    input  lnc_pkg::line_mask_t     [NumSlots-1:0] write_mask_i,
    // Read slot released after its last R beat
    input  logic                                   read_free_i,
    input  lnc_io_pkg::slot_index_t                read_free_slot_i,
    // Line operations and completions
    output logic                                   op_valid_o,
    input  logic                                   op_ready_i,
    output line_op_t                               op_o,
    input  logic                                   done_valid_i,
    // Read data goes to the read path's buffer
    // verilator lint_off UNUSEDSIGNAL
    input  line_done_t                             done_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                   read_done_o,
    output logic                                   write_done_o,
    output logic                    [NumSlots-1:0] read_ready_o,
    output logic                    [NumSlots-1:0] read_error_o
);

  import lnc_pkg::*;
  import lnc_io_pkg::*;

  localparam int unsigned CountWidth = $clog2(NumSlots + 1);
  localparam int unsigned IndexWidth = $clog2(NumSlots);
  // Reads leave two slots to writes, so a master that holds R until it sees
  // a B cannot stall the bridge. With fewer than four slots there is no room.
  localparam int unsigned ReadLimit = (NumSlots >= 4) ? NumSlots - 2 : NumSlots;
  localparam bit SingleHolder = NumSlots < 3;

  typedef enum logic [2:0] {
    SlotFree    = 3'd0,
    SlotGather  = 3'd1,
    SlotPending = 3'd2,
    SlotIssued  = 3'd3,
    SlotDone    = 3'd4
  } slot_state_e;

  typedef logic [NumSlots-1:0] vector_t;
  typedef logic [IndexWidth-1:0] slot_number_t;

  slot_state_e state_q[NumSlots];
  vector_t write_q;
  vector_t error_q;
  line_addr_t [NumSlots-1:0] line_q;
  axi_id_t [NumSlots-1:0] id_q;
  vector_t [NumSlots-1:0] depends_q;
  logic [CountWidth-1:0] read_count_q;

  // State vectors
  vector_t free;
  vector_t gather;
  vector_t in_flight;

  for (genvar s = 0; s < NumSlots; s++) begin : g_state
    assign free[s] = state_q[s] == SlotFree;
    assign gather[s] = state_q[s] == SlotGather;
    assign in_flight[s] = state_q[s] inside {SlotPending, SlotIssued};
    assign read_ready_o[s] = state_q[s] == SlotDone;
  end

  assign read_error_o = error_q;

  // Allocation: reads take the lowest free slot and writes the highest. When
  // only one is free and both want it, they take turns. A WRAP burst that
  // comes back to its first line holds that slot while it takes the others.
  // With two slots, a read and a write doing so at once would wait for each
  // other, so there only one side may hold such a slot and it is served first.
  slot_number_t lowest_free;
  slot_number_t highest_free;
  logic any_free;
  logic one_free;
  logic read_room;
  logic read_want;
  logic write_want;
  logic read_wins;
  logic read_first_q;
  logic contest;
  logic read_alloc;
  logic write_alloc;

  always_comb begin
    lowest_free  = '0;
    highest_free = '0;
    for (int s = NumSlots - 1; s >= 0; s--) begin
      if (free[s]) lowest_free = slot_number_t'(s);
    end
    for (int s = 0; s < NumSlots; s++) begin
      if (free[s]) highest_free = slot_number_t'(s);
    end
  end

  // The free slots are also counted in a register, so that the grants do
  // not wait for a reduction over the slot states
  logic [CountWidth-1:0] free_count_q;

  assign any_free = free_count_q != '0;
  assign one_free = free_count_q <= CountWidth'(1);
  assign read_room = read_count_q < CountWidth'(ReadLimit);
  assign read_want = read_alloc_req_i && read_room &&
                     !(SingleHolder && read_start_i && write_hold_i);
  assign write_want = write_alloc_req_i &&
                      !(SingleHolder && write_start_i && (read_hold_i || (read_start_i && read_want)));
  assign contest = any_free && one_free && read_want && write_want;
  assign read_wins = SingleHolder ? read_hold_i || (!write_hold_i && read_first_q) : read_first_q;

  assign read_alloc_grant_o = read_want && any_free && (!contest || read_wins);
  assign write_alloc_grant_o = write_want && any_free && (!contest || !read_wins);
  assign read_alloc_slot_o = slot_index_t'(lowest_free);
  assign write_alloc_slot_o = slot_index_t'(highest_free);
  assign read_alloc = read_alloc_grant_o;
  assign write_alloc = write_alloc_take_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_first_q <= 1'b1;
    end else if (contest && !(SingleHolder && (read_hold_i || write_hold_i))) begin
      read_first_q <= !read_first_q;
    end
  end

  // Slot numbers at the local width
  slot_number_t free_slot;
  slot_number_t filled_slot;
  slot_number_t read_slot;
  slot_number_t write_slot;

  assign free_slot   = slot_number_t'(read_free_slot_i);
  assign filled_slot = slot_number_t'(write_filled_slot_i);
  assign read_slot   = lowest_free;
  assign write_slot  = highest_free;

  // Completion
  slot_number_t done_slot;
  logic done_write;
  vector_t done_vector;

  assign done_slot = slot_number_t'(done_i.slot);
  assign done_write = write_q[done_slot];
  assign read_done_o = done_valid_i && !done_write;
  assign write_done_o = done_valid_i && done_write;
  assign done_vector = done_valid_i ? vector_t'(1) << done_slot : '0;

  // Line conflicts with the slots being allocated. A read waits for writes
  // whose data is complete. A write still gathering waits for the new read
  // instead, so no dependency waits on the AXI master.
  vector_t read_match;
  vector_t write_match;
  vector_t read_after;
  vector_t write_after;
  vector_t waits_for_read;
  logic same_line;
  logic filled_at_alloc;

  for (genvar t = 0; t < NumSlots; t++) begin : g_match
    assign read_match[t] = line_q[t] == read_alloc_line_i && !done_vector[t];
    assign write_match[t] = line_q[t] == write_alloc_line_i && !done_vector[t];
    assign read_after[t] = read_match[t] && in_flight[t] && write_q[t];
    assign write_after[t] = write_match[t] && in_flight[t];
    assign waits_for_read[t] = read_match[t] && gather[t];
  end

  assign same_line = read_alloc_line_i == write_alloc_line_i;
  assign filled_at_alloc = write_filled_i && filled_slot == write_slot;

  // Issue signals, driven below
  slot_number_t issue_slot;
  logic issue;

  // Slot table
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int s = 0; s < NumSlots; s++) begin
        state_q[s] <= SlotFree;
      end
      write_q <= '0;
      error_q <= '0;
      depends_q <= '0;
      read_count_q <= '0;
      free_count_q <= CountWidth'(NumSlots);
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        depends_q[s] <= depends_q[s] & ~done_vector;
      end

      if (done_valid_i) begin
        state_q[done_slot] <= done_write ? SlotFree : SlotDone;
        error_q[done_slot] <= done_i.error;
      end

      if (read_free_i) begin
        state_q[free_slot] <= SlotFree;
      end

      if (write_filled_i) begin
        state_q[filled_slot] <= SlotPending;
      end

      if (read_alloc) begin
        state_q[read_slot]   <= SlotPending;
        write_q[read_slot]   <= 1'b0;
        depends_q[read_slot] <= read_after;
        for (int t = 0; t < NumSlots; t++) begin
          if (waits_for_read[t]) begin
            depends_q[t][read_slot] <= 1'b1;
          end
        end
      end

      // A line written by a single beat is allocated and filled together
      if (write_alloc) begin
        state_q[write_slot]   <= filled_at_alloc ? SlotPending : SlotGather;
        write_q[write_slot]   <= 1'b1;
        depends_q[write_slot] <= write_after;
        if (read_alloc && same_line) begin
          depends_q[write_slot][read_slot] <= 1'b1;
        end
      end

      if (issue) begin
        state_q[issue_slot] <= SlotIssued;
      end

      if (read_alloc && !read_free_i) begin
        read_count_q <= read_count_q + 1'b1;
      end else if (read_free_i && !read_alloc) begin
        read_count_q <= read_count_q - 1'b1;
      end

      free_count_q <= free_count_q - CountWidth'(read_alloc) - CountWidth'(write_alloc) +
                      CountWidth'(done_valid_i && done_write) + CountWidth'(read_free_i);
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_alloc) begin
      line_q[read_slot] <= read_alloc_line_i;
      id_q[read_slot]   <= read_alloc_id_i;
    end
    if (write_alloc) begin
      line_q[write_slot] <= write_alloc_line_i;
      id_q[write_slot]   <= write_alloc_id_i;
    end
  end

  // Issue
  vector_t issue_ok;
  vector_t issue_grant;
  logic [IndexWidth-1:0] issue_index;
  logic issue_any;
  logic op_valid_q;
  line_op_t op_q;

  for (genvar s = 0; s < NumSlots; s++) begin : g_issue_ok
    assign issue_ok[s] = state_q[s] == SlotPending && depends_q[s] == '0 &&
                         (!write_q[s] || write_allowed_i[s]);
  end

  lnc_rr_arbiter #(
      .NumRequesters(NumSlots)
  ) u_issue_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (issue_ok),
      .grant_o      (issue_grant),
      .grant_index_o(issue_index),
      .valid_o      (issue_any),
      .ready_i      (!op_valid_q || op_ready_i)
  );

  assign issue_slot = issue_index;
  assign issue = issue_any && (!op_valid_q || op_ready_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      op_valid_q <= 1'b0;
    end else if (!op_valid_q || op_ready_i) begin
      op_valid_q <= issue_any;
    end
  end

  // The operation is picked with the one-hot grant rather than the index,
  // which keeps the index encoder off the wide data path
  line_op_t issue_op;

  always_comb begin
    issue_op = '0;
    for (int s = 0; s < NumSlots; s++) begin
      if (issue_grant[s]) begin
        issue_op.slot |= slot_index_t'(s);
        issue_op.write |= write_q[s];
        issue_op.line |= line_q[s];
        issue_op.mask |= write_q[s] ? write_mask_i[s] : '0;
        issue_op.id |= id_q[s];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (issue) begin
      op_q <= issue_op;
    end
  end

  assign op_valid_o = op_valid_q;
  assign op_o = op_q;

`ifndef SYNTHESIS
  initial begin
    assert (NumSlots >= 2 && NumSlots <= (1 << TagWidth))
    else $fatal(1, "lnc_io_axi_slots: bridge_inflight must be 2 to %0d", 1 << TagWidth);
  end

  // Controls known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        read_alloc_req_i,
        read_start_i,
        read_hold_i,
        write_alloc_req_i,
        write_start_i,
        write_hold_i,
        write_alloc_take_i,
        write_filled_i,
        read_free_i,
        done_valid_i,
        op_ready_i
      }
  ));

  // Requests held under backpressure
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_o && !op_ready_i |=> op_valid_o && $stable(
      op_o
  ));

  // Allocation only of free slots, and never one slot twice
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_alloc_take_i |-> write_alloc_grant_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_alloc && write_alloc |-> read_slot != write_slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_alloc_grant_o || write_alloc_grant_o |-> any_free);
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(free_count_q) == $countones(free));
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_count_q <= CountWidth'(ReadLimit));
  if (SingleHolder) begin : g_single_holder
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(read_hold_i && write_hold_i));
  end

  // Slot numbers in range
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_filled_i |-> 32'(write_filled_slot_i) < NumSlots);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_free_i |-> 32'(read_free_slot_i) < NumSlots);

  // Transitions from the right states only
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_i |-> 32'(done_i.slot) < NumSlots && state_q[done_slot] == SlotIssued)
  else $error("lnc_io_axi_slots: completion for slot %0d, which is not in flight", done_slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_i && op_valid_o |-> op_o.slot != done_i.slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   read_free_i |-> state_q[free_slot] == SlotDone && !write_q[free_slot]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_filled_i |-> state_q[filled_slot] == SlotGather ||
                   (write_alloc && filled_at_alloc));

  // Read count matches the table
  vector_t read_busy;

  for (genvar s = 0; s < NumSlots; s++) begin : g_read_busy
    assign read_busy[s] = !free[s] && !write_q[s];
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(read_count_q) == $countones(
      read_busy
  ));

  // Dependencies point only at live slots that have not completed
  for (genvar s = 0; s < NumSlots; s++) begin : g_depends
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     state_q[s] inside {SlotFree, SlotDone} |-> depends_q[s] == '0);
    assert property (@(posedge clk_i) disable iff (!rst_ni) !depends_q[s][s]);
  end

  // No write shares its line with another operation at the ring side
  for (genvar a = 0; a < NumSlots; a++) begin : g_pair_a
    for (genvar b = a + 1; b < NumSlots; b++) begin : g_pair_b
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(state_q[a] == SlotIssued && state_q[b] == SlotIssued &&
                         line_q[a] == line_q[b] && (write_q[a] || write_q[b])))
      else $error("lnc_io_axi_slots: slots %0d and %0d in flight on one line with a write", a, b);
    end
  end
`endif

endmodule
