// One-port RAM tiled from ASAP7 fakeram7 macros. Rows are selected by the
// upper address bits and columns split the word. The macros have no write
// mask, so a write enables whole columns and the wrapper checks that the
// mask is uniform over each column.
`ifdef LNC_ASAP7_MACROS
module lnc_sram_asap7_1p #(
    parameter int unsigned Depth = 256,
    parameter int unsigned Width = 256,
    parameter int unsigned LaneWidth = Width,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned NumLanes = Width / LaneWidth
) (
    input  logic                 clk_i,
    input  logic                 req_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic [ NumLanes-1:0] wmask_i,
    output logic [    Width-1:0] rdata_o
);

  // Tile geometry
  localparam int unsigned MacroIndex = lnc_sram_pkg::best_macro_1p(Depth, Width);
  localparam int unsigned MacroDepth = lnc_sram_pkg::macro_1p_depth(MacroIndex);
  localparam int unsigned MacroWidth = lnc_sram_pkg::macro_1p_width(MacroIndex);
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = lnc_sram_pkg::ceil_div(Depth, MacroDepth);
  localparam int unsigned Columns = lnc_sram_pkg::ceil_div(Width, MacroWidth);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;
  localparam int unsigned PaddedAddrWidth = MacroAddrWidth + RowWidth;

  // Padding bits past Depth and Width are left open
  // verilator lint_off UNUSEDSIGNAL
  logic [PaddedAddrWidth-1:0] padded_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic [MacroAddrWidth-1:0] macro_addr;
  logic [RowWidth-1:0] row;
  logic [RowWidth-1:0] read_row_q;
  logic [PaddedWidth-1:0] padded_wdata;
  logic [PaddedWidth-1:0] bit_mask;
  logic [Columns-1:0] column_write;
  logic [Rows-1:0][PaddedWidth-1:0] row_rdata;
  // Padding bits past Depth and Width are left open
  // verilator lint_off UNUSEDSIGNAL
  logic [PaddedWidth-1:0] padded_rdata;
  // verilator lint_on UNUSEDSIGNAL

  // Address split
  assign padded_addr = PaddedAddrWidth'(addr_i);
  assign macro_addr  = padded_addr[MacroAddrWidth-1:0];
  if (Rows > 1) begin : g_row
    assign row = padded_addr[MacroAddrWidth+:RowWidth];
  end else begin : g_single_row
    assign row = '0;
  end

  // Write mask by column
  assign padded_wdata = PaddedWidth'(wdata_i);
  for (genvar b = 0; b < PaddedWidth; b++) begin : g_bit_mask
    if (b < Width) begin : g_used
      assign bit_mask[b] = wmask_i[b/LaneWidth];
    end else begin : g_pad
      assign bit_mask[b] = 1'b0;
    end
  end
  for (genvar c = 0; c < Columns; c++) begin : g_column_write
    assign column_write[c] = |bit_mask[c*MacroWidth+:MacroWidth];
  end

  // Macro array
  for (genvar r = 0; r < Rows; r++) begin : g_rows
    for (genvar c = 0; c < Columns; c++) begin : g_columns
      lnc_sram_asap7_1p_macro #(
          .MacroIndex(MacroIndex)
      ) u_tile (
          .clk_i   (clk_i),
          .enable_i(req_i && (row == RowWidth'(r)) && (!write_i || column_write[c])),
          .write_i (write_i),
          .addr_i  (macro_addr),
          .wdata_i (padded_wdata[c*MacroWidth+:MacroWidth]),
          .rdata_o (row_rdata[r][c*MacroWidth+:MacroWidth])
      );
    end
  end

  // Read row select
  // The row register has no reset, so it can power up past the last row
  // when the row count is not a power of two (a single row included). We
  // clamp the index, as the two-port wrapper does.
  function automatic logic [RowWidth-1:0] row_of(logic [RowWidth-1:0] index);
    return (int'(index) >= Rows) ? RowWidth'(Rows - 1) : index;
  endfunction

  always_ff @(posedge clk_i) begin
    if (req_i && !write_i) begin
      read_row_q <= row;
    end
  end

  assign padded_rdata = row_rdata[row_of(read_row_q)];
  assign rdata_o = padded_rdata[Width-1:0];

endmodule
`endif
