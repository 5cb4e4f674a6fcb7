// Reset synchronizer: asynchronous assert, synchronized deassert
module lnc_reset_sync #(
    parameter int unsigned Stages = 2
) (
    input  logic clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    output logic rst_no
);

  logic [Stages-1:0] stage_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      stage_q <= '0;
    end else begin
      stage_q <= {stage_q[Stages-2:0], 1'b1};
    end
  end

  assign rst_no = stage_q[Stages-1];

`ifndef SYNTHESIS
  initial begin
    assert (Stages >= 2)
    else $fatal(1, "lnc_reset_sync: at least two stages are needed");
  end

  // Output low while the input is low
  // An internal reset can start low without a falling edge, and then the
  // flops take it only at the first clock edge, so both checks start one
  // edge later.
  assert property (@(posedge clk_i) 1'b1 |=> rst_ni || !rst_no);

  // Deassert exactly Stages edges after the input rises
  int unsigned high_samples_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_samples_q <= 0;
    end else if (high_samples_q < Stages) begin
      high_samples_q <= high_samples_q + 1;
    end
  end

  assert property (@(posedge clk_i) 1'b1 |=> rst_no == (high_samples_q == Stages));
`endif

endmodule
