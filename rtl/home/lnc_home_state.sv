// State cache of one home: the dirty and cached bits of every line the home
// serves, 128 lines to an entry, two ways of Cfg.state_cache_entries / 2 sets.
// A lookup reads the tags and both ways' rows in its first cycle, compares and
// picks its two bits in the second, and shows the result in the third. A miss
// evicts its victim at once and hands the fill to lnc_home_state_fill. Updates
// wait in a short queue until their row is not being read, and lookups see
// queued updates through a bypass. Pinned and held entries are kept, except
// that a pin gives way to a lookup that the home marks as urgent. An entry
// whose reads keep failing is installed with every line unknown (both bits
// set), and an updated entry that still holds unknown lines is merged with
// memory's copy when it is evicted.
module lnc_home_state #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type mem_cmd_t = lnc_pkg::mem_cmd_t,
    parameter type mem_done_t = lnc_pkg::mem_done_t,
    parameter int unsigned HomeIndex = 0,
    parameter int unsigned NumFills = 4,
    parameter int unsigned MaxPins = 4,
    parameter int unsigned Holds = 4,
    parameter int unsigned UpdateWindow = 2,
    parameter int unsigned UpdateQueueDepth = 2,
    parameter int unsigned TagBase = 0
) (
    input  logic                              clk_i,
    input  logic                              rst_ni,
    // Lookup
    input  logic                              lookup_valid_i,
    input  lnc_pkg::line_addr_t               lookup_line_i,
    input  logic                              lookup_urgent_i,
    output logic                              result_valid_o,
    output logic                              result_hit_o,
    output logic                              result_dirty_o,
    output logic                              result_cached_o,
    output logic                              result_pinned_o,
    // Update
    input  logic                              update_valid_i,
    input  lnc_pkg::line_addr_t               update_line_i,
    input  logic                              update_dirty_i,
    input  logic                              update_cached_i,
    // Pins
    input  logic                [MaxPins-1:0] pin_valid_i,
    input  lnc_pkg::line_addr_t [MaxPins-1:0] pin_line_i,
    // Holds
    input  logic                [  Holds-1:0] hold_valid_i,
    input  lnc_pkg::line_addr_t [  Holds-1:0] hold_line_i,
    // Memory port
    output logic                              mem_cmd_valid_o,
    input  logic                              mem_cmd_ready_i,
    output mem_cmd_t                          mem_cmd_o,
    input  logic                              mem_done_valid_i,
    input  mem_done_t                         mem_done_i,
    // Status
    output logic                              init_done_o,
    output logic                              fill_error_o,
    output logic                              write_error_o,
    output lnc_pkg::addr_t                    error_addr_o
);

  localparam int unsigned Ways = lnc_home_state_pkg::Ways;
  localparam int unsigned Sets = Cfg.state_cache_entries / Ways;
  localparam int unsigned SetWidth = lnc_home_state_pkg::set_width(Cfg);
  localparam int unsigned EntryWidth = lnc_home_state_pkg::entry_width(Cfg);
  localparam int unsigned TagWidth = EntryWidth - SetWidth;
  localparam int unsigned OffsetWidth = lnc_home_state_pkg::EntryLinesLog2;
  localparam int unsigned EntryLines = lnc_home_state_pkg::EntryLines;
  localparam int unsigned LocalLineWidth = EntryWidth + OffsetWidth;
  localparam int unsigned RowWidth = lnc_home_state_pkg::EntryRowWidth;
  localparam int unsigned MemLineWidth = Cfg.mem_bytes_log2 - lnc_pkg::LineOffsetWidth;
  localparam int unsigned QueueIndexWidth = (UpdateQueueDepth > 1) ? $clog2(UpdateQueueDepth) : 1;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [SetWidth-1:0] set_t;
  typedef logic [TagWidth-1:0] cache_tag_t;
  typedef logic [OffsetWidth-1:0] offset_t;
  typedef logic [LocalLineWidth-1:0] local_line_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [QueueIndexWidth-1:0] queue_index_t;

  // Two bits per line, dirty above cached
  typedef struct packed {
    logic dirty;
    logic cached;
  } line_bits_t;

  typedef struct packed {
    local_line_t line;
    logic        way;
    line_bits_t  bits;
  } pending_update_t;

  typedef struct packed {
    logic   hit;
    entry_t entry;
    logic   way;
  } recent_hit_t;

  function automatic local_line_t local_of(lnc_pkg::line_addr_t line);
    return local_line_t'(lnc_home_state_pkg::local_line(Cfg, line));
  endfunction

  // Each field helper reads only its own bits of the argument.
  // verilator lint_off UNUSEDSIGNAL
  function automatic entry_t entry_of(local_line_t line);
    return line[LocalLineWidth-1:OffsetWidth];
  endfunction

  function automatic set_t set_of(entry_t entry);
    return entry[SetWidth-1:0];
  endfunction

  function automatic cache_tag_t tag_of(entry_t entry);
    return entry[EntryWidth-1:SetWidth];
  endfunction

  function automatic offset_t offset_of(local_line_t line);
    return line[OffsetWidth-1:0];
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  function automatic queue_index_t queue_step(queue_index_t index, int unsigned distance);
    int unsigned sum;
    sum = int'(index) + distance;
    return queue_index_t'((sum >= UpdateQueueDepth) ? sum - UpdateQueueDepth : sum);
  endfunction

  logic init_done;

  // Lookup inputs
  local_line_t lookup_local;
  set_t lookup_set;

  assign lookup_local = local_of(lookup_line_i);
  assign lookup_set   = set_of(entry_of(lookup_local));

  // Update queue, a ring read from queue_read_q. Entries stay where they
  // were written, so the late head write decision moves only the pointers.
  pending_update_t queue_q[UpdateQueueDepth];
  logic [UpdateQueueDepth-1:0] queue_valid_q;
  queue_index_t queue_read_q;
  queue_index_t queue_write_q;
  pending_update_t head;
  set_t head_set;
  logic queue_full;
  logic head_write;
  logic forced_write;

  set_t queue_set[UpdateQueueDepth];

  always_comb begin
    for (int i = 0; i < UpdateQueueDepth; i++) begin
      queue_set[i] = set_of(entry_of(queue_q[i].line));
    end
  end

  assign head = queue_q[queue_read_q];
  assign head_set = queue_set[queue_read_q];
  assign queue_full = &queue_valid_q;

  // Install from the fill unit
  logic   install_valid;
  entry_t install_entry;
  logic   install_way;
  row_t   install_row;
  set_t   install_set;
  logic   install_fire;

  assign install_set = set_of(install_entry);

  // Write port arbitration. The head normally waits while its set is being
  // read, because a read of a row being written returns unknown data. Only a
  // full queue forces it through, and the colliding lookup then reports no hit.
  logic read_collides_head;

  assign forced_write = queue_full;
  assign read_collides_head = lookup_valid_i && head_set == lookup_set;
  assign install_fire = install_valid && !(forced_write && head.way == install_way);
  assign head_write = queue_valid_q[queue_read_q] &&
                      (forced_write ||
                       (!read_collides_head && !(install_fire && install_way == head.way)));

  // Tag and bit storage
  logic [Ways*TagWidth-1:0] tag_row;
  row_t data_row[Ways];
  logic [Ways-1:0] data_write;
  set_t data_write_set[Ways];
  row_t data_write_row[Ways];
  logic [EntryLines-1:0] data_write_mask[Ways];

  lnc_sram_1r1w #(
      .Depth    (Sets),
      .Width    (Ways * TagWidth),
      .LaneWidth(TagWidth)
  ) u_tags (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (lookup_valid_i),
      .read_addr_i (lookup_set),
      .read_data_o (tag_row),
      .write_i     (install_fire),
      .write_addr_i(install_set),
      .write_data_i({Ways{tag_of(install_entry)}}),
      .write_mask_i(Ways'(1) << install_way)
  );

  // The install never meets a head write to its way, so the write address
  // is chosen by the install alone. This keeps the lookup compare, which
  // arrives late from the slot, off the macro address and data pins.
  for (genvar w = 0; w < Ways; w++) begin : g_ways
    always_comb begin
      data_write[w] = (head_write && head.way == w[0]) || (install_fire && install_way == w[0]);
      if (install_fire && install_way == w[0]) begin
        data_write_set[w]  = install_set;
        data_write_row[w]  = install_row;
        data_write_mask[w] = '1;
      end else begin
        data_write_set[w]  = head_set;
        data_write_row[w]  = {EntryLines{head.bits}};
        data_write_mask[w] = EntryLines'(1) << offset_of(head.line);
      end
    end

    lnc_sram_1r1w #(
        .Depth    (Sets),
        .Width    (RowWidth),
        .LaneWidth(2)
    ) u_bits (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (lookup_valid_i),
        .read_addr_i (lookup_set),
        .read_data_o (data_row[w]),
        .write_i     (data_write[w]),
        .write_addr_i(data_write_set[w]),
        .write_data_i(data_write_row[w]),
        .write_mask_i(data_write_mask[w])
    );
  end

  // Compare stage registers
  logic s1_valid_q;
  logic s1_busy_q;
  logic s1_urgent_q;
  logic [Ways-1:0] s1_clobbered_q;
  local_line_t s1_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      s1_valid_q <= 1'b0;
      s1_busy_q <= 1'b0;
      s1_urgent_q <= 1'b0;
      s1_clobbered_q <= '0;
      s1_line_q <= '0;
    end else begin
      s1_valid_q  <= lookup_valid_i;
      s1_busy_q   <= !init_done || (install_fire && install_set == lookup_set);
      s1_urgent_q <= lookup_valid_i && lookup_urgent_i;
      for (int w = 0; w < Ways; w++) begin
        s1_clobbered_q[w] <= lookup_valid_i && head_write && head.way == w[0] &&
                             head_set == lookup_set;
      end
      if (lookup_valid_i) begin
        s1_line_q <= lookup_local;
      end
    end
  end

  // Line state flops
  logic [Sets-1:0] valid_q[Ways];
  logic [Sets-1:0] modified_q[Ways];
  logic [Sets-1:0] lru_q;
  entry_t s1_entry;
  set_t s1_set;
  offset_t s1_offset;

  assign s1_entry = entry_of(s1_line_q);
  assign s1_set = set_of(s1_entry);
  assign s1_offset = offset_of(s1_line_q);

  // Tag compare
  logic [Ways-1:0] way_valid;
  logic [Ways-1:0] way_hit;
  logic [Ways-1:0] way_unknown;
  entry_t way_entry[Ways];
  logic usable;
  logic hit;
  logic hit_way;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      way_valid[w] = valid_q[w][s1_set];
      way_entry[w] = {tag_row[w*TagWidth+:TagWidth], s1_set};
      way_hit[w]   = way_valid[w] && tag_row[w*TagWidth+:TagWidth] == tag_of(s1_entry);
    end
  end

  // Rows with unknown lines, reduced per way beside the compare so that the
  // victim select adds one bit to the fill request and no reduction after it
  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      way_unknown[w] = 1'b0;
      for (int k = 0; k < EntryLines; k++) begin
        way_unknown[w] |= data_row[w][2*k+1] & data_row[w][2*k];
      end
    end
  end

  assign usable = s1_valid_q && !s1_busy_q;
  assign hit_way = way_hit[1];
  assign hit = usable && (way_hit != '0) && !s1_clobbered_q[hit_way];

  // Bit select, then queued updates from oldest to newest
  line_bits_t ram_bits;
  line_bits_t hit_bits;

  assign ram_bits = hit_way ? data_row[1][2*s1_offset+:2] : data_row[0][2*s1_offset+:2];

  always_comb begin
    hit_bits = ram_bits;
    for (int k = 0; k < UpdateQueueDepth; k++) begin
      queue_index_t index;
      index = queue_step(queue_read_q, k);
      if (queue_valid_q[index] && queue_q[index].line == s1_line_q) begin
        hit_bits = queue_q[index].bits;
      end
    end
  end

  // Result stage and the hits that updates may still refer to
  logic result_valid_q;
  logic result_hit_q;
  line_bits_t result_bits_q;
  recent_hit_t recent_q[UpdateWindow];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_hit_q   <= 1'b0;
      result_bits_q  <= '0;
      for (int k = 0; k < UpdateWindow; k++) begin
        recent_q[k] <= '0;
      end
    end else begin
      result_valid_q <= s1_valid_q;
      result_hit_q <= hit;
      result_bits_q <= hit ? hit_bits : '0;
      recent_q[0] <= '{hit: hit, entry: s1_entry, way: hit_way};
      for (int k = 1; k < UpdateWindow; k++) begin
        recent_q[k] <= recent_q[k-1];
      end
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_hit_o = result_hit_q;
  assign result_dirty_o = result_bits_q.dirty;
  assign result_cached_o = result_bits_q.cached;

  // Victim choice
  logic query_busy;
  logic [Ways-1:0] reserved;
  logic alloc_ready;
  entry_t pin_entry_q[MaxPins];
  logic [MaxPins-1:0] pin_valid_q;
  entry_t hold_entry_q[Holds];
  logic [Holds-1:0] hold_valid_q;
  logic [Ways-1:0] pinned;
  logic [Ways-1:0] held;
  logic [Ways-1:0] yieldable;
  logic [Ways-1:0] yielding;
  logic [Ways-1:0] recently_hit;
  logic [Ways-1:0] queued;
  logic [Ways-1:0] evictable;
  logic [Ways-1:0] free;
  logic miss;
  logic victim_found;
  logic victim_way;
  logic evict;
  logic alloc_valid;

  always_comb begin
    for (int w = 0; w < Ways; w++) begin
      pinned[w] = 1'b0;
      for (int k = 0; k < MaxPins; k++) begin
        if (pin_valid_q[k] && pin_entry_q[k] == way_entry[w]) begin
          pinned[w] = 1'b1;
        end
      end
      held[w] = 1'b0;
      for (int k = 0; k < Holds; k++) begin
        if (hold_valid_q[k] && hold_entry_q[k] == way_entry[w]) begin
          held[w] = 1'b1;
        end
      end
      recently_hit[w] = 1'b0;
      for (int k = 0; k < UpdateWindow; k++) begin
        if (recent_q[k].hit && recent_q[k].entry == way_entry[w]) begin
          recently_hit[w] = 1'b1;
        end
      end
      queued[w] = 1'b0;
      for (int i = 0; i < UpdateQueueDepth; i++) begin
        if (queue_valid_q[i] && queue_set[i] == s1_set && queue_q[i].way == w[0]) begin
          queued[w] = 1'b1;
        end
      end
      free[w] = !way_valid[w] && !reserved[w];
      evictable[w] = way_valid[w] && !pinned[w] && !held[w] && !recently_hit[w] && !queued[w] &&
                     !s1_clobbered_q[w];
      yieldable[w] = way_valid[w] && pinned[w] && !held[w] && !recently_hit[w] && !queued[w] &&
                     !s1_clobbered_q[w];
      yielding[w] = s1_urgent_q && yieldable[w];
    end
  end

  // Empty ways first, then the least recently used way, then the other, and
  // for an urgent lookup the pinned ways in the same order
  always_comb begin
    victim_found = 1'b1;
    victim_way   = 1'b0;
    if (free[0]) begin
      victim_way = 1'b0;
    end else if (free[1]) begin
      victim_way = 1'b1;
    end else if (evictable[lru_q[s1_set]]) begin
      victim_way = lru_q[s1_set];
    end else if (evictable[!lru_q[s1_set]]) begin
      victim_way = !lru_q[s1_set];
    end else if (yielding[lru_q[s1_set]]) begin
      victim_way = lru_q[s1_set];
    end else if (yielding[!lru_q[s1_set]]) begin
      victim_way = !lru_q[s1_set];
    end else begin
      victim_found = 1'b0;
    end
  end

  assign miss = usable && (way_hit == '0) && init_done;
  assign alloc_valid = miss && !query_busy && victim_found && alloc_ready;
  assign evict = alloc_valid && way_valid[victim_way];

  // A miss that only a pin keeps from filling
  logic pin_blocked;
  logic result_pinned_q;

  assign pin_blocked = miss && !query_busy && alloc_ready && !victim_found && yieldable != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_pinned_q <= 1'b0;
    end else begin
      result_pinned_q <= pin_blocked;
    end
  end

  assign result_pinned_o = result_pinned_q;

  // Pins and holds are registered. That still covers a lookup made in the
  // cycle the pin rises, because victims are chosen one cycle after the lookup.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pin_valid_q  <= '0;
      hold_valid_q <= '0;
      for (int k = 0; k < MaxPins; k++) begin
        pin_entry_q[k] <= '0;
      end
      for (int k = 0; k < Holds; k++) begin
        hold_entry_q[k] <= '0;
      end
    end else begin
      pin_valid_q  <= pin_valid_i;
      hold_valid_q <= hold_valid_i;
      for (int k = 0; k < MaxPins; k++) begin
        pin_entry_q[k] <= entry_of(local_of(pin_line_i[k]));
      end
      for (int k = 0; k < Holds; k++) begin
        hold_entry_q[k] <= entry_of(local_of(hold_line_i[k]));
      end
    end
  end

  // Update way from the recent hits
  local_line_t update_local;
  entry_t update_entry;
  logic update_known;
  logic update_way;
  logic enqueue;

  assign update_local = local_of(update_line_i);
  assign update_entry = entry_of(update_local);

  always_comb begin
    update_known = 1'b0;
    update_way   = 1'b0;
    for (int k = UpdateWindow - 1; k >= 0; k--) begin
      if (recent_q[k].hit && recent_q[k].entry == update_entry) begin
        update_known = 1'b1;
        update_way   = recent_q[k].way;
      end
    end
  end

  assign enqueue = update_valid_i && update_known;

  // Queue pointers and entries
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      queue_valid_q <= '0;
      queue_read_q  <= '0;
      queue_write_q <= '0;
    end else begin
      if (head_write) begin
        queue_valid_q[queue_read_q] <= 1'b0;
        queue_read_q <= queue_step(queue_read_q, 1);
      end
      if (enqueue) begin
        queue_valid_q[queue_write_q] <= 1'b1;
        queue_write_q <= queue_step(queue_write_q, 1);
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (enqueue) begin
      queue_q[queue_write_q] <= '{
          line: update_local,
          way: update_way,
          bits: '{dirty: update_dirty_i, cached: update_cached_i}
      };
    end
  end

  // Valid, modified and replacement bits
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int w = 0; w < Ways; w++) begin
        valid_q[w] <= '0;
        modified_q[w] <= '0;
      end
      lru_q <= '0;
    end else begin
      if (evict) begin
        valid_q[victim_way][s1_set] <= 1'b0;
      end
      if (enqueue) begin
        modified_q[update_way][set_of(update_entry)] <= 1'b1;
      end
      if (hit) begin
        lru_q[s1_set] <= !hit_way;
      end
      if (install_fire) begin
        valid_q[install_way][install_set] <= 1'b1;
        modified_q[install_way][install_set] <= 1'b0;
        lru_q[install_set] <= !install_way;
      end
    end
  end

  // Fills, write-backs and initialization
  lnc_home_state_fill #(
      .Cfg       (Cfg),
      .mem_cmd_t (mem_cmd_t),
      .mem_done_t(mem_done_t),
      .HomeIndex (HomeIndex),
      .NumFills  (NumFills),
      .TagBase   (TagBase)
  ) u_fill (
      .clk_i               (clk_i),
      .rst_ni              (rst_ni),
      .query_entry_i       (s1_entry),
      .query_busy_o        (query_busy),
      .query_set_i         (s1_set),
      .query_reserved_o    (reserved),
      .alloc_valid_i       (alloc_valid),
      .alloc_ready_o       (alloc_ready),
      .alloc_entry_i       (s1_entry),
      .alloc_way_i         (victim_way),
      .alloc_writeback_i   (way_valid[victim_way] && modified_q[victim_way][s1_set]),
      .alloc_merge_i       (way_unknown[victim_way]),
      .alloc_victim_entry_i(way_entry[victim_way]),
      .alloc_victim_row_i  (data_row[victim_way]),
      .install_valid_o     (install_valid),
      .install_ready_i     (install_fire),
      .install_entry_o     (install_entry),
      .install_way_o       (install_way),
      .install_row_o       (install_row),
      .mem_cmd_valid_o     (mem_cmd_valid_o),
      .mem_cmd_ready_i     (mem_cmd_ready_i),
      .mem_cmd_o           (mem_cmd_o),
      .mem_done_valid_i    (mem_done_valid_i),
      .mem_done_i          (mem_done_i),
      .init_done_o         (init_done),
      .fill_error_o        (fill_error_o),
      .write_error_o       (write_error_o),
      .error_addr_o        (error_addr_o)
  );

  assign init_done_o = init_done;

`ifndef SYNTHESIS
  initial begin
    assert (lnc_home_state_pkg::geometry_valid(Cfg))
    else $fatal(1, "lnc_home_state: state cache geometry does not fit the configuration");
    assert (HomeIndex < Cfg.num_homes && UpdateWindow >= 1 && UpdateQueueDepth >= 1 && MaxPins >= 1
            && Holds >= 1)
    else $fatal(1, "lnc_home_state: bad home index, update window, queue depth, pin or hold count");
  end

  // Inputs known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {lookup_valid_i, update_valid_i, pin_valid_i, hold_valid_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> !$isunknown(
      lookup_urgent_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {result_valid_o, result_hit_o, result_dirty_o, result_cached_o}
  ));

  // Lookups and pins only for this home's lines inside memory
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> lnc_pkg::line_home(
      Cfg, lookup_line_i
  ) == HomeIndex && (64'(lookup_line_i) >> MemLineWidth) == 0)
  else $error("lnc_home_state: lookup of line %h outside this home's memory", lookup_line_i);
  for (genvar k = 0; k < MaxPins; k++) begin : g_pin_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni) pin_valid_i[k] |-> lnc_pkg::line_home(
        Cfg, pin_line_i[k]
    ) == HomeIndex && (64'(pin_line_i[k]) >> MemLineWidth) == 0);
  end

  // Updates make unknown lines known, and never set both bits
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_valid_i |-> !(update_dirty_i && update_cached_i))
  else $error("lnc_home_state: update of line %h sets both bits", update_line_i);

  // No update to a missing entry
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   update_valid_i |-> update_known && init_done)
  else
    $error(
        "lnc_home_state: update of line %h without a hit in the last %0d results",
        update_line_i,
        UpdateWindow
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_valid_i |-> lnc_pkg::line_home(
      Cfg, update_line_i
  ) == HomeIndex && (64'(update_line_i) >> MemLineWidth) == 0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) enqueue |-> valid_q[update_way][set_of(
      update_entry
  )]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_write |-> valid_q[head.way][head_set])
  else $error("lnc_home_state: queued update written to an entry no longer present");

  // Head write and install never share a way
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   head_write && install_fire |-> head.way != install_way);

  // The head waits only for a lookup of its set or an install into its way
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queue_valid_q != '0 && !lookup_valid_i && !install_fire |-> head_write);

  // Queue never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni) enqueue && queue_full |-> head_write);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   queue_valid_q != '0 |-> queue_valid_q[queue_read_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !queue_full |-> !queue_valid_q[queue_write_q]);

  // Victims: never held, recently hit, queued or half-written, and pinned
  // only for an urgent lookup that found no other way
  for (genvar k = 0; k < MaxPins; k++) begin : g_pin_victim_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     evict && pin_valid_q[k] && !s1_urgent_q |->
                     way_entry[victim_way] != pin_entry_q[k])
    else $error("lnc_home_state: pinned entry %h evicted", pin_entry_q[k]);
  end
  for (genvar k = 0; k < Holds; k++) begin : g_hold_victim_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     evict && hold_valid_q[k] |-> way_entry[victim_way] != hold_entry_q[k])
    else $error("lnc_home_state: held entry %h evicted", hold_entry_q[k]);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   evict && pinned[victim_way] |-> s1_urgent_q && evictable == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) result_pinned_o |-> !result_hit_o);
  for (genvar k = 0; k < UpdateWindow; k++) begin : g_recent_victim_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     evict && recent_q[k].hit |-> way_entry[victim_way] != recent_q[k].entry);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   evict |-> !queued[victim_way] && !s1_clobbered_q[victim_way]);

  // A way is never both present and reserved for a fill
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   s1_valid_q |-> (way_valid & reserved) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid |-> !way_valid[victim_way] || evict);

  // A merge is asked for only with a modified victim whose row, free of
  // queued updates, still shows a line with both bits set
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   evict && modified_q[victim_way][s1_set] && way_unknown[victim_way] |->
                   !queued[victim_way] && !s1_clobbered_q[victim_way] &&
                   (data_row[victim_way] & (data_row[victim_way] >> 1) &
                    {EntryLines{2'b01}}) != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   install_fire |-> !valid_q[install_way][install_set]);

  // An entry sits in at most one way
  assert property (@(posedge clk_i) disable iff (!rst_ni) usable |-> $onehot0(way_hit));

  // Nothing looked up, pinned or filled before initialization ends
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done |-> !result_hit_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !init_done |-> !alloc_valid);
`endif

endmodule
