// One-read, one-write RAM wrapper. Arrays above the flop limit map to
// fakeregfile macros under LNC_ASAP7_MACROS. A read of the address being
// written in the same cycle returns undefined data, so users bypass it.
module lnc_sram_1r1w #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned LaneWidth = Width,
    localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned NumLanes = Width / LaneWidth
) (
    input  logic                 clk_i,
    input  logic                 rst_ni,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    input  logic [ NumLanes-1:0] write_mask_i
);

`ifdef LNC_ASAP7_MACROS
  localparam bit MapToMacros = lnc_sram_pkg::use_macros(Depth, Width);
`else
  localparam bit MapToMacros = 1'b0;
`endif

  if (MapToMacros) begin : g_macros
`ifdef LNC_ASAP7_MACROS
    lnc_sram_asap7_1r1w #(
        .Depth    (Depth),
        .Width    (Width),
        .LaneWidth(LaneWidth)
    ) u_array (
        .clk_i       (clk_i),
        .read_i      (read_i),
        .read_addr_i (read_addr_i),
        .read_data_o (read_data_o),
        .write_i     (write_i),
        .write_addr_i(write_addr_i),
        .write_data_i(write_data_i),
        .write_mask_i(write_mask_i)
    );
`endif
  end else begin : g_flops
    lnc_sram_1r1w_array #(
        .Depth    (Depth),
        .Width    (Width),
        .LaneWidth(LaneWidth)
    ) u_array (
        .clk_i       (clk_i),
        .read_i      (read_i),
        .read_addr_i (read_addr_i),
        .read_data_o (read_data_o),
        .write_i     (write_i),
        .write_addr_i(write_addr_i),
        .write_data_i(write_data_i),
        .write_mask_i(write_mask_i)
    );
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 2 && Width >= 1 && LaneWidth >= 1 && NumLanes * LaneWidth == Width)
    else $fatal(1, "lnc_sram_1r1w: Width must be a multiple of LaneWidth");
  end

  // Requests known, addresses in range
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({read_i, write_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_i |-> !$isunknown(
      read_addr_i
  ) && 32'(read_addr_i) < Depth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_i |-> !$isunknown(
      {write_addr_i, write_mask_i}
  ) && 32'(write_addr_i) < Depth);
`endif

endmodule
