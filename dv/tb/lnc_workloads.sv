// Workloads and directed sequences of the top-level tests
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_workloads_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;
  import lnc_axi_mem_model_pkg::*;
  import lnc_dma_master_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_home_slot_pkg::*;

  class lnc_workloads;
    lnc_cluster_env env;
    cfg_t cfg;
    int unsigned nodes;

    // Cover points counted over a test and printed at its end
    int unsigned cover_upgrade_with_data;
    int unsigned cover_fill_stale;
    int unsigned cover_sc_fail;
    int unsigned cover_error_response;

    function new(lnc_cluster_env env);
      this.env = env;
      cfg = env.cfg;
      nodes = cfg.num_nodes;
      cover_upgrade_with_data = 0;
      cover_fill_stale = 0;
      cover_sc_fail = 0;
      cover_error_response = 0;
    endfunction

    // Operation helpers

    function lnc_core_op make_op(core_op_kind_e kind, addr_t addr, int unsigned size = 8,
                                 logic [63:0] data = '0);
      lnc_core_op op;
      op = new(kind, addr & ~addr_t'(size - 1), size, data);
      return op;
    endfunction

    function void note(lnc_core_op op);
      if (op.error) cover_error_response++;
      if (op.sent == CoreUpgrade && op.answer == RspFill) cover_upgrade_with_data++;
      if (op.kind == OpStoreConditional && op.sc_fail) cover_sc_fail++;
      if (!op.hit && op.kind == OpLoad && op.fill_state == LineI && !op.error) cover_fill_stale++;
    endfunction

    task run_op(int core, lnc_core_op op);
      env.cores[core].run_op(op);
      note(op);
    endtask

    task store(int core, addr_t addr, logic [63:0] data);
      run_op(core, make_op(OpStore, addr, 8, data));
    endtask

    task load(int core, addr_t addr, output lnc_core_op op);
      op = make_op(OpLoad, addr);
      run_op(core, op);
    endtask

    function addr_t line_addr(addr_t base, int unsigned index);
      return base + addr_t'(index) * LineBytes;
    endfunction

    // Lines that fall into one L2 set, assuming the set is the low bits of
    // the line address
    function addr_t same_set(addr_t addr, int unsigned way);
      return addr + addr_t'(way) * addr_t'(cfg.l2_sets) * LineBytes;
    endfunction

    function void print_cover(string test);
      $display("%s cover: stale fills %0d, Upgrades answered with data %0d, SC failures %0d, error responses %0d",
               test, cover_fill_stale, cover_upgrade_with_data, cover_sc_fail, cover_error_response);
    endfunction

    // Random operation of one core over an address window, drawn from that
    // core's own generator
    function lnc_core_op random_op(int core, addr_t base, addr_t span, int unsigned store_percent, bit atomics);
      lnc_random draw;
      lnc_core_op op;
      int unsigned roll;
      int unsigned size;
      addr_t addr;
      draw = env.cores[core].stimulus;
      size = 1 << draw.pick(0, 3);
      addr = base + (addr_t'(draw.next64()) % span);
      roll = draw.pick(0, 99);
      if (!atomics || roll < 80) begin
        op = make_op(draw.chance(store_percent) ? OpStore : OpLoad, addr, size, draw.next64());
      end else if (roll < 86) begin
        op = make_op(OpAmo, addr, draw.chance(50) ? 8 : 4, draw.next64() & 64'hff);
        op.amo = amo_op_e'(draw.pick(0, 8) == 0 ? AmoSwap : (draw.chance(50) ? AmoAdd : AmoMaxu));
      end else if (roll < 90) begin
        op = make_op(OpLoadReserved, addr, 8);
      end else if (roll < 93) begin
        op = make_op(OpStoreConditional, addr, 8, draw.next64());
      end else if (roll < 95) begin
        op = make_op(OpClean, addr);
      end else if (roll < 97) begin
        op = make_op(OpFlush, addr);
      end else begin
        op = make_op(OpEvict, addr);
      end
      return op;
    endfunction

    // Stream ops into every core, keeping each core's queue short
    task stream(int unsigned per_core, addr_t base, addr_t span, int unsigned store_percent, bit atomics,
                bit private_split, int unsigned private_percent);
      lnc_core_op ops[MaxNodes][$];
      for (int n = 0; n < int'(nodes); n++) begin
        for (int unsigned i = 0; i < per_core; i++) begin
          lnc_core_op op;
          if (private_split && env.cores[n].stimulus.chance(private_percent)) begin
            op = random_op(n, env.plan.private_base + addr_t'(n) * env.plan.private_span, env.plan.private_span,
                           store_percent, atomics);
          end else begin
            op = random_op(n, base, span, store_percent, atomics);
          end
          ops[n].push_back(op);
        end
      end
      for (int unsigned i = 0; i < per_core; i++) begin
        for (int n = 0; n < int'(nodes); n++) begin
          while (env.cores[n].pending_ops.size() > 24) @(posedge env.clock_vif.clk_i);
          env.cores[n].push(ops[n][i]);
        end
      end
      env.wait_quiet("stream", 2000000);
      for (int n = 0; n < int'(nodes); n++) begin
        for (int i = 0; i < ops[n].size(); i++) note(ops[n][i]);
      end
    endtask

    // DMA traffic next to the cores
    task dma_stream(int unsigned count, addr_t base, addr_t span, bit errors);
      for (int unsigned i = 0; i < count; i++) begin
        lnc_axi_txn txn;
        addr_t target;
        addr_t target_span;
        target = base;
        target_span = span;
        if (errors && chance(3)) begin
          target = state_region_base(cfg);
          target_span = 40'h100;
        end
        txn = env.dma.make_random(chance(50), target, target_span, errors, errors);
        env.dma.expect_bridge(txn);
        while (env.dma.pending() >= 16) @(posedge env.clock_vif.clk_i);
        env.dma.submit_when_free(txn);
        if (chance(20)) env.cycles(pick(1, 30));
      end
    endtask

    // Tests

    task smoke();
      lnc_core_op op;
      for (int n = 0; n < int'(nodes); n++) begin
        store(n, env.plan.private_base + addr_t'(n) * env.plan.private_span, 64'h1000 + 64'(n));
        load(n, env.plan.private_base + addr_t'(n) * env.plan.private_span, op);
        if (op.result != 64'h1000 + 64'(n)) env.fail($sformatf("smoke: core%0d read back %0h", n, op.result));
        load(n, env.plan.shared_base, op);
      end
      store(0, env.plan.shared_base, 64'hfeed);
      for (int n = 0; n < int'(nodes); n++) load(n, env.plan.shared_base, op);
      dma_stream(20, env.plan.shared_base, 40'h200, 1'b0);
    endtask

    task random_mixed(int unsigned per_core);
      env.set_core_backpressure(70);
      env.set_memory(20, 30, 70);
      for (int n = 0; n < int'(nodes); n++) begin
        env.cores[n].set_answer_delay(1, 12);
        env.cores[n].l1_lines = 16;
      end
      env.dma.set_backpressure(70);
      env.dma.w_early_percent = 20;
      fork
        stream(per_core, env.plan.shared_base, env.plan.shared_span, 40, 1'b1, 1'b1, 50);
        dma_stream(per_core / 4, env.plan.shared_base, env.plan.shared_span, 1'b1);
      join
    endtask

    task dma_coherence(int unsigned per_core);
      env.set_core_backpressure(80);
      fork
        stream(per_core, env.plan.dma_base, env.plan.dma_span, 50, 1'b0, 1'b0, 0);
        dma_stream(per_core, env.plan.dma_base, env.plan.dma_span, 1'b0);
      join
    endtask

    // Cache-to-cache latency for every ordered node pair, with the owner's
    // L1 holding the line M (recall answered in 4 cycles) and without it
    task c2c_latency();
      int unsigned worst;
      int unsigned index;
      lnc_core_op op;
      worst = 0;
      index = 0;
      for (int n = 0; n < int'(nodes); n++) begin
        env.cores[n].set_answer_delay(4, 4);
        env.cores[n].set_backpressure(100);
      end
      for (int variant = 0; variant < 2; variant++) begin
        for (int owner = 0; owner < int'(nodes); owner++) begin
          for (int reader = 0; reader < int'(nodes); reader++) begin
            addr_t addr;
            int unsigned latency;
            if (owner == reader) continue;
            addr = line_addr(env.plan.directed(0), index++);
            store(owner, addr, {32'(owner), 32'(reader)});
            if (variant == 1) run_op(owner, make_op(OpEvict, addr));
            env.cycles(3 * cfg.num_frames * 4);
            load(reader, addr, op);
            if (op.hit || op.first_data < 0 || op.accepted < 0) begin
              env.fail($sformatf("c2c_latency: core%0d load of core%0d's line was not a miss", reader, owner));
              continue;
            end
            latency = int'(op.first_data - op.accepted);
            if (latency > worst) worst = latency;
            $display("c2c_latency: owner %0d reader %0d owner L1 %s: %0d cycles", owner, reader,
                     variant == 0 ? "M" : "empty", latency);
            if (latency > 64) begin
              env.fail($sformatf("c2c_latency: owner %0d reader %0d took %0d cycles, over the 64-cycle target",
                                 owner, reader, latency));
            end
          end
        end
      end
      $display("c2c_latency: worst %0d cycles over %0d pairs (target 64)", worst, index);
    endtask

    task read_node_counters(int counter, output logic [31:0] values[MaxNodes]);
      for (int n = 0; n < MaxNodes; n++) values[n] = '0;
      for (int n = 0; n < int'(nodes); n++) env.read_reg(lnc_reg_map::node_counter(n, counter), values[n]);
    endtask

    // Next line and end of each core's stream in snoop_filter. The feeding
    // flag is a member rather than a task variable, because Verilator gives a
    // forked process its own copy of a task variable that it only reads.
    addr_t stream_next[MaxNodes];
    addr_t stream_end[MaxNodes];
    bit feeding;

    // One request of the snoop-filter streams: a new line of the core's own
    // stream, or one of the 64 shared lines
    function lnc_core_op filter_op(int core);
      lnc_random draw;
      addr_t addr;
      draw = env.cores[core].stimulus;
      if (draw.chance(90)) begin
        addr = stream_next[core];
        stream_next[core] += LineBytes;
        if (addr >= stream_end[core]) env.fail($sformatf("snoop_filter: core %0d ran out of new lines", core));
      end else begin
        addr = line_addr(env.plan.shared_base, draw.below(64));
      end
      return make_op(draw.chance(80) ? OpLoad : OpStore, addr, 8, draw.next64());
    endfunction

    // Bank reads per probe at every node, on private streams that miss in
    // the L2. Each node streams through a 1 MiB region of its own from the
    // random window's base up. Nodes 1 and 3 start at the same offset as
    // nodes 0 and 2, one region higher, so those streams walk the same sets
    // in step with tags 64 apart.
    task snoop_filter();
      int unsigned warmup;
      int unsigned window;
      addr_t region;
      addr_t first[MaxNodes];
      int unsigned offset[MaxNodes];
      logic [31:0] seen[MaxNodes];
      logic [31:0] reads[MaxNodes];
      longint start;
      warmup = 30000;
      window = 20000;
      region = 40'h10_0000;

      // Start lines
      for (int n = 0; n < int'(nodes); n++) begin
        if (n == 1 || n == 3) offset[n] = offset[n-1];
        else offset[n] = env.cores[n].stimulus.below(int'(region / LineBytes / 2));
        first[n] = env.plan.random_base + addr_t'(n) * region + addr_t'(offset[n]) * LineBytes;
        stream_next[n] = first[n];
        stream_end[n] = env.plan.random_base + addr_t'(n + 1) * region;
        $display("snoop_filter: node %0d streams from 0x%010h", n, first[n]);
      end

      for (int n = 0; n < int'(nodes); n++) begin
        env.cores[n].max_outstanding = 10;
        env.cores[n].lookahead = 16;
        env.cores[n].set_backpressure(100);
      end

      // Streams, and the counters cleared after warm-up
      feeding = 1'b1;
      for (int n = 0; n < int'(nodes); n++) begin
        automatic int core = n;
        fork
          while (feeding) begin
            if (env.cores[core].pending_ops.size() < 16) env.cores[core].push(filter_op(core));
            else @(posedge env.clock_vif.clk_i);
          end
        join_none
      end
      env.cycles(warmup);
      env.clear_counters();
      start = env.ref_model.cycle;
      env.cycles(window);
      env.freeze_counters();
      $display("snoop_filter: counters cleared after %0d cycles of warm-up and frozen %0d cycles later", warmup,
               env.ref_model.cycle - start);
      feeding = 1'b0;
      env.wait_quiet("snoop_filter", 200000);

      read_node_counters(lnc_reg_map::NodeProbesSeen, seen);
      read_node_counters(lnc_reg_map::NodeBankReads, reads);
      for (int n = 0; n < int'(nodes); n++) begin
        $display("snoop_filter: node %0d: %0d lines streamed, %0d probes, %0d bank reads, %0d.%0d%% (target at most 30%%)",
                 n, (stream_next[n] - first[n]) / LineBytes, seen[n], reads[n],
                 seen[n] == 0 ? 0 : reads[n] * 100 / seen[n], seen[n] == 0 ? 0 : (reads[n] * 1000 / seen[n]) % 10);
        if (seen[n] == 0) env.fail($sformatf("snoop_filter: node %0d counted no probes", n));
        else if (64'(reads[n]) * 100 > 64'(seen[n]) * 30) begin
          env.fail($sformatf("snoop_filter: node %0d bank reads over 30%% of probes", n));
        end
      end
      env.write_reg(lnc_reg_map::CounterControl, 32'h1);
    endtask

    // Uniform random over the random window with every MSHR busy. The ring
    // figures come from the stop links and are taken between warm-up and the
    // moment the first core runs out of work. With +report_utilization the
    // utilization is printed against its target but not checked, so that CI
    // can gate the same run's data and bound checks while the target is missed.
    task throughput(int unsigned per_core);
      logic [31:0] ring[5];
      longint full_before[MaxNodes];
      longint start;
      longint elapsed;
      longint issued;
      longint nacks;
      longint use_total;
      longint use_probes;
      int unsigned pushed;
      env.set_memory(20, 0, 100);
      for (int n = 0; n < int'(nodes); n++) begin
        env.cores[n].max_outstanding = 2 * cfg.num_mshrs;
        env.cores[n].lookahead = 32;
        env.cores[n].set_backpressure(100);
      end
      if (lnc_ring_stats::stops == 0) begin
        env.fail("throughput: no ring stop monitors, so the ring figures cannot be measured");
        return;
      end
      pushed = 0;
      start = 0;
      fork
        for (int unsigned i = 0; i < per_core; i++) begin
          for (int n = 0; n < int'(nodes); n++) begin
            while (env.cores[n].pending_ops.size() > 24) @(posedge env.clock_vif.clk_i);
            env.cores[n].push(random_op(n, env.plan.random_base, env.plan.random_span, 30, 1'b0));
          end
          pushed = i + 1;
        end
        begin
          while (pushed < per_core / 8) @(posedge env.clock_vif.clk_i);
          env.clear_counters();
          lnc_ring_stats::clear();
          lnc_ring_stats::measuring = 1'b1;
          start = env.ref_model.cycle;
          for (int n = 0; n < int'(nodes); n++) full_before[n] = env.cores[n].busy_cycles_full;
          while (pushed < per_core) @(posedge env.clock_vif.clk_i);
          while (!any_core_starved()) @(posedge env.clock_vif.clk_i);
          lnc_ring_stats::measuring = 1'b0;
          env.freeze_counters();
        end
      join
      elapsed = env.ref_model.cycle - start;
      env.wait_quiet("throughput", 2000000);
      env.read_reg(lnc_reg_map::ProbeSlots, ring[0]);
      env.read_reg(lnc_reg_map::ProbeBusy, ring[1]);
      env.read_reg(lnc_reg_map::NoticeBusy, ring[2]);
      env.read_reg(lnc_reg_map::BlockSlots, ring[3]);
      env.read_reg(lnc_reg_map::BlockBusy, ring[4]);
      env.write_reg(lnc_reg_map::CounterControl, 32'h1);

      for (int n = 0; n < int'(nodes); n++) begin
        $display("throughput: core %0d kept %0d requests out for %0d of %0d measured cycles", n,
                 2 * cfg.num_mshrs, env.cores[n].busy_cycles_full - full_before[n], elapsed);
      end
      for (int s = 0; s < NumStopIds; s++) begin
        if (!lnc_ring_stats::present[s]) continue;
        $display("throughput: stop %2d: probe slots %0d, probes %0d, notices %0d, block slots %0d, blocks %0d, issued %0d, reissued %0d, nacked %0d",
                 s, lnc_ring_stats::probe_slots[s], lnc_ring_stats::probe_busy[s],
                 lnc_ring_stats::notice_busy[s], lnc_ring_stats::block_slots[s],
                 lnc_ring_stats::block_busy[s], lnc_ring_stats::first_issues[s],
                 lnc_ring_stats::reissues[s], lnc_ring_stats::nacks[s]);
      end
      issued = lnc_ring_stats::total_issued();
      nacks = lnc_ring_stats::total_nacks();
      use_total = lnc_ring_stats::mean_probe_use(1'b1);
      use_probes = lnc_ring_stats::mean_probe_use(1'b0);
      $display("throughput: master counters: probe slots %0d, probes %0d, notices %0d, block slots %0d, blocks %0d",
               ring[0], ring[1], ring[2], ring[3], ring[4]);
      if (issued == 0) begin
        env.fail("throughput: the stop links show no probes");
        return;
      end
      $display("throughput: %0d cycles measured, probe-slot utilization %0d.%02d%% (target at least 80%%), probes alone %0d.%02d%%",
               elapsed, use_total / 100, use_total % 100, use_probes / 100, use_probes % 100);
      for (int h = 0; h < int'(cfg.num_homes); h++) begin
        longint occupancy;
        occupancy = lnc_ring_stats::block_use(home_stop_id(h));
        $display("throughput: block-slot occupancy on the link leaving home %0d: %0d.%02d%%", h, occupancy / 100,
                 occupancy % 100);
      end
      lnc_home_slot_stats::print("throughput");
      $display("throughput: %0d probes issued (%0d reissues), %0d nacked, nack rate %0d.%02d%% (target at most 10%%)",
               issued, lnc_ring_stats::total_reissues(), nacks, nacks * 100 / issued,
               (nacks * 10000 / issued) % 100);
      if (use_total < 8000) begin
        if ($test$plusargs("report_utilization")) $display("throughput: probe-slot utilization under 80%%, not checked");
        else env.fail("throughput: probe-slot utilization under 80%");
      end
      if (nacks * 100 > issued * 10) env.fail("throughput: nacks over 10% of the probes issued");
    endtask

    function bit any_core_starved();
      for (int n = 0; n < int'(nodes); n++) if (env.cores[n].pending_ops.size() == 0) return 1'b1;
      return 1'b0;
    endfunction

    // Test&Test&Set on one lock by every core: the set is an AMOSWAP, a
    // core that finds the lock taken spins on loads until it reads zero, and
    // the release is a store
    int lock_holder;
    int unsigned acquisitions;
    bit atomics_refused;

    task tts_worker(int core, int unsigned rounds);
      lnc_core_op op;
      for (int unsigned r = 0; r < rounds && !atomics_refused; r++) begin
        bit acquired;
        acquired = 1'b0;
        while (!acquired && !atomics_refused) begin
          op = make_op(OpAmo, env.plan.lock_addr, 8, 64'd1);
          op.amo = AmoSwap;
          run_op(core, op);
          if (op.error) begin
            env.fail($sformatf("tts: core%0d AMOSWAP on the lock answered with an error", core));
            atomics_refused = 1'b1;
            break;
          end
          acquired = op.result == 0;
          while (!acquired) begin
            load(core, env.plan.lock_addr, op);
            if (op.result == 0) break;
            env.cycles(pick(2, 10));
          end
        end
        if (atomics_refused) break;
        if (lock_holder >= 0) env.fail($sformatf("tts: core%0d took the lock held by core%0d", core, lock_holder));
        lock_holder = core;
        acquisitions++;
        load(core, env.plan.counter_addr, op);
        store(core, env.plan.counter_addr, op.result + 1);
        lock_holder = -1;
        store(core, env.plan.lock_addr, 64'd0);
        env.cycles(pick(0, 20));
      end
    endtask

    // NODE_MAX_REISSUES takes a request's count when the request completes
    // (Interface document, Counters), so the node counters are read or
    // frozen only once every core has taken the responses of all its
    // requests and has nothing left to send. A read then includes the events
    // up to the cycle before its setup cycle (Events), which the bus
    // driver's first edge leaves. The document gives no time from a
    // response to the count of its completion.
    task wait_requests_counted(string test);
      env.wait_quiet(test, int'(env.ref_model.request_timeout));
      for (int n = 0; n < int'(nodes); n++) begin
        $display("%s: node %0d took its last response %0d cycles before the node counters are used", test,
                 n, env.cores[n].cycle - env.cores[n].last_response);
      end
    endtask

    // NODE_MAX_REISSUES is compared whole with the bound, and with the
    // largest count seen on the ring, because a five-bit field that wrapped
    // would read small
    task check_max_reissues(string test, int unsigned bound);
      logic [31:0] most[MaxNodes];
      int unsigned field_max;
      field_max = (1 << RetryCountWidth) - 1;
      wait_requests_counted(test);
      read_node_counters(lnc_reg_map::NodeMaxReissues, most);
      for (int n = 0; n < int'(nodes); n++) begin
        longint seen;
        longint expected;
        seen = lnc_ring_stats::most_reissues[n];
        expected = seen > field_max ? field_max : seen;
        $display("%s: node %0d NODE_MAX_REISSUES 0x%08h, most reissues seen on the ring %0d (bound %0d)", test, n,
                 most[n], seen, bound);
        if (most[n] > bound) env.fail($sformatf("%s: node %0d reissued a request %0d times", test, n, most[n]));
        if (seen > bound) env.fail($sformatf("%s: node %0d reissued a request %0d times on the ring", test, n, seen));
        if ((most[n] >> RetryCountWidth) != 0)
          env.fail($sformatf("%s: node %0d NODE_MAX_REISSUES 0x%08h sets reserved bits", test, n, most[n]));
        if (lnc_ring_stats::stops > 0 && longint'(most[n]) != expected) begin
          env.fail($sformatf("%s: node %0d NODE_MAX_REISSUES reads %0d, the ring showed %0d (saturating at %0d)", test,
                             n, most[n], seen, field_max));
        end
      end
    endtask

    task tts_lock(int unsigned rounds);
      lnc_core_op op;
      logic [31:0] config_word;
      int unsigned limit;
      lock_holder = -1;
      acquisitions = 0;
      atomics_refused = 1'b0;

      // Retry limit as reset, before anything writes CONFIG. The target of
      // 16 reissues is measured, because the general bound is far above it.
      env.read_reg(lnc_reg_map::Config, config_word);
      limit = int'(config_word[RetryCountWidth-1:0]);
      $display("tts: retry limit %0d after reset, reissue bound %0d, target 16", limit, lnc_ring_stats::reissue_bound);
      // Reset value of RETRY_LIMIT in the Interface document's register table
      if (limit != 6) env.fail($sformatf("tts: the retry limit resets to %0d, not 6", limit));

      store(0, env.plan.lock_addr, 64'd0);
      store(0, env.plan.counter_addr, 64'd0);
      env.cycles(100);
      env.clear_counters();
      lnc_ring_stats::clear();
      // The outer fork keeps wait fork away from the models' own threads
      fork
        begin
          for (int n = 0; n < int'(nodes); n++) begin
            automatic int core = n;
            fork
              tts_worker(core, rounds);
            join_none
          end
          wait fork;
        end
      join
      wait_requests_counted("tts");
      env.freeze_counters();
      load(0, env.plan.counter_addr, op);
      if (op.result != 64'(acquisitions)) begin
        env.fail($sformatf("tts: counter %0d after %0d acquisitions", op.result, acquisitions));
      end
      if (!atomics_refused && acquisitions != rounds * nodes)
        env.fail($sformatf("tts: %0d acquisitions, expected %0d", acquisitions, rounds * nodes));
      check_max_reissues("tts", 16);
      env.write_reg(lnc_reg_map::CounterControl, 32'h1);
    endtask

    // Corner: an Upgrade loses to a concurrent write miss
    task corner_upgrade_race();
      lnc_core_op op;
      int unsigned index;
      index = 0;
      for (int writer = 0; writer < int'(nodes); writer++) begin
        for (int upgrader = 0; upgrader < int'(nodes); upgrader++) begin
          if (writer == upgrader) continue;
          for (int delay = -9; delay <= 9; delay += 3) begin
            addr_t addr;
            lnc_core_op upgrade;
            lnc_core_op miss;
            addr = line_addr(env.plan.directed(0), index++);
            load(upgrader, addr, op);
            load((upgrader + 1) % nodes == writer ? (upgrader + 2) % nodes : (upgrader + 1) % nodes, addr, op);
            env.cycles(30);
            upgrade = make_op(OpStore, addr, 8, 64'hAAAA_0000 + 64'(index));
            miss = make_op(OpStore, addr + 40'd8, 8, 64'hBBBB_0000 + 64'(index));
            if (delay < 0) begin
              env.cores[writer].push(miss);
              env.cycles(-delay);
              env.cores[upgrader].push(upgrade);
            end else begin
              env.cores[upgrader].push(upgrade);
              env.cycles(delay);
              env.cores[writer].push(miss);
            end
            while (!upgrade.done || !miss.done) env.cycles(1);
            note(upgrade);
            note(miss);
          end
        end
      end
    endtask

    // Corner: a third probe passes the old owner while the block travels
    task corner_third_probe();
      int unsigned index;
      index = 0;
      for (int owner = 0; owner < int'(nodes); owner++) begin
        int first;
        int third;
        first = (owner + 1) % nodes;
        third = (owner + nodes - 1) % nodes;
        if (third == first) third = (owner + 2) % nodes;
        if (third == owner) continue;
        for (int delay = 0; delay <= 30; delay += 2) begin
          addr_t addr;
          lnc_core_op steal;
          lnc_core_op late;
          addr = line_addr(env.plan.directed(1), index++);
          store(owner, addr, 64'h0100 + 64'(index));
          env.cycles(20);
          steal = make_op(OpStore, addr, 8, 64'h0200 + 64'(index));
          late = make_op((delay % 4 == 0) ? OpLoad : OpStore, addr + 40'd16, 8, 64'h0300 + 64'(index));
          env.cores[first].push(steal);
          env.cycles(delay);
          env.cores[third].push(late);
          while (!steal.done || !late.done) env.cycles(1);
          note(steal);
          note(late);
        end
      end
    endtask

    // Corner: a write-back crosses a read miss at the home
    task corner_wb_cross_read();
      int unsigned index;
      index = 0;
      for (int owner = 0; owner < int'(nodes); owner++) begin
        int reader;
        reader = (owner + 3) % nodes;
        if (reader == owner) reader = (owner + 1) % nodes;
        if (reader == owner) continue;
        for (int delay = -6; delay <= 12; delay += 2) begin
          addr_t addr;
          lnc_core_op evict;
          lnc_core_op read;
          addr = line_addr(env.plan.directed(2), index++);
          store(owner, addr, 64'h0400 + 64'(index));
          env.cycles(20);
          // Odd steps flush, even steps push the line out of the L2 set
          read = make_op(OpLoad, addr);
          if (delay % 4 == 0) begin
            for (int way = 1; way <= int'(cfg.l2_ways); way++) begin
              env.cores[owner].push(make_op(OpLoad, same_set(addr, way)));
            end
            evict = make_op(OpLoad, same_set(addr, cfg.l2_ways + 1));
          end else begin
            evict = make_op(OpFlush, addr);
          end
          if (delay < 0) begin
            env.cores[reader].push(read);
            env.cycles(-delay);
            env.cores[owner].push(evict);
          end else begin
            env.cores[owner].push(evict);
            env.cycles(delay);
            env.cores[reader].push(read);
          end
          while (!evict.done || !read.done) env.cycles(1);
          note(read);
        end
      end
      env.wait_quiet("corner_wb_cross_read", 100000);
    endtask

    // Corner: an Exclusive eviction notice crosses a probe
    task corner_notice_cross_probe();
      int unsigned index;
      lnc_core_op op;
      index = 0;
      for (int owner = 0; owner < int'(nodes); owner++) begin
        int other;
        other = (owner + 5) % nodes;
        if (other == owner) other = (owner + 1) % nodes;
        if (other == owner) continue;
        for (int delay = -6; delay <= 12; delay += 2) begin
          addr_t addr;
          lnc_core_op evict;
          lnc_core_op probe;
          addr = line_addr(env.plan.directed(3), index++);
          load(owner, addr, op);
          // The node holds a fresh line E, but the L1 is never given E
          if (op.fill_state != LineS) begin
            env.fail($sformatf("corner_notice_cross_probe: first reader of a fresh line got %s, not S",
                               state_name(op.fill_state)));
          end
          run_op(owner, make_op(OpEvict, addr));
          env.cycles(20);
          if (delay % 4 == 0) begin
            for (int way = 1; way <= int'(cfg.l2_ways); way++) begin
              env.cores[owner].push(make_op(OpLoad, same_set(addr, way)));
            end
            evict = make_op(OpLoad, same_set(addr, cfg.l2_ways + 1));
          end else begin
            evict = make_op(OpFlush, addr);
          end
          probe = make_op((delay % 3 == 0) ? OpStore : OpLoad, addr, 8, 64'h0500 + 64'(index));
          if (delay < 0) begin
            env.cores[other].push(probe);
            env.cycles(-delay);
            env.cores[owner].push(evict);
          end else begin
            env.cores[owner].push(evict);
            env.cycles(delay);
            env.cores[other].push(probe);
          end
          while (!evict.done || !probe.done) env.cycles(1);
          note(probe);
        end
      end
      env.wait_quiet("corner_notice_cross_probe", 100000);
    endtask

    // Corner: power a node down while it holds dirty lines and has misses
    // in flight, let the others use its lines, then wake it. The node is
    // off once DRAINED, FLUSHED and WINDOWS_CLOSED are all set for it, and
    // awake again once COLD_DONE is set after the request is cleared.
    task wait_power(int node, bit down, int unsigned limit);
      logic [31:0] status;
      int unsigned polls;
      bit reached;
      polls = 0;
      do begin
        env.read_reg(lnc_reg_map::PowerStatus, status);
        polls++;
        if (down) reached = status[node] && status[8+node] && status[16+node];
        else reached = status[24+node];
      end while (!reached && polls < limit);
      if (!reached) env.fail($sformatf("node %0d never reported %s (POWER_STATUS 0x%08h)", node,
                                       down ? "off" : "awake", status));
    endtask

    task corner_power_down();
      int victim;
      lnc_core_op op;
      addr_t base;
      victim = nodes > 2 ? 2 : 0;
      base = env.plan.directed(4);
      for (int i = 0; i < 16; i++) store(victim, line_addr(base, i), 64'h0600 + 64'(i));
      for (int i = 0; i < 8; i++) env.cores[victim].push(make_op(OpLoad, line_addr(env.plan.shared_base, i)));
      for (int n = 0; n < int'(nodes); n++) begin
        if (n == victim) continue;
        env.cores[n].push(make_op(OpLoad, line_addr(base, n)));
        env.cores[n].push(make_op(OpStore, line_addr(base, n + 8), 8, 64'h0700));
      end
      env.write_reg(lnc_reg_map::PowerRequest, 32'(1) << victim);
      wait_power(victim, 1'b1, 5000);
      for (int i = 0; i < 16; i++) load((victim + 1) % nodes, line_addr(base, i), op);
      env.write_reg(lnc_reg_map::PowerRequest, 32'h0);
      wait_power(victim, 1'b0, 5000);
      for (int i = 0; i < 16; i++) load(victim, line_addr(base, i), op);
      store(victim, line_addr(base, 0), 64'h0800);
    endtask

    // Memory read errors reach the cores and the DMA master as errors
    task mem_error();
      lnc_core_op op;
      env.ref_model.allow_error_responses = 1'b1;
      for (int i = 0; i < 8; i++) begin
        addr_t addr;
        addr = line_addr(env.plan.directed(5), i);
        env.memories[line_home(cfg, line_of(addr))].inject_error(addr, addr + 40'd63, 1'b0,
                                                                 (i % 2 == 0) ? AxiRespSlverr : AxiRespDecerr, 1);
        load(i % nodes, addr, op);
        if (!op.error) env.fail($sformatf("mem_error: load of 0x%010h completed without an error", addr));
      end
      begin
        lnc_axi_txn txn;
        addr_t addr;
        addr = line_addr(env.plan.directed(5), 16);
        env.memories[line_home(cfg, line_of(addr))].inject_error(addr, addr + 40'd63, 1'b0, AxiRespSlverr, 1);
        txn = env.dma.make(1'b0, 4'd1, addr, 1, 5, AxiBurstIncr);
        txn.accept_error = 1'b1;
        txn.expect_resp = AxiRespSlverr;
        env.dma.submit(txn);
        env.dma.wait_done(txn);
      end
      stream(200, env.plan.shared_base, env.plan.shared_span, 30, 1'b1, 1'b0, 0);
    endtask

    // Tests of the derived classes
    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b0;
    endtask

    task run(string name, int unsigned size);
      logic [31:0] id;
      env.read_reg(lnc_reg_map::Id, id);
      if (id != 32'h4c4e_4352) env.fail($sformatf("ID reads 0x%08h", id));
      env.wait_init(8);
      env.enable_error_irq(name != "mem_error");
      case (name)
        "smoke": smoke();
        "random_mixed": random_mixed(size);
        "dma_coherence": dma_coherence(size);
        "c2c_latency": c2c_latency();
        "snoop_filter": snoop_filter();
        "throughput": throughput(size);
        "tts_lock": tts_lock(size);
        "corner_upgrade_race": corner_upgrade_race();
        "corner_third_probe": corner_third_probe();
        "corner_wb_cross_read": corner_wb_cross_read();
        "corner_notice_cross_probe": corner_notice_cross_probe();
        "corner_power_down": corner_power_down();
        "mem_error": mem_error();
        default: begin
          bit found;
          run_named(name, size, found);
          if (!found) env.fail($sformatf("no test named '%s'", name));
        end
      endcase
      print_cover(name);
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
