// Read path of the DMA port. The splitter takes a slot for each line of an
// AR burst and chains the slots of the burst in a list. For the oldest burst
// of an ID whose next line has arrived, the scheduler queues a run of the
// beats in that line, and the beat engine sends them on R from the buffer.
module lnc_io_axi_read #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type axi_r_t = lnc_pkg::axi_r_t,
    parameter type burst_t = lnc_io_pkg::burst_t,
    parameter type line_done_t = lnc_io_pkg::line_done_t,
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
    // Slot allocation
    output logic                                   alloc_req_o,
    output logic                                   alloc_start_o,
    output logic                                   alloc_hold_o,
    output lnc_pkg::line_addr_t                    alloc_line_o,
    output lnc_pkg::axi_id_t                       alloc_id_o,
    input  logic                                   alloc_grant_i,
    input  lnc_io_pkg::slot_index_t                alloc_slot_i,
    // Line data arrival
    input  logic                    [NumSlots-1:0] slot_ready_i,
    input  logic                    [NumSlots-1:0] slot_error_i,
    input  logic                                   done_valid_i,
    // The error flag is kept by the slot pool
    // verilator lint_off UNUSEDSIGNAL
    input  line_done_t                             done_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                                   free_o,
    output lnc_io_pkg::slot_index_t                free_slot_o,
    // R channel
    output logic                                   r_valid_o,
    input  logic                                   r_ready_i,
    output axi_r_t                                 r_o
);

  import lnc_pkg::*;
  import lnc_io_pkg::*;

  localparam int unsigned NumEntries = NumSlots;
  localparam int unsigned IndexWidth = $clog2(NumSlots);
  localparam int unsigned CountWidth = $clog2(NumSlots + 1);
  localparam int unsigned RunDepth = 4;
  localparam int unsigned BeatDepth = 4;
  localparam int unsigned RunQueueWidth = $clog2(RunDepth + 1);
  localparam int unsigned BeatQueueWidth = $clog2(BeatDepth + 1);
  localparam int unsigned BeatWidth = AxiDataWidth;

  typedef logic [NumEntries-1:0] entry_vector_t;
  typedef logic [IndexWidth-1:0] entry_t;
  typedef logic [IndexWidth-1:0] slot_number_t;
  typedef logic [CountWidth-1:0] count_t;

  // Entry table: one per AR burst until its last run is queued
  entry_vector_t valid_q;
  entry_vector_t front_q;
  entry_vector_t older_q[NumEntries];
  entry_vector_t split_done_q;
  entry_vector_t single_run_q;
  entry_vector_t revisit_q;
  axi_id_t id_q[NumEntries];
  logic [1:0] resp_q[NumEntries];
  beat_count_t beats_q[NumEntries];
  logic [2:0] size_q[NumEntries];
  line_offset_t offset_q[NumEntries];
  line_offset_t wrap_mask_q[NumEntries];
  slot_index_t first_slot_q[NumEntries];
  slot_index_t head_q[NumEntries];
  count_t count_q[NumEntries];
  slot_index_t next_slot_q[NumSlots];

  // Splitter: the line walk of the burst taking slots
  logic split_valid_q;
  line_addr_t split_line_q;
  line_count_t split_left_q;
  logic split_wrap_q;
  logic [WrapLineWidth-1:0] split_mask_q;
  entry_t split_entry_q;
  axi_id_t split_id_q;
  logic split_first_q;
  logic split_revisit_q;
  slot_index_t split_tail_q;
  logic append;
  logic split_last;

  assign alloc_req_o = split_valid_q;
  assign alloc_start_o = split_valid_q && split_revisit_q && split_first_q;
  assign alloc_hold_o = split_valid_q && split_revisit_q && !split_first_q;
  assign alloc_line_o = split_line_q;
  assign alloc_id_o = split_id_q;
  assign append = split_valid_q && alloc_grant_i;
  assign split_last = append && split_left_q == line_count_t'(1);

  // Burst intake
  entry_t new_entry;
  logic   entry_free;
  logic   take;
  logic   take_ok;

  always_comb begin
    new_entry = '0;
    for (int e = NumEntries - 1; e >= 0; e--) begin
      if (!valid_q[e]) new_entry = entry_t'(e);
    end
  end

  assign entry_free = valid_q != '1;
  assign burst_ready_o = entry_free && (!split_valid_q || split_last);
  assign take = burst_valid_i && burst_ready_o;
  assign take_ok = take && burst_i.resp == AxiRespOkay;

  // Run pick, a cycle ahead of the run computation
  logic run_push;
  logic [RunQueueWidth-1:0] run_count;
  logic pick_valid_q;
  entry_t pick_entry_q;
  slot_index_t pick_slot_q;
  logic pick_revisit_q;
  logic [1:0] pick_resp_q;
  beat_count_t pick_beats_q;
  logic [2:0] pick_size_q;
  line_offset_t pick_offset_q;
  line_offset_t pick_wrap_mask_q;
  axi_id_t pick_id_q;
  logic pick_single_run_q;
  logic pick_keep_slot_q;
  entry_vector_t head_ready_q;
  entry_vector_t revisit_ready;
  entry_vector_t eligible;
  // The index alone selects the entry
  entry_vector_t pick_grant;
  entry_t pick_index;
  logic pick_any;
  entry_vector_t pick_grant_q;
  logic run_room_q;

  for (genvar e = 0; e < NumEntries; e++) begin : g_eligible
    assign revisit_ready[e] = revisit_q[e] && split_done_q[e] && count_q[e] == '0;
    assign eligible[e] = front_q[e] && run_room_q &&
                         (resp_q[e] != AxiRespOkay || head_ready_q[e] || revisit_ready[e]) &&
                         !pick_grant_q[e];
  end

  // Every grant is taken, so the arbiter's ready is tied high
  lnc_rr_arbiter #(
      .NumRequesters(NumEntries)
  ) u_pick_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (eligible),
      .grant_o      (pick_grant),
      .grant_index_o(pick_index),
      .valid_o      (pick_any),
      .ready_i      (1'b1)
  );

  // Run queue room for the next pick, with and without this cycle's pick
  logic [RunQueueWidth:0] run_count_next;
  logic run_pop;

  assign run_count_next = (RunQueueWidth + 1)'(run_count) + (RunQueueWidth + 1)'(pick_valid_q) -
      (RunQueueWidth + 1)'(run_pop);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_valid_q <= 1'b0;
      pick_grant_q <= '0;
      run_room_q   <= 1'b1;
    end else begin
      pick_valid_q <= pick_any;
      pick_grant_q <= pick_grant;
      if (pick_any) begin
        run_room_q <= 32'(run_count_next) + 1 < RunDepth;
      end else begin
        run_room_q <= 32'(run_count_next) < RunDepth;
      end
    end
  end

  // The picked entry's fields are copied here, so that the run computation
  // starts from registers. No write reaches them before the run: the entry
  // of the run in flight cannot be picked, and intake only fills free entries.
  // The fields are selected with the one-hot grant rather than the index,
  // which keeps the index encoder off these paths
  logic picked_revisit;
  slot_index_t picked_slot;
  logic [1:0] picked_resp;
  beat_count_t picked_beats;
  logic [2:0] picked_size;
  line_offset_t picked_offset;
  line_offset_t picked_wrap_mask;
  axi_id_t picked_id;
  logic picked_single_run;
  logic picked_keep_slot;

  always_comb begin
    picked_revisit = 1'b0;
    picked_slot = '0;
    picked_resp = '0;
    picked_beats = '0;
    picked_size = '0;
    picked_offset = '0;
    picked_wrap_mask = '0;
    picked_id = '0;
    picked_single_run = 1'b0;
    picked_keep_slot = 1'b0;
    for (int e = 0; e < NumEntries; e++) begin
      if (pick_grant[e]) begin
        picked_revisit |= revisit_ready[e];
        picked_slot |= revisit_ready[e] ? first_slot_q[e] : head_q[e];
        picked_resp |= resp_q[e];
        picked_beats |= beats_q[e];
        picked_size |= size_q[e];
        picked_offset |= offset_q[e];
        picked_wrap_mask |= wrap_mask_q[e];
        picked_id |= id_q[e];
        picked_single_run |= single_run_q[e];
        picked_keep_slot |= revisit_q[e] && offset_q[e] != '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (pick_any) begin
      pick_entry_q <= pick_index;
      pick_revisit_q <= picked_revisit;
      pick_slot_q <= picked_slot;
      pick_resp_q <= picked_resp;
      pick_beats_q <= picked_beats;
      pick_size_q <= picked_size;
      pick_offset_q <= picked_offset;
      pick_wrap_mask_q <= picked_wrap_mask;
      pick_id_q <= picked_id;
      pick_single_run_q <= picked_single_run;
      pick_keep_slot_q <= picked_keep_slot;
    end
  end

  // Run computation for the picked entry
  read_run_t run;
  logic pick_error;
  line_offset_t pick_aligned;
  logic [LineOffsetWidth:0] beats_to_end;
  logic [BeatCountWidth:0] beats_past_end;
  logic whole_run;
  beat_count_t pick_beats;
  logic pop;
  logic retire;
  entry_vector_t pick_vector;
  entry_vector_t retire_vector;

  assign pick_error = pick_resp_q != AxiRespOkay;
  assign pick_beats = pick_beats_q;
  assign pick_aligned = pick_offset_q & ~line_offset_t'((7'd1 << pick_size_q) - 7'd1);
  assign beats_to_end = (7'd64 - {1'b0, pick_aligned}) >> pick_size_q;

  // One subtraction gives both whether the run ends the burst and the beats
  // left after it
  assign beats_past_end = {1'b0, pick_beats} - (BeatCountWidth + 1)'(beats_to_end);
  assign whole_run = pick_error || pick_single_run_q || beats_past_end[BeatCountWidth] ||
      beats_past_end == '0;

  // An error run reads slot 0 and drops the data
  always_comb begin
    run.slot = pick_error ? '0 : pick_slot_q;
    run.id = pick_id_q;
    run.size = pick_size_q;
    run.offset = pick_offset_q;
    run.wrap_mask = pick_wrap_mask_q;
    if (whole_run) begin
      run.beats = pick_beats;
    end else begin
      run.beats = beat_count_t'(beats_to_end);
    end
    run.last = whole_run;
    // The first run of a burst that comes back to its first line keeps the slot
    run.free = !pick_error && !pick_keep_slot_q;
    if (pick_error) begin
      run.resp = pick_resp_q;
    end else begin
      run.resp = slot_error_i[slot_number_t'(pick_slot_q)] ? AxiRespSlverr : AxiRespOkay;
    end
  end

  assign run_push = pick_valid_q;
  assign pop = pick_valid_q && !pick_error && !pick_revisit_q;
  assign retire = pick_valid_q && run.last;
  assign pick_vector = entry_vector_t'(1) << pick_entry_q;
  assign retire_vector = retire ? pick_vector : '0;

  // Entry order: valid and older-than bits, with the front bits registered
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

  // Front bits for either outcome of the run, so that the run's length only
  // picks one at the end
  entry_vector_t front_kept;
  entry_vector_t front_retired;

  always_comb begin
    for (int e = 0; e < NumEntries; e++) begin
      front_kept[e] = valid_q[e] && older_q[e] == '0;
      front_retired[e] = valid_q[e] && !pick_vector[e] && (older_q[e] & ~pick_vector) == '0;
    end
    if (take) begin
      front_kept[new_entry] = same_id == '0;
      front_retired[new_entry] = (same_id & ~pick_vector) == '0;
    end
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
      front_q <= retire ? front_retired : front_kept;
      for (int e = 0; e < NumEntries; e++) begin
        older_q[e] <= older_d[e];
      end
    end
  end

  // Slot lists: the splitter appends, the run computation pops
  entry_vector_t appending;
  entry_vector_t popping;
  logic link;

  for (genvar e = 0; e < NumEntries; e++) begin : g_list
    assign appending[e] = append && split_entry_q == entry_t'(e);
    assign popping[e]   = pop && pick_entry_q == entry_t'(e);
  end

  // The tail is linked only while the list keeps an element
  assign link = append && count_q[split_entry_q] != count_t'(popping[split_entry_q]);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_done_q <= '0;
      for (int e = 0; e < NumEntries; e++) begin
        count_q[e] <= '0;
      end
    end else begin
      for (int e = 0; e < NumEntries; e++) begin
        count_q[e] <= count_q[e] + count_t'(appending[e]) - count_t'(popping[e]);
      end
      if (split_last) begin
        split_done_q[split_entry_q] <= 1'b1;
      end
      if (take) begin
        split_done_q[new_entry] <= !take_ok;
        count_q[new_entry] <= '0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int e = 0; e < NumEntries; e++) begin
      if (popping[e] && count_q[e] != count_t'(1)) begin
        head_q[e] <= next_slot_q[slot_number_t'(head_q[e])];
      end else if (appending[e] && count_q[e] == count_t'(popping[e])) begin
        head_q[e] <= alloc_slot_i;
      end
    end
    if (link) begin
      next_slot_q[slot_number_t'(split_tail_q)] <= alloc_slot_i;
    end
    if (append && split_first_q) begin
      first_slot_q[split_entry_q] <= alloc_slot_i;
    end
  end

  // Entry fields: loaded at intake, advanced by each run
  always_ff @(posedge clk_i) begin
    if (pick_valid_q) begin
      beats_q[pick_entry_q]  <= whole_run ? '0 : beats_past_end[BeatCountWidth-1:0];
      offset_q[pick_entry_q] <= '0;
    end
    if (take) begin
      id_q[new_entry] <= burst_i.id;
      resp_q[new_entry] <= burst_i.resp;
      beats_q[new_entry] <= burst_i.beats;
      size_q[new_entry] <= burst_i.size;
      offset_q[new_entry] <= burst_i.offset;
      wrap_mask_q[new_entry] <= burst_i.wrap_mask;
      single_run_q[new_entry] <= burst_i.single_run;
      revisit_q[new_entry] <= burst_i.revisit;
    end
  end

  // Splitter registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      split_valid_q <= 1'b0;
      split_left_q <= '0;
      split_wrap_q <= 1'b0;
      split_mask_q <= '0;
      split_entry_q <= '0;
      split_first_q <= 1'b0;
      split_revisit_q <= 1'b0;
      split_tail_q <= '0;
    end else begin
      if (append) begin
        split_left_q  <= split_left_q - 1'b1;
        split_first_q <= 1'b0;
        split_tail_q  <= alloc_slot_i;
        if (split_last) begin
          split_valid_q <= 1'b0;
        end
      end
      if (take_ok) begin
        split_valid_q <= 1'b1;
        split_left_q <= burst_i.lines;
        split_wrap_q <= burst_i.wrap_lines;
        split_mask_q <= burst_i.line_mask;
        split_entry_q <= new_entry;
        split_first_q <= 1'b1;
        split_revisit_q <= burst_i.revisit;
      end
    end
  end

  // The line is chosen ahead of the grant, which comes late from the write
  // side's request, and the grant only enables the load
  logic split_reload;
  logic split_step;

  assign split_reload = burst_valid_i && burst_i.resp == AxiRespOkay && entry_free &&
      (!split_valid_q || split_left_q == line_count_t'(1));
  assign split_step = split_valid_q ? alloc_grant_i : split_reload;

  always_ff @(posedge clk_i) begin
    if (split_step) begin
      split_line_q <= split_reload ? burst_i.line :
          next_line(split_line_q, split_wrap_q, split_mask_q);
    end
    if (take_ok) begin
      split_id_q <= burst_i.id;
    end
  end

  // Run queue
  logic run_valid;
  read_run_t run_head;

  lnc_fifo #(
      .Depth (RunDepth),
      .data_t(read_run_t)
  ) u_run_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (run_push),
      // Room is reserved at the pick
      // verilator lint_off PINCONNECTEMPTY
      .in_ready_o (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data_i  (run),
      .out_valid_o(run_valid),
      .out_ready_i(run_pop),
      .out_data_o (run_head),
      .count_o    (run_count)
  );

  // Beat engine
  logic [BeatQueueWidth-1:0] beat_count;
  logic in_run_q;
  line_offset_t beat_offset_q;
  beat_count_t beat_left_q;
  line_offset_t beat_offset;
  beat_count_t beat_left;
  logic beat;
  logic run_end;
  logic stage_valid_q;
  logic stage_upper_q;
  logic stage_zero_q;
  axi_id_t stage_id_q;
  logic [1:0] stage_resp_q;
  logic stage_last_q;

  assign beat_offset = in_run_q ? beat_offset_q : run_head.offset;
  assign beat_left = in_run_q ? beat_left_q : run_head.beats;
  assign beat = run_valid && 32'(beat_count) + 32'(stage_valid_q) < BeatDepth;
  assign run_end = beat_left == beat_count_t'(1);
  assign run_pop = beat && run_end;

  // The slot is released a cycle after its last buffer read
  logic free_q;
  slot_index_t free_slot_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      free_q <= 1'b0;
    end else begin
      free_q <= run_pop && run_head.free;
    end
  end

  always_ff @(posedge clk_i) begin
    if (run_pop) begin
      free_slot_q <= run_head.slot;
    end
  end

  assign free_o = free_q;
  assign free_slot_o = free_slot_q;

  // Whether each list's head slot has its line, registered. It is worked
  // out from the head and the slot states of the next cycle, which keeps the
  // slot lookup off the pick path.
  logic [NumSlots-1:0] ready_next;
  entry_vector_t head_ready_d;

  always_comb begin
    for (int s = 0; s < NumSlots; s++) begin
      ready_next[s] = (slot_ready_i[s] && !(free_q && free_slot_q == slot_index_t'(s))) ||
                      (done_valid_i && done_i.slot == slot_index_t'(s));
    end
    for (int e = 0; e < NumEntries; e++) begin
      if (count_q[e] + count_t'(appending[e]) - count_t'(popping[e]) == '0 ||
          (take && new_entry == entry_t'(e))) begin
        head_ready_d[e] = 1'b0;
      end else if (popping[e] && count_q[e] != count_t'(1)) begin
        head_ready_d[e] = ready_next[slot_number_t'(next_slot_q[slot_number_t'(head_q[e])])];
      end else if (appending[e] && count_q[e] == count_t'(popping[e])) begin
        head_ready_d[e] = 1'b0;
      end else begin
        head_ready_d[e] = ready_next[slot_number_t'(head_q[e])];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      head_ready_q <= '0;
    end else begin
      head_ready_q <= head_ready_d;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_run_q <= 1'b0;
      beat_offset_q <= '0;
      beat_left_q <= '0;
      stage_valid_q <= 1'b0;
    end else begin
      stage_valid_q <= beat;
      if (beat) begin
        in_run_q <= !run_end;
        beat_offset_q <= next_offset(beat_offset, run_head.size, run_head.wrap_mask);
        beat_left_q <= beat_left - 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (beat) begin
      stage_upper_q <= beat_offset[LineOffsetWidth-1];
      stage_zero_q <= run_head.resp != AxiRespOkay;
      stage_id_q <= run_head.id;
      stage_resp_q <= run_head.resp;
      stage_last_q <= run_head.last && run_end;
    end
  end

  // Line buffer
  localparam int unsigned BufferAddrWidth = (NumSlots > 1) ? IndexWidth : 1;
  line_data_t buffer_data;
  axi_r_t beat_out;

  lnc_sram_1r1w #(
      .Depth(NumSlots),
      .Width(LineWidth)
  ) u_buffer (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (beat),
      .read_addr_i (BufferAddrWidth'(run_head.slot)),
      .read_data_o (buffer_data),
      .write_i     (done_valid_i),
      .write_addr_i(BufferAddrWidth'(done_i.slot)),
      .write_data_i(done_i.data),
      .write_mask_i(1'b1)
  );

  always_comb begin
    beat_out.id   = stage_id_q;
    beat_out.resp = stage_resp_q;
    beat_out.last = stage_last_q;
    if (stage_zero_q) begin
      beat_out.data = '0;
    end else begin
      beat_out.data = stage_upper_q ? buffer_data[BeatWidth+:BeatWidth] : buffer_data[BeatWidth-1:0];
    end
  end

  // R queue, with room reserved when a beat reads the buffer
  lnc_fifo #(
      .Depth (BeatDepth),
      .data_t(axi_r_t)
  ) u_beat_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (stage_valid_q),
      // Room is reserved at the buffer read
      // verilator lint_off PINCONNECTEMPTY
      .in_ready_o (),
      // verilator lint_on PINCONNECTEMPTY
      .in_data_i  (beat_out),
      .out_valid_o(r_valid_o),
      .out_ready_i(r_ready_i),
      .out_data_o (r_o),
      .count_o    (beat_count)
  );

`ifndef SYNTHESIS
  // Handshakes and controls
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {burst_valid_i, alloc_grant_i, done_valid_i, r_ready_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   burst_valid_i && !burst_ready_o |=> burst_valid_i && $stable(
      burst_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_grant_i |-> alloc_req_o);

  // The early line load matches the intake and the walk
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   split_step == (append || take_ok) && (split_step && split_reload) == take_ok);

  // The tail is a slot of the burst being split
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   split_valid_q && !split_first_q |-> 32'(split_tail_q) < NumSlots);

  // Reserved room is never overrun
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_push |-> 32'(run_count) < RunDepth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) stage_valid_q |-> 32'(beat_count) < BeatDepth);

  // A queued run has its line, runs have beats, and a list never runs dry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_push && !pick_error |-> slot_ready_i[slot_number_t'(pick_slot_q)]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) run_push |-> run.beats != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_valid_q |-> valid_q[pick_entry_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> count_q[pick_entry_q] != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) take |-> !valid_q[new_entry]);

  // The registered head state matches the slot pool
  for (genvar e = 0; e < NumEntries; e++) begin : g_head_ready_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     head_ready_q[e] == (count_q[e] != '0 && slot_ready_i[slot_number_t'(head_q[e])]))
    else $error("lnc_io_axi_read: head state of entry %0d disagrees with its slot", e);
  end

  // The registered front bits and the run queue room match what they stand for
  for (genvar e = 0; e < NumEntries; e++) begin : g_front_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     front_q[e] == (valid_q[e] && older_q[e] == '0))
    else $error("lnc_io_axi_read: front bit of entry %0d disagrees with the entry order", e);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   run_room_q == (32'(run_count) + 32'(pick_valid_q) < RunDepth));

  // An entry retires with its last beat scheduled and its line walk finished
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   retire |-> split_done_q[pick_entry_q] &&
                   count_q[pick_entry_q] == count_t'(pop));

  // The buffer is not read in the cycle its line arrives
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   beat && run_head.resp == AxiRespOkay && done_valid_i |->
                   run_head.slot != done_i.slot);
`endif

endmodule
