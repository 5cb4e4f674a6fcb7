// Cluster proof harness: the proof-size cluster, models of its cores, memory
// and DMA master, and the protocol checks
module lnc_cluster_formal #(
    localparam lnc_pkg::cfg_t Cfg = lnc_cluster_formal_pkg::ProofCfg,
    parameter int unsigned DataBits = 2,
    parameter int unsigned Stall = 4,
    localparam int unsigned Nodes = Cfg.num_nodes,
    localparam int unsigned Stops = lnc_pkg::num_stops(Cfg)
) (
    input logic                                                 clk_i,
    input logic                                                 rst_ni,
    // Free choices of the cores
    input logic               [        Nodes-1:0]               issue_i,
    input logic               [        Nodes-1:0]               issue_line_i,
    input lnc_pkg::core_op_e  [        Nodes-1:0]               issue_op_i,
    input logic               [        Nodes-1:0]               evict_i,
    input logic               [        Nodes-1:0]               evict_line_i,
    input logic               [        Nodes-1:0]               store_i,
    input logic               [        Nodes-1:0]               store_line_i,
    input logic               [        Nodes-1:0][DataBits-1:0] store_value_i,
    input logic               [        Nodes-1:0]               rsp_ready_i,
    input logic               [        Nodes-1:0]               rcl_ready_i,
    // Memory and DMA master
    input logic                                                 mem_accept_i,
    input logic                                                 mem_answer_i,
    input logic               [              1:0][DataBits-1:0] mem_contents_i,
    input logic                                                 dma_read_i,
    input logic                                                 dma_write_i,
    input logic                                                 dma_line_i,
    input lnc_pkg::axi_strb_t                                   dma_strb_i,
    input logic               [     DataBits-1:0]               dma_data_i,
    input logic                                                 dma_ready_i,
    // Message followed by the block checks
    input logic                                                 watch_i,
    input logic               [$clog2(Stops)-1:0]               watch_stop_i
);

  import lnc_pkg::*;

`ifdef LNC_FORMAL_DMA_WRITES
  localparam bit DmaWrites = 1'b1;
`else
  localparam bit DmaWrites = 1'b0;
`endif

  // The core tasks can leave the I/O bridge idle, so that its state drops
  // out as constant; its stop still passes every slot
`ifdef LNC_FORMAL_NO_DMA
  localparam bit DmaReads = 1'b0;
`else
  localparam bit DmaReads = 1'b1;
`endif

  // Limits of the models in cycles, for the reissue bound. The cores take a
  // response within Stall cycles and a recall within Stall, and their answer
  // waits one more cycle. A read burst is three handshakes and a write burst
  // four, each within Stall + 1 cycles, and the memory serves one burst at a
  // time, so a read waits for at most the read under way and one write, and a
  // write for one read. The times assume that the home takes and gives every
  // beat at once, which the memory model cannot bound.
  localparam int unsigned FillAccept = Stall;
  localparam int unsigned RecallAnswer = Stall + 1;
  localparam int unsigned L1Lines = 2;
  localparam int unsigned MemRead = 10 * (Stall + 1);
  localparam int unsigned MemWrite = 7 * (Stall + 1);
  localparam int unsigned ReissueBound = lnc_reissue_bound_pkg::reissue_bound(
      Nodes,
      Stops,
      Cfg.num_frames,
      Cfg.retry_limit_reset,
      Cfg.l2_sets * Cfg.l2_ways,
      FillAccept,
      RecallAnswer,
      L1Lines,
      MemRead,
      MemWrite
  );

  // One even and one odd line, both of home 0
  line_addr_t [1:0] lines;

  assign lines = {line_addr_t'(1), line_addr_t'(0)};

  core_req_t   [Nodes-1:0]                               core_req;
  core_rsp_t   [Nodes-1:0]                               core_rsp;
  axi_req_t                                              mem_req;
  axi_rsp_t                                              mem_rsp;
  axi_req_t                                              dma_req;
  axi_rsp_t                                              dma_rsp;
  slot_hdr_t   [Stops-1:0]                               view_hdr;
  logic        [Stops-1:0]                               view_valid;
  stop_cmd_t   [Stops-1:0]                               cmd;
  logic        [Stops-1:0]                               take;
  slot_hdr_t   [Stops-1:0]                               out_hdr;
  slot_hdr_t                                             master_hdr;
  logic                                                  agents_ready;
  logic                                                  rst_sync_n;
  logic        [Nodes-1:0][1:0]                          tag_write;
  line_addr_t  [Nodes-1:0][1:0]                          tag_line;
  logic        [Nodes-1:0][1:0][$clog2(Cfg.l2_ways)-1:0] tag_way;
  line_state_e [Nodes-1:0][1:0]                          tag_state;
  logic        [Nodes-1:0][1:0]                          tag_clear;

  lnc_cluster_formal_dut u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .core_req_i    (core_req),
      .core_rsp_o    (core_rsp),
      .mem_req_o     (mem_req),
      .mem_rsp_i     (mem_rsp),
      .dma_req_i     (dma_req),
      .dma_rsp_o     (dma_rsp),
      .view_hdr_o    (view_hdr),
      .view_valid_o  (view_valid),
      .cmd_o         (cmd),
      .take_o        (take),
      .out_hdr_o     (out_hdr),
      .master_hdr_o  (master_hdr),
      .agents_ready_o(agents_ready),
      .rst_sync_no   (rst_sync_n),
      .tag_write_o   (tag_write),
      .tag_line_o    (tag_line),
      .tag_way_o     (tag_way),
      .tag_state_o   (tag_state),
      .tag_clear_o   (tag_clear)
  );

  // Environment
  for (genvar n = 0; n < Nodes; n++) begin : g_core
    lnc_cluster_formal_core #(
        .DataBits(DataBits),
        .Stall   (Stall)
    ) u_core (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .line_i       (lines),
        .req_o        (core_req[n]),
        .rsp_i        (core_rsp[n]),
        .issue_i      (issue_i[n]),
        .issue_line_i (issue_line_i[n]),
        .issue_op_i   (issue_op_i[n]),
        .evict_i      (evict_i[n]),
        .evict_line_i (evict_line_i[n]),
        .store_i      (store_i[n]),
        .store_line_i (store_line_i[n]),
        .store_value_i(store_value_i[n]),
        .rsp_ready_i  (rsp_ready_i[n]),
        .rcl_ready_i  (rcl_ready_i[n])
    );
  end

  lnc_cluster_formal_memory #(
      .Cfg     (Cfg),
      .DataBits(DataBits),
      .Stall   (Stall)
  ) u_memory (
      .clk_i   (clk_i),
      .rst_ni  (rst_ni),
      .line_i  (lines),
      .req_i   (mem_req),
      .rsp_o   (mem_rsp),
      .accept_i(mem_accept_i),
      .answer_i  (mem_answer_i),
      .contents_i(mem_contents_i)
  );

  lnc_cluster_formal_dma #(
      .DataBits(DataBits),
      .Reads   (DmaReads),
      .Writes  (DmaWrites),
      .Stall   (Stall)
  ) u_dma (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .line_i       (lines),
      .req_o        (dma_req),
      .rsp_i        (dma_rsp),
      .read_i       (dma_read_i),
      .write_i      (dma_write_i),
      .line_choice_i(dma_line_i),
      .strb_i       (dma_strb_i),
      .data_i       (dma_data_i),
      .ready_i      (dma_ready_i)
  );

  // Checks
  lnc_cluster_checks #(
      .Cfg         (Cfg),
      .DataBits    (DataBits),
      .Outstanding (2),
      .DmaDepth    (1),
      .ReissueBound(ReissueBound)
  ) u_checks (
      .clk_i       (clk_i),
      .rst_ni      (rst_sync_n),
      .core_req_i  (core_req),
      .core_rsp_i  (core_rsp),
      .dma_req_i   (dma_req),
      .dma_rsp_i   (dma_rsp),
      .view_hdr_i  (view_hdr),
      .view_valid_i(view_valid),
      .cmd_i       (cmd),
      .take_i      (take),
      .out_hdr_i   (out_hdr),
      .master_hdr_i(master_hdr),
      .tag_write_i (tag_write),
      .tag_line_i  (tag_line),
      .tag_way_i   (tag_way),
      .tag_state_i (tag_state),
      .tag_clear_i (tag_clear),
      .line_i      (lines),
      .watch_i     (watch_i),
      .watch_stop_i(watch_stop_i),
      .response_bound_i('0)
  );

  // Proof set-up: one reset in the first cycle
`ifdef FORMAL
  logic formal_started = 1'b0;

  always_ff @(posedge clk_i) formal_started <= 1'b1;

  always_comb assume (rst_ni == formal_started);
`endif

  // Reachability of the environment
  logic request_taken;

  always_comb begin
    request_taken = 1'b0;
    for (int unsigned n = 0; n < Nodes; n++) begin
      if (core_req[n].req_valid && core_rsp[n].req_ready) request_taken = 1'b1;
    end
  end

  cover_ready :
  cover property (@(posedge clk_i) rst_ni && agents_ready);

  cover_request :
  cover property (@(posedge clk_i) rst_ni && request_taken);

  cover_fill :
  cover property (@(posedge clk_i) rst_ni && core_rsp[0].rsp_valid &&
                  core_rsp[0].rsp.kind == RspFill);

`ifdef LNC_FORMAL_REACH
  // The reach task turns the cover points into assertions, so that one
  // bounded run gives the first depth of each: a reach_ assertion fails
  // exactly where its point is first reached
  logic fill_taken;

  always_comb begin
    fill_taken = 1'b0;
    for (int unsigned n = 0; n < Nodes; n++) begin
      if (core_rsp[n].rsp_valid && core_req[n].rsp_ready && core_rsp[n].rsp.kind == RspFill) begin
        fill_taken = 1'b1;
      end
    end
  end

  reach_ready :
  assert property (@(posedge clk_i) !(rst_ni && agents_ready));

  reach_request :
  assert property (@(posedge clk_i) !(rst_ni && request_taken));

  reach_fill :
  assert property (@(posedge clk_i) !(rst_ni && fill_taken));
`endif

endmodule
