// FIFO unit test over depths and both output modes
module tb_lnc_fifo;

  localparam int unsigned WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic [7:0] done;

  always #5 clk = !clk;

  tb_lnc_fifo_case #(
      .Depth(1),
      .FallThrough(1'b0)
  ) u_depth1 (
      .clk_i (clk),
      .done_o(done[0])
  );
  tb_lnc_fifo_case #(
      .Depth(2),
      .FallThrough(1'b0)
  ) u_depth2 (
      .clk_i (clk),
      .done_o(done[1])
  );
  tb_lnc_fifo_case #(
      .Depth(3),
      .FallThrough(1'b0)
  ) u_depth3 (
      .clk_i (clk),
      .done_o(done[2])
  );
  tb_lnc_fifo_case #(
      .Depth(8),
      .FallThrough(1'b0)
  ) u_depth8 (
      .clk_i (clk),
      .done_o(done[3])
  );
  tb_lnc_fifo_case #(
      .Depth(1),
      .FallThrough(1'b1)
  ) u_through1 (
      .clk_i (clk),
      .done_o(done[4])
  );
  tb_lnc_fifo_case #(
      .Depth(2),
      .FallThrough(1'b1)
  ) u_through2 (
      .clk_i (clk),
      .done_o(done[5])
  );
  tb_lnc_fifo_case #(
      .Depth(5),
      .FallThrough(1'b1)
  ) u_through5 (
      .clk_i (clk),
      .done_o(done[6])
  );
  tb_lnc_fifo_case #(
      .Depth(16),
      .FallThrough(1'b1)
  ) u_through16 (
      .clk_i (clk),
      .done_o(done[7])
  );

  initial begin
    @(posedge clk);
    wait (&done === 1'b1);
    repeat (2) @(posedge clk);
    if (u_depth1.errors + u_depth2.errors + u_depth3.errors + u_depth8.errors + u_through1.errors + u_through2.errors + u_through5.errors + u_through16.errors != 0) begin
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
