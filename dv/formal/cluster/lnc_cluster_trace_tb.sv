// One read through the proof harness, for comparison with the proof model
module lnc_cluster_trace_tb;

  import lnc_pkg::*;

  localparam cfg_t Cfg = lnc_cluster_formal_pkg::ProofCfg;
  localparam int unsigned Nodes = Cfg.num_nodes;
  localparam int unsigned Stops = num_stops(Cfg);
  localparam int unsigned Frames = 160;

  logic clk = 1'b0;
  logic rst_n = 1'b1;

  always #5 clk = !clk;

  // Node 0 reads line 0 and every channel is ready. The reset covers frame 0
  // only, as the proof's assumption has it, and falls after time 0 so that
  // every asynchronous reset sees an edge.
  lnc_cluster_formal u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .issue_i       (Nodes'(1)),
      .issue_line_i  ('0),
      .issue_op_i    ({Nodes{CoreReadShared}}),
      .evict_i       ('0),
      .evict_line_i  ('0),
      .store_i       ('0),
      .store_line_i  ('0),
      .store_value_i ('0),
      .rsp_ready_i   ('1),
      .rcl_ready_i   ('1),
      .mem_accept_i  (1'b1),
      .mem_answer_i  (1'b1),
      .mem_contents_i('0),
      .dma_read_i    (1'b0),
      .dma_write_i   (1'b0),
      .dma_line_i    (1'b0),
      .dma_strb_i    ('0),
      .dma_data_i    ('0),
      .dma_ready_i   (1'b1),
      .watch_i       (1'b0),
      .watch_stop_i  ('0)
  );

  // Reach points as the proof states them
  logic [5:0] point;
  logic [5:0] seen = '0;
  string names[6] = '{"reach_ready", "reach_request", "reach_answer", "reach_conflict", "reach_ack",
                      "reach_fill"};

  always_comb begin
    point = '0;
    point[0] = rst_n && u_harness.agents_ready;
    point[1] = rst_n && u_harness.request_taken;
    for (int unsigned p = 0; p < Stops; p++) begin
      if (u_harness.rst_sync_n && u_harness.u_checks.answer[p]) begin
        point[2] = 1'b1;
        if (u_harness.u_checks.cmd_i[p].resp.nack) point[3] = 1'b1;
      end
      if (u_harness.rst_sync_n && stop_at_position(Cfg, p) < stop_id_t'(Nodes) &&
          u_harness.u_checks.own_history[p][2] && u_harness.u_checks.view_hdr_i[p].resp.ack) begin
        point[4] = 1'b1;
      end
    end
    for (int unsigned n = 0; n < Nodes; n++) begin
      if (rst_n && u_harness.core_rsp[n].rsp_valid && u_harness.core_req[n].rsp_ready &&
          u_harness.core_rsp[n].rsp.kind == RspFill) begin
        point[5] = 1'b1;
      end
    end
  end

  // Frame k lies between the k-th and the (k+1)-th rising edge
  int unsigned frame = 0;

  always @(negedge clk) begin
    for (int unsigned i = 0; i < 6; i++) begin
      if (point[i] && !seen[i]) begin
        seen[i] <= 1'b1;
        $display("trace %s %0d", names[i], frame);
      end
    end
  end

  initial begin
    #1 rst_n = 1'b0;
    @(posedge clk);
    rst_n <= 1'b1;
    repeat (Frames) begin
      frame++;
      @(posedge clk);
    end
    $display("trace end %0d", frame);
    $finish;
  end

endmodule
