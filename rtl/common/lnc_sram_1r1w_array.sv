// Two-port RAM model, one read and one write port, read data one cycle later
module lnc_sram_1r1w_array #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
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

  logic [NumLanes-1:0][LaneWidth-1:0] memory_q[Depth];
  logic [NumLanes-1:0][LaneWidth-1:0] write_lanes;

  assign write_lanes = write_data_i;

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      for (int lane = 0; lane < NumLanes; lane++) begin
        if (write_mask_i[lane]) begin
          memory_q[write_addr_i][lane] <= write_lanes[lane];
        end
      end
    end
  end

  // A read of the address being written returns undefined data, and read
  // data is defined only in the cycle after a read; simulation shows X
`ifndef SYNTHESIS
  localparam bit ShowUndefined = 1'b1;
`else
  localparam bit ShowUndefined = 1'b0;
`endif

  always_ff @(posedge clk_i) begin
    if (read_i && !(ShowUndefined && write_i && read_addr_i == write_addr_i)) begin
      read_data_o <= memory_q[read_addr_i];
    end else if (ShowUndefined) begin
      read_data_o <= 'x;
    end
  end

endmodule
