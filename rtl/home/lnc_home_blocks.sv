// Incoming-block buffers of a home: write-backs, DMA writes, the home's copy
// of a dirty DataReply and eviction notices. Each entry writes its data to
// memory under one of a few write tags and, separately, looks its line up in
// the state cache in block-slot cycles until it hits, then updates the bits.
// An entry needs no tracker and no block slot, and the entries take turns at
// the lookup, so every taken block drains.
module lnc_home_blocks #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type mem_cmd_t = lnc_pkg::mem_cmd_t,
    parameter type mem_done_t = lnc_pkg::mem_done_t,
    parameter int unsigned Entries = 4,
    parameter int unsigned WriteTags = 4,
    parameter int unsigned TagBase = 12
) (
    input  logic                              clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                              rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Intake from the stop
    input  logic                              alloc_valid_i,
    input  lnc_pkg::line_addr_t               alloc_line_i,
    input  logic                              alloc_write_i,
    input  lnc_pkg::line_mask_t               alloc_mask_i,
    input  lnc_pkg::line_data_t               alloc_data_i,
    input  logic                              alloc_cached_i,
    output logic                              room_o,
    // Ordering table lookup
    input  lnc_pkg::line_addr_t               compare_line_i,
    output logic                              compare_busy_o,
    // State cache, lookups only when the top offers the cycle
    input  logic                              lookup_slot_i,
    output logic                              lookup_valid_o,
    output lnc_pkg::line_addr_t               lookup_line_o,
    input  logic                              result_valid_i,
    input  logic                              result_hit_i,
    input  logic                              result_pinned_i,
    output logic                              update_valid_o,
    output lnc_pkg::line_addr_t               update_line_o,
    output logic                              update_cached_o,
    // Entries still waiting for their bits
    output logic                [Entries-1:0] waiting_o,
    output lnc_pkg::line_addr_t [Entries-1:0] waiting_line_o,
    output logic                              stuck_o,
    // Memory writes
    output logic                              mem_cmd_valid_o,
    input  logic                              mem_cmd_ready_i,
    output mem_cmd_t                          mem_cmd_o,
    input  logic                              mem_done_valid_i,
    // Write completions carry no data
    // verilator lint_off UNUSEDSIGNAL
    input  mem_done_t                         mem_done_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic                              write_error_o,
    output lnc_pkg::addr_t                    write_error_addr_o
);

  import lnc_pkg::*;

  localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned WriteTagWidth = (WriteTags > 1) ? $clog2(WriteTags) : 1;

  typedef logic [EntryWidth-1:0] entry_index_t;
  typedef logic [WriteTagWidth-1:0] write_tag_t;

  // Entries
  logic [Entries-1:0] valid_q;
  logic [Entries-1:0] write_pending_q;
  logic [Entries-1:0] update_pending_q;
  logic [Entries-1:0] lookup_busy_q;
  logic [Entries-1:0] cached_q;
  line_addr_t line_q[Entries];
  line_mask_t mask_q[Entries];
  line_data_t data_q[Entries];

  entry_index_t free_index;
  logic free_found;

  always_comb begin
    free_found = 1'b0;
    free_index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (!valid_q[i]) begin
        free_found = 1'b1;
        free_index = entry_index_t'(i);
      end
    end
  end

  assign room_o = free_found;

  always_comb begin
    compare_busy_o = 1'b0;
    for (int i = 0; i < Entries; i++) begin
      if (valid_q[i] && line_q[i] == compare_line_i) begin
        compare_busy_o = 1'b1;
      end
    end
  end

  // Bit lookups, one in flight at a time. An entry that hit keeps its busy
  // mark until it leaves, so it is not looked up twice.
  logic lookup_found;
  entry_index_t lookup_index;
  entry_index_t lookup_next_q;
  logic [1:0] lookup_stage_q;
  entry_index_t lookup_entry_q[2];
  logic update_go;
  logic update_q;
  entry_index_t update_entry_q;

  // The search starts at the entry after the last one looked up. An entry
  // whose state cannot be filled yet would otherwise win every lookup, and
  // the entries whose state is present would never drain.
  logic [Entries-1:0] lookup_ready;

  always_comb begin
    lookup_found = 1'b0;
    lookup_index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      lookup_ready[i] = valid_q[i] && update_pending_q[i] && !lookup_busy_q[i];
      if (lookup_ready[i]) begin
        lookup_found = 1'b1;
        lookup_index = entry_index_t'(i);
      end
    end
    for (int i = Entries - 1; i >= 0; i--) begin
      if (lookup_ready[i] && entry_index_t'(i) >= lookup_next_q) begin
        lookup_index = entry_index_t'(i);
      end
    end
  end

  assign lookup_valid_o = lookup_slot_i && lookup_found && (lookup_stage_q == '0);
  assign lookup_line_o = line_q[lookup_index];
  assign update_go = lookup_stage_q[1] && result_valid_i && result_hit_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_next_q <= '0;
    end else if (lookup_valid_o) begin
      lookup_next_q <= (int'(lookup_index) == Entries - 1) ? '0 : lookup_index + 1'b1;
    end
  end

  // Entries the state cache must keep
  for (genvar i = 0; i < Entries; i++) begin : g_waiting
    assign waiting_o[i] = valid_q[i] && update_pending_q[i];
    assign waiting_line_o[i] = line_q[i];
  end

  // Lookups in a row, with every entry taken, that missed because pins
  // hold their whole set. Once each waiting entry has missed that way,
  // nothing we hold can drain, and we report it so that the state cache lets
  // a pinned entry go for our lookups. Any other result ends the run.
  localparam int unsigned StreakWidth = $clog2(Entries + 1);

  logic [StreakWidth-1:0] miss_streak_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_streak_q <= '0;
    end else if (free_found || (lookup_stage_q[1] && !result_pinned_i)) begin
      miss_streak_q <= '0;
    end else if (lookup_stage_q[1] && !stuck_o) begin
      miss_streak_q <= miss_streak_q + 1'b1;
    end
  end

  assign stuck_o = int'(miss_streak_q) >= Entries;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lookup_stage_q <= '0;
      update_q       <= 1'b0;
      update_entry_q <= '0;
    end else begin
      lookup_stage_q <= {lookup_stage_q[0], lookup_valid_o};
      update_q       <= update_go;
      if (update_go) begin
        update_entry_q <= lookup_entry_q[1];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    lookup_entry_q[0] <= lookup_index;
    lookup_entry_q[1] <= lookup_entry_q[0];
  end

  // The update goes out one cycle after the hit, which is the block-slot
  // cycle three after the lookup, so it never meets a probe commit.
  assign update_valid_o  = update_q;
  assign update_line_o   = line_q[update_entry_q];
  assign update_cached_o = cached_q[update_entry_q];

  // Memory writes
  logic [WriteTags-1:0] tag_busy_q;
  addr_t tag_addr_q[WriteTags];
  write_tag_t tag_free_index;
  logic tag_free_found;
  logic write_found;
  entry_index_t write_index;
  logic write_issue;
  logic done_mine;
  write_tag_t done_tag;

  always_comb begin
    tag_free_found = 1'b0;
    tag_free_index = '0;
    for (int i = WriteTags - 1; i >= 0; i--) begin
      if (!tag_busy_q[i]) begin
        tag_free_found = 1'b1;
        tag_free_index = write_tag_t'(i);
      end
    end
    write_found = 1'b0;
    write_index = '0;
    for (int i = Entries - 1; i >= 0; i--) begin
      if (valid_q[i] && write_pending_q[i]) begin
        write_found = 1'b1;
        write_index = entry_index_t'(i);
      end
    end
  end

  assign mem_cmd_valid_o = write_found && tag_free_found;
  assign write_issue = mem_cmd_valid_o && mem_cmd_ready_i;

  always_comb begin
    mem_cmd_o = '0;
    mem_cmd_o.write = 1'b1;
    mem_cmd_o.state_entry = 1'b0;
    mem_cmd_o.tag = tag_t'(TagBase + int'(tag_free_index));
    mem_cmd_o.addr = addr_t'({line_q[write_index], LineOffsetWidth'(0)});
    mem_cmd_o.data = data_q[write_index];
    mem_cmd_o.mask = mask_q[write_index];
  end

  assign done_mine = mem_done_valid_i && mem_done_i.write;
  assign done_tag  = write_tag_t'(mem_done_i.tag - tag_t'(TagBase));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tag_busy_q         <= '0;
      write_error_o      <= 1'b0;
      write_error_addr_o <= '0;
    end else begin
      if (write_issue) begin
        tag_busy_q[tag_free_index] <= 1'b1;
      end
      if (done_mine) begin
        tag_busy_q[done_tag] <= 1'b0;
      end
      write_error_o <= done_mine && mem_done_i.error;
      if (done_mine && mem_done_i.error) begin
        write_error_addr_o <= tag_addr_q[done_tag];
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_issue) begin
      tag_addr_q[tag_free_index] <= mem_cmd_o.addr;
    end
  end

  // Entry state
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q          <= '0;
      write_pending_q  <= '0;
      update_pending_q <= '0;
      lookup_busy_q    <= '0;
      cached_q         <= '0;
    end else begin
      for (int i = 0; i < Entries; i++) begin
        if (valid_q[i] && !write_pending_q[i] && !update_pending_q[i]) begin
          valid_q[i] <= 1'b0;
        end
      end
      if (alloc_valid_i) begin
        valid_q[free_index]          <= 1'b1;
        write_pending_q[free_index]  <= alloc_write_i;
        update_pending_q[free_index] <= 1'b1;
        lookup_busy_q[free_index]    <= 1'b0;
        cached_q[free_index]         <= alloc_cached_i;
      end
      if (write_issue) begin
        write_pending_q[write_index] <= 1'b0;
      end
      if (lookup_valid_o) begin
        lookup_busy_q[lookup_index] <= 1'b1;
      end
      if (lookup_stage_q[1] && !update_go) begin
        lookup_busy_q[lookup_entry_q[1]] <= 1'b0;
      end
      if (update_q) begin
        update_pending_q[update_entry_q] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_valid_i) begin
      line_q[free_index] <= alloc_line_i;
      mask_q[free_index] <= alloc_mask_i;
      data_q[free_index] <= alloc_data_i;
    end
  end

  // Checks
  initial begin
    assert (Entries >= 1 && WriteTags >= 1 && TagBase + WriteTags <= (1 << TagWidth) &&
            Cfg.num_homes >= 1)
    else $fatal(1, "lnc_home_blocks: bad entry or tag count");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> free_found);
  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(lookup_next_q) < Entries);
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_mine |-> tag_busy_q[done_tag]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_stage_q[1] |-> result_valid_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_q |-> valid_q[update_entry_q] && update_pending_q[update_entry_q]);
  // Writes held by the home. A taken block that writes memory sits in its
  // buffer until the write is handed to the memory port, and then holds a
  // write tag until the write completes, so the home never holds more writes
  // than it has buffers and tags.
  localparam int unsigned HeldWidth = $clog2(Entries + WriteTags + 1) + 1;

  typedef logic [HeldWidth-1:0] held_count_t;

  held_count_t writes_held_q;
  held_count_t writes_placed;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      writes_held_q <= '0;
    end else begin
      writes_held_q <= writes_held_q + held_count_t'(alloc_valid_i && alloc_write_i) -
          held_count_t'(done_mine);
    end
  end

  always_comb begin
    writes_placed = '0;
    for (int i = 0; i < Entries; i++) begin
      writes_placed = writes_placed + held_count_t'(valid_q[i] && write_pending_q[i]);
    end
    for (int t = 0; t < WriteTags; t++) begin
      writes_placed = writes_placed + held_count_t'(tag_busy_q[t]);
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) writes_held_q == writes_placed);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   writes_held_q <= held_count_t'(Entries + WriteTags));
  // Every taken block leaves its entry once written and accounted
  for (genvar i = 0; i < Entries; i++) begin : g_drain
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[i] && !write_pending_q[i] && !update_pending_q[i] |=> !valid_q[i]);
  end

endmodule
