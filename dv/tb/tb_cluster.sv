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
  import lnc_home_tests_pkg::*;
  import lnc_victim_tests_pkg::*;
  import lnc_stress_tests_pkg::*;
  import lnc_port_fault_tests_pkg::*;
  import lnc_given_up_tests_pkg::*;

  localparam int unsigned Nodes = Cfg.num_nodes;
  localparam int unsigned Homes = Cfg.num_homes;

  logic clk;
  logic rst_n;

  // Reset starts high and falls after time 0, so that every asynchronous
  // reset driven from the port sees an edge, and is held for ResetCycles
  // edges. From a random start an internal reset can already be low and see
  // no edge (the synchronizer's output, or a node's reset behind a closed
  // clock gate). Its flops then take it at their first clock edge, which for
  // a gated node is the second edge of clk, well inside this window.
  localparam int unsigned ResetCycles = 10;

  initial begin
    clk   = 1'b0;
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
  virtual lnc_axi_if  mem_vifs [MaxHomes];

  for (genvar n = 0; n < Nodes; n++) begin : g_core
    lnc_core_if u_if (
        .clk_i (clk),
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
        .clk_i (clk),
        .rst_ni(rst_n)
    );
    assign u_if.req   = mem_req[h];
    assign mem_rsp[h] = u_if.rsp;
    initial begin
      u_if.name   = $sformatf("memory%0d", h);
      mem_vifs[h] = u_if;
    end
  end

  lnc_axi_if u_dma_if (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  assign dma_req = u_dma_if.req;
  assign u_dma_if.rsp = dma_rsp;

  lnc_apb_if u_apb_if (
      .clk_i (clk),
      .rst_ni(rst_n)
  );
  assign apb_req = u_apb_if.req;
  assign u_apb_if.rsp = apb_rsp;
  assign u_apb_if.irq = irq;

  // Cover points of the test plan, seen at the ports
  logic [Nodes-1:0] fill_modified;
  logic [Nodes-1:0] fill_shared;
  logic [Nodes-1:0] fill_use_once;
  logic [Nodes-1:0] upgrade_with_data;
  logic [Nodes-1:0] sc_failure;
  logic [Nodes-1:0] error_response;
  logic [Nodes-1:0] recall_invalidate;
  logic [Nodes-1:0] recall_share;
  logic [Nodes-1:0] recall_fetch;
  logic [Nodes-1:0] release_write_back;
  logic [Nodes-1:0] release_evict;
  logic [Nodes-1:0] request_waits;

  for (genvar n = 0; n < Nodes; n++) begin : g_cover
    logic response;
    logic recall;
    logic release_taken;
    logic [(1 << CoreIdWidth)-1:0] upgrade_open;

    assign response = rst_n && core_rsp[n].rsp_valid && core_req[n].rsp_ready;
    assign recall = rst_n && core_rsp[n].rcl_valid && core_req[n].rcl_ready;
    assign release_taken = rst_n && core_req[n].rel_valid && core_rsp[n].rel_ready;

    assign fill_modified[n] = response && core_rsp[n].rsp.kind == RspFill && core_rsp[n].rsp.state == LineM;
    assign fill_shared[n] = response && core_rsp[n].rsp.kind == RspFill && core_rsp[n].rsp.state == LineS;
    assign fill_use_once[n] = response && core_rsp[n].rsp.kind == RspFill && core_rsp[n].rsp.state == LineI;
    assign upgrade_with_data[n] = response && core_rsp[n].rsp.kind == RspFill &&
                                  upgrade_open[core_rsp[n].rsp.id];
    assign sc_failure[n] = response && core_rsp[n].rsp.sc_fail;
    assign error_response[n] = response && core_rsp[n].rsp.kind == RspError;
    assign recall_invalidate[n] = recall && core_rsp[n].rcl.kind == RecallInvalidate;
    assign recall_share[n] = recall && core_rsp[n].rcl.kind == RecallShare;
    assign recall_fetch[n] = recall && core_rsp[n].rcl.kind == RecallFetch;
    assign release_write_back[n] = release_taken && core_req[n].rel.kind == ReleaseWriteBack;
    assign release_evict[n] = release_taken && core_req[n].rel.kind == ReleaseEvict;
    assign request_waits[n] = rst_n && core_req[n].req_valid && !core_rsp[n].req_ready;

    // Upgrades in flight, by request ID
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        upgrade_open <= '0;
      end else begin
        if (response) upgrade_open[core_rsp[n].rsp.id] <= 1'b0;
        if (core_req[n].req_valid && core_rsp[n].req_ready && core_req[n].req.op == CoreUpgrade) begin
          upgrade_open[core_req[n].req.id] <= 1'b1;
        end
      end
    end
  end

  logic dma_write;
  logic dma_read;
  logic [1:0] dma_response;
  logic [1:0] memory_read_error;

  assign dma_write = rst_n && dma_req.aw_valid && dma_rsp.aw_ready;
  assign dma_read = rst_n && dma_req.ar_valid && dma_rsp.ar_ready;
  assign dma_response = (dma_rsp.b_valid && dma_req.b_ready) ? dma_rsp.b.resp :
                        (dma_rsp.r_valid && dma_req.r_ready) ? dma_rsp.r.resp : AxiRespOkay;
  always_comb begin
    memory_read_error = '0;
    for (int h = 0; h < Homes; h++) begin
      if (rst_n && mem_rsp[h].r_valid && mem_req[h].r_ready) memory_read_error |= mem_rsp[h].r.resp;
    end
  end

  cover_fill_modified :
  cover property (@(posedge clk) |fill_modified);
  cover_fill_shared :
  cover property (@(posedge clk) |fill_shared);
  cover_fill_use_once :
  cover property (@(posedge clk) |fill_use_once);
  cover_upgrade_with_data :
  cover property (@(posedge clk) |upgrade_with_data);
  cover_sc_failure :
  cover property (@(posedge clk) |sc_failure);
  cover_error_response :
  cover property (@(posedge clk) |error_response);
  cover_recall_invalidate :
  cover property (@(posedge clk) |recall_invalidate);
  cover_recall_share :
  cover property (@(posedge clk) |recall_share);
  cover_recall_fetch :
  cover property (@(posedge clk) |recall_fetch);
  cover_release_write_back :
  cover property (@(posedge clk) |release_write_back);
  cover_release_evict :
  cover property (@(posedge clk) |release_evict);
  cover_all_cores_wait :
  cover property (@(posedge clk) &request_waits);
  cover_dma_write :
  cover property (@(posedge clk) dma_write);
  cover_dma_read :
  cover property (@(posedge clk) dma_read);
  cover_dma_fixed_burst :
  cover property (@(posedge clk)
                                         (dma_write && dma_req.aw.burst == AxiBurstFixed) ||
                                         (dma_read && dma_req.ar.burst == AxiBurstFixed));
  cover_dma_slave_error :
  cover property (@(posedge clk) rst_n && dma_response == AxiRespSlverr);
  cover_dma_decode_error :
  cover property (@(posedge clk) rst_n && dma_response == AxiRespDecerr);
  cover_memory_read_error :
  cover property (@(posedge clk) memory_read_error != '0);
  cover_interrupt :
  cover property (@(posedge clk) rst_n && irq);

  lnc_cluster_env env;
  lnc_given_up_tests workloads;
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
    allow_irq = $test$plusargs("allow_irq") || test == "mem_error" ||
        test == "dir_r9_lost_fill_times_out";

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

    repeat (ResetCycles) @(posedge clk);
    rst_n <= 1'b1;

    $display("tb_cluster: test %s, %0d nodes, %0d homes, %0d frames, %0d MiB memory", test, Nodes,
             Homes, Cfg.num_frames, (longint'(1) << Cfg.mem_bytes_log2) >> 20);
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

  // Wait bound of the reference model, for the cluster checks bound into
  // the DUT. This block stays last, because a process declared before the
  // others would shift their random seeds and so every test's stimulus.
  logic [31:0] request_bound;

  always @(posedge clk) begin
    if (env == null) request_bound <= '1;
    else if (env.ref_model.request_timeout > 64'(32'hffff_ffff)) request_bound <= '1;
    else request_bound <= 32'(env.ref_model.request_timeout);
  end

endmodule
