// Block grant bound of the ring proof harness, with random agents that keep its contract
module lnc_ring_bound_tb;

  import lnc_pkg::*;

  localparam cfg_t Cfg = FormalCfg;
  localparam int unsigned Stops = num_stops(Cfg);
  localparam int unsigned Loop = ring_stages(Cfg);
  localparam int unsigned BlockBound = (6 + 5 * (Stops - 1)) * Loop;
  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Test settings: percent chances per cycle of a new block, of asking
  // before the block has waited a loop and of probe traffic, and per mille
  // chance of a node without a waiting block going into or out of bypass
  int unsigned cycles;
  int unsigned arrive_percent;
  int unsigned early_percent;
  int unsigned probe_percent;
  int unsigned bypass_permille;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("arrive=%d", arrive_percent)) arrive_percent = 30;
    if (!$value$plusargs("early=%d", early_percent)) early_percent = 10;
    if (!$value$plusargs("probe=%d", probe_percent)) probe_percent = 30;
    if (!$value$plusargs("bypass=%d", bypass_permille)) bypass_permille = 5;
  end

  function automatic logic percent(int unsigned chance);
    return $urandom_range(0, 99) < chance;
  endfunction

  // Random draws for each stop, taken at the falling edge
  logic     [Stops-1:0] draw_arrive;
  logic     [Stops-1:0] draw_early;
  logic     [Stops-1:0] draw_probe;
  logic     [Stops-1:0] draw_remove;
  msg_e     [Stops-1:0] draw_block_msg;
  msg_e     [Stops-1:0] draw_probe_msg;
  stop_id_t [Stops-1:0] draw_dest;
  tag_t     [Stops-1:0] draw_tag;

  always @(negedge clk) begin
    for (int p = 0; p < Stops; p++) begin
      draw_arrive[p]    <= percent(arrive_percent);
      draw_early[p]     <= percent(early_percent);
      draw_probe[p]     <= percent(probe_percent);
      draw_remove[p]    <= percent(40);
      draw_block_msg[p] <= msg_e'($urandom_range(int'(MsgDataReply), int'(MsgDmaWrite)));
      draw_probe_msg[p] <= msg_e'($urandom_range(0, int'(MsgEvictNotice)));
      draw_dest[p]      <= stop_at_position(Cfg, $urandom_range(0, Stops - 1));
      draw_tag[p]       <= tag_t'($urandom);
    end
  end

  // Nodes go into bypass only with no block waiting, and get none there
  logic [Stops-1:0] bypass;

  always @(negedge clk) begin
    for (int p = 0; p < Stops; p++) begin
      if (!rst_n || stop_at_position(Cfg, p) >= stop_id_t'(Cfg.num_nodes)) begin
        bypass[p] <= 1'b0;
      end else if ($urandom_range(
              0, 999
          ) < bypass_permille && (bypass[p] || !u_harness.block_waiting[p])) begin
        bypass[p] <= !bypass[p];
      end
    end
  end

  // Harness
  wire stop_cmd_t [Stops-1:0] cmd;
  wire            [Stops-1:0] arrive;

  lnc_ring_formal #(
      .Cfg(Cfg)
  ) u_harness (
      .clk_i         (clk),
      .rst_ni        (rst_n),
      .cmd_i         (cmd),
      .insert_data_i ('0),
      .take_i        ('0),
      .bypass_i      (bypass),
      .watch_i       (1'b0),
      .watch_stop_i  ('0),
      .block_arrive_i(arrive)
  );

  // Agents: each looks at its view and answers in the same cycle
  for (genvar p = 0; p < Stops; p++) begin : g_agent
    localparam stop_id_t Id = stop_at_position(Cfg, p);

    // The agent reads only some header fields
    // verilator lint_off UNUSEDSIGNAL
    stop_view_t view;
    // verilator lint_on UNUSEDSIGNAL
    logic       waiting;
    logic       own_block;
    logic       must_ask;
    stop_cmd_t  agent_cmd;

    assign view = u_harness.view[p];
    assign waiting = u_harness.block_waiting[p];
    assign own_block = view.hdr.kind == SlotBlock && view.hdr.valid && view.hdr.dest == Id;
    assign must_ask = u_harness.block_asked[p] || int'(u_harness.block_age[p]) >= Loop;
    assign cmd[p] = agent_cmd;
    assign arrive[p] = draw_arrive[p] && !bypass[p];

    always_comb begin
      agent_cmd = StopCmdIdle;
      agent_cmd.block_starving = waiting && (must_ask || draw_early[p]);
      agent_cmd.insert_hdr.line = '0;
      agent_cmd.insert_hdr.tag = draw_tag[p];
      agent_cmd.insert_hdr.source = Id;
      if (view.valid) begin
        if (view.hdr.kind == SlotBlock) begin
          agent_cmd.remove = own_block;
          agent_cmd.insert = waiting && u_harness.block_usable[p];
          agent_cmd.insert_hdr.msg = draw_block_msg[p];
          agent_cmd.insert_hdr.dest = draw_dest[p];
          if (draw_dest[p] < stop_id_t'(Cfg.num_nodes)) agent_cmd.insert_hdr.msg = MsgDataReply;
        end else begin
          agent_cmd.remove = view.hdr.valid && draw_remove[p];
          agent_cmd.insert = !view.hdr.valid && draw_probe[p] &&
              !(view.hdr.reserved && view.hdr.reserved_for != Id);
          agent_cmd.insert_hdr.msg = draw_probe_msg[p];
          agent_cmd.insert_hdr.line[0] = view.hdr.kind == SlotProbeOdd;
        end
      end
    end
  end

  // Longest wait of a block at each stop, and the grant in use
  int unsigned longest[Stops] = '{default: 0};
  int unsigned blocks = 0;
  int unsigned reserved_inserts = 0;
  int unsigned grant_changes = 0;
  int unsigned bypass_drops = 0;

  always_ff @(posedge clk) begin
    if (rst_n) begin
      for (int p = 0; p < Stops; p++) begin
        if (u_harness.block_insert[p]) begin
          blocks <= blocks + 1;
          if (int'(u_harness.block_age[p]) > longest[p]) longest[p] <= u_harness.block_age[p];
          if (u_harness.view[p].hdr.reserved) reserved_inserts <= reserved_inserts + 1;
        end
      end
      if (u_harness.grant_change && u_harness.block_seen != '0) grant_changes <= grant_changes + 1;
      bypass_drops <= bypass_drops + $countones(u_harness.dropped);
    end
  end

  initial begin
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat (cycles) @(negedge clk);

    $display("blocks %0d, inserts into reserved slots %0d, block grants %0d, dropped in bypass %0d",
             blocks, reserved_inserts, grant_changes, bypass_drops);
    for (int p = 0; p < Stops; p++)
    $display("position %0d: longest wait %0d cycles, bound %0d", p, longest[p], BlockBound);
    if (blocks < cycles / 20 || reserved_inserts == 0 || grant_changes == 0 || bypass_drops == 0)
      $error("the run did not reach the block grant or a reply to a node in bypass");
    else $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule
