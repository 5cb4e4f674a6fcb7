// Round-robin arbiter unit test
module tb_lnc_rr_arbiter;

  localparam int unsigned WatchdogCycles = 100000;

  logic clk = 1'b0;
  logic [3:0] done;

  always #5 clk = !clk;

  tb_lnc_rr_arbiter_case #(
      .NumRequesters(1)
  ) u_one (
      .clk_i (clk),
      .done_o(done[0])
  );
  tb_lnc_rr_arbiter_case #(
      .NumRequesters(3)
  ) u_three (
      .clk_i (clk),
      .done_o(done[1])
  );
  tb_lnc_rr_arbiter_case #(
      .NumRequesters(8)
  ) u_eight (
      .clk_i (clk),
      .done_o(done[2])
  );
  tb_lnc_rr_arbiter_case #(
      .NumRequesters(11)
  ) u_eleven (
      .clk_i (clk),
      .done_o(done[3])
  );

  initial begin
    @(posedge clk);
    wait (&done === 1'b1);
    repeat (2) @(posedge clk);
    if (u_one.errors + u_three.errors + u_eight.errors + u_eleven.errors != 0) begin
      $fatal(1, "checks failed");
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
  end

endmodule
