// Tests of faults found at the cluster's ports
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_port_fault_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;
  import lnc_axi_mem_model_pkg::*;
  import lnc_dma_master_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_stress_tests_pkg::*;

  class lnc_port_fault_tests extends lnc_stress_tests;
    // Line of the first failing run of the error-fill test
    localparam line_addr_t FailedFillLine = line_addr_t'('ha7);

    // Offsets of the second-read test
    localparam int unsigned WriteOffsets = 12;
    localparam int unsigned WriteStep = 4;
    localparam int unsigned SecondReadOffsets = 4;
    localparam int unsigned SecondReadStep = 3;
    // The reader's recall channel stays shut until its second read is in,
    // and never longer than this
    localparam int unsigned RecallHold = 400;

    // Random workload beside DMA
    localparam int unsigned HangLines = 16;
    localparam int unsigned HangOpen = 10;
    localparam int unsigned HangMemory = 40;
    localparam int unsigned DmaStartPercent = 6;
    localparam int unsigned DmaWritePercent = 80;
    localparam int unsigned DmaMostBeats = 171;
    localparam int unsigned DmaStatePercent = 5;
    localparam int unsigned HangPoll = 64;

    function new(lnc_cluster_env env);
      super.new(env);
    endfunction

    // Nodes 0 and 1 share a line, node 0's ReadUnique gets an error fill,
    // node 2 takes the line E and writes it, and node 0 reads it again
    task dir_c7_error_fill_drops_shared_copy();
      int unsigned reached;
      env.ref_model.allow_error_responses = 1'b1;
      reached = 0;
      for (int trial = 0; trial < 3; trial++) begin
        addr_t line;
        addr_t word;
        logic [63:0] value;
        lnc_core_op op;
        lnc_core_op failed;
        line  = trial == 0 ? addr_of(FailedFillLine) : case_line(0, trial % 2);
        word  = line + addr_t'(8 * (trial + 1));
        value = {32'h0c70_0000, 32'(trial)};

        // Node 0 gets the line E, node 1's read moves both to S
        load(0, line, op);
        load(1, line, op);
        run_op(0, make_op(OpEvict, line));
        env.cycles(loop_cycles());

        // The home's memory read for node 0's ReadUnique answers SLVERR
        env.memories[line_home(cfg, line_of(line))].inject_error(line, line + 40'd63, 1'b0,
                                                                 AxiRespSlverr, 1);
        failed = make_op(OpStore, word, 8, 64'h0bad_0bad_0bad_0bad);
        failed.force_request = 1'b1;
        failed.request = CoreReadUnique;
        run_op(0, failed);
        if (!failed.error) begin
          $display("dir_c7: trial %0d: node 0's %s got %s, not Error; no error fill", trial,
                   core_op_name(failed.sent), failed.answer.name());
          continue;
        end
        reached++;
        env.cycles(4 * loop_cycles());

        // Node 2 is granted E, stores and writes the line back into its L2
        load(2, line, op);
        store(2, word, value);
        run_op(2, make_op(OpEvict, line));
        env.cycles(loop_cycles());

        load(0, word, op);
        if (op.error || op.result !== value)
          env.fail($sformatf(
                   "dir_c7: trial %0d: core0 read %0h at 0x%010h %s after its failed ReadUnique, not core2's store %0h",
                   trial,
                   op.result,
                   word,
                   op.hit ? "from its L1" : $sformatf("(fill %s)", state_name(op.fill_state)),
                   value
                   ));
      end
      require(reached != 0, "no ReadUnique of node 0 ended in Error");
      env.ref_model.allow_error_responses = 1'b0;
    endtask

    // Core 5 reads a line that core 1 holds S, core 1 writes it, and
    // core 5 reads it again once the write was performed but before its first
    // fill arrived. Node 5's fill is held behind a recall that core 5 answers
    // late, so that the second read meets the first's MSHR.
    task dir_c6_second_read_after_write();
      int unsigned overtaken;
      int unsigned merged_before_fill;
      int reader;
      int writer;
      int sharer;
      int other;
      reader = 5;
      writer = 1;
      sharer = 2;
      other = 0;
      env.cores[reader].same_line_limit = 2;
      overtaken = 0;
      merged_before_fill = 0;
      for (int unsigned w = 0; w < WriteOffsets; w++) begin
        for (int unsigned r = 0; r < SecondReadOffsets; r++) begin
          addr_t line;
          addr_t blocker;
          logic [63:0] value;
          lnc_core_op op;
          lnc_core_op first;
          lnc_core_op second;
          lnc_core_op write;
          lnc_core_op recall_write;
          lnc_core_op round[$];
          int unsigned waited;
          line = fresh(0, 1);
          blocker = fresh(1, 0);
          value = {16'h0c60, 16'(w), 32'(r)};

          // The writer and a second node share the line, the reader holds
          // the blocker line S in its L1
          load(writer, line, op);
          load(sharer, line, op);
          load(reader, blocker, op);
          env.cycles(loop_cycles());

          // A write of the blocker leaves a recall owed to the reader, which
          // holds every later fill of the reader's node
          slow_recalls(reader, RecallHold);
          recall_write = make_op(OpStore, blocker, 8, {32'h0c61_0000, 32'(w * 16 + r)});
          run_op(other, recall_write);

          first = make_op(OpLoad, line);
          first.want_id = 0;
          write = make_op(OpStore, line + 40'd8, 8, value);
          env.cores[reader].push(first);
          env.cycles(w * WriteStep);
          env.cores[writer].push(write);
          while (!write.done) env.cycles(1);
          env.cycles(r * SecondReadStep);
          second = make_op(OpLoad, line + 40'd8);
          second.want_id = 3;
          env.cores[reader].push(second);

          waited = 0;
          while (second.accepted < 0 && waited < RecallHold) begin
            env.cycles(1);
            waited++;
          end
          fast_recalls(reader);
          round.delete();
          round.push_back(first);
          round.push_back(second);
          round.push_back(recall_write);
          wait_all(round);

          if (second.hit || second.accepted < 0 || second.accepted <= write.finished) continue;
          overtaken++;
          if (first.finished > second.accepted) merged_before_fill++;
          if (second.error || second.result !== value)
            env.fail($sformatf(
                     "dir_c6: write offset %0d, read offset %0d: core%0d's second ReadShared of line 0x%010h, accepted at cycle %0d after core%0d's store at cycle %0d, returned %0h (fill %s, first read answered at %0d) instead of %0h",
                     w * WriteStep,
                     r * SecondReadStep,
                     reader,
                     line,
                     second.accepted,
                     writer,
                     write.finished,
                     second.result,
                     state_name(second.fill_state),
                     first.finished,
                     value
                     ));
        end
      end
      $display(
          "dir_c6: %0d second reads accepted after the write, %0d of them while the first read was still open",
          overtaken, merged_before_fill);
      require(merged_before_fill != 0,
              "no second read was accepted after the write while the first read was open");
      env.cores[reader].same_line_limit = 1;
    endtask

    // Loads, stores, evictions, cleans and flushes of three cores on
    // 16 lines of the 8 state entries, beside long DMA bursts, with slow
    // memory. The test ends at the first request open past the wait bound.
    addr_t hang_lines[$];
    bit hang_stop;
    bit hang_seen;

    function void pick_hang_lines();
      int unsigned entries;
      int unsigned per_entry;
      hang_lines.delete();
      entries = 1 << (cfg.mem_bytes_log2 - LineOffsetWidth - 7);
      per_entry = HangLines / entries;
      if (per_entry == 0) per_entry = 1;
      for (int unsigned e = 0; e < entries && hang_lines.size() < HangLines; e++) begin
        for (int unsigned k = 0; k < per_entry; k++) begin
          addr_t addr;
          addr = addr_of(line_addr_t'(e * 128 + (5 * e + 61 * k) % 120));
          if (!in_state_region(cfg, addr)) hang_lines.push_back(addr);
        end
      end
    endfunction

    function lnc_core_op hang_op(int core);
      lnc_random draw;
      addr_t addr;
      int unsigned roll;
      draw = env.cores[core].stimulus;
      addr = hang_lines[draw.below(hang_lines.size())] + addr_t'(8 * draw.below(LineBytes / 8));
      roll = draw.below(100);
      if (roll < 40) return make_op(OpLoad, addr);
      if (roll < 75) return make_op(OpStore, addr, 8, draw.next64());
      if (roll < 85) return make_op(OpEvict, addr);
      if (roll < 93) return make_op(OpClean, addr);
      return make_op(OpFlush, addr);
    endfunction

    task hang_cores(int unsigned cycles);
      for (int unsigned t = 0; t < cycles && !hang_stop; t++) begin
        for (int n = 0; n < int'(nodes); n++) begin
          if (env.cores[n].pending_ops.size() < 2 * HangOpen) env.cores[n].push(hang_op(n));
        end
        env.cycles(1);
      end
    endtask

    // A burst from one of the lines, from just below the state region, or
    // one aimed into it
    function lnc_axi_txn hang_burst(lnc_random draw);
      lnc_axi_txn txn;
      addr_t addr;
      int unsigned size;
      int unsigned len;
      int unsigned bytes;
      bit write;
      bit into_state;
      write = draw.chance(DmaWritePercent);
      size = draw.pick(2, 5);
      bytes = 1 << size;
      len = draw.below(DmaMostBeats);
      into_state = draw.chance(DmaStatePercent);
      if (into_state) addr = state_region_base(cfg) - addr_t'(LineBytes * draw.pick(0, 2));
      else if (draw.chance(20)) addr = state_region_base(cfg) - addr_t'(LineBytes * draw.pick(1, 8));
      else addr = hang_lines[draw.below(hang_lines.size())];
      addr = (addr + addr_t'(draw.below(LineBytes))) & ~addr_t'(bytes - 1);

      // INCR bursts stay inside their 4 KiB page, and only the few meant for
      // the state region run into it (the bridge answers those DECERR)
      while (len > 0 && (addr & 40'hfff) + addr_t'(len + 1) * bytes > 40'h1000) len--;
      while (len > 0 && !into_state &&
             in_state_region(cfg, addr + addr_t'(len + 1) * bytes - 1))
        len--;
      txn = env.dma.make(write, axi_id_t'(draw.below(1 << AxiIdWidth)), addr, len, size,
                         AxiBurstIncr);
      env.dma.expect_bridge(txn);
      return txn;
    endfunction

    task hang_dma(int unsigned cycles, lnc_random draw);
      for (int unsigned t = 0; t < cycles && !hang_stop; t++) begin
        if (draw.chance(DmaStartPercent) && env.dma.pending() < 16) begin
          lnc_axi_txn txn;
          txn = hang_burst(draw);
          while (!env.dma.line_room(txn) && !hang_stop) env.cycles(1);
          if (hang_stop) break;
          env.dma.submit(txn);
        end
        env.cycles(1);
      end
    endtask

    // Cycle in which the watchdog first saw each open request or DMA line.
    // The reference model restarts a request's age once it has reported it,
    // so the watchdog keeps ages of its own.
    longint first_seen[string];

    function longint age_of(lnc_ref_ticket ticket, ref longint seen[string]);
      if (!first_seen.exists(ticket.what)) first_seen[ticket.what] = ticket.start;
      seen[ticket.what] = first_seen[ticket.what];
      return env.ref_model.cycle - first_seen[ticket.what];
    endfunction

    // Requests open past the bound and DMA lines past their own limit,
    // oldest first in the report
    function int unsigned late_requests(longint limit, bit show, string test);
      longint seen[string];
      int unsigned late;
      int unsigned shown;
      late  = 0;
      shown = 0;
      foreach (env.ref_model.open_requests[key]) begin
        longint age;
        age = age_of(env.ref_model.open_requests[key], seen);
        if (age <= limit) continue;
        late++;
        if (show && shown++ < 12)
          $display("%s: open for %0d cycles: %s", test, age, env.ref_model.open_requests[key].what);
      end
      foreach (env.ref_model.open_dma[key]) begin
        longint age;
        age = age_of(env.ref_model.open_dma[key], seen);
        if (age <= env.ref_model.dma_line_limit(env.ref_model.open_dma[key])) continue;
        late++;
        if (show && shown++ < 12)
          $display("%s: open for %0d cycles: %s", test, age, env.ref_model.open_dma[key].what);
      end
      first_seen = seen;
      return late;
    endfunction

    // The open requests, and the home counters that tell a busy home from a
    // lost one
    task report_hang(string test, longint limit);
      logic [31:0] hits;
      logic [31:0] busy;
      logic [31:0] misses;
      logic [31:0] state_nacks;
      int unsigned late;
      late = late_requests(limit, 1'b1, test);
      env.read_reg('h210, hits);
      env.read_reg('h214, misses);
      env.read_reg('h218, state_nacks);
      env.read_reg('h21c, busy);
      $display(
          "%s: home 0: %0d state-cache hits, %0d misses, %0d nacks for a miss, %0d nacks for a busy line",
          test, hits, misses, state_nacks, busy);
      for (int s = 0; s < NumStopIds; s++) begin
        if (!lnc_ring_stats::present[s]) continue;
        $display("%s: stop %0d: issued %0d, reissued %0d, escalated %0d, acks %0d, nacks %0d", test,
                 s, lnc_ring_stats::first_issues[s], lnc_ring_stats::reissues[s],
                 lnc_ring_stats::escalated[s], lnc_ring_stats::acks[s], lnc_ring_stats::nacks[s]);
      end
      env.fail($sformatf(
               "%s: %0d requests and DMA lines open past the wait bound of %0d cycles (DMA lines by their place in the bridge's queue) at cycle %0d",
               test,
               late,
               limit,
               env.ref_model.cycle
               ));
    endtask

    // The bound is the one the reference model holds every request to,
    // with the limits of the run in force
    task hang_watchdog(string test);
      first_seen.delete();
      while (!hang_stop) begin
        longint limit;
        env.cycles(HangPoll);
        limit = env.ref_model.request_timeout;
        if (late_requests(limit, 1'b0, test) != 0) begin
          hang_seen = 1'b1;
          hang_stop = 1'b1;
          report_hang(test, limit);
        end
      end
    endtask

    task dir_c9_state_pressure_dma(int unsigned cycles);
      int unsigned limit;
      lnc_random draw;
      string test;
      if (!$value$plusargs("retry_limit=%d", limit)) limit = 1;
      test = $sformatf("dir_c9 (retry limit %0d)", limit);
      draw = new(lnc_random::derive(env.stimulus_seed, 99, 9));
      pick_hang_lines();
      env.set_retry_limit(limit);
      env.set_memory(HangMemory, 0, 100);
      for (int h = 0; h < int'(cfg.num_homes); h++) env.memories[h].write_latency = HangMemory;
      for (int n = 0; n < int'(nodes); n++) begin
        env.cores[n].max_outstanding = HangOpen;
        env.cores[n].lookahead = 2 * HangOpen;
      end
      hang_stop = 1'b0;
      hang_seen = 1'b0;
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      $display("%s: %0d lines over %0d state entries, %0d cycles of traffic", test,
               hang_lines.size(), 1 << (cfg.mem_bytes_log2 - LineOffsetWidth - 7), cycles);

      fork
        hang_watchdog(test);
        begin
          fork
            hang_cores(cycles);
            hang_dma(cycles, draw);
          join
          while (!hang_stop && (!env.cores_idle() || env.dma.pending() != 0)) env.cycles(1);
          hang_stop = 1'b1;
        end
      join

      // A hung cluster never drains, so the test ends here
      if (hang_seen) begin
        env.summary(test);
        $fatal(1, "%s: stopped by the request watchdog", test);
      end
      $display("%s: every request completed", test);
    endtask

    // A core's own recall against a whole-line DMA write

    localparam line_addr_t OwnRecallLine = line_addr_t'('h325);
    localparam int OwnRecallCore = 2;
    localparam int OwnRecallEarliest = -6;
    localparam int OwnRecallLatest = 24;
    localparam int unsigned OwnRecallKinds = 5;

    // How the line is held before the two requests
    localparam int SetupL2Modified = 0;
    localparam int SetupL1Modified = 1;
    localparam int SetupShared = 2;

    int unsigned recall_delays[4] = '{0, 6, 12, 20};

    function void give_up(string text);
      env.fail(text);
      $fatal(1, "%s", text);
    endfunction

    function longint last_recall(int core, line_addr_t line);
      return env.cores[core].recall_taken.exists(line) ? env.cores[core].recall_taken[line] : -1;
    endfunction

    function string open_text(lnc_core_op op, string what);
      if (op.done) return "";
      return $sformatf(" %s%s", what, op.accepted < 0 ? " (not accepted)" :
                       $sformatf(" (accepted at cycle %0d)", op.accepted));
    endfunction

    // Every L1 gives the line back, then the core's line is set up. The
    // core sends its two requests gap cycles apart, and the DMA port writes
    // the whole line offset cycles after the first of them (before it when
    // negative). Counts in reached the trials in which the core took a
    // recall of the line while the DMA write and one of its requests were
    // open.
    task own_recall_trial(string where, int core, addr_t addr, int setup, core_op_e first_kind,
                          core_op_e second_kind, int unsigned gap, int offset, int unsigned delay,
                          logic [63:0] tag, inout int unsigned reached);
      line_addr_t line;
      lnc_core_op op;
      lnc_core_op first;
      lnc_core_op second;
      lnc_axi_txn txn;
      int unsigned first_at;
      int unsigned dma_at;
      int unsigned last_at;
      longint seen;
      longint limit;
      longint waited;
      bit met;
      line = line_of(addr);

      // Starting state
      for (int n = 0; n < int'(nodes); n++) run_op(n, make_op(OpEvict, addr));
      case (setup)
        SetupL2Modified: begin
          store(core, addr, tag);
          run_op(core, make_op(OpEvict, addr));
        end
        SetupL1Modified: store(core, addr, tag);
        default: begin
          store(other_core(core, 0), addr, tag);
          load(core, addr, op);
        end
      endcase
      env.cycles(loop_cycles());

      env.cores[core].set_answer_delay(delay, delay);
      first = request_op(first_kind, addr + 40'd8, tag | 64'h1);
      second = request_op(second_kind, addr + 40'd16, tag | 64'h2);
      txn = env.dma.make(1'b1, 4'd3, addr, 1, 5, AxiBurstIncr);
      env.dma.expect_bridge(txn);
      first_at = offset < 0 ? -offset : 0;
      dma_at = offset < 0 ? 0 : offset;
      last_at = first_at + gap > dma_at ? first_at + gap : dma_at;
      seen = last_recall(core, line);
      met = 1'b0;
      for (int unsigned t = 0; t <= last_at; t++) begin
        if (t == dma_at) env.dma.submit(txn);
        if (t == first_at) env.cores[core].push(first);
        if (t == first_at + gap) env.cores[core].push(second);
        env.cycles(1);
      end

      limit = env.ref_model.request_timeout;
      waited = 0;
      while (!(first.done && second.done && txn.done) && waited < limit) begin
        env.cycles(1);
        waited++;
        if (last_recall(core, line) != seen) begin
          seen = last_recall(core, line);
          if (txn.aw_sent && !txn.done && (!first.done || !second.done)) met = 1'b1;
        end
      end
      if (!(first.done && second.done && txn.done))
        give_up($sformatf(
                "%s: still open %0d cycles after the last of the three started:%s%s%s; core%0d holds the line %s, last recall of it taken at cycle %0d",
                where,
                limit,
                open_text(first, core_op_name(first.sent)),
                open_text(second, core_op_name(second.sent)),
                txn.done ? "" : " the DMA write",
                core,
                env.cores[core].holds(line) ? state_name(env.cores[core].l1[line].state) : "I",
                seen
                ));
      note(first);
      note(second);
      if (met) reached++;

      // Any recall the write owes the L1 has been taken by now
      env.cycles(2 * loop_cycles() + 2 * (delay + 1) + 20);
      if (env.cores[core].holds(line) &&
          !env.ref_model.lines[line].has_value(env.cores[core].l1[line].data))
        env.fail($sformatf(
                 "%s: core%0d still holds the line %s, with a value that is not the line's latest, %0d cycles after the DMA write's B response",
                 where,
                 core,
                 state_name(env.cores[core].l1[line].state),
                 env.dma.cycle - txn.finished
                 ));
      load(core, addr + 40'd8, op);
      load(other_core(core, 1), addr + 40'd16, op);
    endtask

    // Node 2's L2 holds the line M and its L1 nothing. Core 2 sends
    // ReadUnique and at once ReadShared of the line, and stores after the
    // first fill, while the DMA port writes the whole line.
    task dir_own_recall_meets_dma_write();
      string test;
      int unsigned reached;
      int unsigned trials;
      test = "dir_own_recall_meets_dma_write";
      env.cores[OwnRecallCore].same_line_limit = 2;
      reached = 0;
      trials = 0;
      foreach (recall_delays[d]) begin
        for (int offset = OwnRecallEarliest; offset <= OwnRecallLatest; offset++) begin
          own_recall_trial($sformatf(
                           "%s: line 0x%010h, recalls answered after %0d cycles, DMA write at %0d cycles from the ReadUnique",
                           test, addr_of(OwnRecallLine), recall_delays[d], offset),
                           OwnRecallCore, addr_of(OwnRecallLine), SetupL2Modified, CoreReadUnique,
                           CoreReadShared, 0, offset, recall_delays[d],
                           {16'h0a10, 16'(d), 32'((offset - OwnRecallEarliest) * 256)}, reached);
          trials++;
        end
      end
      $display("%s: %0d trials, in %0d of them core%0d took a recall of the line while the DMA write and one of its requests were open",
               test, trials, reached, OwnRecallCore);
      require(reached != 0, "no recall of the line was taken while the DMA write was open");
      env.cores[OwnRecallCore].same_line_limit = 1;
      env.cores[OwnRecallCore].set_answer_delay(1, 6);
    endtask

    // Random pairs of requests of one core to one line, each beside a
    // whole-line DMA write
    task dir_own_recall_pairs(int unsigned trials);
      string test;
      lnc_random draw;
      core_op_e kinds[OwnRecallKinds];
      int unsigned reached;
      test = "dir_own_recall_pairs";
      kinds = '{CoreReadShared, CoreReadUnique, CoreUpgrade, CoreCleanLine, CoreFlushLine};
      draw = new(lnc_random::derive(env.stimulus_seed, 99, 12));
      set_same_line(2);
      reached = 0;
      for (int unsigned trial = 0; trial < trials; trial++) begin
        int core;
        int setup;
        core_op_e first_kind;
        core_op_e second_kind;
        int unsigned gap;
        int offset;
        int unsigned delay;
        addr_t addr;
        core = int'(draw.below(nodes));
        setup = int'(draw.below(3));
        first_kind = kinds[draw.below(OwnRecallKinds)];
        second_kind = kinds[draw.below(OwnRecallKinds)];
        gap = draw.below(4);
        offset = int'(draw.pick(0, OwnRecallLatest - OwnRecallEarliest)) + OwnRecallEarliest;
        delay = recall_delays[draw.below(4)];
        addr = case_line(0, int'(draw.below(2)));
        own_recall_trial($sformatf(
                         "%s: trial %0d, line 0x%010h, core%0d from setup %0d sends %s and %s %0d cycles later, recalls answered after %0d cycles, DMA write at %0d cycles from the first",
                         test, trial, addr, core, setup, core_op_name(first_kind),
                         core_op_name(second_kind), gap, delay, offset),
                         core, addr, setup, first_kind, second_kind, gap, offset, delay,
                         {16'h0a11, 16'(trial), 32'h0}, reached);
      end
      $display("%s: %0d trials, in %0d of them the core took a recall of the line while the DMA write and one of its requests were open",
               test, trials, reached);
      require(reached != 0, "no recall of the line was taken while the DMA write was open");
      set_same_line(1);
      for (int n = 0; n < int'(nodes); n++) env.cores[n].set_answer_delay(1, 6);
    endtask

    // State entries whose reads always fail

    localparam int HomeReadBit = 4;
    localparam int HomeErrorAddrLow = 'h030;
    localparam int HomeErrorAddrHigh = 'h034;
    localparam int HomeNacksStateMiss = 'h218;
    localparam int EntryLines = 128;
    localparam int unsigned OtherEntryDelay = 300;
    localparam int unsigned StateWays = 2;
    localparam int unsigned FillReads = 4;

    // Line index of an entry of one home, and the entry's address, as the
    // Home state cache document lays out the region
    function line_addr_t entry_line(int home, int unsigned entry, int unsigned index);
      line_addr_t number;
      number = line_addr_t'(entry * EntryLines + index);
      if (cfg.num_homes == 1) return number;
      return ((number >> 1) << 2) | (line_addr_t'(home) << 1) | (number & 1);
    endfunction

    function addr_t entry_addr(line_addr_t line);
      addr_t number;
      addr_t region;
      region = state_region_base(cfg);
      if (cfg.num_homes == 1) return region + (addr_t'(line / EntryLines) << 5);
      number = addr_t'({line[LineAddrWidth-1:2], line[0]} / EntryLines);
      return region + ((number >> 2) << 8) + (addr_t'(line_home(cfg, line)) << 7) +
          ((number & 3) << 5);
    endfunction

    // A rule on every read of the line's state entry, with no limit. With
    // SLVERR it fails the entry. With OKAY, added behind a failing rule, it
    // answers once that rule is spent, so the two rules together count every
    // read of the entry.
    function lnc_axi_error_rule entry_rule(line_addr_t line, logic [1:0] resp);
      lnc_axi_mem_model memory;
      addr_t entry;
      memory = env.memories[line_home(cfg, line)];
      entry = entry_addr(line);
      memory.inject_error(entry, entry + 40'd31, 1'b0, resp, -1);
      return memory.rules[memory.rules.size()-1];
    endfunction

    task wait_until(lnc_core_op ops[$], longint start, longint limit, output bit all_done);
      forever begin
        all_done = 1'b1;
        foreach (ops[i]) if (!ops[i].done) all_done = 1'b0;
        if (all_done || env.ref_model.cycle - start >= limit) return;
        env.cycles(1);
      end
    endtask

    task report_entry_hang(string what, int core, int home, lnc_axi_error_rule failing[$]);
      logic [31:0] reissues;
      logic [31:0] nacks;
      int unsigned answered;
      answered = 0;
      foreach (failing[i]) answered += failing[i].answered;
      env.read_reg(lnc_reg_map::node_counter(core, lnc_reg_map::NodeReissues), reissues);
      env.read_reg(HomeNacksStateMiss + 64 * home, nacks);
      give_up($sformatf(
              "%s was not answered in %0d cycles; NODE_REISSUES of node %0d reads %0d, HOME_NACKS_STATE_MISS of home %0d reads %0d, and the memory has answered %0d reads of the failing entries with SLVERR",
              what, env.ref_model.request_timeout, core, reissues, home, nacks, answered));
    endtask

    // The failed reads set HOME_READ of the home, record the address of one
    // of the entries as a read error, and raise the interrupt, which the
    // test enabled for home errors
    task check_entry_error(string test, int home, addr_t entries[$]);
      logic [31:0] status;
      logic [31:0] low;
      logic [31:0] high;
      addr_t recorded;
      bit known;
      env.read_reg(lnc_reg_map::ErrorStatus, status);
      env.read_reg(HomeErrorAddrLow + 8 * home, low);
      env.read_reg(HomeErrorAddrHigh + 8 * home, high);
      recorded = {high[7:0], low};
      known = 1'b0;
      foreach (entries[i]) if (entries[i] == recorded) known = 1'b1;
      if (!status[HomeReadBit+home])
        env.fail($sformatf("%s: ERROR_STATUS reads 0x%08h, HOME_READ of home %0d clear", test,
                           status, home));
      if (!known || high[16])
        env.fail($sformatf(
                 "%s: HOME_ERROR_ADDR of home %0d records a %s error at 0x%010h, not a read of a failing entry",
                 test, home, high[16] ? "write" : "read", recorded));
      if (env.apb.vif.irq !== 1'b1)
        env.fail($sformatf("%s: the interrupt is low with ERROR_STATUS 0x%08h", test, status));
    endtask

    task finish_op(string what, int core, lnc_core_op op, int home, lnc_axi_error_rule failing[$]);
      lnc_core_op ops[$];
      bit done;
      ops.push_back(op);
      env.cores[core].push(op);
      wait_until(ops, env.ref_model.cycle, env.ref_model.request_timeout, done);
      if (!done) report_entry_hang(what, core, home, failing);
      note(op);
    endtask

    function string outcome(lnc_core_op op);
      if (op.error) return "Error";
      return $sformatf("a fill %s", state_name(op.fill_state));
    endfunction

    // Every read of entry 1 of home 0 fails and core 0 reads a line of it.
    // Memory then reads well, but core 1 and a DMA read still get errors for
    // other lines of the entry while the given-up entry is cached. Lines of
    // the other entries of its state-cache set push it out, and core 2 then
    // reads a line of it.
    task dir_state_entry_always_fails();
      string test;
      int home;
      int unsigned entry;
      int unsigned sets;
      line_addr_t line;
      line_addr_t second;
      line_addr_t dma_line;
      line_addr_t last;
      line_addr_t others[$];
      lnc_axi_error_rule failing[$];
      lnc_axi_error_rule counter;
      addr_t entries[$];
      lnc_core_op op;
      lnc_axi_txn txn;
      longint start;
      int unsigned reads;
      int unsigned checked;
      test = "dir_state_entry_always_fails";
      home = 0;
      entry = 1;
      sets = cfg.state_cache_entries / StateWays;
      line = entry_line(home, entry, 0);
      second = entry_line(home, entry, 'h43);
      dma_line = entry_line(home, entry, 'h21);
      last = entry_line(home, entry, 'h7e);
      for (int way = 1; way <= StateWays; way++) begin
        line_addr_t other;
        other = entry_line(home, entry + way * sets, 'h10 + way);
        if (!in_memory(cfg, addr_of(other)) || in_state_region(cfg, addr_of(other)))
          give_up($sformatf("%s: entry %0d of home %0d has no line 0x%0h outside the state region",
                            test, entry + way * sets, home, other));
        others.push_back(other);
      end
      env.ref_model.allow_error_responses = 1'b1;
      failing.push_back(entry_rule(line, AxiRespSlverr));
      counter = entry_rule(line, AxiRespOkay);
      entries.push_back(entry_addr(line));
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;

      // Four failed reads, then the entry is given up
      op = request_op(CoreReadShared, addr_of(line), 0);
      finish_op($sformatf("%s: core0's ReadShared of line 0x%0h", test, line), 0, op, home, failing);
      $display("%s: core0's ReadShared of line 0x%0h ended with %s %0d cycles after it was accepted, after %0d failed reads of entry 0x%010h",
               test, line, outcome(op), op.finished - op.accepted, failing[0].answered, entries[0]);
      if (!op.error)
        env.fail($sformatf("%s: core0's ReadShared of line 0x%0h ended with %s although every read of its entry failed",
                           test, line, outcome(op)));
      if (failing[0].answered != FillReads)
        env.fail($sformatf("%s: the home read entry 0x%010h %0d times before core0's read ended, not %0d",
                           test, entries[0], failing[0].answered, FillReads));
      check_entry_error(test, home, entries);

      // Memory reads well, but the given-up entry is still cached
      failing[0].count = 0;
      env.write_reg(lnc_reg_map::ErrorStatus, 32'(1) << (HomeReadBit + home));
      reads = failing[0].answered + counter.answered;
      op = make_op(OpLoad, addr_of(second) + 40'd8);
      finish_op($sformatf("%s: core1's read of line 0x%0h while the entry is cached", test, second),
                1, op, home, failing);
      $display("%s: core1's read of line 0x%0h while the given-up entry is cached ended with %s", test,
               second, outcome(op));
      if (!op.error)
        env.fail($sformatf("%s: core1's read of line 0x%0h ended with %s while its given-up entry was cached",
                           test, second, outcome(op)));

      txn = env.dma.make(1'b0, 4'd3, addr_of(dma_line), 1, 5, AxiBurstIncr);
      txn.expect_resp = AxiRespSlverr;
      env.dma.submit(txn);
      start = env.ref_model.cycle;
      while (!txn.done && env.ref_model.cycle - start < env.ref_model.request_timeout) env.cycles(1);
      if (!txn.done)
        give_up($sformatf("%s: the DMA read of line 0x%0h was not answered in %0d cycles", test,
                          dma_line, env.ref_model.request_timeout));
      if (!txn.read_data.exists(dma_line))
        give_up($sformatf("%s: the DMA master kept no data of line 0x%0h", test, dma_line));
      if (txn.r_beats != 2 || txn.resp != AxiRespSlverr || txn.read_mask[dma_line] != '1 ||
          txn.read_data[dma_line] != '0)
        env.fail($sformatf("%s: the DMA read of line 0x%0h ended with %0d beats, response %0d and data %0h while its given-up entry was cached",
                           test, dma_line, txn.r_beats, txn.resp, txn.read_data[dma_line]));
      if (failing[0].answered + counter.answered != reads)
        env.fail($sformatf("%s: the home read entry 0x%010h %0d more times while it was cached", test,
                           entries[0], failing[0].answered + counter.answered - reads));

      // Other entries of the set push it out of the state cache
      foreach (others[i]) begin
        op = make_op(OpLoad, addr_of(others[i]));
        finish_op($sformatf("%s: core0's read of line 0x%0h", test, others[i]), 0, op, home, failing);
        if (op.error)
          env.fail($sformatf("%s: core0's read of line 0x%0h, whose entry reads well, ended in Error",
                             test, others[i]));
      end

      checked = env.ref_model.loads_checked;
      op = make_op(OpLoad, addr_of(last) + 40'd16);
      finish_op($sformatf("%s: core2's read of line 0x%0h after the entry left the state cache", test,
                          last), 2, op, home, failing);
      $display("%s: core2's read of line 0x%0h after the entry left the state cache ended with %s after %0d more reads of the entry",
               test, last, outcome(op), failing[0].answered + counter.answered - reads);
      if (op.error || op.answer != RspFill)
        env.fail($sformatf("%s: core2's read of line 0x%0h ended with %s, not a fill, after its entry left the state cache",
                           test, last, outcome(op)));
      if (env.ref_model.loads_checked == checked)
        env.fail($sformatf("%s: the reference model checked no data of core2's read", test));
      if (failing[0].answered + counter.answered != reads + 1)
        env.fail($sformatf("%s: the home read entry 0x%010h %0d times after it was given up, not once",
                           test, entries[0], failing[0].answered + counter.answered - reads));
      lnc_ring_stats::measuring = 1'b0;
      check_answered(test);
    endtask

    // Four entries of home 0 fail every read, a core reads a line of each,
    // and 300 cycles later a line of an entry that reads well and is not
    // in the state cache
    task dir_failing_entries_spare_other_fills();
      string test;
      int unsigned bad_entries[4] = '{1, 2, 3, 4};
      int unsigned good_entry;
      int cores[4] = '{0, 1, 2, 0};
      lnc_axi_error_rule failing[$];
      addr_t entries[$];
      lnc_core_op ops[$];
      lnc_core_op other[$];
      line_addr_t line;
      longint start;
      bit done;
      test = "dir_failing_entries_spare_other_fills";
      good_entry = 6;
      line = entry_line(0, good_entry, 'h25);
      if (!in_memory(cfg, addr_of(line)) || in_state_region(cfg, addr_of(line)))
        give_up($sformatf("%s: the memory has no line 0x%0h outside the state region", test, line));
      env.ref_model.allow_error_responses = 1'b1;
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;

      foreach (bad_entries[i]) begin
        line_addr_t bad;
        bad = entry_line(0, bad_entries[i], 'h10 + i);
        failing.push_back(entry_rule(bad, AxiRespSlverr));
        entries.push_back(entry_addr(bad));
        ops.push_back(request_op(CoreReadShared, addr_of(bad), 0));
      end
      start = env.ref_model.cycle;
      foreach (ops[i]) env.cores[cores[i]].push(ops[i]);
      env.cycles(OtherEntryDelay);

      other.push_back(request_op(CoreReadShared, addr_of(line), 0));
      env.cores[2].push(other[0]);
      wait_until(other, env.ref_model.cycle, env.ref_model.request_timeout, done);
      if (!done)
        report_entry_hang($sformatf("%s: core2's ReadShared of line 0x%0h (its entry reads well)", test, line),
                          2, 0, failing);
      note(other[0]);
      if (other[0].error)
        env.fail($sformatf("%s: core2's ReadShared of line 0x%0h, whose entry reads well, ended in Error",
                           test, line));

      wait_until(ops, start, env.ref_model.request_timeout, done);
      foreach (ops[i])
        if (!ops[i].done)
          report_entry_hang($sformatf("%s: core%0d's ReadShared of 0x%010h (its entry fails)", test,
                                      cores[i], ops[i].addr), cores[i], 0, failing);
      foreach (ops[i]) begin
        note(ops[i]);
        $display("%s: core%0d's ReadShared of 0x%010h ended with %s after %0d cycles", test,
                 cores[i], ops[i].addr, ops[i].error ? "Error" : "a fill",
                 ops[i].finished - ops[i].accepted);
      end
      $display("%s: core2's ReadShared of line 0x%0h was answered %0d cycles after it was accepted",
               test, line, other[0].finished - other[0].accepted);
      check_entry_error(test, 0, entries);

      foreach (failing[i]) failing[i].count = 0;
      lnc_ring_stats::measuring = 1'b0;
      check_answered(test);
    endtask


    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "dir_c6_second_read_after_write": dir_c6_second_read_after_write();
        "dir_c7_error_fill_drops_shared_copy": dir_c7_error_fill_drops_shared_copy();
        "dir_c9_state_pressure_dma": dir_c9_state_pressure_dma(size);
        "dir_own_recall_meets_dma_write": dir_own_recall_meets_dma_write();
        "dir_own_recall_pairs": dir_own_recall_pairs(size);
        "dir_state_entry_always_fails": dir_state_entry_always_fails();
        "dir_failing_entries_spare_other_fills": dir_failing_entries_spare_other_fills();
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
