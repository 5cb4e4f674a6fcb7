// Power manager inside lnc_cluster at the proof size, with each node's power status from a model

// Bus tasks return values that some callers ignore
// verilator lint_off UNUSEDSIGNAL
module tb_lnc_power_cluster;

  import lnc_pkg::*;

  localparam cfg_t Cfg = FormalCfg;
  localparam int unsigned NumNodes = Cfg.num_nodes;
  localparam int unsigned NumStops = num_stops(Cfg);

  // Register offsets and fields of the interface specification
  localparam logic [11:0] HomeInit = 12'h01C;
  localparam logic [11:0] PowerRequest = 12'h040;
  localparam logic [11:0] PowerStatus = 12'h044;
  localparam logic [11:0] PowerState = 12'h048;
  localparam logic [11:0] PowerEvent = 12'h04C;
  localparam logic [11:0] PowerIrqEnable = 12'h050;
  localparam int unsigned StateOn = 0;
  localparam int unsigned StateOff = 3;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Device under test with idle cores and DMA
  core_req_t core_req[     NumNodes];
  core_rsp_t core_rsp[     NumNodes];
  axi_req_t  mem_req [Cfg.num_homes];
  axi_rsp_t  mem_rsp [Cfg.num_homes];
  axi_req_t  dma_req;
  axi_rsp_t  dma_rsp;
  apb_req_t  apb_req;
  apb_rsp_t  apb_rsp;
  logic      irq;

  lnc_cluster #(
      .Cfg(Cfg)
  ) dut (
      .clk_i     (clk),
      .rst_ni    (rst_n),
      .core_req_i(core_req),
      .core_rsp_o(core_rsp),
      .mem_req_o (mem_req),
      .mem_rsp_i (mem_rsp),
      .dma_req_i (dma_req),
      .dma_rsp_o (dma_rsp),
      .apb_req_i (apb_req),
      .apb_rsp_o (apb_rsp),
      .irq_o     (irq)
  );

  always_comb begin
    for (int node = 0; node < NumNodes; node++) begin
      core_req[node] = '0;
      core_req[node].rsp_ready = 1'b1;
      core_req[node].rcl_ready = 1'b1;
    end
    dma_req = '0;
    dma_req.b_ready = 1'b1;
    dma_req.r_ready = 1'b1;
  end

  // Memory: takes every write, answers reads with zeros, in order per home
  for (genvar home = 0; home < Cfg.num_homes; home++) begin : g_memory
    axi_id_t write_ids[$];
    axi_id_t write_done[$];
    axi_ax_t reads[$];
    int unsigned beat;

    always_comb begin
      mem_rsp[home] = '0;
      mem_rsp[home].aw_ready = 1'b1;
      mem_rsp[home].w_ready = 1'b1;
      mem_rsp[home].ar_ready = 1'b1;
      mem_rsp[home].b_valid = write_done.size() != 0;
      mem_rsp[home].b.id = write_done.size() != 0 ? write_done[0] : '0;
      mem_rsp[home].r_valid = reads.size() != 0;
      mem_rsp[home].r.id = reads.size() != 0 ? reads[0].id : '0;
      mem_rsp[home].r.last = reads.size() != 0 && beat == int'(reads[0].len);
    end

    always @(posedge clk) begin
      if (!rst_n) begin
        write_ids.delete();
        write_done.delete();
        reads.delete();
        beat = 0;
      end else begin
        if (mem_rsp[home].b_valid && mem_req[home].b_ready) void'(write_done.pop_front());
        if (mem_rsp[home].r_valid && mem_req[home].r_ready) begin
          if (mem_rsp[home].r.last) begin
            void'(reads.pop_front());
            beat = 0;
          end else begin
            beat++;
          end
        end
        if (mem_req[home].aw_valid) write_ids.push_back(mem_req[home].aw.id);
        if (mem_req[home].w_valid && mem_req[home].w.last) begin
          if (write_ids.size() == 0) $fatal(1, "home %0d: write data before its address", home);
          write_done.push_back(write_ids.pop_front());
        end
        if (mem_req[home].ar_valid) reads.push_back(mem_req[home].ar);
      end
    end
  end

  // Node side of the power interface, from the node model
  node_power_status_t model_status[NumNodes];
  int unsigned        node_edges  [NumNodes];
  logic               node_clk    [NumNodes];
  logic               stop_active [NumNodes];
  logic               node_rst_n  [NumNodes];

  for (genvar position = 0; position < NumStops; position++) begin : g_position
    localparam int unsigned Id = int'(stop_at_position(Cfg, position));

    if (Id < NumNodes) begin : g_node
      assign node_clk[Id] = dut.g_agent[position].g_node.node_clk;
      assign stop_active[Id] = dut.g_stop[position].i_stop.active_q;
      assign node_rst_n[Id] = dut.node_rst_n[Id];

      tb_lnc_power_node_model i_model (
          .clk_i              (node_clk[Id]),
          .rst_ni             (node_rst_n[Id]),
          .power_i            (dut.power_ctrl[Id]),
          .power_o            (model_status[Id]),
          .drain_delay        (5),
          .walk_delay         (20),
          .window_delay       (30),
          .dip_start          (3),
          .dip_length         (4),
          .cold_delay         (10),
          .idle_before        (1'b0),
          .windows_open_before(1'b0),
          .cold_done_sticky   (1'b1)
      );

      initial node_edges[Id] = 0;
      always @(posedge node_clk[Id]) node_edges[Id]++;

      // Status from the model, so the bench sets each step's timing
      initial force dut.node_power[Id] = model_status[Id];
    end
  end

  // APB master
  int unsigned errors;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
  endfunction

  task automatic apb(input bit write, input logic [11:0] addr, input logic [31:0] wdata,
                     output logic [31:0] rdata);
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = addr;
    apb_req.pwrite = write;
    apb_req.pwdata = wdata;
    apb_req.pstrb = write ? 4'hF : 4'h0;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    do @(posedge clk); while (!apb_rsp.pready);
    rdata = apb_rsp.prdata;
    if (apb_rsp.pslverr) fail($sformatf("PSLVERR at %03h", addr));
    #1;
    apb_req = '0;
  endtask

  task automatic write_reg(logic [11:0] addr, logic [31:0] data);
    logic [31:0] unused;
    apb(1'b1, addr, data, unused);
  endtask

  task automatic read_reg(logic [11:0] addr, output logic [31:0] data);
    apb(1'b0, addr, 32'h0, data);
  endtask

  task automatic wait_state(int node, int unsigned state, string what);
    logic [31:0] data;
    int unsigned polls;
    polls = 0;
    do begin
      read_reg(PowerState, data);
      polls++;
    end while (((data >> (4 * node)) & 32'hF) != state && polls < 500);
    if (((data >> (4 * node)) & 32'hF) != state) begin
      fail($sformatf(
           "%s: node %0d state %0d, expected %0d", what, node, (data >> (4 * node)) & 4'hF, state));
    end
  endtask

  // Every other node stays on the ring with its clock running
  task automatic check_others(int node, string what);
    for (int other = 0; other < NumNodes; other++) begin
      if (other == node) continue;
      if (!stop_active[other] || !node_rst_n[other] || !core_rsp[other].req_ready) begin
        fail($sformatf("%s: node %0d disturbed", what, other));
      end
    end
  endtask

  task automatic power_cycle(int node);
    logic [31:0] data;
    int unsigned edges;
    write_reg(PowerIrqEnable, 32'h0101 << node);
    write_reg(PowerRequest, 32'h1 << node);
    wait_state(node, StateOff, "power-down");
    read_reg(PowerEvent, data);
    while (!data[node]) read_reg(PowerEvent, data);
    if (!irq) fail("no interrupt for the power-down");
    read_reg(PowerStatus, data);
    if (data[node] != 1'b1 || data[8+node] != 1'b1 || data[16+node] != 1'b1 || data[24+node]) begin
      fail($sformatf("POWER_STATUS %08h with node %0d off", data, node));
    end
    edges = node_edges[node];
    repeat (50) @(posedge clk);
    #1;
    if (node_edges[node] != edges) fail($sformatf("node %0d clock runs while off", node));
    if (stop_active[node]) fail($sformatf("node %0d stop active while off", node));
    if (node_rst_n[node]) fail($sformatf("node %0d out of reset while off", node));
    if (core_rsp[node].req_ready || core_rsp[node].rel_ready) begin
      fail($sformatf("node %0d core port ready while off", node));
    end
    check_others(node, "node off");
    write_reg(PowerEvent, 32'h1 << node);

    write_reg(PowerRequest, 32'h0);
    wait_state(node, StateOn, "wake");
    read_reg(PowerEvent, data);
    if (!data[8+node]) fail("no ON event after the wake");
    read_reg(PowerStatus, data);
    // COLD_DONE stays set for every node woken before, in the order of the test
    if (data != (((32'h1 << (node + 1)) - 1) << 24)) begin
      fail($sformatf("POWER_STATUS %08h after the wake", data));
    end
    write_reg(PowerEvent, 32'h100 << node);
    repeat (4) @(posedge clk);
    #1;
    if (irq) fail("interrupt still high after the events were cleared");
    if (!stop_active[node] || !node_rst_n[node] || !core_rsp[node].req_ready) begin
      fail($sformatf("node %0d not back on the ring", node));
    end
  endtask

  task automatic node_reset(int node);
    logic [31:0] data;
    int unsigned edges;
    bit reset_seen;
    int unsigned polls;
    write_reg(PowerRequest, 32'h100 << node);
    edges = node_edges[node];
    reset_seen = 1'b0;
    polls = 0;
    fork
      begin
        repeat (300) begin
          @(negedge clk);
          if (!node_rst_n[node]) reset_seen = 1'b1;
          if (!dut.power_ctrl[node].clock_enable) fail("node reset stopped the clock");
        end
      end
      begin
        do begin
          read_reg(PowerEvent, data);
          polls++;
        end while (!data[8+node] && polls < 100);
      end
    join
    if (!reset_seen) fail($sformatf("node %0d was not reset", node));
    read_reg(PowerEvent, data);
    if (data[node] || !data[8+node]) fail($sformatf("POWER_EVENT %08h after a node reset", data));
    read_reg(PowerState, data);
    if (data != 0) fail($sformatf("POWER_STATE %08h after a node reset", data));
    write_reg(PowerEvent, 32'hFFFF);
    check_others(node, "node reset");
  endtask

  initial begin
    logic [31:0] data;
    errors  = 0;
    apb_req = '0;
    rst_n   = 1'b1;
    #1 rst_n = 1'b0;
    repeat (4) @(posedge clk);
    #1 rst_n = 1'b1;

    // Ring stamped and homes initialized
    do read_reg(HomeInit, data); while (data[Cfg.num_homes-1:0] != '1);
    repeat (10) @(posedge clk);
    #1;
    for (int node = 0; node < NumNodes; node++) begin
      if (!core_rsp[node].req_ready) fail($sformatf("node %0d core port not ready", node));
    end

    for (int node = 0; node < NumNodes; node++) power_cycle(node);
    for (int node = 0; node < NumNodes; node++) node_reset(node);

    // A cluster reset while a node is off brings every node back on
    write_reg(PowerRequest, 32'h2);
    wait_state(1, StateOff, "power-down before a cluster reset");
    #3 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;
    do read_reg(HomeInit, data); while (data[Cfg.num_homes-1:0] != '1);
    read_reg(PowerState, data);
    if (data != 0) fail($sformatf("POWER_STATE %08h after a cluster reset", data));
    repeat (10) @(posedge clk);
    #1;
    check_others(NumNodes, "cluster reset");

    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

  initial begin
    repeat (200000) @(posedge clk);
    $fatal(1, "watchdog");
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
