// Power manager testbench: node models behind real clock gates, a stop model
// and checks of the power-down and wake rules

// Tasks return values that some callers ignore
// verilator lint_off UNUSEDSIGNAL
module tb_lnc_power;

  import lnc_pkg::*;
  import lnc_power_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam int unsigned NumNodes = Cfg.num_nodes;

  // Cycles a step may take once the node has given what the step waits for
  localparam int unsigned StepBound = 12;
  localparam int unsigned LateCycles = 100;

  // Clock and the cluster reset, which the bench asserts asynchronously and
  // releases between clock edges, as the cluster's synchronizer does
  logic clk;
  logic rst_sync_n;

  // The clock starts after the first resets
  initial begin
    clk = 1'b0;
    #20;
    forever #5 clk = ~clk;
  end

  // Device under test
  logic               [NumNodes-1:0] down;
  logic               [NumNodes-1:0] reset_request;
  node_power_status_t                status        [NumNodes];
  node_power_ctrl_t                  ctrl          [NumNodes];
  logic               [NumNodes-1:0] local_rst_n;
  power_report_t                     report        [NumNodes];

  lnc_power #(
      .Cfg     (Cfg),
      .ctrl_t  (node_power_ctrl_t),
      .status_t(node_power_status_t)
  ) i_dut (
      .clk_i      (clk),
      .rst_ni     (rst_sync_n),
      .down_i     (down),
      .reset_i    (reset_request),
      .status_i   (status),
      .ctrl_o     (ctrl),
      .node_rst_no(local_rst_n),
      .report_o   (report)
  );

  // Knobs of each node's next sequence
  int unsigned drain_delay        [NumNodes];
  int unsigned walk_delay         [NumNodes];
  int unsigned window_delay       [NumNodes];
  int unsigned dip_start          [NumNodes];
  int unsigned dip_length         [NumNodes];
  int unsigned cold_delay         [NumNodes];
  bit          idle_before        [NumNodes];
  bit          windows_open_before[NumNodes];
  bit          cold_done_sticky   [NumNodes];

  // Statistics
  int unsigned errors;
  int unsigned downs_done         [NumNodes];
  int unsigned wakes_done         [NumNodes];
  int unsigned resets_done        [NumNodes];
  int unsigned orders_seen        [string];
  int unsigned late_seen;
  int unsigned cluster_resets;
  int unsigned ignored_resets;

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  // Cycles since the internal reset ended
  int unsigned up_cycles;

  always_ff @(posedge clk or negedge rst_sync_n) begin
    if (!rst_sync_n) begin
      up_cycles <= 0;
    end else if (up_cycles < 1000) begin
      up_cycles <= up_cycles + 1;
    end
  end

  // Nodes, their clocks and their stops
  logic node_clk   [NumNodes];
  logic node_rst_n [NumNodes];
  logic stop_active[NumNodes];

  for (genvar node = 0; node < NumNodes; node++) begin : g_node
    lnc_clock_gate i_clock_gate (
        .clk_i        (clk),
        .enable_i     (ctrl[node].clock_enable),
        .test_enable_i(1'b0),
        .clk_o        (node_clk[node])
    );

    assign node_rst_n[node] = rst_sync_n && local_rst_n[node];

    tb_lnc_power_node_model i_model (
        .clk_i              (node_clk[node]),
        .rst_ni             (node_rst_n[node]),
        .power_i            (ctrl[node]),
        .power_o            (status[node]),
        .drain_delay        (drain_delay[node]),
        .walk_delay         (walk_delay[node]),
        .window_delay       (window_delay[node]),
        .dip_start          (dip_start[node]),
        .dip_length         (dip_length[node]),
        .cold_delay         (cold_delay[node]),
        .idle_before        (idle_before[node]),
        .windows_open_before(windows_open_before[node]),
        .cold_done_sticky   (cold_done_sticky[node])
    );

    // The stop takes its bypass input into a register, as lnc_ring_stop does
    always_ff @(posedge clk or negedge rst_sync_n) begin
      if (!rst_sync_n) begin
        stop_active[node] <= 1'b0;
      end else begin
        stop_active[node] <= !ctrl[node].bypass;
      end
    end

    // Node clock edges
    int unsigned node_edges;

    initial node_edges = 0;
    always @(posedge node_clk[node]) node_edges++;

    // Checks, at the falling edge
    node_power_ctrl_t   last_ctrl;
    power_state_e       last_state;
    logic               last_local_rst_n;
    int unsigned        last_edges;
    bit                 enable_low;
    bit                 power_down_sequence;
    bit                 in_sequence;
    bit                 cold_run;
    int unsigned        wait_cycles;
    int unsigned        ticks_in_reset;
    int unsigned        rise_cycle          [3];
    int unsigned        flush_start;
    int unsigned        cycle;
    node_power_status_t last_status;
    logic               last_down;

    initial begin
      cycle = 0;
      forever begin
        @(negedge clk);
        cycle++;
        if (!rst_sync_n) begin
          last_ctrl = ctrl[node];
          last_state = PowerOn;
          last_local_rst_n = local_rst_n[node];
          last_edges = node_edges;
          last_status = status[node];
          last_down = 1'b0;
          enable_low = 1'b0;
          in_sequence = 1'b0;
          cold_run = 1'b0;
          wait_cycles = 0;
          ticks_in_reset = 0;
          continue;
        end

        // Outputs at their reset values in the first cycle after a reset
        if (up_cycles == 0) begin
          if (ctrl[node].drain || ctrl[node].flush || ctrl[node].bypass || ctrl[node].cold_init ||
              !ctrl[node].clock_enable) begin
            fail($sformatf("node %0d: controls %p in the first cycle after reset", node, ctrl[node]
                 ));
          end
          if (report[node] != '0) begin
            fail($sformatf("node %0d: report %p in the first cycle after reset", node, report[node]
                 ));
          end
        end
        if ($isunknown({ctrl[node], local_rst_n[node], report[node]})) begin
          fail($sformatf("node %0d: an output is unknown", node));
        end

        // Gated clock: no edge after a cycle with the enable low, and no
        // clock stop while the node is out of reset
        if (enable_low && node_edges != last_edges) begin
          fail($sformatf("node %0d: node clock ran while its enable was low", node));
        end
        if (!ctrl[node].clock_enable && node_rst_n[node]) begin
          fail($sformatf("node %0d: clock stopped while the node is out of reset", node));
        end

        // Node-local reset only behind a stop in bypass
        if (!local_rst_n[node] && up_cycles > 4 && stop_active[node]) begin
          fail($sformatf("node %0d: node in reset while its stop is active", node));
        end
        if (!local_rst_n[node] && node_edges != last_edges) ticks_in_reset++;
        if (local_rst_n[node] && !last_local_rst_n && up_cycles > 4) begin
          if (ticks_in_reset < 2) begin
            fail($sformatf(
                 "node %0d: reset released with %0d clock edges in reset", node, ticks_in_reset));
          end
          ticks_in_reset = 0;
        end

        // The core request channel stays closed through the whole sequence
        if ((ctrl[node].flush || ctrl[node].bypass || ctrl[node].cold_init ||
             !local_rst_n[node] && up_cycles > 4 || !stop_active[node] && up_cycles > 2) &&
            !ctrl[node].drain) begin
          fail($sformatf("node %0d: core channel open during a power sequence", node));
        end
        if (ctrl[node].flush && !i_model.drain_q) begin
          fail($sformatf("node %0d: flush before the node saw drain", node));
        end
        if (ctrl[node].flush && !last_ctrl.flush && i_model.drain_timer != 0) begin
          fail($sformatf("node %0d: flush started before the node drained", node));
        end

        // Bypass only after drained, flushed and windows closed
        if (ctrl[node].bypass && !last_ctrl.bypass) begin
          if (!i_model.quiet_q) begin
            fail($sformatf("node %0d: bypass before the node drained, flushed and closed", node));
          end else begin
            string order;
            int unsigned rises[3];
            rises = rise_cycle;
            order = "";
            for (int pick = 0; pick < 3; pick++) begin
              int best;
              best = -1;
              for (int index = 0; index < 3; index++) begin
                if (rises[index] != '1 && (best < 0 || rises[index] < rises[best])) best = index;
              end
              order = {order, $sformatf("%0d", best)};
              rises[best] = '1;
            end
            if (rise_cycle[0] != rise_cycle[1] && rise_cycle[1] != rise_cycle[2] &&
                rise_cycle[0] != rise_cycle[2]) begin
              orders_seen[order]++;
            end
            if (cycle - flush_start > LateCycles) late_seen++;
          end
        end

        // Cold init only out of reset, clocked and behind the bypass
        if (ctrl[node].cold_init) begin
          cold_run = 1'b1;
          if (!node_rst_n[node] || !ctrl[node].clock_enable || stop_active[node]) begin
            fail($sformatf("node %0d: cold init outside a clocked node behind the bypass", node));
          end
        end
        if (!ctrl[node].bypass && last_ctrl.bypass) begin
          if (!i_model.cold_done_q || !cold_run) begin
            fail($sformatf("node %0d: bypass ended before the cold init finished", node));
          end
        end
        if (!ctrl[node].drain && last_ctrl.drain && (ctrl[node].bypass || !stop_active[node])) begin
          fail($sformatf("node %0d: core channel opened before the stop left bypass", node));
        end

        // States follow the specified order
        if (report[node].state != last_state) begin
          unique case (last_state)
            PowerOn: begin
              if (report[node].state != PowerDraining)
                fail($sformatf("node %0d: on to %s", node, report[node].state.name()));
              in_sequence = 1'b1;
              cold_run = 1'b0;
              power_down_sequence = last_down;
            end
            PowerDraining: begin
              if (report[node].state != PowerFlushing)
                fail($sformatf("node %0d: draining to %s", node, report[node].state.name()));
            end
            PowerFlushing: begin
              if (report[node].state != PowerOff)
                fail($sformatf("node %0d: flushing to %s", node, report[node].state.name()));
            end
            PowerOff: begin
              if (report[node].state != PowerWaking)
                fail($sformatf("node %0d: off to %s", node, report[node].state.name()));
              if (power_down_sequence && last_down) begin
                fail($sformatf("node %0d: woke while its power-down request holds", node));
              end
            end
            PowerWaking: begin
              if (report[node].state != PowerOn)
                fail($sformatf("node %0d: waking to %s", node, report[node].state.name()));
              in_sequence = 1'b0;
              if (power_down_sequence) wakes_done[node]++;
              else resets_done[node]++;
            end
            default: fail($sformatf("node %0d: unknown state", node));
          endcase
          wait_cycles = 0;
        end

        // Progress bits and events against the state
        begin
          bit exp_drained;
          bit exp_flushed;
          exp_drained = report[node].state inside {PowerFlushing, PowerOff, PowerWaking};
          exp_flushed = report[node].state inside {PowerOff, PowerWaking};
          if (report[node].drained != exp_drained || report[node].flushed != exp_flushed ||
              report[node].windows_closed != exp_flushed) begin
            fail($sformatf(
                 "node %0d: progress %p in state %s", node, report[node], report[node].state.name()
                 ));
          end
          if (report[node].cold_done && report[node].state inside
              {PowerDraining, PowerFlushing, PowerOff}) begin
            fail($sformatf("node %0d: COLD_DONE in state %s", node, report[node].state.name()));
          end
          if (report[node].state == PowerOn && in_sequence == 1'b0 && cold_run &&
              !report[node].cold_done) begin
            fail($sformatf("node %0d: back on without COLD_DONE", node));
          end
          if (report[node].off_done != (!ctrl[node].clock_enable && last_ctrl.clock_enable)) begin
            fail($sformatf(
                 "node %0d: off event %0b when the clock enable went %0b to %0b",
                 node,
                 report[node].off_done,
                 last_ctrl.clock_enable,
                 ctrl[node].clock_enable
                 ));
          end
          if (report[node].on_done != (report[node].state == PowerOn &&
                                       last_state == PowerWaking)) begin
            fail($sformatf(
                 "node %0d: on event %0b in the move from %s to %s",
                 node,
                 report[node].on_done,
                 last_state.name(),
                 report[node].state.name()
                 ));
          end
          if (report[node].off_done) downs_done[node]++;
          if (!power_down_sequence && in_sequence && !ctrl[node].clock_enable) begin
            fail($sformatf("node %0d: software reset stopped the clock", node));
          end
          if (report[node].state == PowerOn && (ctrl[node].drain || ctrl[node].bypass ||
                                                !ctrl[node].clock_enable)) begin
            fail($sformatf("node %0d: on with controls %p", node, ctrl[node]));
          end
          if (report[node].state == PowerOff && !ctrl[node].bypass) begin
            fail($sformatf("node %0d: off without bypass", node));
          end
        end

        // Arrival of the three flush conditions
        if (ctrl[node].flush && !last_ctrl.flush) flush_start = cycle;
        if (ctrl[node].flush) begin
          if (!last_ctrl.flush) begin
            rise_cycle[0] = status[node].drained ? 0 : '1;
            rise_cycle[1] = status[node].flushed ? 0 : '1;
            rise_cycle[2] = status[node].windows_closed ? 0 : '1;
          end else begin
            if (status[node].drained && !last_status.drained) rise_cycle[0] = cycle - flush_start;
            if (status[node].flushed && !last_status.flushed) rise_cycle[1] = cycle - flush_start;
            if (status[node].windows_closed && !last_status.windows_closed) begin
              rise_cycle[2] = cycle - flush_start;
            end
          end
        end

        // Each step ends within a bound of what it waits for
        begin
          bit waiting;
          unique case (report[node].state)
            PowerOn: waiting = down[node];
            PowerDraining: waiting = status[node].drained && i_model.drain_q;
            PowerFlushing: waiting = i_model.quiet_q;
            PowerOff: waiting = !power_down_sequence || !last_down;
            PowerWaking: waiting = i_model.cold_done_q || !ctrl[node].cold_init;
            default: waiting = 1'b1;
          endcase
          wait_cycles = waiting ? wait_cycles + 1 : 0;
          if (wait_cycles > StepBound) begin
            fail(
                $sformatf(
                "node %0d: stuck in %s for %0d cycles", node, report[node].state.name(), wait_cycles
                ));
            wait_cycles = 0;
          end
        end

        enable_low = !ctrl[node].clock_enable;
        last_ctrl = ctrl[node];
        last_state = report[node].state;
        last_local_rst_n = local_rst_n[node];
        last_edges = node_edges;
        last_status = status[node];
        last_down = down[node];
      end
    end
  end

  // Stimulus
  task automatic cycles(int unsigned count);
    repeat (count) @(posedge clk);
    #1;
  endtask

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    return $urandom_range(high, low);
  endfunction

  // Draw the node's timing; a late draw moves one condition past LateCycles
  task automatic draw_knobs(int node, bit allow_late = 1'b1);
    int unsigned late;
    drain_delay[node] = pick(0, 12);
    walk_delay[node] = pick(0, 40);
    window_delay[node] = pick(0, 40);
    dip_length[node] = $urandom_range(0, 2) == 0 ? 0 : pick(1, 30);
    dip_start[node] = pick(0, 40);
    cold_delay[node] = pick(0, 30);
    idle_before[node] = $urandom_range(0, 3) == 0;
    windows_open_before[node] = $urandom_range(0, 1);
    cold_done_sticky[node] = $urandom_range(0, 1);
    if (allow_late && $urandom_range(0, 5) == 0) begin
      late = pick(LateCycles + 10, 3 * LateCycles);
      unique case ($urandom_range(
          0, 4
      ))
        0: drain_delay[node] = late;
        1: walk_delay[node] = late;
        2: window_delay[node] = late;
        3: dip_start[node] = late;
        default: cold_delay[node] = late;
      endcase
      if (dip_start[node] == late && dip_length[node] == 0) dip_length[node] = pick(1, 20);
    end
  endtask

  task automatic wait_state(int node, power_state_e state, int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (report[node].state != state && waited < limit) begin
      cycles(1);
      waited++;
    end
    if (report[node].state != state) begin
      fail($sformatf("node %0d: %s: no %s within %0d cycles", node, what, state.name(), limit));
    end
  endtask

  task automatic wait_event(int node, bit off, int unsigned limit, string what);
    int unsigned waited;
    waited = 0;
    while (!(off ? report[node].off_done : report[node].on_done) && waited < limit) begin
      cycles(1);
      waited++;
    end
    if (waited >= limit) begin
      fail($sformatf(
           "node %0d: %s: no %s event within %0d cycles", node, what, off ? "off" : "on", limit));
    end
  endtask

  localparam int unsigned SequenceLimit = 2000;

  // One power-down and wake of one node
  task automatic power_cycle(int node);
    draw_knobs(node);
    down[node] = 1'b1;
    wait_event(node, 1'b1, SequenceLimit, "power-down");
    if (ctrl[node].clock_enable || node_rst_n[node] || !ctrl[node].bypass) begin
      fail($sformatf("node %0d: off with controls %p", node, ctrl[node]));
    end
    cycles(pick(0, 20));
    down[node] = 1'b0;
    wait_event(node, 1'b0, SequenceLimit, "wake");
    if (!report[node].cold_done) fail($sformatf("node %0d: awake without COLD_DONE", node));
    cycles(pick(0, 10));
  endtask

  task automatic software_reset(int node);
    draw_knobs(node);
    reset_request[node] = 1'b1;
    cycles(1);
    reset_request[node] = 1'b0;
    wait_event(node, 1'b0, SequenceLimit, "software reset");
  endtask

  task automatic apply_cluster_reset();
    #3 rst_sync_n = 1'b0;
    cycles(pick(1, 4));
    down = '0;
    reset_request = '0;
    cycles(1);
    rst_sync_n = 1'b1;
    cluster_resets++;
  endtask

  // Tests
  task automatic test_orders(int unsigned iterations);
    for (int unsigned iteration = 0; iteration < iterations; iteration++) begin
      power_cycle(0);
    end
    if (orders_seen.num() < 6) begin
      fail($sformatf(
           "only %0d of the 6 orders of drained, flushed and windows closed arrived",
           orders_seen.num()
           ));
    end
    if (late_seen == 0) fail("no flush step ended late");
  endtask

  task automatic test_two_nodes(int unsigned iterations);
    for (int unsigned iteration = 0; iteration < iterations; iteration++) begin
      fork
        power_cycle(2);
        begin
          cycles(pick(0, 30));
          power_cycle(5);
        end
      join
    end
  endtask

  task automatic test_software_reset(int unsigned iterations);
    for (int unsigned iteration = 0; iteration < iterations; iteration++) begin
      int node;
      node = pick(0, NumNodes - 1);
      software_reset(node);
      if (ctrl[node].drain || ctrl[node].bypass) fail("software reset left the node closed");

      // A reset request is ignored while the node is in another sequence
      draw_knobs(node, 1'b0);
      down[node] = 1'b1;
      wait_state(node, PowerDraining, 10, "power-down");
      reset_request[node] = 1'b1;
      cycles(1);
      reset_request[node] = 1'b0;
      wait_event(node, 1'b1, SequenceLimit, "power-down with a reset request");
      cycles(pick(1, 10));
      reset_request[node] = 1'b1;
      cycles(1);
      reset_request[node] = 1'b0;
      cycles(20);
      if (report[node].state != PowerOff) begin
        fail($sformatf(
             "node %0d: a reset request moved an off node to %s", node, report[node].state.name()));
      end
      ignored_resets += 2;
      down[node] = 1'b0;
      wait_event(node, 1'b0, SequenceLimit, "wake");

      // Power-down and reset requested in one cycle: the power-down wins
      draw_knobs(node, 1'b0);
      down[node] = 1'b1;
      reset_request[node] = 1'b1;
      cycles(1);
      reset_request[node] = 1'b0;
      wait_event(node, 1'b1, SequenceLimit, "power-down over a reset");
      down[node] = 1'b0;
      wait_event(node, 1'b0, SequenceLimit, "wake");
    end
    if (resets_done.sum() != iterations) begin
      fail($sformatf("%0d software resets completed, expected %0d", resets_done.sum(), iterations));
    end
  endtask

  task automatic test_wake_race(int unsigned iterations);
    for (int unsigned iteration = 0; iteration < iterations; iteration++) begin
      int node;
      node = pick(0, NumNodes - 1);

      // A request while the node wakes is served once it is back on
      draw_knobs(node, 1'b0);
      cold_delay[node] = pick(5, 30);
      down[node] = 1'b1;
      wait_event(node, 1'b1, SequenceLimit, "power-down");
      down[node] = 1'b0;
      wait_state(node, PowerWaking, 10, "wake");
      cycles(pick(0, 10));
      down[node] = 1'b1;
      wait_event(node, 1'b0, SequenceLimit, "wake under a new request");
      wait_state(node, PowerDraining, 4, "power-down after the wake");
      wait_event(node, 1'b1, SequenceLimit, "second power-down");
      down[node] = 1'b0;
      wait_event(node, 1'b0, SequenceLimit, "wake");

      // A request withdrawn before the node is off still ends off, then wakes
      draw_knobs(node, 1'b0);
      down[node] = 1'b1;
      cycles(pick(1, 30));
      down[node] = 1'b0;
      wait_event(node, 1'b1, SequenceLimit, "withdrawn power-down");
      wait_event(node, 1'b0, SequenceLimit, "wake after a withdrawn power-down");
    end
  endtask

  task automatic test_cluster_reset(int unsigned iterations);
    for (int unsigned iteration = 0; iteration < iterations; iteration++) begin
      int node;
      int unsigned delay;
      node = pick(0, NumNodes - 1);
      draw_knobs(node, 1'b0);
      down[node] = 1'b1;
      delay = pick(1, 120);
      cycles(delay);
      if ($urandom_range(0, 1)) down[node] = 1'b0;
      cycles(pick(0, 80));
      apply_cluster_reset();

      // A request in the first cycle after reset is taken at once
      draw_knobs(node, 1'b0);
      down[node] = 1'b1;
      wait_state(node, PowerDraining, 3, "request in the first cycle after reset");
      wait_event(node, 1'b1, SequenceLimit, "power-down after reset");
      down[node] = 1'b0;
      wait_event(node, 1'b0, SequenceLimit, "wake after reset");
    end
  endtask

  task automatic test_random(int unsigned operations);
    for (int unsigned operation = 0; operation < operations; operation++) begin
      int node;
      node = pick(0, NumNodes - 1);
      unique case ($urandom_range(
          0, 9
      ))
        0, 1, 2, 3: begin
          if (report[node].state == PowerOn && !down[node]) draw_knobs(node, 1'b0);
          down[node] = !down[node];
        end
        4: begin
          if (report[node].state == PowerOn && !down[node]) draw_knobs(node, 1'b0);
          reset_request[node] = 1'b1;
          cycles(1);
          reset_request[node] = 1'b0;
        end
        5: if ($urandom_range(0, 9) == 0) apply_cluster_reset();
        default: cycles(pick(1, 40));
      endcase
    end
    down = '0;
    cycles(400);
    for (int node = 0; node < NumNodes; node++) begin
      if (report[node].state != PowerOn) fail($sformatf("node %0d did not come back on", node));
    end
  endtask

  // Watchdog
  int unsigned max_cycles = 2000000;

  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    repeat (max_cycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  initial begin
    string       test_name;
    int unsigned iterations;
    test_name  = "orders";
    iterations = 40;
    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("iterations=%d", iterations));
    errors = 0;
    late_seen = 0;
    cluster_resets = 0;
    ignored_resets = 0;
    down = '0;
    reset_request = '0;
    for (int node = 0; node < NumNodes; node++) begin
      draw_knobs(node, 1'b0);
      downs_done[node]  = 0;
      wakes_done[node]  = 0;
      resets_done[node] = 0;
    end
    // Two reset pulses before the clock starts. From a random two-state
    // start the first may find a node reset synchronizer's input already
    // low and give it no edge; after it every sequencer asks for no
    // node-local reset, so the second pulse reaches every synchronizer.
    rst_sync_n = 1'b1;
    #1 rst_sync_n = 1'b0;
    #1 rst_sync_n = 1'b1;
    #1 rst_sync_n = 1'b0;
    cycles(3);
    rst_sync_n = 1'b1;
    cycles(4);

    unique case (test_name)
      "orders": test_orders(iterations);
      "two_nodes": test_two_nodes(iterations);
      "software_reset": test_software_reset(iterations);
      "wake_race": test_wake_race(iterations);
      "cluster_reset": test_cluster_reset(iterations);
      "random": test_random(iterations);
      default: $fatal(1, "unknown test %s", test_name);
    endcase
    cycles(50);

    // A run that did nothing proves nothing
    if (downs_done.sum() + resets_done.sum() == 0) fail("no sequence completed");
    if (test_name == "two_nodes" && (downs_done[2] != iterations || downs_done[5] != iterations)) begin
      fail($sformatf(
           "nodes 2 and 5 powered down %0d and %0d times, expected %0d",
           downs_done[2],
           downs_done[5],
           iterations
           ));
    end
    if (test_name == "cluster_reset" && cluster_resets != iterations)
      fail("missing cluster resets");
    $display(
        "power-downs %0d, wakes %0d, software resets %0d, orders %0d, late %0d, cluster resets %0d",
        downs_done.sum(), wakes_done.sum(), resets_done.sum(), orders_seen.num(), late_seen,
        cluster_resets);
    $display("reset requests dropped while a sequence ran: %0d", ignored_resets);
    if (errors == 0) $display("TEST PASSED");
    else $display("TEST FAILED: %0d errors", errors);
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
