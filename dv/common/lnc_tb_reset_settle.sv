// Start of the reset checks, a set number of reset edges into the first reset
interface lnc_tb_reset_settle #(
    parameter int unsigned Edges = 1
) (
    input logic clk_i,
    input logic rst_ni
);

  // A two-state start shows flop values from before the first reset edge,
  // and a flop behind a closed clock gate takes its reset one edge later,
  // so a check of the first reset waits Edges reset edges. A later reset
  // falls from high and is checked from its first edge.
  int unsigned reset_edges = 0;
  logic settled;

  always @(posedge clk_i) if (!rst_ni && reset_edges < Edges) reset_edges <= reset_edges + 1;

  assign settled = reset_edges >= Edges;

endinterface
