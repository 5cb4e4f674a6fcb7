// Node clock gate of the proofs: the clock passes straight through
module lnc_clock_gate (
    input  logic clk_i,
    input  logic enable_i,
    input  logic test_enable_i,
    output logic clk_o
);

  assign clk_o = clk_i;

  // The proofs drive no power request, so every gate stays open. A gated
  // clock would need the multi-clock flow, which doubles every step.
  gate_open :
  assert property (@(posedge clk_i) enable_i || test_enable_i);

endmodule
