// L2 data array test at the full, layout and proof sizes
module tb_lnc_l2_data;

  localparam int unsigned WatchdogCycles = 200000;

  logic clk = 1'b0;
  logic [2:0] done;
  int unsigned errors[3];

  always #5 clk = !clk;

  tb_lnc_l2_data_case #(
      .Cfg(lnc_pkg::DefaultCfg)
  ) u_default (
      .clk_i   (clk),
      .done_o  (done[0]),
      .errors_o(errors[0])
  );

  tb_lnc_l2_data_case #(
      .Cfg(lnc_pkg::LayoutCfg)
  ) u_layout (
      .clk_i   (clk),
      .done_o  (done[1]),
      .errors_o(errors[1])
  );

  tb_lnc_l2_data_case #(
      .Cfg(lnc_pkg::FormalCfg)
  ) u_formal (
      .clk_i   (clk),
      .done_o  (done[2]),
      .errors_o(errors[2])
  );

  initial begin
    wait (&done === 1'b1);
    repeat (2) @(posedge clk);
    if (errors[0] + errors[1] + errors[2] == 0) begin
      $display("TEST PASSED");
    end else begin
      $error("%0d errors", errors[0] + errors[1] + errors[2]);
    end
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
  end

endmodule
