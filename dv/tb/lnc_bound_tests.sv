// Directed tests of the reissue bound, one cause of an escalated nack each
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_bound_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_system_tests_pkg::*;
  import lnc_home_tests_pkg::*;

  class lnc_bound_tests extends lnc_home_tests;
    // Requests that met a nack after their first escalated send
    int unsigned escalated_nacked;

    function new(lnc_cluster_env env);
      super.new(env);
      escalated_nacked = 0;
    endfunction

    // Cores at the Interface document's limits: a response taken 32 cycles
    // after its valid and a recall answered 64 cycles after its valid
    function void slow_cores();
      for (int n = 0; n < int'(nodes); n++) begin
        env.cores[n].rsp_ready = new(0, 31);
        env.cores[n].rcl_ready = new(0, 40);
        env.cores[n].set_answer_delay(23, 23);
      end
    endfunction

    function void prompt_cores();
      for (int n = 0; n < int'(nodes); n++) begin
        env.cores[n].rsp_ready = new(100);
        env.cores[n].rcl_ready = new(100);
        env.cores[n].set_answer_delay(1, 6);
      end
    endfunction

    // Memories at the limits too: reads and writes of up to 256 cycles
    function void slow_memories();
      for (int h = 0; h < int'(cfg.num_homes); h++) begin
        env.memories[h].read_latency  = 200;
        env.memories[h].write_latency = 180;
        env.memories[h].extra_latency = 0;
      end
    endfunction

    function void prompt_memories();
      for (int h = 0; h < int'(cfg.num_homes); h++) begin
        env.memories[h].read_latency  = 20;
        env.memories[h].write_latency = 4;
        env.memories[h].extra_latency = 0;
      end
    endfunction

    function int node(int index);
      return index % int'(nodes);
    endfunction

    // The ring monitor holds every request to the bound. This only records
    // that the test reached the cause it is about, a nack of an escalated send.
    function void note_escalated_nacks(int stop);
      if (lnc_ring_stats::most_escalated_nacks[stop] != 0) escalated_nacked++;
      lnc_ring_stats::most_escalated_nacks[stop] = 0;
    endfunction

    function void report(string test, bit nacks_expected = 1'b1);
      $display(
          "%s: %0d escalated probes, %0d requests nacked while escalated, most reissues %0d, bound %0d",
          test, escalated_total(), escalated_nacked, lnc_ring_stats::most_reissues_total,
          lnc_ring_stats::reissue_bound);
      require(escalated_total() != 0, "no request was escalated");
      if (nacks_expected) require(escalated_nacked != 0, "no escalated request was nacked");
    endfunction

    // A write miss acked by the home just ahead of another node's store.
    // The home's reply waits for a slow memory and the new owner's core
    // takes its fill as late as it may, so the second store escalates into
    // the transfer and is nacked by the home and then by the new owner.
    task bound_transfer_slow_memory_and_core();
      env.set_retry_limit(1);
      slow_memories();
      slow_cores();
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      for (int trial = 0; trial < 12; trial++) begin
        addr_t addr;
        lnc_core_op first;
        lnc_core_op second;
        int owner;
        int requester;
        owner = node(trial);
        requester = node(trial + 3);
        if (requester == owner) requester = node(owner + 1);
        addr = fresh(trial % 2, (trial / 2) % 2);
        lnc_ring_stats::most_escalated_nacks[requester] = 0;
        first = make_op(OpStore, addr, 8, 64'h0b10_0000 + 64'(trial));
        second = make_op(OpStore, addr + 40'd8, 8, 64'h0b11_0000 + 64'(trial));
        pair(owner, first, requester, second, 3 * (trial % 4) + 6);
        note_escalated_nacks(requester);
      end
      lnc_ring_stats::measuring = 1'b0;
      report("bound_transfer_slow_memory_and_core");
      prompt_cores();
      prompt_memories();
      env.set_retry_limit(cfg.retry_limit_reset);
    endtask

    // One owner holds several lines modified in its L1 and answers recalls
    // slowly, so owner replies park until every reply place is taken. A
    // store to one more of its lines is then nacked for room until it
    // escalates and takes the escalated reply place.
    task bound_reply_places_full();
      int owner;
      owner = node(2);
      env.set_retry_limit(1);
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      for (int trial = 0; trial < 4; trial++) begin
        addr_t lines[$];
        lnc_core_op ops[$];
        int last;
        for (int i = 0; i < 8; i++) begin
          lines.push_back(fresh(i % 2, (i / 2) % 2));
          store(owner, lines[i], 64'h0b20_0000 + 64'(8 * trial + i));
        end
        slow_recalls(owner, 150);
        for (int i = 0; i < 7; i++) begin
          lnc_core_op op;
          int requester;
          requester = node(owner + 1 + i % (nodes - 1));
          op = make_op(i % 2 == 0 ? OpStore : OpLoad, lines[i], 8, 64'h0b21_0000 + 64'(i));
          env.cores[requester].push(op);
          ops.push_back(op);
        end
        env.cycles(4 * loop_cycles());
        last = node(owner + 1 + trial % (nodes - 1));
        lnc_ring_stats::most_escalated_nacks[last] = 0;
        ops.push_back(make_op(OpStore, lines[7], 8, 64'h0b22_0000 + 64'(trial)));
        env.cores[last].push(ops[ops.size()-1]);
        wait_all(ops);
        fast_recalls(owner);
        note_escalated_nacks(last);
      end
      lnc_ring_stats::measuring = 1'b0;
      $display("bound_reply_places_full: node %0d wrote %0d nacks", owner,
               lnc_ring_stats::nacks_written[owner]);
      require(lnc_ring_stats::nacks_written[owner] != 0, "the owner nacked nothing");
      report("bound_reply_places_full");
      env.set_retry_limit(cfg.retry_limit_reset);
    endtask

    // A node flushes an E line while every stop upstream of it fills the
    // probe slots of the line's parity with misses, so its EvictNotice
    // waits for a free slot. A store from a node downstream meets the
    // notice's window and the home's dirty bit, and escalates.
    task bound_notice_behind_upstream_traffic();
      int owner;
      int requester;
      longint longest_wait;
      int unsigned crossed;
      owner = node(5);
      requester = node(7);
      longest_wait = 0;
      crossed = 0;
      if (requester == owner) requester = node(owner + 1);
      env.set_retry_limit(1);
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      for (int trial = 0; trial < 8; trial++) begin
        addr_t addr;
        int parity;
        lnc_core_op op;
        lnc_core_op flush;
        lnc_core_op write;
        lnc_core_op traffic[$];
        longint notices_before;
        longint escalated_before;
        longint notice_wait;
        parity = trial % 2;
        addr   = fresh(trial / 2 % 2, parity);
        load(owner, addr, op);
        run_op(owner, make_op(OpEvict, addr));
        for (int n = 0; n < int'(nodes); n++) begin
          if (n == owner || n == requester) continue;
          for (int i = 0; i < 12; i++) begin
            lnc_core_op miss;
            miss = make_op(OpLoad, bulk_parity(parity));
            env.cores[n].push(miss);
            traffic.push_back(miss);
          end
        end
        env.cycles(loop_cycles());
        lnc_ring_stats::most_escalated_nacks[requester] = 0;
        flush = make_op(OpFlush, addr);
        write = make_op(OpStore, addr, 8, 64'h0b30_0000 + 64'(trial));
        notices_before = lnc_ring_stats::notices[owner];
        escalated_before = lnc_ring_stats::escalated[requester];
        notice_wait = 0;
        fork
          pair(owner, flush, requester, write, trial % 3);
          begin
            while (!flush.done) env.cycles(1);
            while (lnc_ring_stats::notices[owner] == notices_before) begin
              env.cycles(1);
              notice_wait++;
            end
          end
        join
        if (lnc_ring_stats::escalated[requester] != escalated_before &&
            write.accepted <= flush.finished + notice_wait)
          crossed++;
        if (notice_wait > longest_wait) longest_wait = notice_wait;
        $display(
            "bound_notice_behind_upstream_traffic: the notice waited %0d cycles after the flush, the store took %0d cycles%s",
            notice_wait, write.finished - write.accepted,
            lnc_ring_stats::escalated[requester] != escalated_before ? " and escalated" : "");
        wait_all(traffic);
        note_escalated_nacks(requester);
      end
      lnc_ring_stats::measuring = 1'b0;
      $display("bound_notice_behind_upstream_traffic: %0d notices from node %0d",
               lnc_ring_stats::notices[owner], owner);
      $display(
          "bound_notice_behind_upstream_traffic: longest wait of a notice %0d cycles, %0d stores sent before the notice escalated",
          longest_wait, crossed);
      require(lnc_ring_stats::notices[owner] != 0, "the owner sent no notice");
      // The owner's replies ride block slots and never queue behind its
      // notice, so the store need not be nacked once escalated. It must
      // have been sent before the notice and then escalated.
      require(crossed != 0, "no store was sent before the notice and then escalated");
      report("bound_notice_behind_upstream_traffic", 1'b0);
      env.set_retry_limit(cfg.retry_limit_reset);
    endtask

    // Lines of the bulk region of one parity, for traffic
    function addr_t bulk_parity(int parity);
      return fresh_in(7, next_fresh[1] % 2, parity);
    endfunction

    // Every node reads the lock line, then every node stores to it, each a
    // little after the one before, as at the release of a Test&Test&Set
    // lock. The Upgrades of the sharers nack each other and the escalated
    // store of whichever escalates first.
    task bound_staggered_upgrades();
      env.set_retry_limit(1);
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      for (int trial = 0; trial < 32; trial++) begin
        addr_t addr;
        lnc_core_op ops[$];
        addr = fresh(trial % 2, (trial / 2) % 2);
        for (int n = 0; n < int'(nodes); n++) begin
          lnc_core_op op;
          load(n, addr, op);
        end
        for (int n = 0; n < int'(nodes); n++) lnc_ring_stats::most_escalated_nacks[n] = 0;
        for (int n = 0; n < int'(nodes); n++) begin
          lnc_core_op op;
          op = make_op(OpStore, addr + 40'(8 * (n % 8)), 8, 64'h0b40_0000 + 64'(16 * trial + n));
          env.cores[node(n+trial)].push(op);
          ops.push_back(op);
          env.cycles(1 + 3 * (trial % 8) + trial / 8);
        end
        wait_all(ops);
        for (int n = 0; n < int'(nodes); n++) note_escalated_nacks(n);
      end
      lnc_ring_stats::measuring = 1'b0;
      report("bound_staggered_upgrades");
      env.set_retry_limit(cfg.retry_limit_reset);
    endtask

    // One core spins on LR of a line that it owns, reopening its reservation
    // window, while another core stores to the line. The store escalates,
    // and its escalated probe breaks the reservation.
    task bound_lr_spin();
      int spinner;
      int writer;
      int unsigned writes_escalated;
      spinner = node(1);
      writes_escalated = 0;
      writer = node(6);
      if (writer == spinner) writer = node(spinner + 1);
      env.write_reg(lnc_reg_map::Config, 32'd1 | (32'd255 << 8) | 32'h1_0000);
      env.set_bounds(1, cfg.fill_timeout_reset);
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      for (int trial = 0; trial < 6; trial++) begin
        addr_t addr;
        lnc_core_op write;
        bit spinning;
        int unsigned spins;
        longint escalated_before;
        addr = fresh(trial % 2, (trial / 2) % 2);
        store(spinner, addr, 64'h0b50_0000 + 64'(trial));
        lnc_ring_stats::most_escalated_nacks[writer] = 0;
        escalated_before = lnc_ring_stats::escalated[writer];
        spinning = 1'b1;
        spins = 0;
        write = make_op(OpStore, addr + 40'd8, 8, 64'h0b51_0000 + 64'(trial));
        fork
          while (spinning) begin
            lnc_core_op lr;
            lr = make_op(OpLoadReserved, addr);
            run_op(spinner, lr);
            if (refused(lr, "bound_lr_spin")) spinning = 1'b0;
            spins++;
            env.cycles(2);
          end
          begin
            env.cycles(20 + 3 * trial);
            run_op(writer, write);
            env.cycles(2 * loop_cycles());
            spinning = 1'b0;
          end
        join
        $display("bound_lr_spin: %0d LRs while core%0d's store waited %0d cycles", spins, writer,
                 write.finished - write.accepted);
        if (lnc_ring_stats::escalated[writer] != escalated_before) writes_escalated++;
        note_escalated_nacks(writer);
      end
      lnc_ring_stats::measuring = 1'b0;
      // A reservation window never nacks an escalated probe, so the store
      // needs no escalated nack here, only its escalation
      report("bound_lr_spin", 1'b0);
      require(writes_escalated == 6, "a store took the line without escalating");
      env.write_reg(lnc_reg_map::Config,
                    32'(cfg.retry_limit_reset) | (32'(cfg.resv_window_reset) << 8) | 32'h1_0000);
      env.set_bounds(cfg.retry_limit_reset, cfg.fill_timeout_reset);
    endtask

    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "bound_transfer_slow_memory_and_core": bound_transfer_slow_memory_and_core();
        "bound_reply_places_full": bound_reply_places_full();
        "bound_notice_behind_upstream_traffic": bound_notice_behind_upstream_traffic();
        "bound_staggered_upgrades": bound_staggered_upgrades();
        "bound_lr_spin": bound_lr_spin();
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
