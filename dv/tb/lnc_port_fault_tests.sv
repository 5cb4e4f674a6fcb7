// Tests of faults found at the cluster's ports
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_port_fault_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;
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

    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "dir_c6_second_read_after_write": dir_c6_second_read_after_write();
        "dir_c7_error_fill_drops_shared_copy": dir_c7_error_fill_drops_shared_copy();
        "dir_c9_state_pressure_dma": dir_c9_state_pressure_dma(size);
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
