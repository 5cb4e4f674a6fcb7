// One bank of the snoop-side dual tags: a one-port RAM holding a whole set
// per word, with a write lane per way, and a small write buffer in front. A read always gets the RAM, and buffered
// writes drain oldest first in cycles without a read. A read sees every
// write accepted before it, because buffered entries for its set override
// the RAM data way by way, newest entry first.
module lnc_dual_tags_bank #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter int unsigned WriteBufferDepth = 4,
    localparam int unsigned Sets = Cfg.l2_sets / 2,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned WayWidth = $clog2(Ways),
    localparam int unsigned LineTagWidth = lnc_pkg::LineAddrWidth - SetWidth - 1
) (
    input  logic                                                      clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                                      rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Invalidate walk
    input  logic                                                      clear_i,
    output logic                                                      clear_busy_o,
    output logic                                                      clear_done_o,
    // Read of one set, data in the next cycle
    input  logic                                                      read_valid_i,
    input  logic                 [    SetWidth-1:0]                   read_set_i,
    output logic                 [        Ways-1:0][LineTagWidth-1:0] read_tags_o,
    output lnc_pkg::line_state_e [        Ways-1:0]                   read_states_o,
    // Write of one way
    input  logic                                                      write_valid_i,
    output logic                                                      write_ready_o,
    input  logic                 [    SetWidth-1:0]                   write_set_i,
    input  logic                 [    WayWidth-1:0]                   write_way_i,
    input  logic                 [LineTagWidth-1:0]                   write_tag_i,
    input  lnc_pkg::line_state_e                                      write_state_i
);

  import lnc_pkg::*;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [LineTagWidth-1:0] line_tag_t;

  typedef struct packed {
    line_state_e state;
    line_tag_t   tag;
  } entry_t;

  typedef struct packed {
    set_t   set;
    way_t   way;
    entry_t entry;
  } buffered_write_t;

  localparam int unsigned EntryWidth = $bits(entry_t);

  // The macros have no write mask, so a way lane is widened to whole macro
  // columns and a one-way write stays a single access
  localparam int unsigned Column = lnc_sram_pkg::column_width_1p(Sets, Ways * EntryWidth);
  localparam int unsigned LaneWidth = lnc_sram_pkg::ceil_div(EntryWidth, Column) * Column;

  localparam int unsigned CountWidth = $clog2(WriteBufferDepth + 1);
  localparam set_t LastSet = set_t'(Sets - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(WriteBufferDepth);

  // Invalidate walk
  logic clear_busy_q;
  logic clear_done_q;
  set_t clear_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_busy_q <= 1'b1;
      clear_done_q <= 1'b0;
      clear_set_q  <= '0;
    end else if (clear_i) begin
      clear_busy_q <= 1'b1;
      clear_done_q <= 1'b0;
      clear_set_q  <= '0;
    end else begin
      clear_done_q <= clear_busy_q && clear_set_q == LastSet;
      if (clear_busy_q) begin
        clear_set_q <= clear_set_q + 1'b1;
        if (clear_set_q == LastSet) begin
          clear_busy_q <= 1'b0;
        end
      end
    end
  end

  assign clear_busy_o = clear_busy_q;
  assign clear_done_o = clear_done_q;

  // Write buffer, entry 0 oldest
  buffered_write_t [WriteBufferDepth-1:0] buffer_q;
  logic [CountWidth-1:0] count_q;
  logic push;
  logic drain;
  buffered_write_t head;

  assign write_ready_o = !clear_busy_q && count_q != FullCount;
  assign push = write_valid_i && write_ready_o;
  assign drain = !clear_busy_q && !read_valid_i && count_q != '0;
  assign head = buffer_q[0];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '0;
    end else if (clear_i || clear_busy_q) begin
      count_q <= '0;
    end else begin
      count_q <= count_q + CountWidth'(push) - CountWidth'(drain);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int slot = 0; slot < WriteBufferDepth; slot++) begin
      if (drain && slot + 1 < WriteBufferDepth) begin
        buffer_q[slot] <= buffer_q[slot+1];
      end
      if (push && CountWidth'(slot) == count_q - CountWidth'(drain)) begin
        buffer_q[slot] <= '{
            set: write_set_i,
            way: write_way_i,
            entry: '{state: write_state_i, tag: write_tag_i}
        };
      end
    end
  end

  // Set RAM, one write lane per way
  logic [Ways-1:0][LaneWidth-1:0] ram_rdata;
  logic [Ways-1:0][LaneWidth-1:0] ram_wdata;
  entry_t [Ways-1:0] ram_entries;
  logic [Ways-1:0] ram_wmask;
  logic ram_write;
  set_t ram_set;

  always_comb begin
    if (clear_busy_q) begin
      ram_set = clear_set_q;
    end else if (read_valid_i) begin
      ram_set = read_set_i;
    end else begin
      ram_set = head.set;
    end
  end

  for (genvar way = 0; way < Ways; way++) begin : g_lanes
    assign ram_wdata[way]   = clear_busy_q ? '0 : LaneWidth'(head.entry);
    assign ram_entries[way] = ram_rdata[way][EntryWidth-1:0];
  end

  assign ram_write = clear_busy_q || drain;
  assign ram_wmask = clear_busy_q ? '1 : Ways'(1) << head.way;

  lnc_sram_1p #(
      .Depth    (Sets),
      .Width    (Ways * LaneWidth),
      .LaneWidth(LaneWidth)
  ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_write || read_valid_i),
      .write_i(ram_write),
      .addr_i (ram_set),
      .wdata_i(ram_wdata),
      .wmask_i(ram_wmask),
      .rdata_o(ram_rdata)
  );

  // Buffered writes to the read set, newest wins
  logic   [Ways-1:0] override_hit;
  entry_t [Ways-1:0] override_entry;

  always_comb begin
    override_hit   = '0;
    override_entry = '0;
    for (int slot = 0; slot < WriteBufferDepth; slot++) begin
      if (CountWidth'(slot) < count_q && buffer_q[slot].set == read_set_i) begin
        override_hit[buffer_q[slot].way]   = 1'b1;
        override_entry[buffer_q[slot].way] = buffer_q[slot].entry;
      end
    end
  end

  logic read_cleared_q;
  logic [Ways-1:0] override_hit_q;
  entry_t [Ways-1:0] override_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_cleared_q <= 1'b0;
      override_hit_q <= '0;
    end else if (read_valid_i) begin
      read_cleared_q <= clear_busy_q;
      override_hit_q <= override_hit;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      override_entry_q <= override_entry;
    end
  end

  // Read data
  for (genvar way = 0; way < Ways; way++) begin : g_read
    entry_t entry;

    always_comb begin
      if (read_cleared_q) begin
        entry = '0;
      end else if (override_hit_q[way]) begin
        entry = override_entry_q[way];
      end else begin
        entry = ram_entries[way];
      end
    end

    assign read_tags_o[way]   = entry.tag;
    assign read_states_o[way] = entry.state;
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Sets >= 2 && (1 << SetWidth) == Sets && Ways >= 2 && (1 << WayWidth) == Ways)
    else $fatal(1, "lnc_dual_tags_bank: sets per bank and ways must be powers of two");
    assert (WriteBufferDepth >= 1)
    else $fatal(1, "lnc_dual_tags_bank: the write buffer needs at least one entry");
    // A one-way write covers whole macro columns
    assert (LaneWidth % lnc_sram_pkg::column_width_1p(Sets, Ways * LaneWidth) == 0)
    else $fatal(1, "lnc_dual_tags_bank: %0d-bit way lanes split macro columns", LaneWidth);
  end

  // The caller backs off while write_ready_o is low, so the buffer never overflows
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_i |-> write_ready_o)
  else $error("lnc_dual_tags_bank: write offered while not ready (buffer full or walk running)");
  assert property (@(posedge clk_i) disable iff (!rst_ni) count_q <= FullCount);
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain |-> count_q != '0);

  // A drain never shares the RAM with a read
  assert property (@(posedge clk_i) disable iff (!rst_ni) drain |-> !read_valid_i);

  // Control known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, read_valid_i, write_valid_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_i |-> !$isunknown(read_set_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_i |-> !$isunknown(
      {write_set_i, write_way_i, write_tag_i, write_state_i}
  ));
`endif

endmodule
