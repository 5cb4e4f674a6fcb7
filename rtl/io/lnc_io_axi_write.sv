// Write path of the DMA port. As W beats arrive, the gatherer takes a slot
// for each line of the AW burst and collects the strobed bytes and their mask
// in the line buffer. A burst holds an entry until all its lines have
// completed. Its B then leaves in AW order, and the next burst of its ID may
// issue.
module lnc_io_axi_write #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type axi_w_t = lnc_pkg::axi_w_t,
    parameter type axi_b_t = lnc_pkg::axi_b_t,
    parameter type burst_t = lnc_io_pkg::burst_t,
    parameter type line_done_t = lnc_io_pkg::line_done_t,
    parameter type line_write_t = lnc_io_pkg::line_write_t,
    localparam int unsigned NumSlots = Cfg.bridge_inflight
) (
    input  logic                                   clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                                   burst_valid_i,
    output logic                                   burst_ready_o,
    input  burst_t                                 burst_i,
    // W channel
    input  logic                                   w_valid_i,
    output logic                                   w_ready_o,
    input  axi_w_t                                 w_i,
    // Slot allocation and hand-over
    output logic                                   alloc_req_o,
    output logic                                   alloc_start_o,
    output logic                                   alloc_hold_o,
    output logic                                   alloc_take_o,
    output lnc_pkg::line_addr_t                    alloc_line_o,
    output lnc_pkg::axi_id_t                       alloc_id_o,
    input  logic                                   alloc_grant_i,
    input  lnc_io_pkg::slot_index_t                alloc_slot_i,
    output logic                                   filled_o,
    output lnc_io_pkg::slot_index_t                filled_slot_o,
    output logic                    [NumSlots-1:0] allowed_o,
    output lnc_pkg::line_mask_t     [NumSlots-1:0] mask_o,
    // Completions of write slots
    input  logic                                   done_valid_i,
    // Data belongs to reads only
    // verilator lint_off UNUSEDSIGNAL
    input  line_done_t                             done_i,
    // verilator lint_on UNUSEDSIGNAL
    // Line buffer read port of the ring side
    input  logic                                   buffer_read_i,
    input  lnc_io_pkg::slot_index_t                buffer_slot_i,
    output line_write_t                            buffer_o,
    // B channel
    output logic                                   b_valid_o,
    input  logic                                   b_ready_i,
    output axi_b_t                                 b_o
);

  import lnc_pkg::*;
  import lnc_io_pkg::*;

  localparam int unsigned NumEntries = NumSlots;
  localparam int unsigned IndexWidth = $clog2(NumSlots);
  localparam int unsigned CountWidth = $clog2(NumSlots + 1);
  localparam int unsigned BeatBytes = AxiStrbWidth;

  typedef logic [NumEntries-1:0] entry_vector_t;
  typedef logic [IndexWidth-1:0] entry_t;
  typedef logic [IndexWidth-1:0] slot_number_t;
  typedef logic [CountWidth-1:0] count_t;

  // Entry table: one per AW burst until its B response is queued
  entry_vector_t valid_q;
  entry_vector_t front_q;
  entry_vector_t older_q[NumEntries];
  entry_vector_t gather_done_q;
  entry_vector_t error_q;
  axi_id_t id_q[NumEntries];
  logic [1:0] resp_q[NumEntries];
  count_t count_q[NumEntries];
  entry_t slot_entry_q[NumSlots];
  line_mask_t [NumSlots-1:0] mask_q;

  // Gatherer: the burst whose W beats are arriving
  logic cur_valid_q;
  logic cur_ok_q;
  entry_t cur_entry_q;
  axi_id_t cur_id_q;
  beat_count_t cur_beats_q;
  logic [2:0] cur_size_q;
  line_offset_t cur_offset_q;
  line_offset_t cur_wrap_mask_q;
  logic cur_single_q;
  line_addr_t cur_line_q;
  logic cur_wrap_lines_q;
  logic [WrapLineWidth-1:0] cur_line_mask_q;
  line_count_t cur_lines_left_q;
  logic cur_more_lines_q;
  logic cur_revisit_q;
  logic cur_first_run_q;
  logic cur_need_slot_q;
  slot_index_t cur_slot_q;
  slot_index_t cur_first_slot_q;

  logic needs_alloc;
  logic w_take;
  logic beat_ok;
  logic last_beat;
  logic run_end;
  slot_index_t beat_slot;
  logic [LineOffsetWidth:0] container_end;

  // The slot pool grants reads behind this request in the same cycle, so the
  // count's zero test is kept in a flag of its own
  assign needs_alloc = cur_valid_q && cur_ok_q && cur_need_slot_q && cur_more_lines_q;
  assign alloc_req_o = needs_alloc;
  assign alloc_start_o = needs_alloc && cur_revisit_q && cur_first_run_q;
  assign alloc_hold_o = cur_valid_q && cur_ok_q && cur_revisit_q && !cur_first_run_q &&
                        cur_more_lines_q;
  assign alloc_line_o = cur_line_q;
  assign alloc_id_o = cur_id_q;
  assign w_ready_o = cur_valid_q && (!needs_alloc || alloc_grant_i);
  assign w_take = w_valid_i && w_ready_o;
  assign alloc_take_o = w_take && needs_alloc;
  assign beat_ok = w_take && cur_ok_q;

  // A run that starts with no line left to take is the return to the first line
  always_comb begin
    if (needs_alloc) begin
      beat_slot = alloc_slot_i;
    end else if (cur_need_slot_q) begin
      beat_slot = cur_first_slot_q;
    end else begin
      beat_slot = cur_slot_q;
    end
  end

  assign container_end = next_container(cur_offset_q, cur_size_q);
  assign last_beat = cur_beats_q == beat_count_t'(1);
  assign run_end = last_beat || (!cur_single_q && container_end[LineOffsetWidth]);
  assign filled_o = beat_ok && run_end && !(cur_revisit_q && cur_first_run_q);
  assign filled_slot_o = beat_slot;

  // Byte lanes of the beat: from the address up to the end of its container
  logic [BeatBytes-1:0] lanes;
  logic [BeatBytes-1:0] strobes;
  line_mask_t line_strobes;

  for (genvar b = 0; b < BeatBytes; b++) begin : g_lanes
    line_offset_t position;
    assign position = {cur_offset_q[LineOffsetWidth-1], 5'(b)};
    assign lanes[b] = position >= cur_offset_q && {1'b0, position} < container_end;
  end

  assign strobes = w_i.strb & lanes;
  assign line_strobes = cur_offset_q[LineOffsetWidth-1] ? {strobes, BeatBytes'(0)} :
                                                          {BeatBytes'(0), strobes};

  // Burst intake
  entry_t new_entry;
  logic entry_free;
  logic take;
  logic retire;
  entry_t retire_entry;
  entry_vector_t retire_vector;

  always_comb begin
    new_entry = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (!valid_q[e]) new_entry = entry_t'(e);
    end
  end

  assign entry_free = valid_q != '1;
  assign burst_ready_o = entry_free && (!cur_valid_q || (w_take && last_beat));
  assign take = burst_valid_i && burst_ready_o;

  // Gatherer registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cur_valid_q <= 1'b0;
      cur_ok_q <= 1'b0;
      cur_entry_q <= '0;
      cur_beats_q <= '0;
      cur_size_q <= '0;
      cur_offset_q <= '0;
      cur_wrap_mask_q <= '0;
      cur_single_q <= 1'b0;
      cur_wrap_lines_q <= 1'b0;
      cur_line_mask_q <= '0;
      cur_lines_left_q <= '0;
      cur_more_lines_q <= 1'b0;
      cur_revisit_q <= 1'b0;
      cur_first_run_q <= 1'b0;
      cur_need_slot_q <= 1'b0;
      cur_slot_q <= '0;
      cur_first_slot_q <= '0;
    end else begin
      if (w_take) begin
        cur_slot_q <= beat_slot;
        cur_beats_q <= cur_beats_q - 1'b1;
        cur_offset_q <= next_offset(cur_offset_q, cur_size_q, cur_wrap_mask_q);
        cur_need_slot_q <= run_end;
        if (run_end) begin
          cur_first_run_q <= 1'b0;
        end
        if (last_beat) begin
          cur_valid_q <= 1'b0;
        end
      end
      if (alloc_take_o) begin
        cur_lines_left_q <= cur_lines_left_q - 1'b1;
        cur_more_lines_q <= cur_lines_left_q != line_count_t'(1);
        if (cur_first_run_q) begin
          cur_first_slot_q <= alloc_slot_i;
        end
      end
      if (take) begin
        cur_valid_q <= 1'b1;
        cur_ok_q <= burst_i.resp == AxiRespOkay;
        cur_entry_q <= new_entry;
        cur_beats_q <= burst_i.beats;
        cur_size_q <= burst_i.size;
        cur_offset_q <= burst_i.offset;
        cur_wrap_mask_q <= burst_i.wrap_mask;
        cur_single_q <= burst_i.single_run;
        cur_wrap_lines_q <= burst_i.wrap_lines;
        cur_line_mask_q <= burst_i.line_mask;
        cur_lines_left_q <= burst_i.lines;
        cur_more_lines_q <= burst_i.lines != '0;
        cur_revisit_q <= burst_i.revisit;
        cur_first_run_q <= 1'b1;
        cur_need_slot_q <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_take_o) begin
      cur_line_q <= next_line(cur_line_q, cur_wrap_lines_q, cur_line_mask_q);
    end
    if (take) begin
      cur_id_q   <= burst_i.id;
      cur_line_q <= burst_i.line;
    end
  end

  // Line buffer and byte masks
  localparam int unsigned BufferAddrWidth = (NumSlots > 1) ? IndexWidth : 1;

  lnc_sram_1r1w #(
      .Depth    (NumSlots),
      .Width    (LineWidth),
      .LaneWidth(8)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (buffer_read_i),
      .read_addr_i (BufferAddrWidth'(buffer_slot_i)),
      .read_data_o (buffer_o.data),
      .write_i     (beat_ok),
      .write_addr_i(BufferAddrWidth'(beat_slot)),
      .write_data_i({w_i.data, w_i.data}),
      .write_mask_i(line_strobes)
  );

  always_ff @(posedge clk_i) begin
    if (beat_ok) begin
      mask_q[beat_slot] <= (needs_alloc ? '0 : mask_q[beat_slot]) | line_strobes;
    end
    if (buffer_read_i) begin
      buffer_o.mask <= mask_q[buffer_slot_i];
    end
    if (alloc_take_o) begin
      slot_entry_q[slot_number_t'(alloc_slot_i)] <= cur_entry_q;
    end
  end

  assign mask_o = mask_q;

  // Entry order, with the front bits registered
  entry_vector_t valid_d;
  entry_vector_t older_d [NumEntries];
  entry_vector_t same_id;

  for (genvar e = 0; e < NumEntries; e++) begin : g_same_id
    assign same_id[e] = valid_q[e] && id_q[e] == burst_i.id;
  end

  always_comb begin
    valid_d = valid_q & ~retire_vector;
    for (int e = 0; e < NumEntries; e++) begin
      older_d[e] = older_q[e] & ~retire_vector;
    end
    if (take) begin
      valid_d[new_entry] = 1'b1;
      older_d[new_entry] = same_id & ~retire_vector;
    end
  end

  // The front bits are worked out for both outcomes of the intake, which
  // arrives late from the W channel, and chosen by it last
  logic front_new;
  entry_vector_t front_kept;

  assign front_new = (same_id & ~retire_vector) == '0;

  for (genvar e = 0; e < NumEntries; e++) begin : g_front
    assign front_kept[e] = valid_q[e] && !retire_vector[e] && (older_q[e] & ~retire_vector) == '0;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      front_q <= '0;
      for (int e = 0; e < NumEntries; e++) begin
        older_q[e] <= '0;
      end
    end else begin
      valid_q <= valid_d;
      for (int e = 0; e < NumEntries; e++) begin
        older_q[e] <= older_d[e];
        front_q[e] <= (take && new_entry == entry_t'(e)) ? front_new : front_kept[e];
      end
    end
  end

  // Write slots allowed to issue
  // The flag of a slot is registered from the front bits of its entry, so it
  // rises a cycle after the entry reaches the front. That only delays issue,
  // because an entry leaves the front only when it retires, after all of
  // its slots have completed.
  logic [NumSlots-1:0] allowed_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      allowed_q <= '0;
    end else begin
      for (int s = 0; s < NumSlots; s++) begin
        if (alloc_take_o && slot_number_t'(alloc_slot_i) == slot_number_t'(s)) begin
          allowed_q[s] <= front_q[cur_entry_q];
        end else begin
          allowed_q[s] <= front_q[slot_entry_q[s]];
        end
      end
    end
  end

  assign allowed_o = allowed_q;

  // Line counts and errors per entry
  entry_t done_entry;
  entry_vector_t adding;
  entry_vector_t removing;

  assign done_entry = slot_entry_q[slot_number_t'(done_i.slot)];

  for (genvar e = 0; e < NumEntries; e++) begin : g_count_steps
    assign adding[e]   = alloc_take_o && cur_entry_q == entry_t'(e);
    assign removing[e] = done_valid_i && done_entry == entry_t'(e);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      gather_done_q <= '0;
      error_q <= '0;
      for (int e = 0; e < NumEntries; e++) begin
        count_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        count_q[e] <= count_q[e] + count_t'(adding[e]) - count_t'(removing[e]);
      end
      if (done_valid_i && done_i.error) begin
        error_q[done_entry] <= 1'b1;
      end
      if (w_take && last_beat) begin
        gather_done_q[cur_entry_q] <= 1'b1;
      end
      if (take) begin
        gather_done_q[new_entry] <= 1'b0;
        error_q[new_entry] <= 1'b0;
        count_q[new_entry] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (take) begin
      id_q[new_entry]   <= burst_i.id;
      resp_q[new_entry] <= burst_i.resp;
    end
  end

  // Retirement: one B response a cycle, lowest entry first
  entry_vector_t finished;
  logic b_in_ready;
  axi_b_t b_in;
  // Occupancy is not needed
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] b_count;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar e = 0; e < NumEntries; e++) begin : g_finished
    assign finished[e] = front_q[e] && gather_done_q[e] && count_q[e] == '0;
  end

  always_comb begin
    retire_entry = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (finished[e]) retire_entry = entry_t'(e);
    end
  end

  assign retire = finished != '0 && b_in_ready;
  assign retire_vector = retire ? entry_vector_t'(1) << retire_entry : '0;

  always_comb begin
    b_in = '0;
    b_in.id = id_q[retire_entry];
    if (resp_q[retire_entry] != AxiRespOkay) begin
      b_in.resp = resp_q[retire_entry];
    end else begin
      b_in.resp = error_q[retire_entry] ? AxiRespSlverr : AxiRespOkay;
    end
  end

  lnc_fifo #(
      .Depth (2),
      .data_t(axi_b_t)
  ) u_b_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (retire),
      .in_ready_o (b_in_ready),
      .in_data_i  (b_in),
      .out_valid_o(b_valid_o),
      .out_ready_i(b_ready_i),
      .out_data_o (b_o),
      .count_o    (b_count)
  );

`ifndef SYNTHESIS
  // Front bits follow the order bits
  for (genvar e = 0; e < NumEntries; e++) begin : g_front_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     front_q[e] == (valid_q[e] && older_q[e] == '0));
  end

  // Handshakes and controls
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {burst_valid_i, w_valid_i, alloc_grant_i, done_valid_i, buffer_read_i, b_ready_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   burst_valid_i && !burst_ready_o |=> burst_valid_i && $stable(
      burst_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_grant_i |-> alloc_req_o);

  // WLAST marks the beat that the burst length says is last
  assert property (@(posedge clk_i) disable iff (!rst_ni) w_take |-> w_i.last == last_beat)
  else $error("lnc_io_axi_write: WLAST %0b on a beat with %0d left", w_i.last, cur_beats_q);

  // A slot's registered flag never outlives the front bit of its live entry
  for (genvar s = 0; s < NumSlots; s++) begin : g_allowed_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     allowed_q[s] && valid_q[slot_entry_q[s]] |-> front_q[slot_entry_q[s]]);
  end

  // Entries: intake into a free one, completions of counted lines
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !valid_q[new_entry]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_i |-> valid_q[done_entry] && count_q[done_entry] != '0);

  // The first line of a returning burst stays open until the burst ends
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_take && cur_ok_q && cur_need_slot_q && !needs_alloc |->
                   cur_revisit_q && !cur_first_run_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni) cur_more_lines_q == (cur_lines_left_q != '0));

  // A burst that is served takes exactly its line count
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   w_take && last_beat && cur_ok_q |->
                   cur_lines_left_q == line_count_t'(needs_alloc));
`endif

endmodule
