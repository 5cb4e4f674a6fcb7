// RAM wrapper unit test: flop arrays and the fakeram tilings
module tb_lnc_sram;

  localparam int unsigned WatchdogCycles = 100000;

  logic clk = 1'b0;
  logic [16:0] done;

  always #5 clk = !clk;

  // One port: flops, L2 data line, state cache entry, odd shapes
  tb_lnc_sram_1p_case #(
      .Depth(64),
      .Width(32),
      .LaneWidth(8)
  ) u_1p_flops (
      .clk_i (clk),
      .done_o(done[0])
  );
  tb_lnc_sram_1p_case #(
      .Depth(256),
      .Width(512),
      .LaneWidth(8)
  ) u_1p_line (
      .clk_i (clk),
      .done_o(done[1])
  );
  tb_lnc_sram_1p_case #(
      .Depth(512),
      .Width(256),
      .LaneWidth(256)
  ) u_1p_state (
      .clk_i (clk),
      .done_o(done[2])
  );
  tb_lnc_sram_1p_case #(
      .Depth(300),
      .Width(70),
      .LaneWidth(1)
  ) u_1p_odd (
      .clk_i (clk),
      .done_o(done[3])
  );
  tb_lnc_sram_1p_case #(
      .Depth(2000),
      .Width(39),
      .LaneWidth(39)
  ) u_1p_deep (
      .clk_i (clk),
      .done_o(done[4])
  );
  tb_lnc_sram_1p_case #(
      .Depth(200),
      .Width(100),
      .LaneWidth(4)
  ) u_1p_tags (
      .clk_i (clk),
      .done_o(done[5])
  );
  tb_lnc_sram_1p_case #(
      .Depth(128),
      .Width(128),
      .LaneWidth(8)
  ) u_1p_128x64 (
      .clk_i (clk),
      .done_o(done[10])
  );
  tb_lnc_sram_1p_case #(
      .Depth(64),
      .Width(256),
      .LaneWidth(32)
  ) u_1p_64x256 (
      .clk_i (clk),
      .done_o(done[11])
  );
  tb_lnc_sram_1p_case #(
      .Depth(256),
      .Width(32),
      .LaneWidth(8)
  ) u_1p_256x32 (
      .clk_i (clk),
      .done_o(done[12])
  );
  tb_lnc_sram_1p_case #(
      .Depth(64),
      .Width(105),
      .LaneWidth(7)
  ) u_1p_64x21 (
      .clk_i (clk),
      .done_o(done[13])
  );
  tb_lnc_sram_1p_case #(
      .Depth(64),
      .Width(84),
      .LaneWidth(4)
  ) u_1p_64x28 (
      .clk_i (clk),
      .done_o(done[14])
  );

  // One read, one write: flops, regfile shapes
  tb_lnc_sram_1r1w_case #(
      .Depth(16),
      .Width(32),
      .LaneWidth(8)
  ) u_1r1w_flops (
      .clk_i (clk),
      .done_o(done[6])
  );
  tb_lnc_sram_1r1w_case #(
      .Depth(128),
      .Width(64),
      .LaneWidth(8)
  ) u_1r1w_regfile (
      .clk_i (clk),
      .done_o(done[7])
  );
  tb_lnc_sram_1r1w_case #(
      .Depth(100),
      .Width(100),
      .LaneWidth(1)
  ) u_1r1w_odd (
      .clk_i (clk),
      .done_o(done[8])
  );
  tb_lnc_sram_1r1w_case #(
      .Depth(512),
      .Width(46),
      .LaneWidth(46)
  ) u_1r1w_deep (
      .clk_i (clk),
      .done_o(done[9])
  );
  tb_lnc_sram_1r1w_case #(
      .Depth(32),
      .Width(184),
      .LaneWidth(8)
  ) u_1r1w_32x46 (
      .clk_i (clk),
      .done_o(done[15])
  );
  tb_lnc_sram_1r1w_case #(
      .Depth(64),
      .Width(128),
      .LaneWidth(16)
  ) u_1r1w_64x64 (
      .clk_i (clk),
      .done_o(done[16])
  );

  initial begin
    @(posedge clk);
    wait (&done === 1'b1);
    repeat (2) @(posedge clk);
    if (u_1p_flops.errors + u_1p_line.errors + u_1p_state.errors + u_1p_odd.errors + u_1p_deep.errors + u_1p_tags.errors + u_1p_128x64.errors + u_1p_64x256.errors + u_1p_256x32.errors + u_1p_64x21.errors + u_1p_64x28.errors + u_1r1w_flops.errors + u_1r1w_regfile.errors + u_1r1w_odd.errors + u_1r1w_deep.errors + u_1r1w_32x46.errors + u_1r1w_64x64.errors != 0) begin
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
