// One-port RAM model with lane write enables, read data one cycle later
module lnc_sram_1p_array #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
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

  logic [NumLanes-1:0][LaneWidth-1:0] memory_q[Depth];
  logic [NumLanes-1:0][LaneWidth-1:0] write_lanes;

  assign write_lanes = wdata_i;

  always_ff @(posedge clk_i) begin
    if (req_i && write_i) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (wmask_i[lane]) begin
          memory_q[addr_i][lane] <= write_lanes[lane];
        end
      end
    end
  end

  // Read data is defined only in the cycle after a read; simulation shows X
  // otherwise so that a user relying on held data is caught
`ifndef SYNTHESIS
  localparam bit ShowUndefined = 1'b1;
`else
  localparam bit ShowUndefined = 1'b0;
`endif

  always_ff @(posedge clk_i) begin
    if (req_i && !write_i) begin
      rdata_o <= memory_q[addr_i];
    end else if (ShowUndefined) begin
      rdata_o <= 'x;
    end
  end

endmodule
