// DMA master straight into the AXI memory model, checked by the reference model
module tb_selftest_loopback;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;
  import lnc_axi_mem_model_pkg::*;
  import lnc_dma_master_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned WatchdogCycles = 400000;

  // Traffic lands in a small window so that bursts overlap on lines, a
  // page that always answers SLVERR, and past the end of memory
  localparam addr_t WindowBase = 40'h00_1000_0000;
  localparam addr_t WindowSpan = 40'h1000;
  localparam addr_t ErrorPage = 40'h00_2000_0000;
  localparam addr_t OutsideBase = 40'h01_0000_0000;

  logic clk;
  logic rst_n;

  // Reset falls after time 0 so that every asynchronous reset sees an edge
  initial begin
    clk   = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  always #5 clk = !clk;

  lnc_axi_if u_axi (
      .clk_i (clk),
      .rst_ni(rst_n)
  );

  lnc_ref_model ref_model;
  lnc_axi_mem_model memory;
  lnc_dma_master dma;

  int unsigned transactions;
  int unsigned ready_percent;
  bit corrupt;
  int unsigned failures = 0;

  // Stimulus coverage, checked at the end
  int unsigned seen_burst[4];
  int unsigned seen_narrow;
  int unsigned seen_unaligned;
  int unsigned seen_exclusive;
  int unsigned seen_error;
  int unsigned seen_decode;
  int unsigned seen_sparse;

  always @(posedge clk) if (ref_model != null) ref_model.tick();

  function automatic lnc_axi_txn next_txn();
    lnc_axi_txn txn;
    int unsigned kind;
    bit write;
    write = chance(50);
    kind  = pick(0, 99);
    if (kind < 5) begin
      txn = dma.make_random(write, ErrorPage, 40'h1000, 1'b1, 1'b0);
      txn.expect_resp = AxiRespSlverr;
      seen_error++;
    end else if (kind < 8) begin
      txn = dma.make_random(write, OutsideBase, 40'h1000, 1'b1, 1'b0);
      txn.expect_resp = AxiRespDecerr;
      seen_decode++;
    end else begin
      txn = dma.make_random(write, WindowBase, WindowSpan, 1'b1, 1'b1);
      txn.expect_resp = AxiRespOkay;
    end
    seen_burst[txn.ax.burst]++;
    if (txn.ax.size < 5) seen_narrow++;
    if ((txn.ax.addr & ((40'd1 << txn.ax.size) - 1)) != 0) seen_unaligned++;
    if (txn.ax.lock) seen_exclusive++;
    if (write) foreach (txn.strb[n]) if (txn.strb[n] != axi_beat_lanes(txn.ax, n)) seen_sparse++;
    return txn;
  endfunction

  initial begin
    lnc_axi_txn issued[$];
    line_addr_t corrupted;

    if (!$value$plusargs("transactions=%d", transactions)) transactions = 2000;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 70;
    corrupt = $test$plusargs("corrupt");
    u_axi.name = "loopback";

    ref_model = new(Cfg);
    memory = new("memory", Cfg, u_axi);
    dma = new("dma", Cfg, u_axi);
    memory.ref_model = ref_model;
    dma.ref_model = ref_model;
    memory.read_latency = 6;
    memory.extra_latency = 12;
    memory.snapshot_reads = 1'b1;
    memory.commit_at_response = !$test$plusargs("commit_early");
    memory.set_backpressure(ready_percent, 100 - ready_percent);
    memory.inject_error(ErrorPage, ErrorPage + 40'hfff, 1'b0, AxiRespSlverr, -1);
    memory.inject_error(ErrorPage, ErrorPage + 40'hfff, 1'b1, AxiRespSlverr, -1);
    dma.set_backpressure(ready_percent);
    dma.w_early_percent   = 30;
    dma.valid_gap_percent = 100 - ready_percent;
    if (corrupt) ref_model.quiet = 1'b1;

    fork
      memory.run();
      dma.run();
    join_none

    repeat (5) @(posedge clk);
    rst_n <= 1'b1;
    repeat (2) @(posedge clk);

    // Seed the window with known data through the front door first
    for (addr_t a = WindowBase; a < WindowBase + WindowSpan; a += 40'h200) begin
      lnc_axi_txn txn;
      txn = dma.make(1'b1, '0, a, 15, 5, AxiBurstIncr);
      dma.submit(txn);
      issued.push_back(txn);
    end

    for (int unsigned n = 0; n < transactions; n++) begin
      lnc_axi_txn txn;
      txn = next_txn();
      while (dma.pending() >= 24) @(posedge clk);
      dma.submit_when_free(txn);
      issued.push_back(txn);
      if (chance(10)) repeat (pick(1, 20)) @(posedge clk);
    end

    // Negative control: flip one byte of memory behind the model's back
    if (corrupt) begin
      while (dma.pending() > 0) @(posedge clk);
      corrupted = line_of(WindowBase + 40'h40);
      memory.poke_line(corrupted, memory.peek_line(corrupted) ^ line_data_t'(8'h5a));
      begin
        lnc_axi_txn txn;
        txn = dma.make(1'b0, 4'd3, addr_of(corrupted), 1, 5, AxiBurstIncr);
        dma.submit(txn);
      end
    end

    while (dma.pending() > 0 || !memory.idle_for(4)) @(posedge clk);
    repeat (10) @(posedge clk);

    // End of test checks
    foreach (issued[i]) begin
      if (!issued[i].done) begin
        failures++;
        $error("loopback: %s never completed", issued[i].describe());
      end
    end
    ref_model.report_outstanding();
    foreach (ref_model.lines[line]) ref_model.compare_memory(line, memory.peek_line(line));
    for (int b = 0; b < 3; b++) begin
      if (seen_burst[b] == 0) begin
        failures++;
        $error("loopback: no %s burst was generated", axi_burst_name(2'(b)));
      end
    end
    if (seen_narrow == 0 || seen_unaligned == 0 || seen_exclusive == 0 || seen_error == 0 ||
        seen_decode == 0 || seen_sparse == 0) begin
      failures++;
      $error(
          "loopback: stimulus missed a kind (narrow %0d unaligned %0d exclusive %0d error %0d decode %0d sparse %0d)",
          seen_narrow, seen_unaligned, seen_exclusive, seen_error, seen_decode, seen_sparse);
    end
    if (ref_model.loads_checked == 0) begin
      failures++;
      $error("loopback: no DMA read was checked");
    end

    if (corrupt) begin
      // Every violation must name the corrupted line, and there must be one
      foreach (ref_model.violations[i]) begin
        $display("expected violation: %s", ref_model.violations[i]);
        if (!has_text(ref_model.violations[i], $sformatf("line 0x%010h", addr_of(corrupted)))) begin
          failures++;
          $error("loopback: violation not caused by the corruption: %s", ref_model.violations[i]);
        end
      end
      if (ref_model.violation_count == 0) begin
        failures++;
        $error("loopback: the corrupted line was not flagged");
      end
    end

    memory.summary();
    dma.summary();
    ref_model.summary();
    $display(
        "loopback: bursts FIXED %0d INCR %0d WRAP %0d, narrow %0d, unaligned %0d, exclusive %0d, sparse strobes %0d, error page %0d, outside memory %0d",
        seen_burst[0], seen_burst[1], seen_burst[2], seen_narrow, seen_unaligned, seen_exclusive,
        seen_sparse, seen_error, seen_decode);
    if (!corrupt) failures += ref_model.violation_count;
    if (failures == 0) $display("TEST PASSED");
    else $error("loopback: %0d failures", failures);
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "loopback: watchdog after %0d cycles", WatchdogCycles);
  end

endmodule
