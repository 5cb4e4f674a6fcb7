// One ASAP7 fakeregfile macro chosen by shape
`ifdef LNC_ASAP7_MACROS
module lnc_sram_asap7_1r1w_macro #(
    parameter int unsigned MacroIndex = 0,
    localparam int unsigned Depth = lnc_sram_pkg::macro_1r1w_depth(MacroIndex),
    localparam int unsigned Width = lnc_sram_pkg::macro_1r1w_width(MacroIndex),
    localparam int unsigned AddrWidth = $clog2(Depth)
) (
    input  logic                 clk_i,
    input  logic                 read_i,
    input  logic [AddrWidth-1:0] read_addr_i,
    output logic [    Width-1:0] read_data_o,
    input  logic                 write_i,
    input  logic [AddrWidth-1:0] write_addr_i,
    input  logic [    Width-1:0] write_data_i,
    input  logic [    Width-1:0] write_mask_i
);

  if (MacroIndex == 0) begin : g_32x46
    fakeregfile_32x46 u_macro (
        .rclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (read_addr_i),
        .rdata_out(read_data_o),
        .wclk     (clk_i),
        .wen_in   (write_i),
        .waddr_in (write_addr_i),
        .wdata_in (write_data_i),
        .wmask_in (write_mask_i)
    );
  end else if (MacroIndex == 1) begin : g_64x64
    fakeregfile_64x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (read_addr_i),
        .rdata_out(read_data_o),
        .wclk     (clk_i),
        .wen_in   (write_i),
        .waddr_in (write_addr_i),
        .wdata_in (write_data_i),
        .wmask_in (write_mask_i)
    );
  end else begin : g_128x64
    fakeregfile_128x64 u_macro (
        .rclk     (clk_i),
        .ren_in   (read_i),
        .raddr_in (read_addr_i),
        .rdata_out(read_data_o),
        .wclk     (clk_i),
        .wen_in   (write_i),
        .waddr_in (write_addr_i),
        .wdata_in (write_data_i),
        .wmask_in (write_mask_i)
    );
  end

endmodule
`endif
