// Simulation model of the fakeram7_2048x39 macro
module fakeram7_2048x39 (
    rd_out,
    addr_in,
    we_in,
    wd_in,
    clk,
    ce_in
);

  output reg [38:0] rd_out;
  input [10:0] addr_in;
  input we_in;
  input [38:0] wd_in;
  input clk;
  input ce_in;

  reg [38:0] mem[0:2047];

  // Read data is modeled as unknown after a write or an idle cycle
  always @(posedge clk) begin
    if (ce_in === 1'b1) begin
      if (we_in === 1'b1) begin
        mem[addr_in] <= wd_in;
        rd_out <= {39{1'bx}};
      end else if (we_in === 1'b0) begin
        rd_out <= mem[addr_in];
      end else begin
        rd_out <= {39{1'bx}};
      end
    end else begin
      rd_out <= {39{1'bx}};
    end
  end

endmodule
