// Models around lnc_cluster and the end-of-test checks
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_cluster_env_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;
  import lnc_axi_mem_model_pkg::*;
  import lnc_dma_master_pkg::*;
  import lnc_apb_driver_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_reissue_bound_pkg::*;

  // Register offsets from the register map of the interface specification
  class lnc_reg_map;
    localparam int Id = 'h000;
    localparam int CounterControl = 'h018;
    localparam int HomeInit = 'h01c;
    localparam int ErrorStatus = 'h020;
    localparam int ErrorIrqEnable = 'h024;
    localparam int Config = 'h010;
    localparam int FillTimeout = 'h014;
    localparam int GrantChanges = 'h0d4;
    localparam int PowerRequest = 'h040;
    localparam int PowerStatus = 'h044;
    localparam int ErrorCounters = 'h080;
    localparam int ProbeSlots = 'h0c0;
    localparam int ProbeBusy = 'h0c4;
    localparam int NoticeBusy = 'h0c8;
    localparam int BlockSlots = 'h0cc;
    localparam int BlockBusy = 'h0d0;
    localparam int NodeBase = 'h100;
    localparam int NodeStride = 32;

    // Node counters, in the order of the map
    localparam int NodeProbesSeen = 0;
    localparam int NodeBankReads = 1;
    localparam int NodeNacksSent = 2;
    localparam int NodeNacksReceived = 3;
    localparam int NodeReissues = 4;
    localparam int NodeMaxReissues = 5;
    localparam int NodeCompletions = 6;
    localparam int NodeC2cFills = 7;

    // ERROR_STATUS bits that no test without injected errors may set
    localparam logic [31:0] ProtocolErrors = 32'h0000_000f;
    localparam logic [31:0] HomeErrors = 32'h0000_00f0;

    static function int node_counter(int node, int counter);
      return NodeBase + NodeStride * node + 4 * counter;
    endfunction
  endclass

  // Address plan of the workloads, scaled to the configuration's memory
  class lnc_address_plan;
    addr_t private_base;
    addr_t private_span;
    addr_t shared_base;
    addr_t shared_span;
    addr_t random_base;
    addr_t random_span;
    addr_t dma_base;
    addr_t dma_span;
    addr_t lock_addr;
    addr_t counter_addr;
    addr_t directed_base;
    addr_t directed_stride;

    function new(cfg_t cfg);
      if (cfg.mem_bytes_log2 >= 24) begin
        private_base = 40'h0000_0000;
        private_span = 40'h1_0000;
        shared_base = 40'h0010_0000;
        shared_span = 40'h4000;
        dma_base = 40'h0020_0000;
        dma_span = 40'h4000;
        lock_addr = 40'h0030_0000;
        counter_addr = 40'h0030_1000;
        random_base = 40'h0040_0000;
        random_span = 40'h40_0000;
        directed_base = 40'h0080_0000;
        directed_stride = 40'h10_0000;
      end else begin
        private_base = 40'h0000;
        private_span = 40'h800;
        shared_base = 40'h2000;
        shared_span = 40'h400;
        dma_base = 40'h3000;
        dma_span = 40'h400;
        lock_addr = 40'h3800;
        counter_addr = 40'h3900;
        directed_base = 40'h4000;
        directed_stride = 40'h1000;
        random_base = 40'ha000;
        random_span = 40'h4000;
      end
    endfunction

    // Directed tests take one region each, so no line carries history
    function addr_t directed(int unsigned region);
      return directed_base + addr_t'(region) * directed_stride;
    endfunction
  endclass

  class lnc_cluster_env;
    cfg_t cfg;
    lnc_ref_model ref_model;
    lnc_core_model cores[MaxNodes];
    lnc_axi_mem_model memories[MaxHomes];
    lnc_dma_master dma;
    lnc_apb_driver apb;
    lnc_address_plan plan;
    virtual lnc_core_if core_vifs[MaxNodes];
    virtual lnc_axi_if clock_vif;
    int unsigned failures;
    logic [63:0] stimulus_seed;

    // Cluster reset from a test: tb_cluster holds rst_ni low for reset_length
    // cycles while reset_request is set
    bit reset_request;
    int unsigned reset_length;
    int unsigned retry_limit;
    int unsigned fill_timeout;
    bit timeout_given;

    // Environment limits of the Interface document as the models keep them
    // now. A core's limit that was lowered stays in force for as many cycles
    // as it was long, and a memory's while a burst taken under it is open.
    // The L1 keeps the most lines it has been allowed.
    longint fill_accept_limit;
    longint recall_answer_limit;
    longint l1_limit;
    longint mem_read_limit;
    longint mem_write_limit;
    longint fill_accept_until;
    longint recall_answer_until;
    longint limits_cycle;

    // Largest limits of the test, for the summary
    longint most_fill_accept;
    longint most_recall_answer;
    longint most_mem_read;
    longint most_mem_write;

    // Self-test of the checks: the stand-in carries a planted fault, and
    // the test passes only if the reference model reports it
    bit expect_violation;

    function new(cfg_t cfg, virtual lnc_core_if core_vifs[MaxNodes],
                 virtual lnc_axi_if mem_vifs[MaxHomes], virtual lnc_axi_if dma_vif,
                 virtual lnc_apb_if apb_vif);
      logic [63:0] seed_value;
      // The first draw of the test's thread, before any model exists, so
      // that it depends on the simulator's seed alone
      stimulus_seed = {$urandom, $urandom};
      if ($value$plusargs("stimulus_seed=%d", seed_value)) stimulus_seed = seed_value;
      $display("tb_cluster: stimulus seed %0d", stimulus_seed);
      this.cfg = cfg;
      this.core_vifs = core_vifs;
      clock_vif = dma_vif;
      ref_model = new(cfg);
      for (int n = 0; n < int'(cfg.num_nodes); n++) begin
        cores[n] = new(n, cfg, core_vifs[n]);
        cores[n].ref_model = ref_model;
        cores[n].seed(stimulus_seed);
      end
      for (int h = 0; h < int'(cfg.num_homes); h++) begin
        memories[h] = new($sformatf("memory%0d", h), cfg, mem_vifs[h]);
        memories[h].ref_model = ref_model;
        memories[h].keep_limits = 1'b1;
      end
      dma = new("dma", cfg, dma_vif);
      dma.ref_model = ref_model;
      apb = new(apb_vif);
      plan = new(cfg);
      failures = 0;
      expect_violation = 1'b0;
      reset_request = 1'b0;
      reset_length = 0;
      fill_accept_limit = 0;
      recall_answer_limit = 0;
      l1_limit = 0;
      mem_read_limit = 0;
      mem_write_limit = 0;
      fill_accept_until = 0;
      recall_answer_until = 0;
      limits_cycle = 0;
      most_fill_accept = 0;
      most_recall_answer = 0;
      most_mem_read = 0;
      most_mem_write = 0;
      set_bounds(cfg.retry_limit_reset, cfg.fill_timeout_reset);
    endfunction

    function longint stall_cycles(lnc_backpressure channel);
      return channel.ready_percent >= 100 ? 1 : longint'(channel.max_stall) + 1;
    endfunction

    function int limit_arg(longint cycles);
      return cycles >= Unlimited ? int'(Unlimited) : int'(cycles);
    endfunction

    // A partly known state entry, which adds four reads to the state-cache
    // term, needs a state entry given up after failed reads
    function bit state_read_failed();
      foreach (memories[h]) if (memories[h] != null && memories[h].state_read_failed) return 1'b1;
      return 1'b0;
    endfunction

    // Reissue bound of the Protocol document for this configuration and the
    // limits the models have kept so far
    function longint reissue_bound_now();
      return reissue_bound(
          cfg.num_nodes,
          num_stops(
              cfg
          ),
          cfg.num_frames,
          retry_limit,
          cfg.l2_sets * cfg.l2_ways,
          limit_arg(
              fill_accept_limit
          ),
          limit_arg(
              recall_answer_limit
          ),
          limit_arg(
              l1_limit
          ),
          limit_arg(
              mem_read_limit
          ),
          limit_arg(
              mem_write_limit),
          state_read_failed()
      );
    endfunction

    function void hold_limit(longint current, ref longint held, ref longint expiry);
      if (current >= held || limits_cycle > expiry) begin
        held   = current;
        expiry = current >= Unlimited ? Unlimited : limits_cycle + current;
      end
    endfunction

    // A core takes a response or a recall within its ready stall, answers a
    // recall within its answer delay, and holds at most l1_lines lines plus
    // the lines of its requests in flight
    function void sample_limits();
      longint fill;
      longint recall;
      longint read;
      longint write;
      limits_cycle++;
      fill   = 0;
      recall = 0;
      read   = 0;
      write  = 0;
      for (int n = 0; n < int'(cfg.num_nodes); n++) begin
        longint lines;
        if (stall_cycles(cores[n].rsp_ready) > fill) fill = stall_cycles(cores[n].rsp_ready);
        if (cores[n].response_delay > fill) fill = cores[n].response_delay;
        if (stall_cycles(cores[n].rcl_ready) + cores[n].answer_delay_max > recall)
          recall = stall_cycles(cores[n].rcl_ready) + cores[n].answer_delay_max;
        lines = longint'(cores[n].l1_lines) + cores[n].max_outstanding;
        if (lines > l1_limit) l1_limit = lines;
      end
      hold_limit(fill, fill_accept_limit, fill_accept_until);
      hold_limit(recall, recall_answer_limit, recall_answer_until);
      for (int h = 0; h < int'(cfg.num_homes); h++) begin
        if (memories[h].read_limit_in_force() > read) read = memories[h].read_limit_in_force();
        if (memories[h].write_limit_in_force() > write) write = memories[h].write_limit_in_force();
      end
      mem_read_limit  = read;
      mem_write_limit = write;
      if (fill_accept_limit > most_fill_accept) most_fill_accept = fill_accept_limit;
      if (recall_answer_limit > most_recall_answer) most_recall_answer = recall_answer_limit;
      if (mem_read_limit > most_mem_read) most_mem_read = mem_read_limit;
      if (mem_write_limit > most_mem_write) most_mem_write = mem_write_limit;
      lnc_ring_stats::reissue_bound = reissue_bound_now();
      if (!timeout_given) ref_model.request_timeout = request_wait_bound(retry_limit, fill_timeout);
    endfunction

    task watch_limits();
      forever begin
        sample_limits();
        @(posedge clock_vif.clk_i);
      end
    endtask

    // Escalation bounds from the retry limit and the grant rules; the test
    // plan gives the arithmetic
    function longint request_wait_bound(int unsigned limit, int unsigned fill_timeout);
      longint loop;
      longint escalated;
      longint requesters;
      longint before_grant;
      longint grant_queue;
      longint turns;
      loop = 3 * cfg.num_frames;
      escalated = escalated_nacks(
          cfg.num_nodes,
          num_stops(
              cfg
          ),
          cfg.num_frames,
          limit,
          cfg.l2_sets * cfg.l2_ways,
          limit_arg(
              fill_accept_limit
          ),
          limit_arg(
              recall_answer_limit
          ),
          limit_arg(
              l1_limit
          ),
          limit_arg(
              mem_read_limit
          ),
          limit_arg(
              mem_write_limit),
          state_read_failed()
      );
      if (escalated >= Unlimited) return Unlimited;
      requesters = cfg.num_nodes + (cfg.io_present ? 1 : 0);
      // A turn of the grant escalates one request of each parity, so a
      // request waits for at most one turn of its stop per held request of
      // that stop, with a turn of every other stop between two of them
      turns = (cfg.io_present && cfg.bridge_inflight > cfg.num_mshrs) ?
          cfg.bridge_inflight : cfg.num_mshrs;
      before_grant = (limit + 1) * ((limit + 2) * loop + 3);
      grant_queue = turns * requesters * (2 * (escalated + 1) + 3) * loop;
      return before_grant + 2 * loop + grant_queue + fill_timeout + 1000;
    endfunction

    function void set_bounds(int unsigned limit, int unsigned timeout);
      retry_limit = limit;
      fill_timeout = timeout;
      lnc_ring_stats::retry_limit = limit;
      sample_limits();
    endfunction

    // CONFIG with a new retry limit; the other fields keep their reset values
    task set_retry_limit(int unsigned limit);
      write_reg(lnc_reg_map::Config, 32'(limit) | (32'(cfg.resv_window_reset) << 8) | 32'h1_0000);
      set_bounds(limit, cfg.fill_timeout_reset);
    endtask

    // Cluster reset in the middle of a test. Every model drops what was in
    // flight, and the reference model starts each line again from memory.
    task reset_cluster(int unsigned length);
      line_addr_t known[$];
      reset_length  = length;
      reset_request = 1'b1;
      while (clock_vif.rst_ni) @(posedge clock_vif.clk_i);
      @(posedge clock_vif.clk_i);
      for (int n = 0; n < int'(cfg.num_nodes); n++) cores[n].restart();
      foreach (ref_model.lines[line]) known.push_back(line);
      ref_model.restart();
      foreach (known[i]) begin
        if (in_memory(cfg, addr_of(known[i])) && !in_state_region(cfg, addr_of(known[i])))
          ref_model.restart_line(known[i], memories[line_home(cfg, known[i])].peek_line(known[i]));
      end
      for (int s = 0; s < NumStopIds; s++) lnc_ring_stats::reset(stop_id_t'(s));
      while (!clock_vif.rst_ni) @(posedge clock_vif.clk_i);
      reset_request = 1'b0;
    endtask

    // Under a planted fault a failed check is the expected outcome
    function void fail(string text);
      failures++;
      if (expect_violation) $display("expected failure: %s", text);
      else $error("%s", text);
    endfunction

    task start();
      timeout_given = $test$plusargs("request_timeout=");
      fork
        watch_limits();
      join_none
      for (int n = 0; n < int'(cfg.num_nodes); n++) begin
        automatic int node = n;
        fork
          cores[node].run();
        join_none
      end
      for (int h = 0; h < int'(cfg.num_homes); h++) begin
        automatic int home = h;
        fork
          memories[home].run();
        join_none
      end
      fork
        dma.run();
      join_none
      apb.reset_outputs();
    endtask

    task cycles(int unsigned count);
      repeat (count) @(posedge clock_vif.clk_i);
    endtask

    // Settings shared by many tests

    function void set_core_backpressure(int unsigned ready_percent);
      for (int n = 0; n < int'(cfg.num_nodes); n++) cores[n].set_backpressure(ready_percent);
    endfunction

    function void set_memory(int unsigned read_latency, int unsigned extra,
                             int unsigned ready_percent);
      for (int h = 0; h < int'(cfg.num_homes); h++) begin
        memories[h].read_latency  = read_latency;
        memories[h].extra_latency = extra;
        memories[h].set_backpressure(ready_percent, 100 - ready_percent);
      end
    endfunction

    // Waiting

    function bit cores_idle();
      for (int n = 0; n < int'(cfg.num_nodes); n++) if (!cores[n].idle()) return 1'b0;
      return 1'b1;
    endfunction

    task wait_quiet(string what, int unsigned limit);
      int unsigned waited;
      waited = 0;
      while (!cores_idle() || dma.pending() != 0) begin
        @(posedge clock_vif.clk_i);
        waited++;
        if (waited > limit) begin
          fail($sformatf("%s: traffic did not drain within %0d cycles", what, limit));
          return;
        end
      end
    endtask

    // A WriteBack may wait for a block slot for up to the block grant's
    // bound of (6 + 5R) loops, R being the other stops that may ask, and
    // travel one more loop to its home
    function int unsigned write_back_bound();
      int unsigned stops;
      int unsigned loop;
      stops = cfg.num_nodes + cfg.num_homes + (cfg.io_present ? 1 : 0);
      loop  = 3 * cfg.num_frames;
      return (6 + 5 * (stops - 1)) * loop + loop;
    endfunction

    // A FlushLine is done once no cache holds the line, not once memory has
    // it (Interface document, Responses), so after the last flush a
    // WriteBack can still be on its way. Memory is compared once no memory
    // has had a command open for that way and one more loop for the home
    // and its memory port. The write's own acceptance is covered because a
    // memory with a command open is not idle. The quiet time counts only
    // from the call on: memory that was idle before a late WriteBack
    // reaches it does not end the wait.
    function int unsigned memory_settle_bound();
      return write_back_bound() + 3 * cfg.num_frames;
    endfunction

    task wait_memory_idle(int unsigned quiet_cycles, int unsigned limit);
      int unsigned waited;
      bit idle;
      repeat (quiet_cycles) @(posedge clock_vif.clk_i);
      waited = quiet_cycles;
      do begin
        @(posedge clock_vif.clk_i);
        waited++;
        idle = 1'b1;
        for (int h = 0; h < int'(cfg.num_homes); h++)
        if (!memories[h].idle_for(quiet_cycles)) idle = 1'b0;
      end while (!idle && waited < limit);
      if (!idle) fail($sformatf("memory ports still busy after %0d cycles", limit));
    endtask

    // Registers

    task read_reg(int offset, output logic [31:0] value);
      bit slverr;
      apb.read(ApbAddrWidth'(offset), value, slverr);
      if (slverr) fail($sformatf("register read of 0x%03h answered PSLVERR", offset));
    endtask

    task write_reg(int offset, logic [31:0] value);
      bit slverr;
      apb.write(ApbAddrWidth'(offset), value, slverr);
      if (slverr)
        fail($sformatf("register write of 0x%08h to 0x%03h answered PSLVERR", value, offset));
    endtask

    // Counters start from zero, and freeze before they are read
    task clear_counters();
      write_reg(lnc_reg_map::CounterControl, 32'h3);
    endtask

    task freeze_counters();
      write_reg(lnc_reg_map::CounterControl, 32'h0);
    endtask

    // State-region writes of one home during initialization: one per 128
    // lines of the home's share of memory
    function longint init_writes_per_home();
      return (longint'(1) << (cfg.mem_bytes_log2 - LineOffsetWidth - 7)) / cfg.num_homes;
    endfunction

    // Initialization takes one ring loop plus the state-region writes; the
    // limit allows cycles_per_write for each write through the memory model
    task wait_init(int unsigned cycles_per_write);
      logic [31:0] value;
      logic [31:0] all_homes;
      longint start;
      longint limit;
      int unsigned polls;
      all_homes = (32'h1 << cfg.num_homes) - 1;
      limit = 3 * cfg.num_frames + init_writes_per_home() * cycles_per_write + 1000;
      start = ref_model.cycle;
      polls = 0;
      do begin
        read_reg(lnc_reg_map::HomeInit, value);
        polls++;
      end while ((value & all_homes) != all_homes && ref_model.cycle - start < limit);
      if ((value & all_homes) != all_homes)
        fail($sformatf(
             "HOME_INIT still 0x%0h after %0d cycles (%0d writes per home)",
             value,
             ref_model.cycle - start,
             init_writes_per_home()
             ));
      else
        $display(
            "tb_cluster: HOME_INIT 0x%0h after %0d cycles, %0d polls",
            value,
            ref_model.cycle - start,
            polls
        );
    endtask

    // Protocol errors raise the interrupt in every test; home AXI errors
    // too unless the test injects them
    task enable_error_irq(bit home_errors);
      write_reg(lnc_reg_map::ErrorIrqEnable,
                lnc_reg_map::ProtocolErrors | (home_errors ? lnc_reg_map::HomeErrors : 32'h0));
    endtask

    task check_error_status(bit home_errors_allowed);
      logic [31:0] status;
      logic [31:0] count;
      read_reg(lnc_reg_map::ErrorStatus, status);
      if ((status & lnc_reg_map::ProtocolErrors) != 0)
        fail($sformatf("ERROR_STATUS 0x%08h reports a protocol error", status));
      if (!home_errors_allowed && (status & lnc_reg_map::HomeErrors) != 0) begin
        fail($sformatf("ERROR_STATUS 0x%08h reports a home AXI error", status));
      end
      for (int i = 0; i < 4; i++) begin
        read_reg(lnc_reg_map::ErrorCounters + 4 * i, count);
        if (count != 0)
          fail($sformatf(
               "error counter at 0x%03h reads %0d", lnc_reg_map::ErrorCounters + 4 * i, count));
      end
    endtask

    // End of test: give back every L1 line, flush every line the test
    // touched to memory, then compare memory with the store order
    task finish(string test);
      line_addr_t touched[$];
      int unsigned next_core;
      wait_quiet({test, " traffic"}, 400000);
      for (int n = 0; n < int'(cfg.num_nodes); n++) cores[n].drain_l1();
      wait_quiet({test, " L1 drain"}, 100000);

      foreach (ref_model.lines[line]) begin
        if (!in_state_region(cfg, addr_of(line)) && in_memory(cfg, addr_of(line)))
          touched.push_back(line);
      end
      next_core = 0;
      foreach (touched[i]) begin
        lnc_core_op op;
        op = new(OpFlush, addr_of(touched[i]));
        cores[next_core].push(op);
        next_core = (next_core + 1) % cfg.num_nodes;
        if (i % 64 == 63) begin
          while (cores[0].pending_ops.size() > 16) @(posedge clock_vif.clk_i);
        end
      end
      wait_quiet({test, " final flush"}, 400000);
      wait_memory_idle(memory_settle_bound(), 100000);

      ref_model.report_outstanding();
      ref_model.check_no_holders();
      foreach (touched[i]) begin
        ref_model.compare_memory(touched[i], memories[line_home(cfg, touched[i])].peek_line(
                                 touched[i]));
      end
    endtask

    function void summary(string test);
      if (lnc_ring_stats::stops > 0) begin
        $display(
            "ring monitor: %0d stops, most reissues of one request %0d (bound %0d), largest bound of a request %0d",
            lnc_ring_stats::stops, lnc_ring_stats::most_reissues_total,
            lnc_ring_stats::reissue_bound, lnc_ring_stats::most_run_bound);
        $display(
            "environment limits, largest in force: fill acceptance %0d, recall answer %0d, L1 lines %0d, memory read %0d, memory write %0d cycles",
            most_fill_accept, most_recall_answer, l1_limit, most_mem_read, most_mem_write);
        if (lnc_ring_stats::unbounded_runs != 0)
          $display(
              "ring monitor: %0d requests ran while a model was held without limit and had no bound",
              lnc_ring_stats::unbounded_runs
          );
      end
      for (int h = 0; h < int'(cfg.num_homes); h++) begin
        if (memories[h].late_responses != 0)
          fail($sformatf(
               "memory%0d answered %0d bursts past its own latency limit",
               h,
               memories[h].late_responses
               ));
      end
      for (int n = 0; n < int'(cfg.num_nodes); n++) cores[n].summary();
      for (int h = 0; h < int'(cfg.num_homes); h++) memories[h].summary();
      dma.summary();
      ref_model.summary();
      if (expect_violation) begin
        foreach (ref_model.violations[i])
        if (i < 5) $display("expected violation: %s", ref_model.violations[i]);
        if (ref_model.violation_count > 0 || failures > 0) $display("TEST PASSED");
        else $error("%s: the planted fault was not reported", test);
      end else if (failures == 0 && ref_model.violation_count == 0 &&
                   lnc_ring_stats::bound_violations == 0) begin
        $display("TEST PASSED");
      end else begin
        $error("%s: %0d failures, %0d reference model violations, %0d reissue bound violations",
               test, failures, ref_model.violation_count, lnc_ring_stats::bound_violations);
      end
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
