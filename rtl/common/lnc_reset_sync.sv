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

  // Output low while the input is low. From a random start the input can be
  // low without ever falling, so the stages take their reset only at the
  // first clock edge, and we skip that one edge of the simulation.
  logic sim_started_q;
  initial sim_started_q = 1'b0;
  always @(posedge clk_i) sim_started_q <= 1'b1;

  assert property (@(posedge clk_i) !rst_ni && sim_started_q |-> !rst_no);

  // Deassert exactly Stages edges after the input rises
  int unsigned high_samples_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      high_samples_q <= 0;
    end else if (high_samples_q < Stages) begin
      high_samples_q <= high_samples_q + 1;
    end
  end

  assert property (@(posedge clk_i) rst_no == (high_samples_q == Stages));
`endif

endmodule
