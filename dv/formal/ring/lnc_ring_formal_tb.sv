// Simulation of the ring proof harness with random legal agents
module lnc_ring_formal_tb;

  import lnc_pkg::*;

  localparam cfg_t Cfg = FormalCfg;
  localparam int unsigned Stops = num_stops(Cfg);
  localparam int unsigned StopWidth = $clog2(Stops);
  localparam int unsigned CommandWidth = $bits(stop_cmd_t);
  localparam int unsigned WatchdogCycles = 200000;

  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Test settings
  int unsigned cycles;
  int unsigned resets;
  int unsigned insert_percent;
  int unsigned remove_percent;

  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("resets=%d", resets)) resets = 2;
    if (!$value$plusargs("insert=%d", insert_percent)) insert_percent = 30;
    if (!$value$plusargs("remove=%d", remove_percent)) remove_percent = 40;
  end

  // Random draws for each stop, taken at the falling edge
  logic        [    Stops-1:0] draw_insert;
  logic        [    Stops-1:0] draw_remove;
  logic        [    Stops-1:0] draw_resp;
  logic        [    Stops-1:0] draw_take;
  logic        [    Stops-1:0] starving;
  logic        [    Stops-1:0] block_starving;
  logic        [    Stops-1:0] bypass_wish;
  slot_hdr_t   [    Stops-1:0] draw_hdr;
  msg_e        [    Stops-1:0] draw_probe_msg;
  msg_e        [    Stops-1:0] draw_block_msg;
  probe_resp_t [    Stops-1:0] draw_resp_value;
  stop_cmd_t   [    Stops-1:0] noise_cmd;
  logic        [    Stops-1:0] noise_take;
  line_data_t  [    Stops-1:0] insert_data;
  logic                        watch;
  logic        [StopWidth-1:0] watch_stop;

  function automatic logic [255:0] random_bits();
    logic [255:0] bits;
    for (int i = 0; i < 8; i++) bits[i*32+:32] = $urandom;
    return bits;
  endfunction

  function automatic logic percent(int unsigned chance);
    return $urandom_range(0, 99) < chance;
  endfunction

  function automatic slot_hdr_t random_message();
    slot_hdr_t hdr;
    hdr      = SlotHdrWidth'(random_bits());
    hdr.line = line_addr_t'($urandom_range(0, 1));
    return hdr;
  endfunction

  function automatic stop_cmd_t random_command();
    return CommandWidth'(random_bits());
  endfunction

  always @(negedge clk) begin
    for (int p = 0; p < Stops; p++) begin
      draw_insert[p]     <= percent(insert_percent);
      draw_remove[p]     <= percent(remove_percent);
      draw_resp[p]       <= percent(20);
      draw_take[p]       <= percent(30);
      draw_hdr[p]        <= random_message();
      draw_probe_msg[p]  <= msg_e'($urandom_range(0, int'(MsgEvictNotice)));
      draw_block_msg[p]  <= msg_e'($urandom_range(int'(MsgDataReply), int'(MsgDmaWrite)));
      draw_resp_value[p] <= probe_resp_t'($urandom_range(0, 15));
      noise_cmd[p]       <= random_command();
      noise_take[p]      <= percent(50);
      insert_data[p]     <= {random_bits(), random_bits()};
      // Starvation comes in bursts so that grants start and end, and only
      // nodes go to bypass
      if (!rst_n) begin
        starving[p]    <= 1'b0;
        block_starving[p] <= 1'b0;
        bypass_wish[p] <= 1'b0;
      end else begin
        if ($urandom_range(0, 199) == 0) starving[p] <= !starving[p];
        if ($urandom_range(0, 149) == 0) block_starving[p] <= !block_starving[p];
        if (p >= 2 && $urandom_range(0, 499) == 0) bypass_wish[p] <= !bypass_wish[p];
      end
    end
    watch      <= percent(25);
    watch_stop <= StopWidth'($urandom_range(0, Stops - 1));
  end

  // Harness
  wire stop_cmd_t [Stops-1:0] cmd;
  wire            [Stops-1:0] take;

  lnc_ring_formal #(
      .Cfg(Cfg)
  ) u_harness (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .cmd_i        (cmd),
      .insert_data_i(insert_data),
      .take_i       (take),
      .bypass_i     (bypass_wish),
      .watch_i      (watch),
      .watch_stop_i (watch_stop)
  );

  // Agents: each looks at its view and answers in the same cycle
  for (genvar p = 0; p < Stops; p++) begin : g_agent
    localparam stop_id_t Id = stop_at_position(Cfg, p);

    // The agent reads only some header fields
    // verilator lint_off UNUSEDSIGNAL
    stop_view_t view;
    // verilator lint_on UNUSEDSIGNAL
    logic       bypassed;
    logic       refill;
    logic       reserved_other;
    slot_hdr_t  message;
    stop_cmd_t  agent_cmd;
    logic       agent_take;

    assign view = u_harness.view[p];
    assign cmd[p] = agent_cmd;
    assign take[p] = agent_take;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) bypassed <= 1'b1;
      else bypassed <= bypass_wish[p];
    end

    always_comb begin
      message = draw_hdr[p];
      if (view.hdr.kind == SlotBlock) begin
        message.msg = draw_block_msg[p];
      end else begin
        message.msg     = draw_probe_msg[p];
        message.line[0] = view.hdr.kind == SlotProbeOdd;
      end
    end

    assign refill = view.hdr.kind == SlotBlock && draw_remove[p];
    assign reserved_other = view.hdr.reserved && view.hdr.reserved_for != Id;

    always_comb begin
      agent_cmd  = StopCmdIdle;
      agent_take = 1'b0;
      if (bypassed) begin
        // A stop in bypass ignores its agent, whatever it drives
        agent_cmd  = noise_cmd[p];
        agent_take = noise_take[p];
      end else begin
        agent_cmd.starving = starving[p];
        agent_cmd.block_starving = block_starving[p];
        if (view.valid) begin
          agent_cmd.remove = view.hdr.valid && draw_remove[p];
          agent_cmd.insert = draw_insert[p] && (!view.hdr.valid || refill) && !reserved_other;
          agent_cmd.insert_hdr = message;
          if (is_probe_kind(view.hdr.kind)) begin
            agent_cmd.resp_write = draw_resp[p];
            agent_cmd.resp       = draw_resp_value[p];
          end
          agent_take = view.hdr.kind == SlotBlock && view.hdr.valid && !agent_cmd.remove &&
              draw_take[p];
        end
      end
    end
  end

  // Activity counts, so that a quiet run cannot pass
  int unsigned inserts;
  int unsigned removes;
  int unsigned takes;
  int unsigned resp_writes;
  int unsigned refills;
  int unsigned reserved_passed;
  int unsigned watched_returns;
  int unsigned grants;
  int unsigned block_grants;
  int unsigned both_grants;
  int unsigned reserved_block_inserts;
  int unsigned bypassed_cycles;
  int unsigned bypass_replies;

  function automatic int unsigned count_of(logic [Stops-1:0] hits);
    return $countones(hits);
  endfunction

  logic [Stops-1:0] hit_insert;
  logic [Stops-1:0] hit_remove;
  logic [Stops-1:0] hit_take;
  logic [Stops-1:0] hit_resp;
  logic [Stops-1:0] hit_refill;
  logic [Stops-1:0] hit_reserved;
  logic [Stops-1:0] hit_bypass;
  logic [Stops-1:0] hit_reserved_block;

  for (genvar p = 0; p < Stops; p++) begin : g_hits
    assign hit_insert[p] = u_harness.insert_ok[p];
    assign hit_remove[p] = u_harness.remove_ok[p];
    assign hit_take[p] = u_harness.take_ok[p];
    assign hit_resp[p] = u_harness.active[p] && cmd[p].resp_write;
    assign hit_refill[p] = u_harness.insert_ok[p] && u_harness.remove_ok[p];
    assign hit_reserved[p] = u_harness.reserved_other[p] && !u_harness.view[p].hdr.valid;
    assign hit_bypass[p] = u_harness.in_bypass[p];
    assign hit_reserved_block[p] = u_harness.insert_ok[p] && u_harness.view[p].hdr.kind == SlotBlock &&
        u_harness.view[p].hdr.reserved;
  end

  always_ff @(posedge clk) begin
    if (rst_n) begin
      inserts <= inserts + count_of(hit_insert);
      removes <= removes + count_of(hit_remove);
      takes <= takes + count_of(hit_take);
      resp_writes <= resp_writes + count_of(hit_resp);
      refills <= refills + count_of(hit_refill);
      reserved_passed <= reserved_passed + count_of(hit_reserved);
      bypassed_cycles <= bypassed_cycles + count_of(hit_bypass);
      bypass_replies <= bypass_replies + count_of(u_harness.dropped | u_harness.marked);
      watched_returns  <= watched_returns + 32'(u_harness.watch_live &&
                                                u_harness.watch_position == u_harness.watch_origin);
      grants <= grants + 32'(u_harness.grant_valid);
      block_grants <= block_grants + 32'(u_harness.block_valid);
      both_grants <= both_grants + 32'(u_harness.grant_valid && u_harness.block_valid &&
                                       u_harness.grant_stop != u_harness.block_holder);
      reserved_block_inserts <= reserved_block_inserts + count_of(hit_reserved_block);
    end
  end

  // Reset, traffic, resets under traffic, and a check of what happened
  initial begin
    int unsigned segment;
    rst_n   = 1'b0;
    segment = cycles / (resets + 1);
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    for (int unsigned r = 0; r < resets; r++) begin
      repeat (segment) @(negedge clk);
      rst_n = 1'b0;
      @(negedge clk);
      rst_n = 1'b1;
    end
    repeat (cycles - resets * segment) @(negedge clk);

    $display("inserts %0d removes %0d takes %0d responses %0d refills %0d", inserts, removes,
             takes, resp_writes, refills);
    $display(
        "reserved for others %0d watched returns %0d grant cycles %0d bypassed stop cycles %0d",
        reserved_passed, watched_returns, grants, bypassed_cycles);
    $display(
        "block grant cycles %0d, both grants held by different stops %0d, reserved block inserts %0d",
        block_grants, both_grants, reserved_block_inserts);
    $display("replies removed or marked in bypass %0d", bypass_replies);
    if (inserts < cycles / 10 || removes < cycles / 20 || takes == 0 || resp_writes == 0 ||
        refills == 0 || reserved_passed == 0 || watched_returns == 0 || grants == 0 ||
        block_grants == 0 || both_grants == 0 || reserved_block_inserts == 0 ||
        bypassed_cycles == 0 || bypass_replies == 0)
      $error("the run did not reach every behaviour that the properties cover");
    else $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", WatchdogCycles);
  end

endmodule
