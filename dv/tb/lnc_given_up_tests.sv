// Tests of lines whose state entry the home gave up
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_given_up_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;
  import lnc_axi_mem_model_pkg::*;
  import lnc_dma_master_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_port_fault_tests_pkg::*;

  class lnc_given_up_tests extends lnc_port_fault_tests;
    localparam int GivenUpHome = 0;
    localparam int unsigned GivenUpEntry = 1;
    localparam int unsigned SettleLoops = 8;

    // Line reads of the late-notice test, just inside the memory read
    // latency of the Interface document
    localparam int unsigned SlowLineRead = 240;

    // The entry under test and the memory rules that count its traffic. The
    // failing rule stays in place and is switched with its count.
    addr_t given_entry;
    lnc_axi_error_rule failing[$];
    lnc_axi_error_rule good_reads;
    lnc_axi_error_rule entry_writes;
    int unsigned eviction_round;
    longint replies_before;
    longint kept_before;

    function new(lnc_cluster_env env);
      super.new(env);
      eviction_round = 0;
    endfunction

    // Setup and memory rules

    function void watch_entry(string test, line_addr_t line);
      lnc_axi_mem_model memory;
      if (!in_memory(cfg, addr_of(line)) || in_state_region(cfg, addr_of(line)))
        give_up($sformatf("%s: line 0x%0h is not a line of memory outside the state region", test,
                          line));
      memory = env.memories[line_home(cfg, line)];
      given_entry = entry_addr(line);
      failing.delete();
      failing.push_back(entry_rule(line, AxiRespSlverr));
      failing[0].count = 0;
      good_reads = entry_rule(line, AxiRespOkay);
      memory.inject_error(given_entry, given_entry + 40'd31, 1'b1, AxiRespOkay, -1);
      entry_writes = memory.rules[memory.rules.size()-1];
      env.ref_model.allow_error_responses = 1'b1;
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      $display("%s: line 0x%0h, entry 0x%010h, request bound %0d cycles", test, line, given_entry,
               env.ref_model.request_timeout);
    endfunction

    // The home's DataReplies with error, counted by the ring monitor
    function void mark_replies();
      replies_before = lnc_ring_stats::error_replies[home_stop_id(GivenUpHome)];
      kept_before = lnc_ring_stats::kept_error_replies[home_stop_id(GivenUpHome)];
    endfunction

    function void check_replies(string test, string what, int unsigned count, bit kept);
      longint replies;
      longint kept_replies;
      replies = lnc_ring_stats::error_replies[home_stop_id(GivenUpHome)] - replies_before;
      kept_replies = lnc_ring_stats::kept_error_replies[home_stop_id(GivenUpHome)] - kept_before;
      $display("%s: the home sent %0d DataReplies with error for %s, %0d of them with keep_shared",
               test, replies, what, kept_replies);
      if (replies != count || kept_replies != (kept ? count : 0))
        env.fail($sformatf(
                 "%s: the home sent %0d DataReplies with error for %s, %0d of them with keep_shared, not %0d with keep_shared %s",
                 test, replies, what, kept_replies, count, kept ? "set" : "clear"));
    endfunction

    function void fail_entry();
      failing[0].count = -1;
    endfunction

    function void heal_entry();
      failing[0].count = 0;
    endfunction

    function int unsigned entry_reads();
      return failing[0].answered + good_reads.answered;
    endfunction

    function logic [63:0] memory_word(addr_t addr);
      line_addr_t line;
      line = line_of(addr);
      return take_word(env.memories[line_home(cfg, line)].peek_line(line), offset_of(addr), 8);
    endfunction

    // Ring order

    function int ring_position(stop_id_t stop);
      for (int p = 0; p < int'(num_stops(cfg)); p++)
        if (stop_at_position(cfg, p) == stop) return p;
      return -1;
    endfunction

    function int unsigned ring_distance(stop_id_t from, stop_id_t to);
      int stops;
      stops = int'(num_stops(cfg));
      return int'(((ring_position(to) - ring_position(from)) % stops + stops) % stops);
    endfunction

    // A probe of the source passes stop a before stop b
    function bit passes_first(stop_id_t source, stop_id_t a, stop_id_t b);
      return ring_distance(source, a) < ring_distance(source, b);
    endfunction

    // Requests

    task expect_done(string what, int core, lnc_core_op op);
      finish_op(what, core, op, GivenUpHome, failing);
      if (op.error || op.answer != RspDone)
        env.fail($sformatf("%s ended with %s, not Done", what, outcome(op)));
    endtask

    task expect_error(string what, int core, lnc_core_op op);
      finish_op(what, core, op, GivenUpHome, failing);
      if (!op.error) env.fail($sformatf("%s ended with %s, not Error", what, outcome(op)));
    endtask

    // A read must be a fill with the expected word, which the reference
    // model checks as well
    task expect_fill(string what, int core, addr_t addr, logic [63:0] value);
      lnc_core_op op;
      int unsigned checked;
      longint start;
      checked = env.ref_model.loads_checked;
      start = env.ref_model.cycle;
      op = make_op(OpLoad, addr);
      finish_op(what, core, op, GivenUpHome, failing);
      $display("%s ended with %s after %0d cycles, word %0h", what, outcome(op),
               env.ref_model.cycle - start, op.result);
      if (op.error || op.answer != RspFill)
        env.fail($sformatf("%s ended with %s, not a fill", what, outcome(op)));
      else if (op.result !== value)
        env.fail($sformatf("%s read %0h at 0x%010h, not %0h", what, op.result, addr, value));
      if (env.ref_model.loads_checked == checked)
        env.fail($sformatf("%s: the reference model checked no data", what));
    endtask

    // CleanLines of lines that nobody holds, in two other entries of the
    // set, push the entry out of the two-way state cache whatever the order
    // of the set. A CleanLine changes no bits, so the other entries stay
    // clean and are never written back.
    function lnc_core_op eviction_op(int unsigned way);
      int unsigned sets;
      line_addr_t other;
      sets  = cfg.state_cache_entries / StateWays;
      other = entry_line(GivenUpHome, GivenUpEntry + way * sets, 'h10 + 4 * eviction_round + way);
      if (!in_memory(cfg, addr_of(other)) || in_state_region(cfg, addr_of(other)))
        give_up($sformatf("entry %0d has no line 0x%0h outside the state region",
                          GivenUpEntry + way * sets, other));
      return make_op(OpClean, addr_of(other));
    endfunction

    task evict_entry(string test, int core);
      for (int unsigned way = 1; way <= StateWays; way++)
        expect_done($sformatf("%s: core%0d's CleanLine of a line of another entry", test, core),
                    core, eviction_op(way));
      eviction_round++;
    endtask

    // The entry leaves the state cache with its own bits written back
    task evict_written(string test, int core, string what);
      int unsigned writes;
      writes = entry_writes.answered;
      evict_entry(test, core);
      env.cycles(SettleLoops * loop_cycles());
      require(entry_writes.answered == writes + 1, $sformatf(
              "%s: entry 0x%010h was written %0d times when %s, not once", test, given_entry,
              entry_writes.answered - writes, what));
    endtask

    // The hand-back was sent while every read of the entry fails, so the
    // home can only take it once the fill has given the entry up
    task wait_given_up(string test, int unsigned failed_before, string what);
      longint start;
      start = env.ref_model.cycle;
      while (failing[0].answered - failed_before < FillReads &&
             env.ref_model.cycle - start < env.ref_model.request_timeout)
        env.cycles(1);
      env.cycles(SettleLoops * loop_cycles());
      $display("%s: entry 0x%010h given up after %0d failed reads, %0d cycles after %s", test,
               given_entry, failing[0].answered - failed_before, env.ref_model.cycle - start,
               what);
      require(failing[0].answered - failed_before == FillReads, $sformatf(
              "%s: the home read entry 0x%010h %0d times after %s, not %0d", test, given_entry,
              failing[0].answered - failed_before, what, FillReads));
    endtask

    // The memory reads well again and the entry is pushed out. It is partly
    // known now, so the slot reads it once, merges it and writes it back.
    task evict_merged(string test, int core);
      int unsigned reads;
      int unsigned writes;
      heal_entry();
      reads  = entry_reads();
      writes = entry_writes.answered;
      evict_entry(test, core);
      env.cycles(SettleLoops * loop_cycles());
      $display("%s: eviction of the partly known entry read it %0d times and wrote it %0d times",
               test, entry_reads() - reads, entry_writes.answered - writes);
      if (entry_reads() != reads + 1 || entry_writes.answered != writes + 1)
        env.fail($sformatf(
                 "%s: the eviction of entry 0x%010h after a hand-back read it %0d times and wrote it %0d times, not once each",
                 test, given_entry, entry_reads() - reads, entry_writes.answered - writes));
    endtask

    // No probe came back without exactly one answer, and no protocol error
    // was raised or counted
    task check_protocol(string test);
      logic [31:0] status;
      logic [31:0] count;
      check_answered(test);
      env.read_reg(lnc_reg_map::ErrorStatus, status);
      if ((status & lnc_reg_map::ProtocolErrors) != 0)
        env.fail($sformatf("%s: ERROR_STATUS 0x%08h reports a protocol error", test, status));
      for (int i = 0; i < 4; i++) begin
        env.read_reg(lnc_reg_map::ErrorCounters + 4 * i, count);
        if (count != 0)
          env.fail($sformatf("%s: error counter at 0x%03h reads %0d", test,
                             lnc_reg_map::ErrorCounters + 4 * i, count));
      end
    endtask

    // An owner's line whose entry is written back dirty and then fails
    // every read

    // Core owner takes the line M with value, and the entry goes back to
    // memory with the line dirty
    task own_and_write_back(string test, int owner, int other, addr_t addr, logic [63:0] value);
      lnc_core_op op;
      op = make_op(OpStore, addr, 8, value);
      finish_op($sformatf("%s: core%0d's store", test, owner), owner, op, GivenUpHome, failing);
      if (op.error || op.sent != CoreReadUnique)
        give_up($sformatf("%s: core%0d's store was sent as %s and ended with %s", test, owner,
                          core_op_name(op.sent), outcome(op)));
      evict_written(test, other, $sformatf("core%0d owned its line", owner));
    endtask

    // Hand-back kinds of the first tests
    localparam int HandWriteBack = 0;
    localparam int HandClean = 1;
    localparam int HandNotice = 2;
    localparam int HandOwnerReply = 3;

    // Core 2 owns the line (M, or E for the notice), the entry goes back to
    // memory dirty and then fails every read, and the line comes back to the
    // home in the way given. The memory then reads well, the entry is pushed
    // out, and a core reads the line. With merge_fails the memory keeps
    // failing while the entry is pushed out.
    task given_up_hand_back(string test, int kind, bit merge_fails);
      line_addr_t line;
      addr_t addr;
      logic [63:0] value;
      logic [63:0] expected;
      int owner;
      int requester;
      int reader;
      int unsigned failed;
      longint notices;
      lnc_core_op op;
      line  = entry_line(GivenUpHome, GivenUpEntry, 'h24 + kind);
      addr  = addr_of(line) + 40'd16;
      value = {32'h6e00_0000 | 32'(kind), 32'(line)};
      owner = 2;
      requester = 0;
      reader = 1;
      if (kind == HandOwnerReply) begin
        bit found;
        found = 1'b0;
        for (int r = 0; r < int'(nodes) && !found; r++) begin
          for (int o = 0; o < int'(nodes) && !found; o++) begin
            if (o == r || !passes_first(stop_id_t'(r), stop_id_t'(o), home_stop_id(GivenUpHome)))
              continue;
            requester = r;
            owner = o;
            found = 1'b1;
          end
        end
        if (!found) give_up($sformatf("%s: no node's probe passes another node before the home", test));
        reader = 0;
        while (reader == requester || reader == owner) reader++;
        $display("%s: node %0d's probe passes owner node %0d before the home", test, requester,
                 owner);
      end
      watch_entry(test, line);

      // The owner's line, and its entry written back
      if (kind == HandNotice) begin
        op = make_op(OpLoad, addr);
        finish_op($sformatf("%s: core%0d's read", test, owner), owner, op, GivenUpHome, failing);
        if (op.error || op.fill_state == LineI)
          give_up($sformatf("%s: core%0d's read ended with %s", test, owner, outcome(op)));
        expected = initial_word(addr);
        evict_written(test, reader, $sformatf("core%0d held its line E", owner));
      end else begin
        own_and_write_back(test, owner, reader, addr, value);
        expected = value;
      end

      // The hand-back, while every read of the entry fails
      fail_entry();
      failed = failing[0].answered;
      notices = lnc_ring_stats::notices[owner];
      case (kind)
        HandWriteBack: begin
          run_op(owner, make_op(OpEvict, addr));
          expect_done($sformatf("%s: core%0d's FlushLine", test, owner), owner,
                      make_op(OpFlush, addr));
        end
        HandClean: begin
          expect_done($sformatf("%s: core%0d's CleanLine", test, owner), owner,
                      make_op(OpClean, addr));
        end
        HandNotice: begin
          expect_done($sformatf("%s: core%0d's FlushLine", test, owner), owner,
                      make_op(OpFlush, addr));
        end
        default: begin
          op = make_op(OpLoad, addr);
          finish_op($sformatf("%s: core%0d's read of core%0d's line", test, requester, owner),
                    requester, op, GivenUpHome, failing);
          if (op.error || op.result !== value)
            env.fail($sformatf("%s: core%0d's read of core%0d's line ended with %s, word %0h, not %0h",
                               test, requester, owner, outcome(op), op.result, value));
        end
      endcase
      wait_given_up(test, failed, "the hand-back");
      if (kind == HandNotice) begin
        require(lnc_ring_stats::notices[owner] == notices + 1, $sformatf(
                "%s: node %0d sent %0d EvictNotices for its flush, not one", test, owner,
                lnc_ring_stats::notices[owner] - notices));
      end else begin
        require(memory_word(addr) === value, $sformatf(
                "%s: memory holds %0h at 0x%010h, not the handed-back %0h", test,
                memory_word(addr), addr, value));
      end
      $display("%s: the home took the hand-back of line 0x%0h while its entry was given up", test,
               line);

      // The entry leaves the state cache
      if (merge_fails) begin
        int unsigned reads;
        int unsigned writes;
        env.write_reg(lnc_reg_map::ErrorStatus, 32'(1) << (HomeReadBit + GivenUpHome));
        reads  = failing[0].answered;
        writes = entry_writes.answered;
        evict_entry(test, reader);
        env.cycles(SettleLoops * loop_cycles());
        $display("%s: eviction of the partly known entry failed %0d reads and wrote it %0d times",
                 test, failing[0].answered - reads, entry_writes.answered - writes);
        if (failing[0].answered != reads + FillReads || entry_writes.answered != writes + 1)
          env.fail($sformatf(
                   "%s: the eviction of entry 0x%010h, whose reads fail, read it %0d times and wrote it %0d times, not %0d and once",
                   test, given_entry, failing[0].answered - reads, entry_writes.answered - writes,
                   FillReads));
        begin
          addr_t entries[$];
          entries.push_back(given_entry);
          check_entry_error(test, GivenUpHome, entries);
        end
        heal_entry();
      end else begin
        evict_merged(test, reader);
      end

      expect_fill($sformatf("%s: core%0d's read of line 0x%0h after its entry was read again",
                            test, reader, line), reader, addr, expected);

      // Only the bytes that hold a known line were written, so the lines
      // that share the handed-back line's byte stay unknown, and a line of
      // another byte keeps the bits that memory held
      if (merge_fails) begin
        lnc_core_op store;
        addr_t kept;
        mark_replies();
        expect_error($sformatf("%s: core%0d's read of a line that stayed unknown", test, owner),
                     owner, make_op(OpLoad, addr_of(entry_line(GivenUpHome, GivenUpEntry, 'h25))));
        store = make_op(OpStore, addr_of(entry_line(GivenUpHome, GivenUpEntry, 'h27)), 8,
                        64'h6e06_0000_0000_0027);
        expect_error($sformatf("%s: core%0d's store to a line that stayed unknown", test, reader),
                     reader, store);
        env.cycles(SettleLoops * loop_cycles());
        check_replies(test, "the two lines that stayed unknown", 2, 1'b1);
        kept = addr_of(entry_line(GivenUpHome, GivenUpEntry, 'h61)) + 40'd8;
        expect_fill($sformatf("%s: core%0d's read of line 0x%0h, whose byte was not written", test,
                              owner, entry_line(GivenUpHome, GivenUpEntry, 'h61)), owner, kept,
                    initial_word(kept));
        expect_fill($sformatf("%s: core%0d's second read of line 0x%0h", test, owner, line), owner,
                    addr, expected);
      end
      check_protocol(test);
    endtask

    // Node 0 owns the line M and the entry is given up. Node 2, whose probe
    // reaches the home before node 0, sends ReadUnique and gets the home's
    // error reply, which slow memory holds back while the entry is pushed
    // out and read well again.
    task dir_given_up_late_notice();
      string test;
      line_addr_t line;
      line_addr_t other;
      line_addr_t reread;
      addr_t addr;
      logic [63:0] first;
      logic [63:0] second;
      int owner;
      int writer;
      int reader;
      int unsigned failed;
      longint notices;
      longint acks;
      longint start;
      lnc_core_op op;
      lnc_core_op write;
      lnc_core_op again;
      lnc_core_op pushers[$];
      bit done;
      test = "dir_given_up_late_notice";
      owner = 0;
      writer = 2;
      reader = 1;
      line = entry_line(GivenUpHome, GivenUpEntry, 'h35);
      other = entry_line(GivenUpHome, GivenUpEntry, 'h48);
      reread = entry_line(GivenUpHome, GivenUpEntry, 'h5a);
      addr = addr_of(line) + 40'd8;
      first = 64'h6e05_0000_0000_0001;
      second = 64'h6e05_0000_0000_0002;
      if (!passes_first(stop_id_t'(writer), home_stop_id(GivenUpHome), stop_id_t'(owner)))
        give_up($sformatf("%s: node %0d's probe does not reach the home before node %0d", test,
                          writer, owner));
      watch_entry(test, line);

      own_and_write_back(test, owner, reader, addr, first);

      // Core 1's read of another line of the entry gives it up
      fail_entry();
      failed = failing[0].answered;
      expect_error($sformatf("%s: core%0d's read of line 0x%0h while the entry fails", test,
                             reader, other), reader, make_op(OpLoad, addr_of(other)));
      require(failing[0].answered - failed == FillReads, $sformatf(
              "%s: the home read entry 0x%010h %0d times for core%0d's read, not %0d", test,
              given_entry, failing[0].answered - failed, reader, FillReads));
      heal_entry();
      env.memories[line_home(cfg, line)].slow_reads(addr_of(line), addr_of(line) + 40'd63,
                                                    SlowLineRead);

      // The home acks core 2's ReadUnique and reads the line slowly
      notices = lnc_ring_stats::notices[writer];
      acks = lnc_ring_stats::acks[writer];
      mark_replies();
      write = make_op(OpStore, addr, 8, 64'h0bad_0bad_0bad_0bad);
      env.cores[writer].push(write);
      start = env.ref_model.cycle;
      while (lnc_ring_stats::acks[writer] == acks && !write.done &&
             env.ref_model.cycle - start < env.ref_model.request_timeout)
        env.cycles(1);

      // The entry is pushed out and read well again meanwhile
      pushers.push_back(eviction_op(1));
      pushers.push_back(eviction_op(2));
      eviction_round++;
      env.cores[reader].push(pushers[0]);
      env.cores[owner].push(pushers[1]);
      wait_until(pushers, env.ref_model.cycle, env.ref_model.request_timeout, done);
      if (!done)
        report_entry_hang($sformatf("%s: the CleanLines of other entries", test), reader,
                          GivenUpHome, failing);
      again = make_op(OpClean, addr_of(reread));
      expect_done($sformatf("%s: core%0d's CleanLine of line 0x%0h after the entry was pushed out",
                            test, reader, reread), reader, again);

      pushers.delete();
      pushers.push_back(write);
      wait_until(pushers, start, env.ref_model.request_timeout, done);
      if (!done)
        report_entry_hang($sformatf("%s: core%0d's ReadUnique", test, writer), writer,
                          GivenUpHome, failing);
      note(write);
      env.memories[line_home(cfg, line)].clear_slow_reads();
      $display("%s: core%0d's ReadUnique ended with %s at cycle %0d (its response first shown at %0d), the entry was read well again by cycle %0d",
               test, writer, outcome(write), write.finished, write.first_data, again.finished);
      if (!write.error)
        env.fail($sformatf("%s: core%0d's ReadUnique of line 0x%0h ended with %s, not Error", test,
                           writer, line, outcome(write)));
      require(again.finished < write.first_data, $sformatf(
              "%s: the entry was read well at cycle %0d, not before core%0d's response at %0d",
              test, again.finished, writer, write.first_data));

      // Node 2 was granted nothing and sends no notice. Node 0 still owns
      // the line, and its core's store hits.
      env.cycles(SettleLoops * loop_cycles());
      if (lnc_ring_stats::notices[writer] != notices)
        env.fail($sformatf("%s: node %0d sent %0d EvictNotices after the error answer to its ReadUnique",
                           test, writer, lnc_ring_stats::notices[writer] - notices));
      check_replies(test, $sformatf("core%0d's ReadUnique", writer), 1, 1'b1);
      op = make_op(OpStore, addr, 8, second);
      run_op(owner, op);
      if (!op.hit)
        env.fail($sformatf("%s: core%0d's store to its M line sent %s", test, owner,
                           core_op_name(op.sent)));

      expect_fill($sformatf("%s: core%0d's read of core%0d's line", test, reader, owner), reader,
                  addr, second);
      op = make_op(OpLoad, addr);
      run_op(owner, op);
      if (!op.hit || op.result !== second)
        env.fail($sformatf("%s: core%0d's read of its line after core%0d's read %s with %0h", test,
                           owner, reader, op.hit ? "hit" : "missed", op.result));
      check_protocol(test);
    endtask

    // Nodes 0 and 1 share a line, its entry goes back to memory and is
    // given up, and core 0 writes the line
    task dir_given_up_upgrade_error();
      string test;
      line_addr_t line;
      addr_t addr;
      logic [63:0] value;
      int writer;
      int sharer;
      int later;
      int unsigned failed;
      longint notices;
      addr_t poisoned;
      lnc_core_op op;
      test = "dir_given_up_upgrade_error";
      writer = 0;
      sharer = 1;
      later = 2;
      line = entry_line(GivenUpHome, GivenUpEntry, 'h3c);
      addr = addr_of(line) + 40'd24;
      value = 64'h6e07_0000_0000_0007;
      watch_entry(test, line);

      load(sharer, addr, op);
      load(writer, addr, op);
      if (op.error || !env.cores[writer].holds(line) || env.cores[writer].l1[line].state != LineS)
        give_up($sformatf("%s: core%0d's read ended with %s and left no S copy", test, writer,
                          outcome(op)));
      evict_written(test, later, "two nodes shared its line");

      fail_entry();
      failed = failing[0].answered;
      notices = lnc_ring_stats::notices[writer];
      mark_replies();
      op = make_op(OpStore, addr, 8, 64'h0bad_0bad_0bad_0bad);
      expect_error($sformatf("%s: core%0d's store to its S line", test, writer), writer, op);
      $display("%s: core%0d's store was sent as %s and ended with %s after %0d failed reads of the entry",
               test, writer, core_op_name(op.sent), outcome(op), failing[0].answered - failed);
      require(op.sent == CoreUpgrade && failing[0].answered - failed == FillReads, $sformatf(
              "%s: core%0d's store was sent as %s, and the home read the entry %0d times", test,
              writer, core_op_name(op.sent), failing[0].answered - failed));

      env.cycles(SettleLoops * loop_cycles());
      if (lnc_ring_stats::notices[writer] != notices)
        env.fail($sformatf("%s: node %0d sent %0d EvictNotices after the error answer to its Upgrade",
                           test, writer, lnc_ring_stats::notices[writer] - notices));
      check_replies(test, $sformatf("core%0d's Upgrade", writer), 1, 1'b1);
      if (env.cores[writer].holds(line))
        env.fail($sformatf("%s: core%0d still holds the line %s after its Upgrade ended in Error",
                           test, writer, state_name(env.cores[writer].l1[line].state)));

      heal_entry();
      evict_entry(test, later);
      env.cycles(SettleLoops * loop_cycles());

      op = make_op(OpStore, addr, 8, value);
      finish_op($sformatf("%s: core%0d's store after the entry was read again", test, later),
                later, op, GivenUpHome, failing);
      if (op.error)
        env.fail($sformatf("%s: core%0d's store after the entry was read again ended with %s",
                           test, later, outcome(op)));
      expect_fill($sformatf("%s: core%0d's read after core%0d's store", test, sharer, later),
                  sharer, addr, value);
      expect_fill($sformatf("%s: core%0d's read after core%0d's store", test, writer, later),
                  writer, addr, value);
      op = make_op(OpStore, addr, 8, value + 1);
      finish_op($sformatf("%s: core%0d's second store", test, writer), writer, op, GivenUpHome,
                failing);
      if (op.error)
        env.fail($sformatf("%s: core%0d's second store ended with %s", test, writer, outcome(op)));
      expect_fill($sformatf("%s: core%0d's read after core%0d's second store", test, later,
                            writer), later, addr, value + 1);

      // A failed read of the line's data still grants M, and the line
      // comes back with an EvictNotice
      poisoned = addr_of(entry_line(GivenUpHome, 0, 'h30)) + 40'd8;
      env.memories[GivenUpHome].inject_error(poisoned & ~addr_t'(LineBytes - 1),
                                             (poisoned & ~addr_t'(LineBytes - 1)) + 40'd63, 1'b0,
                                             AxiRespSlverr, 1);
      notices = lnc_ring_stats::notices[sharer];
      mark_replies();
      expect_error($sformatf("%s: core%0d's store to a line whose data read fails", test, sharer),
                   sharer, make_op(OpStore, poisoned, 8, 64'h0bad_0bad_0bad_0bad));
      env.cycles(SettleLoops * loop_cycles());
      check_replies(test, "a failed read of a line's data", 1, 1'b0);
      if (lnc_ring_stats::notices[sharer] != notices + 1)
        env.fail($sformatf("%s: node %0d sent %0d EvictNotices after its M grant with error, not one",
                           test, sharer, lnc_ring_stats::notices[sharer] - notices));
      expect_fill($sformatf("%s: core%0d's read of the line whose data read failed", test, later),
                  later, poisoned, initial_word(poisoned));
      check_protocol(test);
    endtask

    // Upgrade racing the re-read of a given-up entry

    localparam int unsigned HeldRead = 2000;

    // A line of another entry of the given-up entry's state-cache set
    function line_addr_t set_line(int unsigned way, int unsigned index);
      int unsigned sets;
      sets = cfg.state_cache_entries / StateWays;
      return entry_line(GivenUpHome, GivenUpEntry + way * sets, index);
    endfunction

    // Let a held read of the given entry address return in this cycle
    function int release_read(int home, addr_t entry);
      lnc_axi_mem_model memory;
      int released;
      memory = env.memories[home];
      released = 0;
      foreach (memory.reads[i]) begin
        if (memory.reads[i].ax.addr >= entry && memory.reads[i].ax.addr <= entry + 40'd31 &&
            memory.reads[i].due > memory.cycle) begin
          memory.reads[i].due = memory.cycle;
          released++;
        end
      end
      return released;
    endfunction

    // One point of the sweep. Core 0 holds the line S and stores to it while
    // core 1's ReadUnique of the line gets the error answer. The set holds
    // the entries of the first two CleanLines when the race starts. The
    // other way is then taken by a fill of the set's fourth entry (pushed
    // during the failing reads, its read held back), so a CleanLine of a line
    // of the second entry can only evict the given-up entry, and a read of
    // another line of it by core 2 then reads it well. Offsets are cycles after the fourth failed read of
    // the entry. Returns whether core 0's Upgrade passed the home after the
    // good read and within one loop of the error answer.
    task upgrade_window_point(string test, int unsigned point, int unsigned latency,
                              int unsigned evict_at, int unsigned release_at,
                              int unsigned upgrade_at, output bit reached,
                              output longint margin);
      string where;
      line_addr_t line;
      line_addr_t trigger_line;
      addr_t addr;
      addr_t held_entry;
      logic [63:0] old_word;
      logic [63:0] writer_value;
      logic [63:0] requester_value;
      logic [63:0] expected;
      int writer;
      int requester;
      int helper;
      int unsigned failed;
      int unsigned good;
      int unsigned loop;
      longint start;
      longint failed_at;
      longint now;
      longint error_at;
      longint good_at[$];
      longint passes[$];
      lnc_core_op op;
      lnc_core_op write;
      lnc_core_op upgrade;
      lnc_core_op holder;
      lnc_core_op evictor;
      lnc_core_op trigger;
      lnc_core_op ops[$];
      bit pushed_holder;
      bit pushed_evictor;
      bit pushed_trigger;
      bit pushed_upgrade;
      bit released;
      bit done;
      writer = 0;
      requester = 1;
      helper = 2;
      loop = loop_cycles();
      if (point >= 48) give_up($sformatf("%s: point %0d has no fresh line in the entry", test, point));
      line = entry_line(GivenUpHome, GivenUpEntry, 'h20 + point);
      trigger_line = entry_line(GivenUpHome, GivenUpEntry, 'h50 + point);
      addr = addr_of(line) + 40'd8;
      writer_value = 64'h6e08_0000_0000_0000 | 64'(point);
      requester_value = 64'h6e09_0000_0000_0000 | 64'(point);
      where = $sformatf("%s point %0d (latency %0d, evict at +%0d, release at +%0d, Upgrade at +%0d)",
                        test, point, latency, evict_at, release_at, upgrade_at);

      // The entry is pushed out first, so it is read well again whatever the
      // last point left in the cache. The CleanLines reuse the same lines of
      // the other entries at every point to stay inside those entries.
      env.memories[GivenUpHome].read_latency = 20;
      eviction_round = 0;
      evict_entry(where, helper);

      // Two sharers, and the entry written back with the line cached
      load(helper, addr, op);
      load(writer, addr, op);
      if (op.error || !env.cores[writer].holds(line) || env.cores[writer].l1[line].state != LineS)
        give_up($sformatf("%s: core%0d's read ended with %s and left no S copy", where, writer,
                          outcome(op)));
      old_word = op.result;
      evict_written(where, helper, "two nodes shared its line");

      // Core 1's ReadUnique while every read of the entry fails
      env.memories[GivenUpHome].read_latency = latency;
      held_entry = entry_addr(set_line(3, 0));
      env.memories[GivenUpHome].slow_reads(held_entry, held_entry + 40'd31, HeldRead);
      lnc_ring_stats::watch(line);
      fail_entry();
      failed = failing[0].answered;
      good = good_reads.answered;
      write = make_op(OpStore, addr, 8, requester_value);
      upgrade = make_op(OpStore, addr, 8, writer_value);
      holder = make_op(OpClean, addr_of(set_line(3, 'h40 + point)));
      evictor = make_op(OpClean, addr_of(set_line(1, 'h40 + point)));
      trigger = make_op(OpLoad, addr_of(trigger_line));
      env.cores[requester].push(write);
      start = env.ref_model.cycle;
      failed_at = -1;
      pushed_holder = 1'b0;
      pushed_evictor = 1'b0;
      pushed_trigger = 1'b0;
      pushed_upgrade = 1'b0;
      released = 1'b0;
      while (!(pushed_upgrade && upgrade.done && write.done && holder.done && evictor.done &&
               trigger.done) && env.ref_model.cycle - start < env.ref_model.request_timeout) begin
        env.cycles(1);
        now = lnc_ring_stats::now;
        if (failing[0].answered - failed >= 2 && !pushed_holder) begin
          env.cores[helper].push(holder);
          pushed_holder = 1'b1;
        end
        if (failing[0].answered - failed == FillReads && failed_at < 0) begin
          heal_entry();
          failed_at = now;
        end
        if (good_reads.answered != good) begin
          good_at.push_back(now);
          good = good_reads.answered;
        end
        if (failed_at < 0) continue;
        if (!pushed_evictor && now >= failed_at + evict_at) begin
          env.cores[requester].push(evictor);
          pushed_evictor = 1'b1;
        end
        if (!pushed_trigger && now >= failed_at + evict_at + 4) begin
          env.cores[helper].push(trigger);
          pushed_trigger = 1'b1;
        end
        if (!released && now >= failed_at + evict_at + release_at) begin
          void'(release_read(GivenUpHome, held_entry));
          released = 1'b1;
        end
        if (!pushed_upgrade && now >= failed_at + upgrade_at) begin
          env.cores[writer].push(upgrade);
          pushed_upgrade = 1'b1;
        end
      end
      lnc_ring_stats::watching = 1'b0;
      env.memories[GivenUpHome].clear_slow_reads();
      void'(release_read(GivenUpHome, held_entry));
      env.memories[GivenUpHome].read_latency = 20;
      ops.push_back(write);
      ops.push_back(upgrade);
      ops.push_back(holder);
      ops.push_back(evictor);
      ops.push_back(trigger);
      wait_until(ops, start, env.ref_model.request_timeout, done);
      if (failed_at < 0)
        give_up($sformatf("%s: the home read entry 0x%010h %0d times, not %0d", where, given_entry,
                          failing[0].answered - failed, FillReads));
      if (!done || !pushed_upgrade) report_entry_hang(where, writer, GivenUpHome, failing);
      foreach (ops[i]) note(ops[i]);

      // The error answer and the Upgrade's passes of the home, from the ring
      error_at = -1;
      foreach (lnc_ring_stats::watch_ack_cycle[i])
        if (lnc_ring_stats::watch_ack_stop[i] == home_stop_id(GivenUpHome) &&
            lnc_ring_stats::watch_ack_source[i] == stop_id_t'(requester) && error_at < 0)
          error_at = lnc_ring_stats::watch_ack_cycle[i];
      // Passes are taken from the home's acks of core 0's probes. The
      // monitor's insert records count in another cycle base and skip tags it
      // still sees open, so an Upgrade that the home nacked is not seen here.
      foreach (lnc_ring_stats::watch_ack_cycle[i])
        if (lnc_ring_stats::watch_ack_stop[i] == home_stop_id(GivenUpHome) &&
            lnc_ring_stats::watch_ack_source[i] == stop_id_t'(writer))
          passes.push_back(lnc_ring_stats::watch_ack_cycle[i]);
      // The margin is how many cycles after the Upgrade's pass the good read
      // returned, for the best pair of the point (zero or less reaches)
      reached = 1'b0;
      margin = -1;
      if (write.error && error_at >= 0) begin
        foreach (passes[i]) begin
          if (passes[i] <= error_at || passes[i] > error_at + loop + 1) continue;
          foreach (good_at[j]) begin
            if (good_at[j] <= error_at) continue;
            if (margin < 0 || good_at[j] + latency - passes[i] < margin)
              margin = good_at[j] + latency - passes[i];
            if (good_at[j] + latency <= passes[i]) reached = 1'b1;
          end
        end
      end
      begin
        string pass_text;
        string good_text;
        pass_text = "";
        good_text = "";
        foreach (passes[i]) pass_text = {pass_text, $sformatf(" %0d", passes[i] - failed_at)};
        foreach (good_at[i]) good_text = {good_text, $sformatf(" %0d", good_at[i] - failed_at)};
        $display("%s: core%0d's ReadUnique %s, acked by the home at %0d; core%0d's store sent as %s, %s; Upgrade passes at%s; good entry reads at%s; %s",
                 where, requester, outcome(write), error_at >= 0 ? error_at - failed_at : -1,
                 writer, core_op_name(upgrade.sent), outcome(upgrade), pass_text, good_text,
                 reached ? "window case reached" : (margin >= 0 ? $sformatf(
                 "good read %0d cycles after the Upgrade in the window", margin) :
                 "no Upgrade in the window after a good read"));
      end

      // Data, from which stores completed
      if (upgrade.error && write.error) expected = old_word;
      else if (write.error) expected = writer_value;
      else if (upgrade.error) expected = requester_value;
      else if (upgrade.finished > write.finished) expected = writer_value;
      else expected = requester_value;
      if (!upgrade.error && !write.error)
        $display("%s: both stores completed, core%0d's last", where,
                 upgrade.finished > write.finished ? writer : requester);
      // A point that left the entry given up is read well again first
      env.cycles(SettleLoops * loop);
      evict_entry(where, helper);
      env.cycles(SettleLoops * loop);
      expect_word($sformatf("%s: core%0d's read after the stores", where, helper), helper, addr,
                  expected);
      expect_word($sformatf("%s: core%0d's read after the stores", where, writer), writer, addr,
                  expected);
      op = make_op(OpStore, addr, 8, expected + 1);
      finish_op($sformatf("%s: core%0d's store after the race", where, requester), requester, op,
                GivenUpHome, failing);
      if (op.error)
        env.fail($sformatf("%s: core%0d's store after the race ended with %s", where, requester,
                           outcome(op)));
      expect_word($sformatf("%s: core%0d's read of core%0d's last store", where, writer,
                            requester), writer, addr, expected + 1);
    endtask

    // A load that may hit, checked here and by the reference model
    task expect_word(string what, int core, addr_t addr, logic [63:0] value);
      lnc_core_op op;
      int unsigned checked;
      checked = env.ref_model.loads_checked;
      op = make_op(OpLoad, addr);
      finish_op(what, core, op, GivenUpHome, failing);
      if (op.error || op.result !== value)
        env.fail($sformatf("%s ended with %s, word %0h, not %0h", what, outcome(op), op.result,
                           value));
      if (env.ref_model.loads_checked == checked)
        env.fail($sformatf("%s: the reference model checked no data", what));
    endtask

    // The sweep runs the race at two memory latencies and a range of
    // offsets, and must put at least one Upgrade inside the window
    task dir_given_up_upgrade_window();
      string test;
      int unsigned latencies[2] = '{1, 4};
      int unsigned point;
      int unsigned reached_count;
      bit reached;
      longint margin;
      longint closest;
      test = "dir_given_up_upgrade_window";
      if (!passes_first(stop_id_t'(1), home_stop_id(GivenUpHome), stop_id_t'(0)))
        give_up($sformatf("%s: node 1's probe does not pass the home before node 0", test));
      watch_entry(test, entry_line(GivenUpHome, GivenUpEntry, 'h40));
      point = 0;
      reached_count = 0;
      closest = -1;
      foreach (latencies[l]) begin
        for (int unsigned evict_at = 9; evict_at <= 17; evict_at += 4) begin
          for (int unsigned release_at = 16; release_at <= 20; release_at += 4) begin
            for (int unsigned upgrade_at = evict_at + 4; upgrade_at <= evict_at + 16;
                 upgrade_at += 6) begin
              upgrade_window_point(test, point, latencies[l], evict_at, release_at, upgrade_at,
                                   reached, margin);
              if (reached) reached_count++;
              if (margin >= 0 && (closest < 0 || margin < closest)) closest = margin;
              point++;
            end
          end
        end
      end
      $display("%s: %0d of %0d sweep points put core 0's Upgrade past the home after the entry was read again and within one loop of the error answer; closest miss %0d cycles",
               test, reached_count, point, closest);
      require(reached_count > 0, $sformatf(
              "%s: no sweep point put the Upgrade past the home inside the window", test));
      check_protocol(test);
    endtask

    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "dir_given_up_writeback": given_up_hand_back("dir_given_up_writeback", HandWriteBack, 1'b0);
        "dir_given_up_clean_line": given_up_hand_back("dir_given_up_clean_line", HandClean, 1'b0);
        "dir_given_up_evict_notice": given_up_hand_back("dir_given_up_evict_notice", HandNotice, 1'b0);
        "dir_given_up_owner_reply":
        given_up_hand_back("dir_given_up_owner_reply", HandOwnerReply, 1'b0);
        "dir_given_up_late_notice": dir_given_up_late_notice();
        "dir_given_up_merge_fails": given_up_hand_back("dir_given_up_merge_fails", HandWriteBack, 1'b1);
        "dir_given_up_upgrade_error": dir_given_up_upgrade_error();
        "dir_given_up_upgrade_window": dir_given_up_upgrade_window();
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
