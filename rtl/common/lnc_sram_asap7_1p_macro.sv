// One ASAP7 fakeram7 macro chosen by shape
`ifdef LNC_ASAP7_MACROS
module lnc_sram_asap7_1p_macro #(
    parameter int unsigned MacroIndex = 0,
    localparam int unsigned Depth = lnc_sram_pkg::macro_1p_depth(MacroIndex),
    localparam int unsigned Width = lnc_sram_pkg::macro_1p_width(MacroIndex),
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 enable_i,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] addr_i,
    input  logic [    Width-1:0] wdata_i,
    output logic [    Width-1:0] rdata_o
);

  if (MacroIndex == 0) begin : g_64x21
    fakeram7_64x21 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroIndex == 1) begin : g_64x25
    fakeram7_64x25 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroIndex == 2) begin : g_64x28
    fakeram7_64x28 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroIndex == 3) begin : g_64x256
    fakeram7_64x256 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroIndex == 4) begin : g_128x64
    fakeram7_128x64 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroIndex == 5) begin : g_256x32
    fakeram7_256x32 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroIndex == 6) begin : g_256x34
    fakeram7_256x34 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else if (MacroIndex == 7) begin : g_256x256
    fakeram7_256x256 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end else begin : g_2048x39
    fakeram7_2048x39 u_macro (
        .clk    (clk_i),
        .ce_in  (enable_i),
        .we_in  (write_i),
        .addr_in(addr_i),
        .wd_in  (wdata_i),
        .rd_out (rdata_o)
    );
  end

endmodule
`endif
