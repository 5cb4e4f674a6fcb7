// Forward-progress tests of the probe grant's turns: starving notices and held DMA operations
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_progress_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_dma_master_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_directed_pkg::*;
  import lnc_notice_tests_pkg::*;

  // Turns of the probe grant, seen at the ring master: the grant it holds
  // and the starvation bits on the link into it, which carry every stop's
  // request of the loop that the slot has just made
  class lnc_grant_turns;
    static bit measuring;
    static int unsigned loop;
    static longint cycle;

    // Limits in cycles, zero when unchecked
    static longint turn_limit;
    static longint wait_limit;

    // The grant now, and whether another stop has asked since it began
    static bit holding;
    static stop_id_t holder;
    static longint tenure_start;
    static bit contended;
    static longint contended_since;
    static bit tenure_late;

    // Requests of each stop: the last bit seen and the start of a wait
    static longint asked_at[NumStopIds];
    static longint waiting_since[NumStopIds];
    static bit wait_late[NumStopIds];

    // Figures while measuring
    static int unsigned turns[NumStopIds];
    static int unsigned contended_turns[NumStopIds];
    static longint longest_contended[NumStopIds];
    static longint longest_wait[NumStopIds];
    static int unsigned waits[NumStopIds];

    // Turns in which the holder sent notices in its reserved slots and
    // started no escalation, so that only its notices could end them
    static longint notices_at_start;
    static longint escalations_at_start;
    static int unsigned notice_turns[NumStopIds];
    static longint longest_notice_turn[NumStopIds];

    static function void clear();
      for (int s = 0; s < NumStopIds; s++) begin
        turns[s] = 0;
        contended_turns[s] = 0;
        longest_contended[s] = 0;
        longest_wait[s] = 0;
        waits[s] = 0;
        notice_turns[s] = 0;
        longest_notice_turn[s] = 0;
      end
    endfunction

    static function void restart();
      holding = 1'b0;
      for (int s = 0; s < NumStopIds; s++) begin
        asked_at[s] = -1;
        waiting_since[s] = -1;
        wait_late[s] = 1'b0;
      end
    endfunction

    static function void end_tenure();
      if (measuring && contended && cycle - contended_since > longest_contended[holder])
        longest_contended[holder] = cycle - contended_since;
      if (measuring && lnc_ring_stats::reserved_notices[holder] != notices_at_start &&
          lnc_ring_stats::escalations_started[holder] == escalations_at_start) begin
        notice_turns[holder]++;
        if (cycle - tenure_start > longest_notice_turn[holder])
          longest_notice_turn[holder] = cycle - tenure_start;
      end
      holding = 1'b0;
    endfunction

    static function void step(bit grant_valid, stop_id_t grant_stop, slot_hdr_t incoming);
      cycle++;

      // A new grant, or the end of one
      if (holding && (!grant_valid || grant_stop != holder)) end_tenure();
      if (grant_valid && !holding) begin
        holding = 1'b1;
        holder = grant_stop;
        tenure_start = cycle;
        contended = 1'b0;
        tenure_late = 1'b0;
        notices_at_start = lnc_ring_stats::reserved_notices[holder];
        escalations_at_start = lnc_ring_stats::escalations_started[holder];
        if (measuring) turns[holder]++;
        if (waiting_since[holder] >= 0) begin
          if (measuring) begin
            waits[holder]++;
            if (cycle - waiting_since[holder] > longest_wait[holder])
              longest_wait[holder] = cycle - waiting_since[holder];
          end
          waiting_since[holder] = -1;
        end
      end

      // Requests that reach the master
      if (incoming.ring_ready) begin
        for (int s = 0; s < NumStopIds; s++) begin
          if (!incoming.starving[s]) continue;
          asked_at[s] = cycle;
          if (holding && s == int'(holder)) continue;
          if (waiting_since[s] < 0) begin
            waiting_since[s] = cycle;
            wait_late[s] = 1'b0;
          end
          if (holding && !contended) begin
            contended = 1'b1;
            contended_since = cycle;
            if (measuring) contended_turns[holder]++;
          end
        end
      end

      // A stop that has not asked for two loops has stopped waiting
      for (int s = 0; s < NumStopIds; s++) begin
        if (waiting_since[s] >= 0 && cycle - asked_at[s] > longint'(2 * loop))
          waiting_since[s] = -1;
      end

      if (!measuring) return;
      if (turn_limit != 0 && holding && contended && !tenure_late &&
          cycle - contended_since > turn_limit) begin
        tenure_late = 1'b1;
        lnc_ring_stats::violation($sformatf(
                                  "grant turns: stop %0d has kept the probe grant %0d cycles since another stop asked, over one turn of %0d",
                                  holder,
                                  cycle - contended_since,
                                  turn_limit
                                  ));
      end
      for (int s = 0; s < NumStopIds; s++) begin
        if (wait_limit == 0 || waiting_since[s] < 0 || wait_late[s] ||
            cycle - waiting_since[s] <= wait_limit)
          continue;
        wait_late[s] = 1'b1;
        lnc_ring_stats::violation($sformatf(
                                  "grant turns: stop %0d has asked for the probe grant for %0d cycles without a turn, over the limit of %0d",
                                  s,
                                  cycle - waiting_since[s],
                                  wait_limit
                                  ));
      end
    endfunction
  endclass

  // Limits of one test, from the turns of the probe grant (Ring document)
  // and the escalated nacks E of the reissue bound (Ring protocol). The test
  // plan gives the arithmetic.
  class lnc_progress_limits;
    int unsigned loop;
    int unsigned retry_limit;
    int unsigned escalated;
    int unsigned askers;
    longint turn;
    longint grant_wait;
    longint before_held;

    function new(lnc_directed test);
      loop = test.loop_cycles();
      retry_limit = test.env.retry_limit;
      escalated = int'(lnc_ring_stats::reissue_bound) - int'(retry_limit) - 1;
      askers = test.cfg.num_nodes + (test.cfg.io_present ? 1 : 0);
      turn = longint'(2 * escalated + 8) * loop;
      grant_wait = 2 * loop + longint'(askers - 1) * turn;
      before_held = longint'(retry_limit) * ((retry_limit + 2) * loop + 3);
    endfunction

    // From a request's first nack to its ack, for a stop that may hold the
    // given number of requests
    function longint nacked_wait(int unsigned held);
      return before_held + 2 * loop + longint'(held) * askers * turn;
    endfunction

    // Escalations of one parity that a stop of the given number of slots
    // may start while one of its nacked requests waits
    function int unsigned passed_over(int unsigned slots);
      return slots - 1 + int'(before_held / (3 * loop)) + 1;
    endfunction

    // From a request's handshake to its response
    function longint request_wait(int unsigned held, int unsigned fill_timeout);
      return longint'(retry_limit + 1) * ((retry_limit + 2) * loop + 3) + 2 * loop +
          longint'(held) * askers * turn + fill_timeout + 1000;
    endfunction

    function void print(string test);
      $display(
          "%s: retry limit %0d, E %0d, one turn %0d cycles, a stop's wait for the grant %0d cycles",
          test, retry_limit, escalated, turn, grant_wait);
    endfunction
  endclass

  class lnc_progress_tests;
    // Shared with the processes that the tests fork
    static bit streaming;
    static bit one_parity;
    static int unsigned storing;
    static lnc_core_op miss_ops[$];
    static lnc_core_op store_ops[$];

    static function void arm(lnc_progress_limits limits, bit rest_check);
      lnc_grant_turns::clear();
      lnc_grant_turns::loop = limits.loop;
      lnc_grant_turns::turn_limit = limits.turn;
      lnc_grant_turns::wait_limit = limits.grant_wait;
      lnc_grant_turns::measuring = 1'b1;
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring  = 1'b1;
      lnc_ring_stats::rest_check = rest_check;
    endfunction

    static function void disarm();
      lnc_ring_stats::measuring   = 1'b0;
      lnc_ring_stats::rest_check  = 1'b0;
      lnc_grant_turns::measuring  = 1'b0;
      lnc_grant_turns::turn_limit = 0;
      lnc_grant_turns::wait_limit = 0;
      for (int s = 0; s < NumStopIds; s++) begin
        lnc_ring_stats::nacked_limit[s] = 0;
        lnc_ring_stats::passed_over_limit[s] = 0;
      end
    endfunction

    static function void print_turns(string test);
      for (int s = 0; s < NumStopIds; s++) begin
        if (!lnc_ring_stats::present[s] || lnc_ring_stats::is_home(stop_id_t'(s))) continue;
        $display(
            "%s: stop %0d had %0d turns, %0d with another stop asking (at most %0d cycles after it asked), waited at most %0d cycles for the grant, started %0d escalations, rested %0d times (%0d cycles with its bit up inside a rest), %0d nacked requests acked (longest %0d cycles from the first nack)",
            test, s, lnc_grant_turns::turns[s], lnc_grant_turns::contended_turns[s],
            lnc_grant_turns::longest_contended[s], lnc_grant_turns::longest_wait[s],
            lnc_ring_stats::escalations_started[s], lnc_ring_stats::rests[s],
            lnc_ring_stats::rest_breaks[s], lnc_ring_stats::nacked_served[s],
            lnc_ring_stats::longest_nacked[s]);
      end
    endfunction

    // Requests that end in their response within the bound
    static function void check_ops(lnc_directed test, string name, lnc_core_op ops[$],
                                   longint limit, string what);
      longint longest;
      int unsigned late;
      longest = 0;
      late = 0;
      foreach (ops[i]) begin
        longint took;
        if (ops[i].accepted < 0) continue;
        took = ops[i].finished - ops[i].accepted;
        if (took > longest) longest = took;
        if (took > limit) begin
          late++;
          if (late <= 4)
            test.env.fail($sformatf(
                          "%s: %s took %0d cycles, over the bound of %0d",
                          name,
                          ops[i].describe(),
                          took,
                          limit
                          ));
        end
      end
      $display("%s: %s took at most %0d cycles (bound %0d), %0d over it", name, what, longest,
               limit, late);
    endfunction

    // Lines of four L2 sets, one for each home and parity (only the even
    // parity with one_parity), with more lines in each than a set has ways.
    // The sets lie 64 sets away from those of the victim's E lines.
    static function addr_t pool_line(lnc_directed test, int unsigned home, int unsigned parity,
                                     int unsigned index);
      addr_t base;
      base = test.line_addr(test.env.plan.directed(5), 64);
      // Lines alternate between the homes in pairs
      return test.same_set(
          test.line_addr(base, 2 * home + (one_parity ? 0 : parity)), index % (test.cfg.l2_ways + 4)
      );
    endfunction

    // A core that reads the pool lines in turn misses on every load. The
    // nodes that do so share the lines, so they hold them S and drop them
    // silently.
    static task keep_missing(lnc_directed test, int node);
      int unsigned next;
      next = node;
      while (streaming) begin
        if (test.env.cores[node].pending_ops.size() < 4) begin
          lnc_core_op op;
          op = test.make_op(OpLoad, pool_line(test, (next / 2) % 2, next % 2, next / 4));
          test.env.cores[node].push(op);
          miss_ops.push_back(op);
          next++;
        end
        test.env.cycles(1);
      end
    endtask

    // The victim loads a line of one of its sets, which evicts an E line and
    // stages a notice, then a pool line of the same parity, which it gets S.
    // Each set has twice as many lines as ways and the loads take them in
    // turn, so every load misses, and a line that was evicted comes back E.
    // The loads are paced, and the pace changes every 64 of them, because
    // the free slots that reach the victim depend on the whole ring.
    static task victim_stream(lnc_directed test, int node, addr_t bases[], int unsigned loads,
                              ref lnc_core_op ops[$]);
      int unsigned ways;
      ways = test.cfg.l2_ways;
      for (int unsigned i = 0; i < loads; i++) begin
        lnc_core_op  op;
        int unsigned set_index;
        int unsigned way;
        int unsigned gap;
        set_index = i % bases.size();
        way = (ways + i / bases.size()) % (2 * ways);
        gap = 6 * (1 + (i / 64) % 4);
        op = test.make_op(OpLoad, test.same_set(bases[set_index], way));
        test.env.cores[node].push(op);
        ops.push_back(op);
        test.env.cycles(gap);
        op = test.make_op(OpLoad, pool_line(test, set_index % 2, (set_index / 2) % 2, way));
        test.env.cores[node].push(op);
        ops.push_back(op);
        test.env.cycles(gap);
      end
    endtask

    // Rounds of stores to one line by several nodes, one store per node at a
    // time, over lines of both homes and parities
    static task contend_rounds(lnc_directed test, int first, int count, int unsigned min_rounds,
                               ref int unsigned rounds);
      addr_t hot[4];
      for (int i = 0; i < 4; i++) hot[i] = test.fresh(i % 2, i / 2);
      rounds = 0;
      while (streaming || rounds < min_rounds) begin
        lnc_core_op ops[$];
        for (int n = first; n < first + count; n++) begin
          lnc_core_op op;
          op = test.make_op(OpStore, hot[rounds%4], 8, {32'(rounds), 32'(n)});
          test.env.cores[n].push(op);
          ops.push_back(op);
          store_ops.push_back(op);
        end
        test.wait_all(ops);
        rounds++;
      end
    endtask

    // A node streams evictions of E lines, so that its notices wait behind
    // its own misses and those of the nodes upstream of it, and with the
    // retry limit low they soon starve and ask for the probe grant. The node
    // then sends them in its reserved slots. Meanwhile other nodes store to
    // shared lines and escalate. A turn of the notice node must still end,
    // and every other stop that asks must be granted and served within the
    // limits of the test plan. With rest_check every stop must also keep
    // its bit down through the rest at the end of each turn.
    static task progress_notice_stream(lnc_directed test, bit rest_check);
      localparam int unsigned Victim = 3;
      localparam int unsigned Sets = 4;
      localparam int unsigned FirstContender = 5;
      localparam int unsigned Contenders = 3;
      localparam int unsigned MinRounds = 16;
      lnc_cluster_env env;
      lnc_progress_limits limits;
      addr_t bases[Sets];
      lnc_core_op ops[$];
      lnc_core_op stream_ops[$];
      int unsigned retry_limit;
      int unsigned loads;
      int unsigned rounds;
      int unsigned open_before[MaxNodes];
      longint start;
      longint contended_started;
      stop_id_t victim;
      string name;
      name = rest_check ? "progress_notice_rest" : "progress_notice_stream";
      env = test.env;
      victim = stop_id_t'(Victim);
      if (!$value$plusargs("retry_limit=%d", retry_limit)) retry_limit = 1;
      if (!$value$plusargs("loads=%d", loads)) loads = 400;
      one_parity = $test$plusargs("one_parity");
      env.set_retry_limit(retry_limit);

      // The victim's sets full of E lines
      for (int s = 0; s < int'(Sets); s++) begin
        bases[s] = test.fresh(s % 2, one_parity ? 0 : (s / 2) % 2);
        for (int way = 0; way < int'(test.cfg.l2_ways); way++) begin
          ops.push_back(test.make_op(OpLoad, test.same_set(bases[s], way)));
          env.cores[Victim].push(ops[ops.size()-1]);
        end
      end
      test.wait_all(ops);

      for (int n = int'(FirstContender); n < int'(FirstContender + Contenders); n++) begin
        open_before[n] = env.cores[n].max_outstanding;
        env.cores[n].max_outstanding = 1;
      end
      limits = new(test);
      limits.print(name);
      for (int n = 0; n < int'(test.nodes); n++)
        lnc_ring_stats::nacked_limit[n] = limits.nacked_wait(env.cores[n].max_outstanding);
      arm(limits, rest_check);
      lnc_notice_stats::clear();
      lnc_notice_stats::watched = victim;
      lnc_notice_stats::measuring = 1'b1;
      start = lnc_ring_stats::now;

      streaming = 1'b1;
      miss_ops.delete();
      store_ops.delete();
      // Every node ahead of the contending ones keeps missing, but the victim
      for (int n = 0; n < int'(FirstContender); n++) begin
        automatic int node = n;
        if (node == int'(Victim)) continue;
        fork
          keep_missing(test, node);
        join_none
      end
      fork
        contend_rounds(test, FirstContender, Contenders, MinRounds, rounds);
        begin
          victim_stream(test, Victim, bases, loads, stream_ops);
          test.wait_all(stream_ops);
          streaming = 1'b0;
        end
      join
      test.env.cycles(1);
      test.wait_all(miss_ops);
      disarm();
      lnc_notice_stats::measuring = 1'b0;

      contended_started = 0;
      for (int n = int'(FirstContender); n < int'(FirstContender + Contenders); n++)
        contended_started += lnc_ring_stats::escalations_started[n];
      $display(
          "%s: %0d cycles, node %0d sent %0d notices, %0d after they starved (%0d of those in its reserved slots), longest wait %0d cycles; %0d notices in its reserved slots in all, and %0d turns with such notices and no escalation (at most %0d cycles long)",
          name, lnc_ring_stats::now - start, Victim, lnc_ring_stats::notices[victim],
          lnc_notice_stats::starved[victim], lnc_notice_stats::starved_reserved[victim],
          lnc_notice_stats::most_wait[victim], lnc_ring_stats::reserved_notices[victim],
          lnc_grant_turns::notice_turns[victim], lnc_grant_turns::longest_notice_turn[victim]);
      $display("%s: nodes %0d to %0d stored in %0d rounds and started %0d escalations", name,
               FirstContender, FirstContender + Contenders - 1, rounds, contended_started);
      print_turns(name);
      check_ops(test, name, store_ops, limits.request_wait(1, test.cfg.fill_timeout_reset),
                "the contending stores");
      test.require(lnc_notice_stats::starved_reserved[victim] != 0,
                   "no starved notice of the victim went out in its reserved slot");
      test.require(lnc_grant_turns::contended_turns[victim] != 0,
                   "the victim never held the grant while another stop asked");
      test.require(contended_started != 0, "no store of the contending nodes escalated");
      if ($test$plusargs("notice_turns"))
        test.require(lnc_grant_turns::notice_turns[victim] != 0,
                     "the victim had no turn with notices and no escalation");
      test.check_answered(name);
      for (int n = int'(FirstContender); n < int'(FirstContender + Contenders); n++)
        env.cores[n].max_outstanding = open_before[n];
      env.set_retry_limit(test.cfg.retry_limit_reset);
    endtask

    // Stores of one node to the shared lines, a few kept queued
    static task keep_storing(lnc_directed test, int node, addr_t hot[$], int unsigned open);
      int unsigned count;
      count = 0;
      while (streaming) begin
        if (test.env.cores[node].pending_ops.size() < open) begin
          lnc_core_op op;
          op = test.make_op(
              OpStore,
              hot[(node+count)%hot.size()] + addr_t'(8 * node),
              8,
              {
                16'h0d0a, 16'(node), 32'(count)
              }
          );
          test.env.cores[node].push(op);
          store_ops.push_back(op);
          count++;
        end
        test.env.cycles(1);
      end
      storing--;
    endtask

    // DMA reads and partial writes, at most bridge_inflight - 2 in flight on
    // distinct AXI IDs, and never two on a line that is written, so that no
    // operation waits for a slot, for a response of its ID or for another
    // operation on its line
    static task dma_feed(lnc_directed test, addr_t read_lines[$], addr_t write_lines[$],
                         int unsigned total, ref lnc_axi_txn txns[$]);
      lnc_cluster_env env;
      lnc_axi_txn open_txns[$];
      int open_writes[$];
      bit id_busy[1<<AxiIdWidth];
      bit line_busy[$];
      int unsigned open_limit;
      int unsigned issued;
      env = test.env;
      open_limit = test.cfg.bridge_inflight - 2;
      foreach (id_busy[i]) id_busy[i] = 1'b0;
      foreach (write_lines[i]) line_busy.push_back(1'b0);
      issued = 0;
      while (issued < total || open_txns.size() != 0) begin
        for (int i = open_txns.size() - 1; i >= 0; i--) begin
          if (!open_txns[i].done) continue;
          id_busy[open_txns[i].ax.id] = 1'b0;
          if (open_writes[i] >= 0) line_busy[open_writes[i]] = 1'b0;
          open_txns.delete(i);
          open_writes.delete(i);
        end
        while (issued < total && open_txns.size() < open_limit) begin
          lnc_axi_txn txn;
          int id;
          int line;
          id = -1;
          foreach (id_busy[i]) if (!id_busy[i] && id < 0) id = i;
          line = -1;
          if (issued % 4 == 3) foreach (line_busy[i]) if (!line_busy[i] && line < 0) line = i;
          if (line >= 0) begin
            txn = env.dma.make(1'b1, axi_id_t'(id), write_lines[line] + 40'd16, 0, 3, AxiBurstIncr);
            line_busy[line] = 1'b1;
          end else begin
            txn = env.dma.make(1'b0, axi_id_t'(id), read_lines[issued%read_lines.size()], 1, 5,
                               AxiBurstIncr);
          end
          env.dma.expect_bridge(txn);
          env.dma.submit(txn);
          id_busy[id] = 1'b1;
          open_txns.push_back(txn);
          open_writes.push_back(line);
          txns.push_back(txn);
          issued++;
        end
        env.cycles(1);
      end
    endtask

    // Cores store to a few shared lines with the retry limit at 1, so that
    // the lines are nearly always under an escalation record or a transfer
    // window, and the bridge keeps reads and partial writes of them in
    // flight. Most DMA operations are nacked, several wait at once in each
    // parity, and the bridge escalates one of each parity per turn. Every
    // waiting operation must be escalated before the bridge has started
    // more escalations of its parity than the test plan allows, and every
    // operation must complete within the bound of the test plan.
    static task progress_dma_held(lnc_directed test);
      localparam int unsigned DmaOps = 200;
      localparam int unsigned StoresOpen = 2;
      lnc_cluster_env env;
      lnc_progress_limits limits;
      addr_t read_lines[$];
      addr_t write_lines[$];
      addr_t hot[$];
      lnc_axi_txn txns[$];
      int unsigned open_before[MaxNodes];
      int unsigned retry_limit;
      int unsigned late;
      longint start;
      longint dma_limit;
      longint longest;
      string name;
      name = "progress_dma_held";
      env  = test.env;
      if (!$value$plusargs("retry_limit=%d", retry_limit)) retry_limit = 1;
      env.set_retry_limit(retry_limit);
      for (int i = 0; i < 4; i++) read_lines.push_back(test.fresh(i % 2, i / 2));
      for (int i = 0; i < 2; i++) write_lines.push_back(test.fresh(i, i));
      foreach (read_lines[i]) hot.push_back(read_lines[i]);
      foreach (write_lines[i]) hot.push_back(write_lines[i]);
      for (int n = 0; n < int'(test.nodes); n++) begin
        open_before[n] = env.cores[n].max_outstanding;
        env.cores[n].max_outstanding = StoresOpen;
      end

      limits = new(test);
      limits.print(name);
      dma_limit = limits.request_wait(test.cfg.bridge_inflight, test.cfg.fill_timeout_reset);
      for (int n = 0; n < int'(test.nodes); n++)
        lnc_ring_stats::nacked_limit[n] = limits.nacked_wait(StoresOpen);
      lnc_ring_stats::nacked_limit[IoStopId] = limits.nacked_wait(test.cfg.bridge_inflight);
      lnc_ring_stats::passed_over_limit[IoStopId] = limits.passed_over(test.cfg.bridge_inflight);
      arm(limits, 1'b1);
      start = lnc_ring_stats::now;

      streaming = 1'b1;
      store_ops.delete();
      storing = test.nodes;
      for (int n = 0; n < int'(test.nodes); n++) begin
        automatic int node = n;
        fork
          keep_storing(test, node, hot, StoresOpen);
        join_none
      end
      dma_feed(test, read_lines, write_lines, DmaOps, txns);
      streaming = 1'b0;
      while (storing != 0) test.env.cycles(1);
      test.wait_all(store_ops);
      disarm();

      longest = 0;
      late = 0;
      foreach (txns[i]) begin
        longint took;
        took = txns[i].finished - txns[i].issued;
        if (took > longest) longest = took;
        if (took > dma_limit) begin
          late++;
          if (late <= 4)
            env.fail($sformatf(
                     "%s: %s took %0d cycles, over the bound of %0d",
                     name,
                     txns[i].describe(),
                     took,
                     dma_limit
                     ));
        end
      end
      $display(
          "%s: %0d cycles, %0d DMA operations took at most %0d cycles (bound %0d), %0d over it; %0d core stores",
          name, lnc_ring_stats::now - start, txns.size(), longest, dma_limit, late,
          store_ops.size());
      $display(
          "%s: the bridge sent %0d escalated probes and started %0d escalations; a nacked operation saw at most %0d escalations of its parity start before its own (limit %0d)",
          name, lnc_ring_stats::escalated[IoStopId], lnc_ring_stats::escalations_started[IoStopId],
          lnc_ring_stats::most_passed_over[IoStopId], limits.passed_over(test.cfg.bridge_inflight));
      print_turns(name);
      check_ops(test, name, store_ops, limits.request_wait(StoresOpen, test.cfg.fill_timeout_reset),
                "the core stores");
      test.require(lnc_ring_stats::escalations_started[IoStopId] >= 2 * test.cfg.bridge_inflight,
                   "the bridge started fewer escalations than two for each slot");
      test.require(lnc_ring_stats::most_passed_over[IoStopId] != 0,
                   "no nacked operation of the bridge waited behind another escalation");
      test.check_answered(name);
      for (int n = 0; n < int'(test.nodes); n++) env.cores[n].max_outstanding = open_before[n];
      env.set_retry_limit(test.cfg.retry_limit_reset);
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME

// Watches the probe grant and the requests that reach the master
module lnc_grant_turn_watch (
    input logic              clk_i,
    input logic              rst_ni,
    input lnc_pkg::slot_t    slot_i,
    input logic              grant_valid_o,
    input lnc_pkg::stop_id_t grant_stop_o
);
  import lnc_progress_tests_pkg::*;

  initial lnc_grant_turns::restart();

  always @(posedge clk_i) begin
    if (!rst_ni) lnc_grant_turns::restart();
    else lnc_grant_turns::step(grant_valid_o, grant_stop_o, slot_i.hdr);
  end
endmodule

bind lnc_ring_master lnc_grant_turn_watch u_grant_turn_watch (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .slot_i(slot_i),
    .grant_valid_o(grant_valid_o),
    .grant_stop_o(grant_stop_o)
);
