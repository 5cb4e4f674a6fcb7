// Top-level testbench of lnc_cluster; the test is chosen with +test=NAME
// The default is the product with a 16 MiB memory; LNC_TB_CFG names a
// configuration of lnc_pkg instead
`ifdef LNC_TB_CFG
`define LNC_TB_CFG_VALUE lnc_pkg::`LNC_TB_CFG
`else
`define LNC_TB_CFG_VALUE lnc_tb_pkg::TestCfg
`endif

// The testbench's own self-test puts a behavioural stand-in here
`ifndef LNC_TB_DUT
`define LNC_TB_DUT lnc_cluster
`endif

module tb_cluster #(
  parameter lnc_pkg::cfg_t Cfg = `LNC_TB_CFG_VALUE
);
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_workloads_pkg::*;
  import lnc_system_tests_pkg::*;

  localparam int unsigned Nodes = Cfg.num_nodes;
  localparam int unsigned Homes = Cfg.num_homes;

  logic clk;
  logic rst_n;

  // Reset falls after time 0 so that every asynchronous reset sees an edge
  initial begin
    clk = 1'b0;
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
  end

  always #5 clk = !clk;


  // Ports of the cluster
  core_req_t core_req[Nodes];
  core_rsp_t core_rsp[Nodes];
  axi_req_t mem_req[Homes];
  axi_rsp_t mem_rsp[Homes];
  axi_req_t dma_req;
  axi_rsp_t dma_rsp;
  apb_req_t apb_req;
  apb_rsp_t apb_rsp;
  logic irq;

  `LNC_TB_DUT #(
    .Cfg(Cfg)
  ) u_dut (
    .clk_i(clk),
    .rst_ni(rst_n),
    .core_req_i(core_req),
    .core_rsp_o(core_rsp),
    .mem_req_o(mem_req),
    .mem_rsp_i(mem_rsp),
    .dma_req_i(dma_req),
    .dma_rsp_o(dma_rsp),
    .apb_req_i(apb_req),
    .apb_rsp_o(apb_rsp),
    .irq_o(irq)
  );

  // Interfaces the models drive and watch
  virtual lnc_core_if core_vifs[MaxNodes];
  virtual lnc_axi_if mem_vifs[MaxHomes];

  for (genvar n = 0; n < Nodes; n++) begin : g_core
    lnc_core_if u_if (
      .clk_i(clk),
      .rst_ni(rst_n)
    );
    assign core_req[n] = u_if.req;
    assign u_if.rsp = core_rsp[n];
    initial begin
      u_if.node = n;
      core_vifs[n] = u_if;
    end
  end

  for (genvar h = 0; h < Homes; h++) begin : g_memory
    lnc_axi_if u_if (
      .clk_i(clk),
      .rst_ni(rst_n)
    );
    assign u_if.req = mem_req[h];
    assign mem_rsp[h] = u_if.rsp;
    initial begin
      u_if.name = $sformatf("memory%0d", h);
      mem_vifs[h] = u_if;
    end
  end

  lnc_axi_if u_dma_if (
    .clk_i(clk),
    .rst_ni(rst_n)
  );
  assign dma_req = u_dma_if.req;
  assign u_dma_if.rsp = dma_rsp;

  lnc_apb_if u_apb_if (
    .clk_i(clk),
    .rst_ni(rst_n)
  );
  assign apb_req = u_apb_if.req;
  assign u_apb_if.rsp = apb_rsp;

  lnc_cluster_env env;
  lnc_system_tests workloads;
  string test;
  int unsigned size;
  longint watchdog;
  int unsigned irq_rises;
  bit allow_irq;

  // Cluster reset asked for by a test
  always @(posedge clk) begin
    if (env != null && env.reset_request && rst_n) begin
      env.reset_request = 1'b0;
      rst_n <= 1'b0;
      repeat (env.reset_length) @(posedge clk);
      rst_n <= 1'b1;
    end
  end

  // Reference model time and interrupt watch
  always @(posedge clk) begin
    if (env != null && rst_n) env.ref_model.tick();
  end

  // The interrupt is watched only out of reset, because a two-state start
  // can show a rising edge before the first reset edge
  always @(posedge irq) begin
    if (rst_n) begin
      irq_rises++;
      if (!allow_irq) $error("tb_cluster: interrupt raised in a test that injects no errors");
    end
  end

  initial begin
    int unsigned value;
    irq_rises = 0;
    if (!$value$plusargs("test=%s", test)) test = "smoke";
    if (!$value$plusargs("size=%d", size)) size = 200;
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 5_000_000;
    allow_irq = $test$plusargs("allow_irq") || test == "mem_error" || test == "dir_r9_lost_fill_times_out";

    // Let the generate blocks hand over their interfaces
    #1;
    env = new(Cfg, core_vifs, mem_vifs, u_dma_if, u_apb_if);
    if ($value$plusargs("recall_grace=%d", value)) env.ref_model.recall_grace = value;
    if ($value$plusargs("request_timeout=%d", value)) env.ref_model.request_timeout = value;
    env.expect_violation = $test$plusargs("expect_violation");
    env.ref_model.quiet = env.expect_violation;
    lnc_ring_monitor_pkg::lnc_ring_stats::quiet = env.expect_violation;
    workloads = new(env);
    env.start();

    repeat (10) @(posedge clk);
    rst_n <= 1'b1;

    $display("tb_cluster: test %s, %0d nodes, %0d homes, %0d frames, %0d MiB memory", test, Nodes, Homes,
             Cfg.num_frames, (longint'(1) << Cfg.mem_bytes_log2) >> 20);
    workloads.run(test, size);
    env.finish(test);
    env.check_error_status(allow_irq);
    $display("tb_cluster: %0d interrupts", irq_rises);
    env.summary(test);
    $finish;
  end

  initial begin
    #1;
    repeat (watchdog) @(posedge clk);
    $fatal(1, "tb_cluster: watchdog after %0d cycles", watchdog);
  end

endmodule
