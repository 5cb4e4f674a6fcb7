// Simulation model of the fakeregfile_64x64 macro, wmask_in active high
module fakeregfile_64x64 (
    rdata_out,
    raddr_in,
    ren_in,
    rclk,
    wdata_in,
    waddr_in,
    wen_in,
    wmask_in,
    wclk
);

  output reg [63:0] rdata_out;
  input [5:0] raddr_in;
  input ren_in;
  input rclk;
  input [63:0] wdata_in;
  input [5:0] waddr_in;
  input wen_in;
  input [63:0] wmask_in;
  input wclk;

  reg [63:0] mem[0:63];
  integer i;

  always @(posedge wclk) begin
    if (wen_in === 1'b1) begin
      for (i = 0; i < 64; i = i + 1) begin
        if (wmask_in[i]) mem[waddr_in][i] <= wdata_in[i];
      end
    end
  end

  // A read of the row being written is modeled as unknown
  always @(posedge rclk) begin
    if (ren_in === 1'b1 && !(wen_in === 1'b1 && waddr_in == raddr_in)) begin
      rdata_out <= mem[raddr_in];
    end else begin
      rdata_out <= {64{1'bx}};
    end
  end

endmodule
