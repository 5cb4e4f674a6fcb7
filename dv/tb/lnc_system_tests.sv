// Atomics, power-down and reset tests of the cluster
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_system_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;
  import lnc_axi_mem_model_pkg::*;
  import lnc_dma_master_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_workloads_pkg::*;
  import lnc_directed_pkg::*;
  import lnc_notice_tests_pkg::*;
  import lnc_progress_tests_pkg::*;
  import lnc_fault_sweeps_pkg::*;
  import lnc_same_line_tests_pkg::*;

  class lnc_system_tests extends lnc_same_line_tests;

    function new(lnc_cluster_env env);
      super.new(env);
    endfunction

    function lnc_core_op amo(amo_op_e kind, addr_t addr, logic [63:0] operand,
                             int unsigned size = 8);
      lnc_core_op op;
      op = make_op(OpAmo, addr, size, operand);
      op.amo = kind;
      return op;
    endfunction

    function lnc_core_op raw_op(core_op_kind_e kind, addr_t addr, int unsigned size,
                                logic [63:0] data = '0);
      lnc_core_op op;
      op = new(kind, addr, size, data);
      return op;
    endfunction

    // Atomics come back with an error only where the specification says so
    function bit refused(lnc_core_op op, string test);
      if (op.error) env.fail($sformatf("%s: %s answered with an error", test, op.describe()));
      return op.error;
    endfunction

    // Every core adds one to a counter; the old values must be exactly 0 to
    // the number of adds less one, each returned once
    task amo_add_counter(int unsigned per_core);
      addr_t counter;
      addr_t narrow;
      addr_t mixed_word;
      lnc_core_op ops[$];
      bit seen[int unsigned];
      lnc_core_op op;
      counter = fresh(0, 0);
      narrow = fresh(1, 1);
      mixed_word = fresh(0, 1) + 40'd16;
      store(0, counter, 64'h0);
      store(0, narrow, 64'h0);
      for (int unsigned i = 0; i < per_core; i++) begin
        for (int n = 0; n < int'(nodes); n++) begin
          ops.push_back(amo(AmoAdd, counter, 64'd1));
          env.cores[n].push(ops[ops.size()-1]);
          // A 32-bit add beside it, with a carry the upper word must not see
          ops.push_back(amo(AmoAdd, narrow + 40'd4, 64'h8000_0000, 4));
          env.cores[n].push(ops[ops.size()-1]);
        end
      end
      wait_all(ops);
      foreach (ops[i]) begin
        if (refused(ops[i], "amo_add_counter")) return;
        if (ops[i].size != 8) continue;
        if (ops[i].result >= 64'(per_core * nodes) || seen.exists(int'(ops[i].result)))
          env.fail($sformatf("amo_add_counter: AMOADD returned old value %0d", ops[i].result));
        else seen[int'(ops[i].result)] = 1'b1;
      end
      expect_value(5, counter, 64'(per_core * nodes), "amo_add_counter");
      load(5, narrow, op);
      if (op.result != ((per_core * nodes) % 2 == 1 ? 64'h8000_0000_0000_0000 : 64'h0))
        env.fail($sformatf("amo_add_counter: 32-bit counter reads %0h", op.result));

      // Every other operation on one word from four cores at a time; the
      // reference model places each and checks its old value
      for (int i = 0; i < 12; i++) begin
        ops.delete();
        for (int n = (i % 2) * 4; n < (i % 2) * 4 + 4 && n < int'(nodes); n++) begin
          amo_op_e kinds[9] = '{
              AmoAdd,
              AmoSwap,
              AmoXor,
              AmoOr,
              AmoAnd,
              AmoMin,
              AmoMax,
              AmoMinu,
              AmoMaxu
          };
          lnc_core_op mixed;
          mixed = amo(kinds[(i*8+n)%9], mixed_word, {$urandom, $urandom}, (n % 2) ? 4 : 8);
          ops.push_back(mixed);
          env.cores[n].push(mixed);
        end
        wait_all(ops);
      end
    endtask

    // LR/SC increment loops on one line from every core
    task lr_sc_counter(int unsigned per_core);
      addr_t counter;
      int unsigned attempts[MaxNodes];
      counter = fresh(1, 1);
      store(0, counter, 64'h0);
      fork
        begin
          for (int n = 0; n < int'(nodes); n++) begin
            automatic int core = n;
            fork
              begin
                int unsigned done_count;
                done_count = 0;
                attempts[core] = 0;
                while (done_count < per_core && attempts[core] < 64 * per_core) begin
                  lnc_core_op lr;
                  lnc_core_op sc;
                  attempts[core]++;
                  lr = make_op(OpLoadReserved, counter);
                  run_op(core, lr);
                  if (lr.error) break;
                  sc = make_op(OpStoreConditional, counter, 8, lr.result + 1);
                  run_op(core, sc);
                  if (sc.error) break;
                  if (!sc.sc_fail) done_count++;
                end
                if (done_count < per_core)
                  env.fail($sformatf(
                           "lr_sc_counter: core%0d finished %0d of %0d increments in %0d attempts",
                           core,
                           done_count,
                           per_core,
                           attempts[core]
                           ));
              end
            join_none
          end
          wait fork;
        end
      join
      for (int n = 0; n < int'(nodes); n++)
        $display("lr_sc_counter: core%0d took %0d attempts", n, attempts[n]);
      expect_value(3, counter, 64'(per_core * nodes), "lr_sc_counter");
    endtask

    // An SC fails once another agent has written the line since the LR
    task sc_fail_intervening_store();
      for (int variant = 0; variant < 3; variant++) begin
        addr_t addr;
        lnc_core_op lr;
        lnc_core_op sc;
        addr = fresh(variant % 2, 0);
        store(2, addr, 64'h5c00);
        lr = make_op(OpLoadReserved, addr);
        run_op(2, lr);
        case (variant)
          0: store(5, addr + 40'd8, 64'h5c01);
          1: run_op(5, amo(AmoAdd, addr + 40'd8, 64'd1));
          default: dma_write(addr, 1'b0, 1'b1);
        endcase
        sc = make_op(OpStoreConditional, addr, 8, lr.result + 1);
        run_op(2, sc);
        if (refused(sc, "sc_fail_intervening_store")) return;
        if (!sc.sc_fail)
          env.fail($sformatf("sc_fail_intervening_store: variant %0d SC succeeded", variant));
        cover_sc_fail++;
      end
    endtask

    // The reservation window nacks others only for its length; after it
    // another core's store goes through and the SC must fail
    task resv_window_expires();
      addr_t addr;
      lnc_core_op lr;
      lnc_core_op sc;
      lnc_core_op other;
      longint window;
      window = cfg.resv_window_reset;
      addr   = fresh(0, 1);
      store(2, addr, 64'h7700);
      lr = make_op(OpLoadReserved, addr);
      run_op(2, lr);
      env.cycles(4 * window);
      other = make_op(OpStore, addr, 8, 64'h7701);
      run_op(6, other);
      sc = make_op(OpStoreConditional, addr, 8, 64'h7702);
      run_op(2, sc);
      if (refused(sc, "resv_window_expires")) return;
      if (!sc.sc_fail)
        env.fail("resv_window_expires: SC succeeded after another core stored past the window");
      expect_value(4, addr, 64'h7701, "resv_window_expires");

      // Inside the window the other store waits; whatever the SC does, the
      // store completes and the reference model orders both
      for (int delay = 0; delay < 3 * window; delay += 8) begin
        addr = fresh(1, delay / 8 % 2);
        lr   = make_op(OpLoadReserved, addr);
        run_op(2, lr);
        other = make_op(OpStore, addr, 8, 64'h7800 + 64'(delay));
        sc = make_op(OpStoreConditional, addr, 8, 64'h7900 + 64'(delay));
        env.cores[6].push(other);
        env.cycles(delay);
        env.cores[2].push(sc);
        while (!other.done || !sc.done) env.cycles(1);
        if (refused(sc, "resv_window_expires")) return;
        note(sc);
      end
    endtask

    // An AMO to a line another node holds M, and AMOs beside DMA writes
    task amo_modified_and_dma();
      addr_t addr;
      lnc_core_op op;
      lnc_core_op ops[$];
      for (int owner = 0; owner < int'(nodes); owner += 3) begin
        int other;
        other = (owner + 5) % nodes;
        addr  = fresh(owner % 2, 0);
        store(owner, addr, 64'h4400 + 64'(owner));
        op = amo(AmoAdd, addr, 64'd3);
        run_op(other, op);
        if (refused(op, "amo_modified_and_dma")) return;
        if (op.result != 64'h4400 + 64'(owner))
          env.fail($sformatf(
                   "amo_modified_and_dma: AMO old value %0h, core%0d stored %0h",
                   op.result,
                   owner,
                   64'h4400 + 64'(owner)
                   ));
        expect_value(owner, addr, 64'h4403 + 64'(owner), "amo_modified_and_dma");
      end
      addr = fresh(1, 0);
      store(1, addr, 64'h0);
      fork
        for (int i = 0; i < 12; i++) begin
          dma_write(addr, i % 3 == 0, 1'b0);
          env.cycles(pick(5, 40));
        end
        for (int i = 0; i < 6; i++) begin
          for (int n = 0; n < 4; n++) begin
            ops.push_back(amo(i % 2 ? AmoAdd : AmoSwap, addr + addr_t'(8 * n), 64'(i + 1)));
            env.cores[n].push(ops[ops.size()-1]);
          end
          env.cycles(pick(10, 30));
        end
      join
      wait_all(ops);
      while (env.dma.pending() != 0) env.cycles(1);
    endtask

    // An escalated probe is never nacked for a reservation. One node holds a
    // line under LR with the longest window, another node's store is nacked
    // by the window and escalates after one nack. Its escalated probe takes
    // the line, so the store completes before the window could have ended,
    // and the LR node's SC then fails and writes nothing.
    task amo_escalated_probe_breaks_reservation();
      int unsigned window;
      int unsigned retry_limit;
      int holders[2] = '{2, 5};
      int requesters[2] = '{6, 1};
      int unsigned escalations;
      // RESV_WINDOW at the top of its eight bits, and escalation after one nack
      window = 255;
      retry_limit = 1;
      env.write_reg(lnc_reg_map::Config, 32'(retry_limit) | (32'(window) << 8) | 32'h1_0000);
      env.set_bounds(retry_limit, cfg.fill_timeout_reset);
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      escalations = 0;
      for (int pair = 0; pair < 2; pair++) begin
        int holder;
        int other;
        addr_t addr;
        logic [63:0] kept;
        logic [63:0] stored;
        longint escalated_before;
        longint window_end;
        logic [31:0] window_nacks;
        logic [31:0] sc_failures;
        lnc_core_op lr;
        lnc_core_op write;
        lnc_core_op sc;
        holder = holders[pair] % int'(nodes);
        other  = requesters[pair] % int'(nodes);
        addr   = fresh(pair, pair);
        kept   = 64'h3300_0000 + 64'(pair);
        stored = 64'h3400_0000 + 64'(pair);
        store(holder, addr, kept);
        env.cycles(100);
        escalated_before = lnc_ring_stats::escalated[other];
        env.clear_counters();

        lr = make_op(OpLoadReserved, addr);
        run_op(holder, lr);
        if (refused(lr, "amo_escalated_probe_breaks_reservation")) return;
        write = make_op(OpStore, addr + 40'd8, 8, stored);
        run_op(other, write);
        sc = make_op(OpStoreConditional, addr, 8, lr.result + 1);
        run_op(holder, sc);
        if (refused(sc, "amo_escalated_probe_breaks_reservation")) return;
        env.freeze_counters();
        env.read_reg('h300 + 16 * holder + 12, window_nacks);
        env.read_reg('h300 + 16 * holder + 8, sc_failures);

        // The window opens when the LR is performed, at or after its request
        // handshake, so a store that waited for the window to close could
        // not complete before window_end
        window_end = lr.accepted + longint'(window);
        $display(
            "amo_escalated_probe_breaks_reservation: core%0d LR accepted at %0d, core%0d store accepted at %0d and done at %0d, window ends at %0d or later; %0d window nacks",
            holder, lr.accepted, other, write.accepted, write.finished, window_end, window_nacks);
        if (lnc_ring_stats::escalated[other] != escalated_before) escalations++;
        require(window_nacks >= 1, "the store was never nacked by the reservation window");
        if (window_nacks > retry_limit)
          env.fail($sformatf(
                   "amo_escalated_probe_breaks_reservation: %0d window nacks, but only %0d probe may go out unescalated",
                   window_nacks,
                   retry_limit
                   ));
        if (write.finished >= window_end)
          env.fail($sformatf(
                   "amo_escalated_probe_breaks_reservation: the escalated store completed at cycle %0d, not before the window's end at %0d",
                   write.finished,
                   window_end
                   ));
        if (!sc.sc_fail)
          env.fail(
              "amo_escalated_probe_breaks_reservation: the SC succeeded after the line was taken");
        if (sc_failures != 1)
          env.fail($sformatf(
                   "amo_escalated_probe_breaks_reservation: NODE_SC_FAILURES of node %0d reads %0d",
                   holder,
                   sc_failures
                   ));
        expect_value((other + 1) % nodes, addr, kept, "amo_escalated_probe_breaks_reservation");
        expect_value((other + 1) % nodes, addr + 40'd8, stored,
                     "amo_escalated_probe_breaks_reservation");
      end
      lnc_ring_stats::measuring = 1'b0;
      env.write_reg(lnc_reg_map::CounterControl, 32'h1);
      env.set_retry_limit(cfg.retry_limit_reset);
      require(escalations == 2, "a store took the line without an escalated probe");
    endtask

    // Misaligned and out-of-range atomics end in Error and change nothing
    task amo_errors();
      addr_t addr;
      addr_t outside;
      lnc_core_op op;
      lnc_core_op bad[$];
      addr = fresh(0, 0);
      store(3, addr, 64'h1234_5678_9abc_def0);
      outside = addr_t'(64'(1) << cfg.mem_bytes_log2) + 40'h40;
      bad.push_back(raw_op(OpAmo, addr + 40'd4, 8, 64'd1));
      bad.push_back(raw_op(OpAmo, addr + 40'd2, 4, 64'd1));
      bad.push_back(raw_op(OpLoadReserved, addr + 40'd4, 8));
      bad.push_back(raw_op(OpStoreConditional, addr + 40'd12, 8, 64'd1));
      bad.push_back(raw_op(OpAmo, outside, 8, 64'd1));
      bad.push_back(raw_op(OpLoadReserved, outside, 8));
      bad.push_back(raw_op(OpAmo, state_region_base(cfg) + 40'h80, 8, 64'd1));
      bad.push_back(raw_op(OpStoreConditional, state_region_base(cfg), 4, 64'd1));
      foreach (bad[i]) begin
        run_op(i % nodes, bad[i]);
        note(bad[i]);
        if (!bad[i].error)
          env.fail($sformatf("amo_errors: %s did not end in Error", bad[i].describe()));
      end
      expect_value(6, addr, 64'h1234_5678_9abc_def0, "amo_errors");
      op = amo(AmoAdd, addr, 64'd1);
      run_op(1, op);
      void'(refused(op, "amo_errors"));
    endtask

    // A cluster reset with AMOs in flight; afterwards the counter starts
    // from what memory held, and new AMOs are exact again
    task amo_reset_in_flight();
      addr_t counter;
      lnc_core_op op;
      lnc_core_op ops[$];
      logic [63:0] base;
      counter = fresh(0, 1);
      store(0, counter, 64'h0);
      for (int n = 0; n < int'(nodes); n++) begin
        for (int i = 0; i < 20; i++) env.cores[n].push(amo(AmoAdd, counter, 64'd1));
        env.cores[n].push(make_op(OpStore, fresh(n % 2, 0), 8, 64'(n)));
      end
      env.cycles(120);
      env.reset_cluster(8);
      env.wait_init(8);
      env.enable_error_irq(1'b1);
      load(2, counter, op);
      base = op.result;
      if (base != take_word(
              env.memories[line_home(cfg, line_of(counter))].peek_line(line_of(counter)), 0, 8
          ))
        env.fail("amo_reset_in_flight: the counter after reset differs from memory");
      for (int n = 0; n < int'(nodes); n++) begin
        for (int i = 0; i < 4; i++) begin
          ops.push_back(amo(AmoAdd, counter, 64'd1));
          env.cores[n].push(ops[ops.size()-1]);
        end
      end
      wait_all(ops);
      foreach (ops[i]) if (refused(ops[i], "amo_reset_in_flight")) return;
      expect_value(5, counter, base + 64'(4 * nodes), "amo_reset_in_flight");
    endtask

    // Power-down of several nodes, one after another and overlapping, under
    // random traffic. Requests queued for a node that is off wait at its
    // port and are taken from the first cycle after it wakes.
    task power_down_and_wake(int unsigned mask);
      env.write_reg(lnc_reg_map::PowerRequest, 32'(mask));
      for (int n = 0; n < int'(nodes); n++) if (mask[n]) wait_power(n, 1'b1, 3000);
      env.write_reg(lnc_reg_map::PowerRequest, 32'h0);
      for (int n = 0; n < int'(nodes); n++) if (mask[n]) wait_power(n, 1'b0, 3000);
    endtask

    task power_sequence(int unsigned per_core);
      lnc_core_op ops[$];
      for (int n = 0; n < int'(nodes); n++) begin
        for (int unsigned i = 0; i < per_core; i++) begin
          ops.push_back(random_op(n, env.plan.shared_base, env.plan.shared_span, 40, 1'b0));
          env.cores[n].push(ops[ops.size()-1]);
        end
      end
      env.cycles(200);
      power_down_and_wake(32'h02);
      power_down_and_wake(32'h08);
      power_down_and_wake(32'h20);
      env.write_reg(lnc_reg_map::PowerRequest, 32'h04);
      env.cycles(pick(20, 200));
      env.write_reg(lnc_reg_map::PowerRequest, 32'h44);
      wait_power(2, 1'b1, 3000);
      wait_power(6, 1'b1, 3000);
      env.write_reg(lnc_reg_map::PowerRequest, 32'h40);
      wait_power(2, 1'b0, 3000);
      env.write_reg(lnc_reg_map::PowerRequest, 32'h0);
      wait_power(6, 1'b0, 3000);
      wait_all(ops);
    endtask

    // Power down the node that holds the escalation grant
    task power_down_grant_holder();
      addr_t hot;
      int holder;
      longint escalated_before[MaxNodes];
      env.set_retry_limit(1);
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      hot = fresh(0, 1);
      holder = -1;
      fork
        contend(hot, 16, nodes, 1'b0);
        begin
          for (int n = 0; n < int'(nodes); n++) escalated_before[n] = lnc_ring_stats::escalated[n];
          while (holder < 0 && env.ref_model.cycle < 400000) begin
            env.cycles(3);
            for (int n = 0; n < int'(nodes) && holder < 0; n++)
            if (lnc_ring_stats::escalated[n] != escalated_before[n]) holder = n;
          end
          if (holder >= 0) begin
            $display("power_down_grant_holder: node %0d sent an escalated probe; powering it down",
                     holder);
            power_down_and_wake(32'(1) << holder);
          end
        end
      join
      lnc_ring_stats::measuring = 1'b0;
      env.set_retry_limit(cfg.retry_limit_reset);
      require(holder >= 0, "no node was escalated");
    endtask

    // M5: a draining node whose write-backs are still going round
    task model_drain_with_circulating_writeback();
      addr_t lines[$];
      lnc_core_op ops[$];
      for (int i = 0; i < 16; i++) begin
        lines.push_back(fresh(i % 2, (i / 2) % 2));
        store(4, lines[i], 64'h0e50_0000 + 64'(i));
      end
      for (int i = 0; i < 24; i++) begin
        for (int n = 0; n < 4; n++) begin
          ops.push_back(make_op(OpLoad, bulk(i % 2)));
          env.cores[n].push(ops[ops.size()-1]);
        end
      end
      env.write_reg(lnc_reg_map::PowerRequest, 32'h10);
      foreach (lines[i]) begin
        ops.push_back(make_op(OpLoad, lines[i]));
        env.cores[5+i%3].push(ops[ops.size()-1]);
      end
      wait_power(4, 1'b1, 3000);
      wait_all(ops);
      foreach (lines[i])
        expect_value(7, lines[i], 64'h0e50_0000 + 64'(i), "model_drain_with_circulating_writeback");
      env.write_reg(lnc_reg_map::PowerRequest, 32'h0);
      wait_power(4, 1'b0, 3000);
      foreach (lines[i])
        expect_value(4, lines[i], 64'h0e50_0000 + 64'(i), "model_drain_with_circulating_writeback");

      // Home 0's writes held while node 4 drains, so its write-backs come
      // round again and the readers probe the lines between two passes
      begin
        addr_t held[$];
        addr_t fillers[$];
        int owners[$];
        lnc_core_op reads[$];
        lnc_ring_stats::clear();
        lnc_ring_stats::measuring = 1'b1;
        for (int i = 0; i < 8; i++) begin
          held.push_back(fresh(0, i % 2));
          store(4, held[i], 64'h0e51_0000 + 64'(i));
        end
        own_fillers(0, 4, HeldFillers, fillers, owners);
        hold_writes(0);
        flush_fillers(0, fillers, owners);
        env.cycles(2 * loop_cycles());
        env.write_reg(lnc_reg_map::PowerRequest, 32'h10);
        env.cycles(loop_cycles());
        foreach (held[i]) begin
          reads.push_back(make_op(OpLoad, held[i]));
          env.cores[5+i%3].push(reads[i]);
        end
        // A second wave once the first reads and the drain's write-backs
        // have left node 4, while their blocks still go round
        env.cycles(2 * loop_cycles());
        foreach (held[i]) begin
          reads.push_back(make_op(OpLoad, held[i]));
          env.cores[1+i%3].push(reads[held.size()+i]);
        end
        env.cycles(DrainLoops * loop_cycles());
        release_writes(0);
        wait_power(4, 1'b1, 3000);
        wait_all(reads);
        foreach (reads[i])
        if (reads[i].result != 64'h0e51_0000 + 64'(i % held.size()))
          env.fail($sformatf(
                   "model_drain_with_circulating_writeback: read %0d of 0x%010h returned %0h, expected %0h",
                   i,
                   held[i%held.size()],
                   reads[i].result,
                   64'h0e51_0000 + 64'(i % held.size())
                   ));
        lnc_ring_stats::measuring = 1'b0;
        check_answered("model_drain_with_circulating_writeback");
        env.write_reg(lnc_reg_map::PowerRequest, 32'h0);
        wait_power(4, 1'b0, 3000);
        foreach (held[i])
        expect_value(4, held[i], 64'h0e51_0000 + 64'(i), "model_drain_with_circulating_writeback");
      end
    endtask

    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "amo_add_counter": amo_add_counter(size);
        "lr_sc_counter": lr_sc_counter(size);
        "sc_fail_intervening_store": sc_fail_intervening_store();
        "resv_window_expires": resv_window_expires();
        "amo_modified_and_dma": amo_modified_and_dma();
        "amo_errors": amo_errors();
        "amo_escalated_probe_breaks_reservation": amo_escalated_probe_breaks_reservation();
        "amo_reset_in_flight": amo_reset_in_flight();
        "power_sequence": power_sequence(size);
        "power_down_grant_holder": power_down_grant_holder();
        "model_drain_with_circulating_writeback": model_drain_with_circulating_writeback();
        "dir_b3_notice_starved": lnc_notice_tests::dir_b3_notice_starved(this);
        "progress_notice_stream": lnc_progress_tests::progress_notice_stream(this, 1'b0);
        "progress_notice_rest": lnc_progress_tests::progress_notice_stream(this, 1'b1);
        "progress_dma_held": lnc_progress_tests::progress_dma_held(this);
        "dir_c1_dma_write_during_local_grant":
        lnc_fault_sweeps::dir_c1_dma_write_during_local_grant(this);
        "dir_c2_state_entry_read_error": lnc_fault_sweeps::dir_c2_state_entry_read_error(this);
        "dir_c3_owner_data_after_fill_timeout":
        lnc_fault_sweeps::dir_c3_owner_data_after_fill_timeout(this);
        "dir_c4_probe_meets_power_down_flush":
        lnc_fault_sweeps::dir_c4_probe_meets_power_down_flush(this);
        "dir_c5_late_blocks_for_bypassed_stop":
        lnc_fault_sweeps::dir_c5_late_blocks_for_bypassed_stop(this);
        "dir_c8_probe_after_fill_error": lnc_fault_sweeps::dir_c8_probe_after_fill_error(this);
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
