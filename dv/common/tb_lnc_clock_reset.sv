// Clock gate, reset synchronizer and bit synchronizer unit test
module tb_lnc_clock_reset;

  localparam int unsigned WatchdogCycles = 20000;
  localparam int unsigned Cycles = 3000;
  localparam int unsigned ResetStages = 3;
  localparam int unsigned SyncStages = 2;

  logic clk = 1'b0;
  logic enable;
  logic test_enable;
  logic gated_clk;
  logic async_rst_n;
  logic sync_rst_n;
  logic [3:0] sync_in;
  logic [3:0] sync_out;
  logic raw_rst_n;
  logic raw_sync_out;

  always #5 clk = !clk;

  lnc_clock_gate u_gate (
      .clk_i        (clk),
      .enable_i     (enable),
      .test_enable_i(test_enable),
      .clk_o        (gated_clk)
  );

  lnc_reset_sync #(
      .Stages(ResetStages)
  ) u_reset_sync (
      .clk_i (clk),
      .rst_ni(async_rst_n),
      .rst_no(sync_rst_n)
  );

  lnc_sync #(
      .Width     (4),
      .Stages    (SyncStages),
      .ResetValue(4'h5)
  ) u_sync (
      .clk_i (clk),
      .rst_ni(sync_rst_n),
      .d_i   (sync_in),
      .q_o   (sync_out)
  );

  // Reset straight from the input, falling and rising between clock edges
  lnc_sync #(
      .Width     (1),
      .Stages    (SyncStages),
      .ResetValue(1'b0)
  ) u_sync_raw (
      .clk_i (clk),
      .rst_ni(raw_rst_n),
      .d_i   (1'b1),
      .q_o   (raw_sync_out)
  );

  int unsigned errors;
  int unsigned gated_edges;
  int unsigned expected_edges;
  int unsigned high_cycles;
  int unsigned raw_high_edges;
  logic [3:0] sync_history[SyncStages];
  logic enable_at_rise;

  always @(posedge gated_clk) gated_edges++;

  // Enable changes late in the low phase and, as a glitch test, in the high phase
  initial begin
    errors = 0;
    gated_edges = 0;
    expected_edges = 0;
    high_cycles = 0;
    enable = 1'b0;
    test_enable = 1'b0;
    async_rst_n = 1'b1;
    raw_rst_n = 1'b1;
    #1 async_rst_n = 1'b0;
    raw_rst_n = 1'b0;
    sync_in = '0;
    #23 async_rst_n = 1'b1;
    raw_rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(posedge clk);
      #1;
      enable = 1'($urandom);
      #2;
      test_enable = ($urandom_range(9) == 0);
      @(negedge clk);
      #3;
      enable = 1'($urandom);
      test_enable = ($urandom_range(9) == 0);
      sync_in = 4'($urandom);
      // Reset edges land on either side of the rising edge
      if (cycle % 400 == 150) begin
        #(($urandom_range(1) == 0) ? 1 : 4) async_rst_n = 1'b0;
      end else if (cycle % 400 == 160) begin
        #(($urandom_range(1) == 0) ? 1 : 4) async_rst_n = 1'b1;
      end

      // Raw reset pulse over one to three rising edges
      if (cycle % 50 == 20) begin
        #1 raw_rst_n = 1'b0;
      end else if (cycle % 50 == 21 + (cycle / 50) % 3) begin
        #1 raw_rst_n = 1'b1;
      end
    end
    @(posedge clk);
    #1;
    if (gated_edges != expected_edges) begin
      errors++;
      $error("clock gate: %0d gated edges, expected %0d", gated_edges, expected_edges);
    end
    $display("clock gate: %0d of %0d edges passed; reset released %0d cycles", gated_edges, Cycles,
             high_cycles);
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("TEST PASSED");
    $finish;
  end

  // Gated edge count from the enable seen at each rising edge
  always @(posedge clk) begin
    enable_at_rise = enable | test_enable;
    if (enable_at_rise) expected_edges++;
  end

  // Reset released exactly ResetStages edges after the input
  always @(posedge clk or negedge async_rst_n) begin
    if (!async_rst_n) begin
      high_cycles <= 0;
    end else if (high_cycles < ResetStages + 1) begin
      high_cycles <= high_cycles + 1;
    end
  end

  always @(posedge clk) begin
    #4;
    if (sync_rst_n !== (async_rst_n && high_cycles >= ResetStages)) begin
      errors++;
      $error("reset sync: output %b after %0d high edges", sync_rst_n, high_cycles);
    end
  end

  // Raw-reset synchronizer holds its reset value until Stages edges after the release
  always @(posedge clk or negedge raw_rst_n) begin
    if (!raw_rst_n) begin
      raw_high_edges <= 0;
    end else if (raw_high_edges < SyncStages) begin
      raw_high_edges <= raw_high_edges + 1;
    end
  end

  always @(negedge clk) begin
    if (raw_sync_out !== (raw_rst_n && raw_high_edges >= SyncStages)) begin
      errors++;
      $error("sync with raw reset: output %b after %0d high edges", raw_sync_out, raw_high_edges);
    end
  end

  // Synchronizer delay
  always @(posedge clk or negedge sync_rst_n) begin
    if (!sync_rst_n) begin
      for (int i = 0; i < SyncStages; i++) sync_history[i] <= 4'h5;
    end else begin
      sync_history[0] <= sync_in;
      for (int i = 1; i < SyncStages; i++) sync_history[i] <= sync_history[i-1];
    end
  end

  always @(negedge clk) begin
    if (sync_out !== sync_history[SyncStages-1]) begin
      errors++;
      $error("sync: output %h, expected %h", sync_out, sync_history[SyncStages-1]);
    end
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
  end

endmodule
