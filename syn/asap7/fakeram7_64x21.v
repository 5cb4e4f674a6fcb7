// Simulation model of the fakeram7_64x21 macro
module fakeram7_64x21 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);

  output reg [20:0] rd_out;
  input [5:0] addr_in;
  input we_in;
  input [20:0] wd_in;
  input clk;
  input ce_in;

  reg [20:0] mem[0:63];

  // Read data is modeled as unknown after a write or an idle cycle
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
        rd_out <= {21{1'bx}};
      end else if (we_in === 1'b0) begin
        rd_out <= mem[addr_in];
      end else begin
        rd_out <= {21{1'bx}};
      end
    end else begin
      rd_out <= {21{1'bx}};
    end
  end

endmodule
