// Simulation of the cluster proof harness with random choices for its models
module lnc_cluster_formal_tb;

  import lnc_pkg::*;

  localparam cfg_t Cfg = FormalCfg;
  localparam int unsigned Nodes = Cfg.num_nodes;
  localparam int unsigned Stops = num_stops(Cfg);
  localparam int unsigned DataBits = 2;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Test settings
  int unsigned cycles;
  int unsigned dma_percent;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 5000;
    if (!$value$plusargs("dma=%d", dma_percent)) dma_percent = 10;
  end

  // Free choices of the harness, drawn at the falling edge
  logic      [        Nodes-1:0]               issue;
  logic      [        Nodes-1:0]               issue_line;
  core_op_e  [        Nodes-1:0]               issue_op;
  logic      [        Nodes-1:0]               evict;
  logic      [        Nodes-1:0]               evict_line;
  logic      [        Nodes-1:0]               store;
  logic      [        Nodes-1:0]               store_line;
  logic      [        Nodes-1:0][DataBits-1:0] store_value;
  logic      [        Nodes-1:0]               rsp_ready;
  logic      [        Nodes-1:0]               rcl_ready;
  logic                                        mem_accept;
  logic                                        mem_answer;
  logic      [              1:0][DataBits-1:0] mem_contents;
  logic                                        dma_read;
  logic                                        dma_write;
  logic                                        dma_line;
  axi_strb_t                                   dma_strb;
  logic      [     DataBits-1:0]               dma_data;
  logic                                        dma_ready;
  logic                                        watch;
  logic      [$clog2(Stops)-1:0]               watch_stop;

  always @(negedge clk) begin
    for (int unsigned n = 0; n < Nodes; n++) begin
      issue[n]       <= ($urandom % 4) == 0;
      issue_line[n]  <= 1'($urandom);
      issue_op[n]    <= core_op_e'($urandom % 5);
      evict[n]       <= ($urandom % 16) == 0;
      evict_line[n]  <= 1'($urandom);
      store[n]       <= ($urandom % 4) == 0;
      store_line[n]  <= 1'($urandom);
      store_value[n] <= DataBits'($urandom);
      rsp_ready[n]   <= 1'($urandom);
      rcl_ready[n]   <= 1'($urandom);
    end
    mem_accept   <= 1'($urandom);
    mem_answer   <= 1'($urandom);
    mem_contents <= {DataBits'($urandom), DataBits'($urandom)};
    dma_read     <= ($urandom % 100) < dma_percent;
    dma_write    <= ($urandom % 100) < dma_percent;
    dma_line     <= 1'($urandom);
    dma_strb     <= ($urandom % 2) ? '1 : {$urandom, $urandom};
    dma_data     <= DataBits'($urandom);
    dma_ready    <= 1'($urandom);
    watch        <= ($urandom % 4) == 0;
    watch_stop   <= $bits(watch_stop)'($urandom % Stops);
  end

  lnc_cluster_formal u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .issue_i       (issue),
      .issue_line_i  (issue_line),
      .issue_op_i    (issue_op),
      .evict_i       (evict),
      .evict_line_i  (evict_line),
      .store_i       (store),
      .store_line_i  (store_line),
      .store_value_i (store_value),
      .rsp_ready_i   (rsp_ready),
      .rcl_ready_i   (rcl_ready),
      .mem_accept_i  (mem_accept),
      .mem_answer_i  (mem_answer),
      .mem_contents_i(mem_contents),
      .dma_read_i    (dma_read),
      .dma_write_i   (dma_write),
      .dma_line_i    (dma_line),
      .dma_strb_i    (dma_strb),
      .dma_data_i    (dma_data),
      .dma_ready_i   (dma_ready),
      .watch_i       (watch),
      .watch_stop_i  (watch_stop)
  );

  // Activity seen, so that a quiet run does not pass
  int unsigned fills;
  int unsigned answers;
  int unsigned blocks_taken;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int unsigned n = 0; n < Nodes; n++) begin
        if (u_harness.core_rsp[n].rsp_valid && u_harness.core_req[n].rsp_ready &&
            u_harness.core_rsp[n].rsp.kind == RspFill) begin
          fills++;
        end
      end
      for (int unsigned p = 0; p < Stops; p++) begin
        if (u_harness.u_checks.answer[p]) answers++;
      end
      if (u_harness.u_checks.watch_live && u_harness.u_checks.watch_remove_now) blocks_taken++;
    end
  end

  // Reset starts high and falls after time 0, so that every asynchronous
  // reset driven from the port sees an edge. An internal reset that starts
  // low takes effect at its flops' first clock edge, inside the three edges
  // of reset.
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(posedge clk);
    rst_n <= 1'b1;
    repeat (cycles) @(posedge clk);
    $display("lnc_cluster_formal_tb: %0d fills, %0d probe answers, %0d followed messages removed",
             fills, answers, blocks_taken);
    if (fills == 0 || answers == 0 || blocks_taken == 0) begin
      $error("lnc_cluster_formal_tb: the run saw too little traffic");
    end else begin
      $display("TEST PASSED");
    end
    $finish;
  end

endmodule
