// Proof model of the one-read, one-write RAM array. A line-wide array keeps
// only the two data bits the proof environment can set and reads the rest as
// zero; every other array is kept whole.
module lnc_sram_1r1w_array #(
    parameter integer Depth = 64,
    parameter integer Width = 32,
    parameter integer LaneWidth = Width,
    parameter integer AddrWidth = (Depth > 1) ? $clog2(Depth) : 1,
    parameter integer NumLanes = Width / LaneWidth,
    // Passed on by the front end from the array it stands in for, unused
    parameter bit ShowUndefined = 1'b0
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

  // Line width and the narrowed data bits of the proof environment
  localparam integer LineWidth = 512;
  localparam integer DataBits = 2;
  localparam integer KeptWidth = (Width == LineWidth) ? DataBits : Width;

  logic [KeptWidth-1:0] memory_q[Depth];
  logic [KeptWidth-1:0] read_q = '0;

  initial begin
    for (int row = 0; row < Depth; row++) begin
      memory_q[row] = '0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (write_i) begin
      for (int bit_index = 0; bit_index < KeptWidth; bit_index++) begin
        if (write_mask_i[bit_index/LaneWidth]) begin
          memory_q[write_addr_i][bit_index] <= write_data_i[bit_index];
        end
      end
    end
  end

  // A read of the row being written returns the old row, as the flop array
  // does in synthesis
  always_ff @(posedge clk_i) begin
    if (read_i) begin
      read_q <= memory_q[read_addr_i];
    end
  end

  assign read_data_o = Width'(read_q);

  // Narrowed writes
  logic [Width-1:0] written;

  always @* begin
    for (int bit_index = 0; bit_index < Width; bit_index++) begin
      written[bit_index] = write_mask_i[bit_index/LaneWidth] && write_data_i[bit_index];
    end
  end

  // The dropped bits are only ever written with zero, so reading them as zero
  // is exact
  always @(posedge clk_i) begin
    if (write_i && KeptWidth < Width) begin
      narrow_write : assert ((written >> KeptWidth) == '0);
    end
  end

endmodule
