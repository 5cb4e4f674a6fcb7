// One-port RAM wrapper. Arrays above the flop limit map to fakeram7 macros
// under LNC_ASAP7_MACROS. The macros have no write mask, so on a macro-sized
// array a partial write must cover whole macro columns; anything finer is
// the user's read-modify-write, and an assertion checks it in every build.
module lnc_sram_1p #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned LaneWidth = Width,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned NumLanes = Width / LaneWidth
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 req_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    input  logic [ NumLanes-1:0] wmask_i,
    output logic [    Width-1:0] rdata_o
);

  localparam bit UseMacros = lnc_sram_pkg::use_macros(Depth, Width);
  localparam int unsigned ColumnWidth = lnc_sram_pkg::column_width_1p(Depth, Width);
  localparam int unsigned Columns = lnc_sram_pkg::ceil_div(Width, ColumnWidth);

`ifdef LNC_ASAP7_MACROS
  localparam bit MapToMacros = UseMacros;
`else
  localparam bit MapToMacros = 1'b0;
`endif

  if (MapToMacros) begin : g_macros
`ifdef LNC_ASAP7_MACROS
    lnc_sram_asap7_1p #(
        .Depth    (Depth),
        .Width    (Width),
        .LaneWidth(LaneWidth)
    ) u_array (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .write_i(write_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .wmask_i(wmask_i),
        .rdata_o(rdata_o)
    );
`endif
  end else begin : g_flops
    lnc_sram_1p_array #(
        .Depth    (Depth),
        .Width    (Width),
        .LaneWidth(LaneWidth)
    ) u_array (
        .clk_i  (clk_i),
        .req_i  (req_i),
        .write_i(write_i),
        .addr_i (addr_i),
        .wdata_i(wdata_i),
        .wmask_i(wmask_i),
        .rdata_o(rdata_o)
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2 && Width >= 1 && LaneWidth >= 1 && NumLanes * LaneWidth == Width)
    else $fatal(1, "lnc_sram_1p: Width must be a multiple of LaneWidth");
  end

  // Request known, address in range
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(req_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i |-> !$isunknown(
      {write_i, addr_i}
  ) && 32'(addr_i) < Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && write_i |-> !$isunknown(
      wmask_i
  ));

  // Macro-sized arrays: every column written whole or not at all
  if (UseMacros) begin : g_mask_check
    logic [Columns*ColumnWidth-1:0] bit_mask;
    logic [Columns-1:0] column_partial;

    for (genvar b = 0; b < Columns * ColumnWidth; b++) begin : g_bits
      if (b < Width) begin : g_used
        assign bit_mask[b] = wmask_i[b/LaneWidth];
      end else begin : g_pad
        assign bit_mask[b] = bit_mask[b-1];
      end
    end
    for (genvar c = 0; c < Columns; c++) begin : g_columns
      assign column_partial[c] = |bit_mask[c*ColumnWidth+:ColumnWidth] &&
                                 !(&bit_mask[c*ColumnWidth+:ColumnWidth]);
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) req_i && write_i |-> column_partial == '0)
    else $error("lnc_sram_1p: write mask splits a %0d-bit macro column", ColumnWidth);
  end
`endif

endmodule
