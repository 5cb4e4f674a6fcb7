// Several requests of one core to one line, and review rows B1 and B2
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_same_line_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_workloads_pkg::*;
  import lnc_directed_pkg::*;

  typedef enum int {
    SamePlain,
    SameWriteInFlight,
    SameHeldFill
  } same_line_variant_e;

  // One pair of requests of one core to one line
  class lnc_same_line_case;
    int core;
    core_op_e first_kind;
    core_op_e second_kind;
    int unsigned delay;
    addr_t line_base;
    addr_t other_line;
    lnc_core_op first;
    lnc_core_op second;
    lnc_core_op writer;
  endclass

  class lnc_same_line_tests extends lnc_directed;
    localparam int unsigned NumKinds = 8;
    localparam int unsigned MaxDelay = 8;
    // Requests a core may have open to one line in these tests
    localparam int unsigned SameLineOpen = 4;
    // Recall stall that holds a fill in the response channel: the fill of a
    // miss sent 30 cycles after the stall starts reaches the L2 well before
    // the recall ahead of it is taken
    localparam int unsigned HoldStall = 200;
    // Hung rounds after which a matrix stops, unless +same_line_hung_rounds
    // allows more
    localparam int unsigned MaxHungRounds = 4;

    core_op_e kinds[NumKinds];
    int unsigned overlaps[NumKinds][NumKinds];
    int unsigned held_fills;
    int unsigned held_candidates;

    function new(lnc_cluster_env env);
      super.new(env);
      kinds = '{
          CoreReadShared,
          CoreReadUnique,
          CoreUpgrade,
          CoreAmo,
          CoreLoadReserved,
          CoreStoreConditional,
          CoreCleanLine,
          CoreFlushLine
      };
    endfunction

    // A core other than the given one, whatever the number of nodes
    function int other_core(int core, int step);
      return (core + 1 + step % (int'(nodes) - 1)) % int'(nodes);
    endfunction

    // A fresh line of the tests' region. The proof configuration's memory
    // holds only 64 lines of it, so there the lines are used again once the
    // region has run out.
    function addr_t case_line(int home, int parity);
      addr_t addr;
      addr = fresh(home, parity);
      if (addr >= env.plan.directed(7) || !in_memory(cfg, addr) || in_state_region(cfg, addr)) begin
        next_fresh[0] = 0;
        addr = fresh(home, parity);
      end
      return addr;
    endfunction

    function void set_same_line(int unsigned limit);
      for (int n = 0; n < int'(nodes); n++) env.cores[n].same_line_limit = limit;
    endfunction

    // A core operation that goes out as the given request kind
    function lnc_core_op request_op(core_op_e kind, addr_t addr, logic [63:0] value);
      lnc_core_op op;
      case (kind)
        CoreReadShared: op = make_op(OpLoad, addr);
        CoreReadUnique, CoreUpgrade: op = make_op(OpStore, addr, 8, value);
        CoreAmo: begin
          op = make_op(OpAmo, addr, 8, value);
          op.amo = AmoAdd;
        end
        CoreLoadReserved: op = make_op(OpLoadReserved, addr);
        CoreStoreConditional: op = make_op(OpStoreConditional, addr, 8, value);
        CoreCleanLine: op = make_op(OpClean, addr);
        default: op = make_op(OpFlush, addr);
      endcase
      op.force_request = 1'b1;
      op.request = kind;
      return op;
    endfunction

    // Both requests were accepted before either was answered
    function bit overlapped(lnc_core_op a, lnc_core_op b);
      if (a.accepted < 0 || b.accepted < 0) return 1'b0;
      return (!a.done || b.accepted < a.finished) && (!b.done || a.accepted < b.finished);
    endfunction

    function int kind_index(core_op_e kind);
      foreach (kinds[i]) if (kinds[i] == kind) return i;
      return 0;
    endfunction

    // The Interface document keeps an atomic and an Upgrade of one line
    // apart: the atomic needs the L1 copy given back, the Upgrade needs it
    // held, and the core model never gives a line back while it has a
    // request open to it
    function bit kept_apart(core_op_e first_kind, core_op_e second_kind);
      bit first_atomic;
      bit second_atomic;
      first_atomic  = first_kind inside {CoreAmo, CoreLoadReserved, CoreStoreConditional};
      second_atomic = second_kind inside {CoreAmo, CoreLoadReserved, CoreStoreConditional};
      return (first_atomic && second_kind == CoreUpgrade) || (first_kind == CoreUpgrade && second_atomic);
    endfunction

    // A round waits until the reference model has flagged every request
    // still open past the escalation bound. A round that hung is reported,
    // and the caller resets the cluster so that the other pairs still run.
    task wait_round(string test, lnc_core_op ops[$], output bit complete);
      longint limit;
      int unsigned waited;
      limit = env.ref_model.request_timeout + 200;
      waited = 0;
      complete = 1'b1;
      foreach (ops[i]) begin
        while (!ops[i].done && waited < limit) begin
          env.cycles(1);
          waited++;
        end
      end
      foreach (ops[i]) begin
        if (ops[i].done) note(ops[i]);
        else complete = 1'b0;
      end
      if (!complete) begin
        foreach (ops[i]) begin
          if (!ops[i].done)
            $display(
                "%s: still open after %0d cycles: %s sent as %s, accepted at %0d",
                test,
                waited,
                ops[i].describe(),
                core_op_name(
                    ops[i].sent
                ),
                ops[i].accepted
            );
        end
        env.fail($sformatf("%s: a round did not complete within %0d cycles", test, limit));
      end
    endtask

    // After a hung round every model drops what was in flight
    task restart_cluster();
      env.reset_cluster(8);
      env.wait_init(8);
      env.enable_error_irq(1'b1);
    endtask

    // Once a round has settled, an L1 copy of the line must hold one of the
    // values the reference model allows for it now
    function void check_copies(string test, addr_t addr);
      line_addr_t line;
      line = line_of(addr);
      if (!env.ref_model.lines.exists(line)) return;
      for (int n = 0; n < int'(nodes); n++) begin
        if (env.cores[n].holds(
                line
            ) && !env.ref_model.lines[line].has_value(
                env.cores[n].l1[line].data
            )) begin
          env.fail($sformatf(
                   "%s: core%0d holds line 0x%010h %s with a value that is not the line's latest",
                   test,
                   n,
                   addr,
                   state_name(
                       env.cores[n].l1[line].state
                   )
                   ));
        end
      end
    endfunction

    function void check_answers(string test, lnc_core_op ops[$]);
      foreach (ops[i]) begin
        if (ops[i].done && ops[i].error)
          env.fail($sformatf("%s: %s ended in Error", test, ops[i].describe()));
      end
    endfunction

    // L1 state and reservation a pair starts from
    function void prepare(lnc_same_line_case item, inout lnc_core_op made[$]);
      bit shared;
      bit reserve;
      shared = item.first_kind == CoreUpgrade || item.second_kind == CoreUpgrade;
      reserve = item.first_kind == CoreStoreConditional ||
                (item.second_kind == CoreStoreConditional && item.first_kind != CoreLoadReserved);
      if (reserve) begin
        made.push_back(make_op(OpLoadReserved, item.line_base));
        env.cores[item.core].push(made[made.size()-1]);
      end
      if (shared) begin
        // On even delays a second node shares the line, so that the Upgrade
        // goes round the ring; on odd ones the node holds it E
        if (item.delay % 2 == 0) begin
          made.push_back(make_op(OpLoad, item.line_base));
          env.cores[other_core(item.core, 0)].push(made[made.size()-1]);
        end
        made.push_back(make_op(OpLoad, item.line_base));
        env.cores[item.core].push(made[made.size()-1]);
      end
    endfunction

    // One variant of the matrix: every ordered pair of request kinds at
    // every delay, eight cases at a time, one on each core
    task same_line_matrix(string test, same_line_variant_e variant);
      int unsigned cases;
      int unsigned index;
      int first_only;
      int unsigned hung_rounds;
      int unsigned hung_limit;
      int unsigned run;
      longint start;
      bit complete;
      string hung[$];
      // A run may be cut to the pairs of one first request for a diagnosis
      if (!$value$plusargs("same_line_first=%d", first_only)) first_only = -1;
      if (!$value$plusargs("same_line_hung_rounds=%d", hung_limit)) hung_limit = MaxHungRounds;
      hung_rounds = 0;
      set_same_line(SameLineOpen);
      foreach (overlaps[a, b]) overlaps[a][b] = 0;
      held_fills = 0;
      held_candidates = 0;
      cases = NumKinds * NumKinds * (MaxDelay + 1);
      index = 0;
      run = 0;
      start = env.ref_model.cycle;
      while (index < cases && hung_rounds < hung_limit) begin
        lnc_same_line_case items[$];
        lnc_core_op setup[$];
        lnc_core_op ops[$];
        if (first_only >= 0 && int'(index / ((MaxDelay + 1) * NumKinds)) != first_only) begin
          index++;
          continue;
        end

        // Cases of this round and their lines
        for (
            int n = 0;
            n < int'(nodes) && index < cases &&
             (first_only < 0 || int'(index / ((MaxDelay + 1) * NumKinds)) == first_only);
            n++
        ) begin
          lnc_same_line_case item;
          int unsigned pair;
          item = new();
          pair = index / (MaxDelay + 1);
          item.core = n;
          item.first_kind = kinds[pair/NumKinds];
          item.second_kind = kinds[pair%NumKinds];
          item.delay = index % (MaxDelay + 1);
          item.line_base = case_line(index % 2, (index / 2) % 2);
          item.other_line = case_line((index + 1) % 2, (index / 2 + 1) % 2);
          items.push_back(item);
          index++;
          run++;
        end

        foreach (items[i]) prepare(items[i], setup);
        if (variant == SameHeldFill) begin
          foreach (items[i]) begin
            setup.push_back(make_op(OpLoad, items[i].other_line));
            env.cores[items[i].core].push(setup[setup.size()-1]);
          end
        end
        wait_round(test, setup, complete);
        if (!complete) begin
          hung_rounds++;
          restart_cluster();
          continue;
        end

        // A write of another node to the line of each pair's first request
        // recalls it from the L1, held back for HoldStall cycles
        if (variant == SameHeldFill) begin
          foreach (items[i]) begin
            lnc_core_op steal;
            slow_recalls(items[i].core, HoldStall);
            steal = make_op(OpStore, items[i].other_line, 8, 64'h5e1d_0000 + 64'(i));
            env.cores[other_core(items[i].core, 4)].push(steal);
            ops.push_back(steal);
          end
          env.cycles(30);
        end

        foreach (items[i]) begin
          logic [63:0] tag;
          tag = {16'h5a5a, 16'(index), 16'(i), 16'h0};
          items[i].first = request_op(items[i].first_kind, items[i].line_base, tag | 64'h1);
          items[i].second = request_op(
              items[i].second_kind,
              items[i].line_base + (items[i].delay % 2 ? 40'd8 : 40'd0),
              tag | 64'h2
          );
          if (variant == SameWriteInFlight)
            items[i].writer = make_op(OpStore, items[i].line_base + 40'd16, 8, tag | 64'h3);
        end

        // Start each pair, the second request delay cycles after the first
        for (int unsigned t = 0; t <= MaxDelay; t++) begin
          foreach (items[i]) begin
            if (t == 0) env.cores[items[i].core].push(items[i].first);
            if (t == items[i].delay) env.cores[items[i].core].push(items[i].second);
            if (items[i].writer != null && t == 2 * (i % 2))
              env.cores[other_core(items[i].core, 2)].push(items[i].writer);
          end
          env.cycles(1);
        end
        foreach (items[i]) begin
          ops.push_back(items[i].first);
          ops.push_back(items[i].second);
          if (items[i].writer != null) ops.push_back(items[i].writer);
        end
        wait_round(test, ops, complete);
        if (variant == SameHeldFill) foreach (items[i]) fast_recalls(items[i].core);
        check_answers(test, ops);
        foreach (items[i]) begin
          if (!items[i].first.done || !items[i].second.done) begin
            hung.push_back($sformatf(
                           "%s then %s %0d cycles later (core%0d)",
                           core_op_name(
                               items[i].first_kind
                           ),
                           core_op_name(
                               items[i].second_kind
                           ),
                           items[i].delay,
                           items[i].core
                           ));
          end
        end
        foreach (items[i]) begin
          int a;
          int b;
          a = kind_index(items[i].first_kind);
          b = kind_index(items[i].second_kind);
          if (overlapped(items[i].first, items[i].second)) overlaps[a][b]++;
        end
        if (!complete) begin
          hung_rounds++;
          restart_cluster();
          continue;
        end

        // Recalls of the round are answered within a few cycles
        env.cycles(2 * loop_cycles() + 20);
        foreach (items[i]) begin
          if (!items[i].first.done || !items[i].second.done) continue;
          check_copies($sformatf(
                       "%s: %s then %s %0d cycles later",
                       test,
                       core_op_name(
                           items[i].first_kind
                       ),
                       core_op_name(
                           items[i].second_kind
                       ),
                       items[i].delay
                       ), items[i].line_base);
          if (variant == SameHeldFill && items[i].first.accepted >= 0 &&
              items[i].first_kind inside {CoreReadShared, CoreReadUnique, CoreUpgrade}) begin
            longint recalled;
            line_addr_t other;
            held_candidates++;
            other = line_of(items[i].other_line);
            recalled = env.cores[items[i].core].recall_taken.exists(other) ?
                env.cores[items[i].core].recall_taken[other] : -1;
            // The fill came only after the older recall was answered, long
            // after a miss is normally filled
            if (recalled > items[i].first.accepted + 60 && items[i].first.first_data >= recalled)
              held_fills++;
          end
        end
      end
      set_same_line(1);
      $display("%s: %0d cases in %0d cycles", test, run, env.ref_model.cycle - start);
      foreach (hung[i]) $display("%s: never completed: %s", test, hung[i]);
      if (index < cases)
        env.fail($sformatf(
                 "%s: stopped after %0d hung rounds, %0d of %0d cases not run",
                 test,
                 hung_rounds,
                 cases - index,
                 cases
                 ));

      // Pairs that went out together, by requested kinds
      $display("%s: pairs open together (first request down, second across, of %0d delays each)",
               test, MaxDelay + 1);
      foreach (kinds[a]) begin
        string row;
        row = $sformatf("%s: %12s", test, core_op_name(kinds[a]));
        foreach (kinds[b]) row = {row, $sformatf(" %2d", overlaps[a][b])};
        $display("%s", row);
      end
      foreach (kinds[a]) begin
        if (first_only >= 0 && a != first_only) continue;
        foreach (kinds[b]) begin
          if (!kept_apart(kinds[a], kinds[b]) && index >= cases)
            require(overlaps[a][b] != 0, $sformatf(
                    "%s then %s were never open together",
                    core_op_name(
                        kinds[a]
                    ),
                    core_op_name(
                        kinds[b]
                    )
                    ));
        end
      end
      if (variant == SameHeldFill) begin
        $display(
            "%s: %0d of %0d first requests with a fill came only after the older recall was answered",
            test, held_fills, held_candidates);
        require(held_fills * 2 >= held_candidates,
                "fewer than half of the fills were held behind the older recall");
      end
    endtask

    // B1: core 0 reads a fresh line X and wins it E, its fill is held
    // behind a recall of line Y that core 0 answers slowly, and core 0 then
    // sends an AMO to X. The AMO's result must survive the fill.
    task dir_b1_amo_after_held_fill();
      int unsigned reached;
      reached = 0;
      set_same_line(SameLineOpen);
      for (int trial = 0; trial < 24; trial++) begin
        addr_t x;
        addr_t y;
        logic [63:0] old;
        lnc_core_op op;
        lnc_core_op read;
        lnc_core_op amo;
        lnc_core_op steal;
        int unsigned offset;
        longint recalled;
        offset = (trial % 12) * 8;
        x = fresh(trial % 2, (trial / 2) % 2);
        y = fresh(trial % 2, (trial / 2 + 1) % 2);
        old = initial_word(x);
        load(0, y, op);
        slow_recalls(0, HoldStall);
        steal = make_op(OpStore, y, 8, 64'h0b10_0000 + 64'(trial));
        env.cores[5].push(steal);
        env.cycles(30);
        read = make_op(OpLoad, x);
        amo = make_op(OpAmo, x, 8, 64'd1);
        amo.amo = AmoAdd;
        env.cores[0].push(read);
        env.cycles(offset);
        env.cores[0].push(amo);
        while (!read.done || !amo.done || !steal.done) env.cycles(1);
        note(read);
        note(amo);
        note(steal);
        fast_recalls(0);
        recalled = env.cores[0].recall_taken.exists(line_of(y)) ?
            env.cores[0].recall_taken[line_of(y)] : -1;
        $display(
            "dir_b1: trial %0d: read accepted %0d, filled %s at %0d with %s; recall of Y taken at %0d; AMO accepted %0d, done %0d",
            trial, read.accepted, state_name(read.fill_state), read.finished,
            read.result == old ? "the old value" : (read.result == old + 64'd1 ? "the AMO's value" : "another value"),
            recalled, amo.accepted, amo.finished);
        if (overlapped(read, amo) && read.first_data >= recalled && recalled > read.accepted + 60)
          reached++;
        if (amo.error) begin
          env.fail($sformatf("dir_b1: trial %0d AMO ended in Error", trial));
          continue;
        end
        if (amo.result != old)
          env.fail($sformatf(
                   "dir_b1: trial %0d AMO returned %0h, the line held %0h", trial, amo.result, old
                   ));
        env.cycles(2 * loop_cycles());
        check_copies("dir_b1", x);
        expect_value(0, x, old + 64'd1, "dir_b1");
        expect_value(6, x, old + 64'd1, "dir_b1");
      end
      set_same_line(1);
      $display("dir_b1: %0d of 24 AMOs were sent while the read's fill was held behind the recall",
               reached);
      require(reached != 0, "no AMO was sent while the read's fill was held");
    endtask

    // B2: core 0 writes X back and misses it again with a ReadShared, which
    // recalls X and parks, while node 5's ReadUnique is acked by node 0.
    // Core 0 must not end up with a copy beside node 5's M. The ReadShared
    // finds the L1 holding X modified only if it overtakes the write-back in
    // the node, so the same is done with a store miss and a load sent
    // together, whose load finds the L1 holding the store's M fill.
    task dir_b2_read_after_write_back();
      int unsigned reached;
      reached = 0;
      set_same_line(SameLineOpen);
      for (int variant = 0; variant < 2; variant++) begin
        for (int offset = -10; offset <= 80; offset += 2) begin
          addr_t x;
          logic [63:0] mine;
          logic [63:0] theirs;
          logic [63:0] later;
          lnc_core_op first;
          lnc_core_op read;
          lnc_core_op steal;
          longint recalled;
          x = fresh(offset % 4 == 0, (offset / 2) & 1);
          mine = 64'h0b20_0000 + 64'(variant * 256 + offset + 10);
          theirs = 64'h0b21_0000 + 64'(variant * 256 + offset + 10);
          later = 64'h0b22_0000 + 64'(variant * 256 + offset + 10);
          if (variant == 0) begin
            store(0, x, mine);
            env.cycles(40);
            first = make_op(OpEvict, x);
          end else begin
            first = make_op(OpStore, x, 8, mine);
          end
          slow_recalls(0, 60);
          read  = make_op(OpLoad, x);
          steal = make_op(OpStore, x + 40'd8, 8, theirs);
          if (offset < 0) begin
            env.cores[5].push(steal);
            env.cycles(-offset);
            env.cores[0].push(first);
            env.cores[0].push(read);
          end else begin
            env.cores[0].push(first);
            env.cores[0].push(read);
            env.cycles(offset);
            env.cores[5].push(steal);
          end
          while (!first.done || !read.done || !steal.done) env.cycles(1);
          note(first);
          note(read);
          note(steal);
          fast_recalls(0);
          recalled = env.cores[0].recall_taken.exists(line_of(x)) ?
              env.cores[0].recall_taken[line_of(x)] : -1;
          if (recalled > read.accepted && recalled <= read.finished && steal.accepted < read.finished &&
              read.accepted < steal.finished)
            reached++;
          // The write-back came before the read, so the read returns it
          if (variant == 0 && read.result != mine)
            env.fail($sformatf(
                     "dir_b2: offset %0d core0 read %0h back, expected its own %0h",
                     offset,
                     read.result,
                     mine
                     ));
          // A later store of core 0 must take the line from node 5 again
          store(0, x + 40'd16, later);
          env.cycles(2 * loop_cycles());
          check_copies("dir_b2", x);
          expect_value(3, x, mine, "dir_b2");
          expect_value(3, x + 40'd8, theirs, "dir_b2");
          expect_value(3, x + 40'd16, later, "dir_b2");
        end
      end
      set_same_line(1);
      $display(
          "dir_b2: in %0d trials core 0 answered a recall of X while its read and node 5's write were open",
          reached);
      require(reached != 0,
              "core 0 answered no recall of X while its read and node 5's write were open");
    endtask

    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "same_line_plain": same_line_matrix(name, SamePlain);
        "same_line_write_in_flight": same_line_matrix(name, SameWriteInFlight);
        "same_line_held_fill": same_line_matrix(name, SameHeldFill);
        "dir_b1_amo_after_held_fill": dir_b1_amo_after_held_fill();
        "dir_b2_read_after_write_back": dir_b2_read_after_write_back();
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
