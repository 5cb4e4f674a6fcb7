// Memory side of the home state cache. After reset we zero the home's part
// of the state region with one write per entry, then run fill slots: each
// slot first writes back its victim, if it has one, then reads the new entry
// and hands it to the cache for install. A read that fails is issued again,
// up to ReadAttempts reads in all, and after the last failure the entry is
// installed with both bits of every line set (unknown). A modified victim that
// still holds unknown lines is read from memory first, its unknown lines take
// memory's bits, and only then is it written back.
module lnc_home_state_fill #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type mem_cmd_t = lnc_pkg::mem_cmd_t,
    parameter type mem_done_t = lnc_pkg::mem_done_t,
    parameter int unsigned HomeIndex = 0,
    parameter int unsigned NumFills = 4,
    parameter int unsigned TagBase = 0,
    // Four reads ride out an error that clears after a few attempts and keep
    // the state-cache term of the reissue bound at four read latencies
    parameter int unsigned ReadAttempts = 4,
    localparam int unsigned EntryWidth = lnc_home_state_pkg::entry_width(Cfg),
    localparam int unsigned SetWidth = lnc_home_state_pkg::set_width(Cfg),
    localparam int unsigned RowWidth = lnc_home_state_pkg::EntryRowWidth,
    localparam int unsigned Ways = lnc_home_state_pkg::Ways
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Pending-entry queries from the lookup pipeline
    input  logic           [EntryWidth-1:0] query_entry_i,
    output logic                            query_busy_o,
    input  logic           [  SetWidth-1:0] query_set_i,
    output logic           [      Ways-1:0] query_reserved_o,
    // New fill
    input  logic                            alloc_valid_i,
    output logic                            alloc_ready_o,
    input  logic           [EntryWidth-1:0] alloc_entry_i,
    input  logic                            alloc_way_i,
    // The victim fields are read only with alloc_valid_i, which keeps them
    // off its path
    input  logic                            alloc_writeback_i,
    input  logic                            alloc_merge_i,
    input  logic           [EntryWidth-1:0] alloc_victim_entry_i,
    input  logic           [  RowWidth-1:0] alloc_victim_row_i,
    // Landed entry to install
    output logic                            install_valid_o,
    input  logic                            install_ready_i,
    output logic           [EntryWidth-1:0] install_entry_o,
    output logic                            install_way_o,
    output logic           [  RowWidth-1:0] install_row_o,
    // Memory port
    output logic                            mem_cmd_valid_o,
    input  logic                            mem_cmd_ready_i,
    output mem_cmd_t                        mem_cmd_o,
    input  logic                            mem_done_valid_i,
    input  mem_done_t                       mem_done_i,
    // Status
    output logic                            init_done_o,
    output logic                            fill_error_o,
    output logic                            write_error_o,
    output lnc_pkg::addr_t                  error_addr_o
);

  localparam int unsigned SlotWidth = (NumFills > 1) ? $clog2(NumFills) : 1;
  localparam int unsigned NumTags = 1 << lnc_pkg::TagWidth;
  localparam int unsigned AttemptWidth = (ReadAttempts > 1) ? $clog2(ReadAttempts) : 1;

  typedef logic [EntryWidth-1:0] entry_t;
  typedef logic [RowWidth-1:0] row_t;
  typedef logic [SlotWidth-1:0] slot_t;
  typedef logic [NumFills-1:0] slot_mask_t;

  function automatic lnc_pkg::addr_t address_of(entry_t entry);
    return lnc_home_state_pkg::entry_addr(Cfg, HomeIndex, lnc_pkg::line_addr_t'(entry));
  endfunction

  function automatic row_t unknown_lines(row_t row);
    row_t mask;
    for (int k = 0; k < RowWidth / 2; k++) begin
      mask[2*k+:2] = {2{row[2*k+1] & row[2*k]}};
    end
    return mask;
  endfunction

  // Bytes of a row that hold a known line, four lines to a byte
  function automatic logic [RowWidth/8-1:0] known_bytes(row_t row);
    row_t unknown;
    logic [RowWidth/8-1:0] known;
    unknown = unknown_lines(row);
    for (int b = 0; b < RowWidth / 8; b++) begin
      known[b] = unknown[8*b+:8] != '1;
    end
    return known;
  endfunction

  // Lines still unknown in the cache take memory's bits, the rest keep their own
  function automatic row_t merge_row(row_t cached, row_t memory);
    row_t unknown;
    unknown = unknown_lines(cached);
    return (cached & ~unknown) | (memory & unknown);
  endfunction

  // Slot state
  slot_mask_t fill_active_q;
  slot_mask_t read_request_q;
  slot_mask_t read_outstanding_q;
  slot_mask_t landed_q;
  slot_mask_t writeback_busy_q;
  slot_mask_t writeback_request_q;
  slot_mask_t writeback_outstanding_q;
  slot_mask_t merge_busy_q;
  slot_mask_t merge_request_q;
  slot_mask_t merge_outstanding_q;
  slot_mask_t merge_failed_q;
  entry_t fill_entry_q[NumFills];
  logic [NumFills-1:0] fill_way_q;
  logic [AttemptWidth-1:0] failed_reads_q[NumFills];
  slot_mask_t last_attempt;
  entry_t writeback_entry_q[NumFills];
  row_t buffer_q[NumFills];

  // Command stage
  logic cmd_valid_q;
  logic cmd_write_q;
  logic cmd_merge_q;
  logic cmd_partial_q;
  logic cmd_init_q;
  slot_t cmd_slot_q;
  lnc_pkg::tag_t cmd_tag_q;
  lnc_pkg::addr_t cmd_addr_q;
  logic stage_free;
  logic cmd_accept;

  // Initialization
  logic init_active_q;
  logic [EntryWidth:0] init_next_q;
  lnc_pkg::tag_t init_tag_next_q;
  logic [NumTags-1:0] init_tag_busy_q;
  entry_t init_tag_entry_q[NumTags];
  logic init_issue;

  // Pending entries and reserved ways
  always_comb begin
    query_busy_o = 1'b0;
    query_reserved_o = '0;
    for (int i = 0; i < NumFills; i++) begin
      if (fill_active_q[i] && fill_entry_q[i] == query_entry_i) begin
        query_busy_o = 1'b1;
      end
      if (writeback_busy_q[i] && writeback_entry_q[i] == query_entry_i) begin
        query_busy_o = 1'b1;
      end
      if (fill_active_q[i] && fill_entry_q[i][SetWidth-1:0] == query_set_i) begin
        query_reserved_o[fill_way_q[i]] = 1'b1;
      end
    end
  end

  // Free slot
  slot_mask_t slot_free;
  logic alloc_fire;

  assign slot_free = ~(fill_active_q | writeback_busy_q);
  assign alloc_ready_o = (slot_free != '0) && !init_active_q;
  assign alloc_fire = alloc_valid_i && alloc_ready_o;

  // Lowest free slot, one-hot
  slot_mask_t alloc_pick;

  assign alloc_pick = alloc_fire ? slot_free & (~slot_free + 1'b1) : '0;

  // Install request
  slot_t install_slot;
  logic  install_fire;

  always_comb begin
    install_slot = '0;
    for (int i = NumFills - 1; i >= 0; i--) begin
      if (landed_q[i]) begin
        install_slot = slot_t'(i);
      end
    end
  end

  assign install_valid_o = (landed_q != '0);
  assign install_fire = install_valid_o && install_ready_i;
  assign install_entry_o = fill_entry_q[install_slot];
  assign install_way_o = fill_way_q[install_slot];
  assign install_row_o = buffer_q[install_slot];

  // Command arbitration
  slot_mask_t slot_request;
  slot_mask_t slot_grant;
  slot_t grant_slot;
  logic grant_valid;
  logic grant_write;
  logic grant_merge;

  // The fill read waits until the merge is over and the write-back has gone,
  // so a slot never has two reads outstanding under its one tag
  assign slot_request = merge_request_q | writeback_request_q |
      (read_request_q & ~writeback_request_q & ~merge_busy_q);
  assign stage_free   = !cmd_valid_q || mem_cmd_ready_i;
  assign cmd_accept   = cmd_valid_q && mem_cmd_ready_i;

  lnc_rr_arbiter #(
      .NumRequesters(NumFills)
  ) u_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (slot_request),
      .grant_o      (slot_grant),
      .grant_index_o(grant_slot),
      .valid_o      (grant_valid),
      .ready_i      (stage_free && !init_active_q)
  );

  assign grant_write = writeback_request_q[grant_slot];
  assign grant_merge = merge_request_q[grant_slot];
  assign init_issue = init_active_q && stage_free && !init_next_q[EntryWidth] &&
                      !init_tag_busy_q[init_tag_next_q];

  logic slot_issue;
  assign slot_issue = grant_valid && stage_free && !init_active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      cmd_valid_q <= 1'b0;
      cmd_write_q <= 1'b0;
      cmd_merge_q <= 1'b0;
      cmd_partial_q <= 1'b0;
      cmd_init_q  <= 1'b0;
      cmd_slot_q  <= '0;
      cmd_tag_q   <= '0;
      cmd_addr_q  <= '0;
    end else if (stage_free) begin
      cmd_valid_q <= init_issue || slot_issue;
      if (init_issue) begin
        cmd_write_q <= 1'b1;
        cmd_merge_q <= 1'b0;
        cmd_partial_q <= 1'b0;
        cmd_init_q  <= 1'b1;
        cmd_tag_q   <= init_tag_next_q;
        cmd_addr_q  <= address_of(init_next_q[EntryWidth-1:0]);
      end else if (slot_issue) begin
        cmd_write_q <= grant_write;
        cmd_merge_q <= !grant_write && grant_merge;
        cmd_partial_q <= grant_write && merge_failed_q[grant_slot];
        cmd_init_q <= 1'b0;
        cmd_slot_q <= grant_slot;
        cmd_tag_q <= lnc_pkg::tag_t'(TagBase + 32'(grant_slot));
        cmd_addr_q <= address_of(
            (grant_write || grant_merge) ? writeback_entry_q[grant_slot] : fill_entry_q[grant_slot]
        );
      end
    end
  end

  // Command payload: a state entry is one 32-byte beat in the low half of the data field
  always_comb begin
    mem_cmd_o = '0;
    mem_cmd_o.write = cmd_write_q;
    mem_cmd_o.state_entry = 1'b1;
    mem_cmd_o.tag = cmd_tag_q;
    mem_cmd_o.addr = cmd_addr_q;
    // A victim whose merge failed writes only the bytes that hold a known
    // line, so every other line keeps the bits that memory holds for it
    if (cmd_write_q) begin
      mem_cmd_o.mask = cmd_partial_q ? lnc_pkg::line_mask_t'(known_bytes(buffer_q[cmd_slot_q])) :
          lnc_pkg::line_mask_t'({(RowWidth / 8) {1'b1}});
      if (!cmd_init_q) begin
        mem_cmd_o.data = lnc_pkg::line_data_t'(buffer_q[cmd_slot_q]);
      end
    end
  end

  assign mem_cmd_valid_o = cmd_valid_q;

  // Completions
  slot_t done_slot;
  logic  done_init;
  logic  done_slot_write;
  logic  done_slot_read;
  logic  done_merge;
  logic  done_fill;

  assign done_slot = slot_t'(mem_done_i.tag - lnc_pkg::tag_t'(TagBase));
  assign done_init = mem_done_valid_i && init_active_q;
  assign done_slot_write = mem_done_valid_i && !init_active_q && mem_done_i.write;
  assign done_slot_read = mem_done_valid_i && !init_active_q && !mem_done_i.write;
  assign done_merge = done_slot_read && merge_outstanding_q[done_slot];
  assign done_fill = done_slot_read && !merge_outstanding_q[done_slot];

  // A failed read that leaves no attempt ends the merge or lands the fill
  always_comb begin
    for (int i = 0; i < NumFills; i++) begin
      last_attempt[i] = failed_reads_q[i] == AttemptWidth'(ReadAttempts - 1);
    end
  end

  // Initialization sequence
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_active_q <= 1'b1;
      init_next_q <= '0;
      init_tag_next_q <= '0;
      init_tag_busy_q <= '0;
    end else begin
      if (init_issue) begin
        init_next_q <= init_next_q + 1'b1;
        init_tag_next_q <= init_tag_next_q + 1'b1;
      end
      for (int t = 0; t < NumTags; t++) begin
        if (init_issue && init_tag_next_q == lnc_pkg::tag_t'(t)) begin
          init_tag_busy_q[t] <= 1'b1;
        end else if (done_init && mem_done_i.tag == lnc_pkg::tag_t'(t)) begin
          init_tag_busy_q[t] <= 1'b0;
        end
      end
      if (init_active_q && init_next_q[EntryWidth] && init_tag_busy_q == '0 && !cmd_valid_q) begin
        init_active_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (init_issue) begin
      init_tag_entry_q[init_tag_next_q] <= init_next_q[EntryWidth-1:0];
    end
  end

  assign init_done_o = !init_active_q;

  // Slot control
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q <= '0;
      read_request_q <= '0;
      read_outstanding_q <= '0;
      landed_q <= '0;
      writeback_busy_q <= '0;
      writeback_request_q <= '0;
      writeback_outstanding_q <= '0;
      merge_busy_q <= '0;
      merge_request_q <= '0;
      merge_outstanding_q <= '0;
      merge_failed_q <= '0;
      fill_way_q <= '0;
      for (int i = 0; i < NumFills; i++) begin
        failed_reads_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < NumFills; i++) begin
        if (alloc_pick[i]) begin
          fill_active_q[i] <= 1'b1;
          fill_way_q[i] <= alloc_way_i;
          read_request_q[i] <= 1'b1;
          writeback_busy_q[i] <= alloc_writeback_i;
          writeback_request_q[i] <= alloc_writeback_i && !alloc_merge_i;
          merge_busy_q[i] <= alloc_writeback_i && alloc_merge_i;
          merge_request_q[i] <= alloc_writeback_i && alloc_merge_i;
          merge_failed_q[i] <= 1'b0;
        end

        if (slot_issue && grant_slot == slot_t'(i)) begin
          if (grant_write) begin
            writeback_request_q[i] <= 1'b0;
          end else if (grant_merge) begin
            merge_request_q[i] <= 1'b0;
          end else begin
            read_request_q[i] <= 1'b0;
          end
        end

        if (cmd_accept && !cmd_init_q && cmd_slot_q == slot_t'(i)) begin
          if (cmd_write_q) begin
            writeback_outstanding_q[i] <= 1'b1;
          end else if (cmd_merge_q) begin
            merge_outstanding_q[i] <= 1'b1;
          end else begin
            read_outstanding_q[i] <= 1'b1;
          end
        end

        // Merge reads are retried like fill reads. After the last failure
        // only the victim's known bytes are written, and the unknown lines
        // among them stay unknown until a block for one makes it known.
        if (done_merge && done_slot == slot_t'(i)) begin
          merge_outstanding_q[i] <= 1'b0;
          if (mem_done_i.error && !last_attempt[i]) begin
            merge_request_q[i] <= 1'b1;
            failed_reads_q[i] <= failed_reads_q[i] + 1'b1;
          end else begin
            merge_busy_q[i] <= 1'b0;
            merge_failed_q[i] <= mem_done_i.error;
            writeback_request_q[i] <= 1'b1;
            failed_reads_q[i] <= '0;
          end
        end

        if (done_slot_write && done_slot == slot_t'(i)) begin
          writeback_outstanding_q[i] <= 1'b0;
          writeback_busy_q[i] <= 1'b0;
        end

        // After a failed read nobody knows who owns the entry's lines, so
        // the entry stays pending, its lookups miss and the home nacks them.
        // The last attempt lands the slot all the same, with unknown bits.
        if (done_fill && done_slot == slot_t'(i)) begin
          read_outstanding_q[i] <= 1'b0;
          if (mem_done_i.error && !last_attempt[i]) begin
            read_request_q[i] <= 1'b1;
            failed_reads_q[i] <= failed_reads_q[i] + 1'b1;
          end else begin
            landed_q[i] <= 1'b1;
            failed_reads_q[i] <= '0;
          end
        end

        if (install_fire && install_slot == slot_t'(i)) begin
          landed_q[i] <= 1'b0;
          fill_active_q[i] <= 1'b0;
        end
      end
    end
  end

  // Slot payload: the buffer holds the victim until its write-back is
  // taken, and the fill data from its completion until install.
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < NumFills; i++) begin
      if (alloc_pick[i]) begin
        fill_entry_q[i] <= alloc_entry_i;
        writeback_entry_q[i] <= alloc_victim_entry_i;
        buffer_q[i] <= alloc_victim_row_i;
      end else if (done_merge && done_slot == slot_t'(i)) begin
        if (!mem_done_i.error) begin
          buffer_q[i] <= merge_row(buffer_q[i], mem_done_i.data[RowWidth-1:0]);
        end
      end else if (done_fill && done_slot == slot_t'(i)) begin
        if (!mem_done_i.error) begin
          buffer_q[i] <= mem_done_i.data[RowWidth-1:0];
        end else if (last_attempt[i]) begin
          buffer_q[i] <= '1;
        end
      end
    end
  end

  // Error reports
  logic fill_error_q;
  logic write_error_q;
  lnc_pkg::addr_t error_addr_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_error_q  <= 1'b0;
      write_error_q <= 1'b0;
      error_addr_q  <= '0;
    end else begin
      fill_error_q  <= done_slot_read && mem_done_i.error;
      write_error_q <= (done_init || done_slot_write) && mem_done_i.error;
      if (mem_done_valid_i && mem_done_i.error) begin
        if (done_init) begin
          error_addr_q <= address_of(init_tag_entry_q[mem_done_i.tag]);
        end else if (done_slot_write || done_merge) begin
          error_addr_q <= address_of(writeback_entry_q[done_slot]);
        end else begin
          error_addr_q <= address_of(fill_entry_q[done_slot]);
        end
      end
    end
  end

  assign fill_error_o  = fill_error_q;
  assign write_error_o = write_error_q;
  assign error_addr_o  = error_addr_q;

`ifndef SYNTHESIS
  initial begin
    assert (NumFills >= 1 && TagBase + NumFills <= NumTags && ReadAttempts >= 1)
    else $fatal(1, "lnc_home_state_fill: fill tags must fit the tag field");
  end

  // Command held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_cmd_valid_o && !mem_cmd_ready_i |=> mem_cmd_valid_o && $stable(
      mem_cmd_o
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {mem_cmd_valid_o, mem_cmd_ready_i, mem_done_valid_i}
  ));

  // Only zeroing writes during initialization
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_cmd_valid_o && init_active_q |->
                   mem_cmd_o.write && mem_cmd_o.state_entry && mem_cmd_o.data == '0)
  else $error("lnc_home_state_fill: command other than a zeroing write during initialization");
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_active_q |-> fill_active_q == '0);

  // Every command addresses this home's part of the state region
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_cmd_valid_o |-> lnc_pkg::in_state_region(
      Cfg, mem_cmd_o.addr
  ) && (Cfg.num_homes < 2 || mem_cmd_o.addr[7] == HomeIndex[0]));

  // Completions match what is outstanding
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_init |-> mem_done_i.write && init_tag_busy_q[mem_done_i.tag])
  else $error("lnc_home_state_fill: unexpected completion during initialization");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_slot_write || done_slot_read |->
                   32'(mem_done_i.tag) - TagBase < NumFills)
  else $error("lnc_home_state_fill: completion tag %0d outside the fill slots", mem_done_i.tag);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_slot_write |-> writeback_outstanding_q[done_slot])
  else $error("lnc_home_state_fill: write completion for slot %0d without a write-back", done_slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_slot_read |-> read_outstanding_q[done_slot] || merge_outstanding_q[done_slot])
  else $error("lnc_home_state_fill: read completion for slot %0d without a read", done_slot);

  // New fills only for entries with nothing pending, into free slots
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !init_active_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_fire |-> query_entry_i == alloc_entry_i && !query_busy_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_fire && alloc_writeback_i |-> alloc_victim_entry_i != alloc_entry_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> alloc_pick != '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (alloc_pick & (alloc_pick - 1'b1)) == '0 && (alloc_pick & ~slot_free) == '0);

  // No two fills for one entry, and no fill of an entry still being written back
  for (genvar i = 0; i < NumFills; i++) begin : g_slot_checks
    for (genvar j = 0; j < NumFills; j++) begin : g_pairs
      if (j > i) begin : g_fill_pair
        assert property (@(posedge clk_i) disable iff (!rst_ni)
                         fill_active_q[i] && fill_active_q[j] |-> fill_entry_q[i] != fill_entry_q[j])
        else $error("lnc_home_state_fill: slots %0d and %0d fill one entry", i, j);
      end
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       fill_active_q[i] && writeback_busy_q[j] |-> fill_entry_q[i] != writeback_entry_q[j])
      else $error("lnc_home_state_fill: slot %0d fills an entry that slot %0d writes back", i, j);
    end

    // A failed read is asked again and never installed, except the last,
    // which lands every line unknown
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     done_fill && mem_done_i.error && done_slot == slot_t'(i) &&
                     !last_attempt[i] |=> read_request_q[i] && !landed_q[i]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     done_fill && mem_done_i.error && done_slot == slot_t'(i) &&
                     last_attempt[i] |=> landed_q[i] && !read_request_q[i] && buffer_q[i] == '1);

    // Merge only for a victim with unknown lines that is written back, and
    // only one read of the slot outstanding at a time
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (merge_request_q[i] || merge_outstanding_q[i]) == merge_busy_q[i] ||
                     (merge_busy_q[i] && cmd_valid_q && cmd_merge_q && cmd_slot_q == slot_t'(i)));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     merge_busy_q[i] |->
                     writeback_busy_q[i] && !writeback_request_q[i] &&
                     !writeback_outstanding_q[i] && !read_outstanding_q[i] && !landed_q[i] &&
                     unknown_lines(buffer_q[i]) != '0)
    else $error("lnc_home_state_fill: slot %0d merges a victim without unknown lines", i);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(merge_request_q[i] && merge_outstanding_q[i]));

    // A merge changes only the lines that were unknown, and a failed merge
    // read is asked again or ends the merge with the buffer unchanged
    row_t buffer_before_q;

    always_ff @(posedge clk_i) begin
      buffer_before_q <= buffer_q[i];
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     done_merge && done_slot == slot_t'(i) |=>
                     ((buffer_q[i] ^ buffer_before_q) & ~unknown_lines(buffer_before_q)) == '0)
    else $error("lnc_home_state_fill: merge of slot %0d changed a known line", i);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     done_merge && mem_done_i.error && done_slot == slot_t'(i) |=>
                     buffer_q[i] == buffer_before_q && (merge_request_q[i] ^ writeback_request_q[i]));
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     32'(failed_reads_q[i]) < ReadAttempts);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !fill_active_q[i] |-> failed_reads_q[i] == '0);

    // Write-back goes out before the slot's fill read
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     writeback_request_q[i] |-> !read_outstanding_q[i] && !landed_q[i]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (read_request_q[i] || read_outstanding_q[i] || landed_q[i]) |-> fill_active_q[i]);
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     (writeback_request_q[i] || writeback_outstanding_q[i]) |-> writeback_busy_q[i]);
  end

  // A partial write only after a failed merge, and never empty, because the
  // update that made the victim modified left a known line in it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_q && cmd_partial_q |-> cmd_write_q && !cmd_init_q &&
                   merge_failed_q[cmd_slot_q] && mem_cmd_o.mask[RowWidth/8-1:0] != '0)
  else $error("lnc_home_state_fill: partial write-back without a failed merge or a known byte");

  // No fill read goes out while its slot merges
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   slot_issue && !grant_write && !grant_merge |-> !merge_busy_q[grant_slot])
  else $error("lnc_home_state_fill: slot %0d issued its fill read during a merge", grant_slot);

  // Arbiter grant matches the slot taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   grant_valid |-> slot_grant == (slot_mask_t'(1) << grant_slot));

  // Initialization ends with nothing outstanding
  assert property (@(posedge clk_i) disable iff (!rst_ni) $fell(
      init_active_q
  ) |-> init_tag_busy_q == '0 && !cmd_valid_q);
`endif

endmodule
