// Multi-stage bit synchronizer
module lnc_sync #(
    parameter int unsigned Width = 1,
    parameter int unsigned Stages = 2,
    parameter logic [Width-1:0] ResetValue = '0
) (
    input  logic             clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [Width-1:0] d_i,
    output logic [Width-1:0] q_o
);

  logic [Stages-1:0][Width-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= {Stages{ResetValue}};
    end else begin
      stage_q[0] <= d_i;
      for (int i = 1; i < Stages; i++) begin
        stage_q[i] <= stage_q[i-1];
      end
    end
  end

  assign q_o = stage_q[Stages-1];

`ifndef SYNTHESIS
  initial begin
    assert (Stages >= 2)
    else $fatal(1, "lnc_sync: at least two stages are needed");
  end

  // Edges out of reset, cleared at once when the reset falls
  // The check needs the reset high at each of the last Stages edges, and a
  // reset pulse between two edges never shows in $past of rst_ni.
  localparam int unsigned SettleWidth = $clog2(Stages + 1);

  logic [SettleWidth-1:0] settled_edges_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      settled_edges_q <= '0;
    end else if (settled_edges_q != SettleWidth'(Stages)) begin
      settled_edges_q <= settled_edges_q + 1'b1;
    end
  end

  // Output follows input after exactly Stages cycles
  assert property (@(posedge clk_i) disable iff (!rst_ni)
      settled_edges_q == SettleWidth'(Stages) |-> q_o == $past(
      d_i, Stages
  ));
`endif

endmodule
