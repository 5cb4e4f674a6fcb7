// One-port RAM wrapper against the behavioral array and a reference memory
module tb_lnc_sram_1p_case #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned LaneWidth = 8,
    parameter int unsigned Accesses = 3000
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned NumLanes = Width / LaneWidth;
  localparam bit UseMacros = lnc_sram_pkg::use_macros(Depth, Width);
  localparam int unsigned ColumnWidth = lnc_sram_pkg::column_width_1p(Depth, Width);

  logic rst_n;
  logic req;
  logic write;
  logic [AddrWidth-1:0] addr;
  logic [Width-1:0] wdata;
  logic [NumLanes-1:0] wmask;
  logic [Width-1:0] rdata;
  logic [Width-1:0] model_rdata;

  lnc_sram_1p #(
      .Depth    (Depth),
      .Width    (Width),
      .LaneWidth(LaneWidth)
  ) u_dut (
      .clk_i  (clk_i),
      .rst_ni (rst_n),
      .req_i  (req),
      .write_i(write),
      .addr_i (addr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .rdata_o(rdata)
  );

  lnc_sram_1p_array #(
      .Depth    (Depth),
      .Width    (Width),
      .LaneWidth(LaneWidth)
  ) u_model (
      .clk_i  (clk_i),
      .req_i  (req),
      .write_i(write),
      .addr_i (addr),
      .wdata_i(wdata),
      .wmask_i(wmask),
      .rdata_o(model_rdata)
  );

  logic [Width-1:0] reference[Depth];
  logic [Width-1:0] expected;
  logic read_pending;
  int unsigned reads_checked;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  // Macro-sized arrays take masks that cover whole macro columns
  function automatic logic [NumLanes-1:0] random_mask();
    logic [NumLanes-1:0] mask;
    logic [Width-1:0] column_pick;
    if (!UseMacros) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        mask[lane] = 1'($urandom);
      end
      return mask;
    end
    column_pick = random_word();
    for (int lane = 0; lane < NumLanes; lane++) begin
      mask[lane] = column_pick[(lane*LaneWidth)/ColumnWidth];
      if ((lane * LaneWidth) / ColumnWidth != (lane * LaneWidth + LaneWidth - 1) / ColumnWidth) begin
        return '1;
      end
    end
    return mask;
  endfunction

  function automatic logic [Width-1:0] lane_bits(logic [NumLanes-1:0] mask);
    logic [Width-1:0] bits;
    for (int b = 0; b < Width; b++) begin
      bits[b] = mask[b/LaneWidth];
    end
    return bits;
  endfunction

  int unsigned errors;

  initial begin
    done_o = 1'b0;
    errors = 0;
  end

  // Fill every word, then a random mix of reads and masked writes
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    req = 1'b0;
    write = 1'b0;
    addr = '0;
    wdata = '0;
    wmask = '0;
    reads_checked = 0;
    read_pending = 1'b0;
`ifndef LNC_ASAP7_MACROS
    $fatal(1, "the RAM test is built with LNC_ASAP7_MACROS to check the macro mapping");
`endif
    $display("sram_1p %0dx%0d lanes of %0d: %s, macro %0d, column %0d bits", Depth, Width,
             LaneWidth, UseMacros ? "macros" : "flops", lnc_sram_pkg::best_macro_1p(Depth, Width),
             ColumnWidth);
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    for (int unsigned word = 0; word < Depth; word++) begin
      @(negedge clk_i);
      req   = 1'b1;
      write = 1'b1;
      addr  = AddrWidth'(word);
      wdata = random_word();
      wmask = '1;
    end
    for (int unsigned access = 0; access < Accesses; access ++) begin
      @(negedge clk_i);
      req = ($urandom_range(9) != 0);
      write = 1'($urandom);
      addr = ($urandom_range(3) == 0) ? AddrWidth'($urandom_range(3)) :
          AddrWidth'($urandom_range(Depth - 1));
      wdata = random_word();
      wmask = ($urandom_range(3) == 0) ? '1 : random_mask();
    end
    @(negedge clk_i);
    req = 1'b0;
    repeat (2) @(negedge clk_i);
    $display("sram_1p %0dx%0d: %0d reads checked", Depth, Width, reads_checked);
    if (reads_checked < Accesses / 4) begin
      errors++;
      $error("sram_1p %0dx%0d: only %0d reads checked", Depth, Width, reads_checked);
    end
    done_o = 1'b1;
  end

  // Reference update and read checks
  always @(posedge clk_i) begin
    if (read_pending) begin
      if (rdata !== expected) begin
        errors++;
        $error("sram_1p %0dx%0d: read %h, expected %h", Depth, Width, rdata, expected);
      end
      if (model_rdata !== expected) begin
        errors++;
        $error("sram_1p %0dx%0d: behavioral read %h, expected %h", Depth, Width, model_rdata,
               expected);
      end
      reads_checked++;
    end
    read_pending = 1'b0;
    if (rst_n && req) begin
      if (write) begin
        reference[addr] = (reference[addr] & ~lane_bits(wmask)) | (wdata & lane_bits(wmask));
      end else begin
        expected = reference[addr];
        read_pending = 1'b1;
      end
    end
  end

endmodule
