// One-read, one-write RAM tiled from ASAP7 fakeregfile macros, which take a
// bit write mask, so any lane mask maps directly.
`ifdef LNC_ASAP7_MACROS
module lnc_sram_asap7_1r1w #(
    parameter int unsigned Depth = 128,
    parameter int unsigned Width = 64,
    parameter int unsigned LaneWidth = Width,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned NumLanes = Width / LaneWidth
) (
    input  logic                 clk_i,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    input  logic [ NumLanes-1:0] write_mask_i
);

  // Tile geometry
  localparam int unsigned MacroIndex = lnc_sram_pkg::best_macro_1r1w(Depth, Width);
  localparam int unsigned MacroDepth = lnc_sram_pkg::macro_1r1w_depth(MacroIndex);
  localparam int unsigned MacroWidth = lnc_sram_pkg::macro_1r1w_width(MacroIndex);
  localparam int unsigned MacroAddrWidth = $clog2(MacroDepth);
  localparam int unsigned Rows = lnc_sram_pkg::ceil_div(Depth, MacroDepth);
  localparam int unsigned Columns = lnc_sram_pkg::ceil_div(Width, MacroWidth);
  localparam int unsigned RowWidth = (Rows > 1) ? $clog2(Rows) : 1;
  localparam int unsigned PaddedWidth = Columns * MacroWidth;
  localparam int unsigned PaddedAddrWidth = MacroAddrWidth + RowWidth;

  // Padding bits past Depth and Width are left open
  // verilator lint_off UNUSEDSIGNAL
  logic [PaddedAddrWidth-1:0] padded_read_addr;
  // verilator lint_on UNUSEDSIGNAL
  // Padding bits past Depth and Width are left open
  // verilator lint_off UNUSEDSIGNAL
  logic [PaddedAddrWidth-1:0] padded_write_addr;
  // verilator lint_on UNUSEDSIGNAL
  logic [RowWidth-1:0] read_row;
  logic [RowWidth-1:0] write_row;
  logic [RowWidth-1:0] read_row_q;
  logic [PaddedWidth-1:0] padded_wdata;
  logic [PaddedWidth-1:0] bit_mask;
  logic [Rows-1:0][PaddedWidth-1:0] row_rdata;
  // Padding bits past Depth and Width are left open
  // verilator lint_off UNUSEDSIGNAL
  logic [PaddedWidth-1:0] padded_rdata;
  // verilator lint_on UNUSEDSIGNAL

  // Address split
  assign padded_read_addr  = PaddedAddrWidth'(read_addr_i);
  assign padded_write_addr = PaddedAddrWidth'(write_addr_i);
  if (Rows > 1) begin : g_row
    assign read_row  = padded_read_addr[MacroAddrWidth+:RowWidth];
    assign write_row = padded_write_addr[MacroAddrWidth+:RowWidth];
  end else begin : g_single_row
    assign read_row  = '0;
    assign write_row = '0;
  end

  // Bit mask
  assign padded_wdata = PaddedWidth'(write_data_i);
  for (genvar b = 0; b < PaddedWidth; b++) begin : g_bit_mask
    if (b < Width) begin : g_used
      assign bit_mask[b] = write_mask_i[b/LaneWidth];
    end else begin : g_pad
      assign bit_mask[b] = 1'b0;
    end
  end

  // Macro array
  for (genvar r = 0; r < Rows; r++) begin : g_rows
    for (genvar c = 0; c < Columns; c++) begin : g_columns
      lnc_sram_asap7_1r1w_macro #(
          .MacroIndex(MacroIndex)
      ) u_tile (
          .clk_i       (clk_i),
          .read_i      (read_i && (read_row == RowWidth'(r))),
          .read_addr_i (padded_read_addr[MacroAddrWidth-1:0]),
          .read_data_o (row_rdata[r][c*MacroWidth+:MacroWidth]),
          .write_i     (write_i && (write_row == RowWidth'(r))),
          .write_addr_i(padded_write_addr[MacroAddrWidth-1:0]),
          .write_data_i(padded_wdata[c*MacroWidth+:MacroWidth]),
          .write_mask_i(bit_mask[c*MacroWidth+:MacroWidth])
      );
    end
  end

  // Read row select
  // The row register has no reset, so it can power up past the last row
  // when the row count is not a power of two (a single row included). We
  // clamp the index, which leaves synthesis no read past the end that it
  // could fill with any value.
  function automatic logic [RowWidth-1:0] row_of(logic [RowWidth-1:0] row);
    return (int'(row) >= Rows) ? RowWidth'(Rows - 1) : row;
  endfunction

  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_row_q <= read_row;
    end
  end

  assign padded_rdata = row_rdata[row_of(read_row_q)];
  assign read_data_o  = padded_rdata[Width-1:0];

endmodule
`endif
