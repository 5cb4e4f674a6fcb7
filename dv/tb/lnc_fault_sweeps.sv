// Directed sweeps of faults found at the cluster's ports
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_fault_sweeps_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_dma_master_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_directed_pkg::*;

  // How node 2 holds the line before its core's request
  typedef enum int {
    UpgradeFromExclusive,
    UniqueFromExclusive,
    UniqueFromModified
  } local_answer_e;

  class lnc_fault_sweeps;
    localparam int FillTimeouts = 'h084;
    localparam int BadResponses = 'h088;
    localparam int UnmatchedBlocks = 'h08c;
    localparam int PowerState = 'h048;
    localparam logic [31:0] TimeoutBits = 32'h0000_000a;

    localparam int PowerOn = 0;
    localparam int PowerOff = 3;

    // Nodes and settings of the cases
    localparam int LocalWriter = 2;
    localparam int LocalReader = 5;
    localparam int unsigned LateAnswer = 6000;
    // A request not answered in this many cycles, far above the reissue
    // bound of any test, is taken as never answered
    localparam int unsigned HangCycles = 20000;
    // Lines that fill the ring's block slots
    localparam int unsigned BlockingWrites = 128;
    localparam int unsigned SpareLines = 4;
    localparam int unsigned SlowRead = 240;
    localparam int unsigned IdleLoops = 40;
    localparam int unsigned ShortTimeout = 150;
    localparam int unsigned EntryLines = 128;

    // A hang or lost data leaves the cluster in a state that later trials
    // cannot build on, so the test ends at the first such trial
    static function void stop(lnc_directed test, string text);
      test.env.fail(text);
      $fatal(1, "%s", text);
    endfunction

    static task wait_done(lnc_directed test, lnc_core_op op, longint limit, output bit done);
      longint waited;
      waited = 0;
      while (!op.done && waited < limit) begin
        test.env.cycles(1);
        waited++;
      end
      done = op.done;
    endtask

    static task read_power_state(lnc_directed test, int node, output int state);
      logic [31:0] value;
      test.env.read_reg(PowerState, value);
      state = int'((value >> (4 * node)) & 32'hf);
    endtask

    static task wait_power_state(lnc_directed test, int node, int state, int unsigned limit,
                                 output bit reached);
      int now;
      int unsigned polls;
      polls = 0;
      do begin
        read_power_state(test, node, now);
        polls++;
      end while (now != state && polls < limit);
      reached = now == state;
    endtask

    // Fill timeouts and the late blocks they leave are expected where a test
    // sets them up. The other protocol errors stay for the final check.
    static task clear_timeout_errors(lnc_directed test);
      test.env.write_reg(lnc_reg_map::ErrorStatus, TimeoutBits);
      test.env.write_reg(FillTimeouts, 32'h0);
      test.env.write_reg(UnmatchedBlocks, 32'h0);
    endtask

    // DMA write against a response of a node's own L2

    static function string answer_name(local_answer_e kind);
      case (kind)
        UpgradeFromExclusive: return "Upgrade with the L2 line E";
        UniqueFromExclusive: return "ReadUnique with the L2 line E";
        default: return "ReadUnique with the L2 line M";
      endcase
    endfunction

    static task local_grant_trial(lnc_directed test, local_answer_e kind, int unsigned delay,
                                  int unsigned offset, int unsigned trial, output bit early);
      lnc_cluster_env env;
      addr_t addr;
      lnc_core_op op;
      lnc_core_op write;
      lnc_axi_txn txn;
      logic [63:0] dma_word;
      string where;
      longint limit;
      longint waited;
      longint taken;
      longint written;
      env = test.env;
      addr = test.fresh(int'(trial % test.cfg.num_homes), int'(trial % 2));
      where = $sformatf(
          "dir_c1: %s at 0x%010h, response taken %0d cycles after acceptance, DMA write %0d cycles after it",
          answer_name(kind), addr, delay, offset);

      case (kind)
        UpgradeFromExclusive: test.load(LocalWriter, addr, op);
        UniqueFromExclusive: begin
          test.load(LocalWriter, addr, op);
          test.run_op(LocalWriter, test.make_op(OpEvict, addr));
        end
        default: begin
          test.store(LocalWriter, addr, 64'h0c10_0000 + 64'(trial));
          test.run_op(LocalWriter, test.make_op(OpEvict, addr));
        end
      endcase
      env.cycles(20);

      write = test.make_op(OpStore, addr + 40'd8, 8, 64'h0c11_0000 + 64'(trial));
      env.cores[LocalWriter].response_delay = delay;
      env.cores[LocalWriter].push(write);
      waited = 0;
      while (write.accepted < 0 && waited < 1000) begin
        env.cycles(1);
        waited++;
      end
      if (write.accepted < 0) stop(test, {where, ": the store was not accepted"});
      env.cycles(offset);
      txn = env.dma.make(1'b1, 4'd3, addr, 1, 5, AxiBurstIncr);
      env.dma.expect_bridge(txn);
      env.dma.submit_when_free(txn);

      limit = env.ref_model.request_timeout;
      taken = -1;
      written = -1;
      waited = 0;
      while ((taken < 0 || written < 0) && waited < limit) begin
        env.cycles(1);
        waited++;
        if (taken < 0 && write.done) taken = env.ref_model.cycle;
        if (written < 0 && txn.done) written = env.ref_model.cycle;
      end
      if (taken < 0) stop(test, $sformatf("%s: the store was not answered in %0d cycles", where, limit));
      if (written < 0)
        stop(test, $sformatf("%s: the DMA write did not end in %0d cycles", where, limit));
      env.cores[LocalWriter].response_delay = 0;
      test.note(write);
      test.require(!write.hit && write.sent == (kind == UpgradeFromExclusive ? CoreUpgrade :
                                                                                CoreReadUnique),
                   $sformatf("%s: the store went out as %s", where, core_op_name(write.sent)));
      test.require(write.first_data >= 0 && write.first_data - write.accepted < longint'(delay),
                   $sformatf("%s: the response was offered only %0d cycles after acceptance",
                             where, write.first_data - write.accepted));

      // The WriteFull may be acked only once the core has taken its
      // response, and the B response follows the DmaWrite that follows the
      // ack. The whole line is then the DMA data and the L1 copy is recalled.
      early = written <= taken;
      if (early)
        $display(
            "%s: the DMA write's B response came %0d cycles before core%0d took its response, so the WriteFull was acked while node %0d owed the core the line",
            where, taken - written, LocalWriter, LocalWriter);
      dma_word = txn.data[0][127:64];
      env.cycles(100);
      if (env.cores[LocalWriter].holds(line_of(addr)))
        stop(test, $sformatf(
             "%s: core%0d still holds the line %s 100 cycles after the DMA write ended, with data from before the write",
             where, LocalWriter, state_name(env.cores[LocalWriter].l1[line_of(addr)].state)));
      test.expect_value(LocalWriter, addr + 40'd8, dma_word, where);
      test.expect_value(LocalReader, addr + 40'd8, dma_word, where);
    endtask

    // A whole-line DMA write issued 0 to 12 cycles after node 2 accepted a
    // request that its L2 answers without ring traffic, while the core holds
    // back the response
    static task dir_c1_dma_write_during_local_grant(lnc_directed test);
      int unsigned delays[5] = '{28, 30, 32, 64, 151};
      int unsigned trial;
      int unsigned early_count;
      string first_early;
      trial = 0;
      early_count = 0;
      first_early = "";
      for (int kind = 0; kind < 3; kind++) begin
        foreach (delays[d]) begin
          for (int unsigned offset = 0; offset <= 12; offset++) begin
            bit early;
            local_grant_trial(test, local_answer_e'(kind), delays[d], offset, trial, early);
            if (early && early_count == 0)
              first_early = $sformatf(
                  "%s, response taken %0d cycles after acceptance, DMA write %0d cycles after it",
                  answer_name(local_answer_e'(kind)), delays[d], offset);
            if (early) early_count++;
            trial++;
          end
        end
      end
      $display("dir_c1: %0d trials, %0d with the DMA write done before the core took its response",
               trial, early_count);
      if (early_count != 0)
        test.env.fail($sformatf(
                      "dir_c1: in %0d of %0d trials the whole-line DMA write was acked and done before core%0d took a response of its own L2, first with %s",
                      early_count, trial, LocalWriter, first_early));
    endtask

    // Owner data after a fill timeout

    // Core 0 holds a line M and answers its recall long after node 1's fill
    // has timed out, and core 2 then reads the line
    static task dir_c3_owner_data_after_fill_timeout(lnc_directed test);
      lnc_cluster_env env;
      addr_t lines[$];
      int unsigned timeouts;
      env = test.env;
      env.ref_model.allow_error_responses = 1'b1;
      lines.push_back(addr_of(line_addr_t'('h1ff)));
      lines.push_back(test.fresh(0, 0));
      lines.push_back(test.fresh(1, 0));
      timeouts = 0;
      foreach (lines[i]) begin
        addr_t addr;
        lnc_core_op write;
        logic [63:0] low;
        logic [63:0] high;
        logic [63:0] theirs;
        string where;
        longint waited;
        bit done;
        addr = lines[i];
        low = 64'h0c30_0000 + 64'(i);
        high = 64'h0c31_0000 + 64'(i);
        theirs = 64'h0c32_0000 + 64'(i);
        where = $sformatf("dir_c3: line 0x%010h, recall answered %0d cycles after it was taken", addr,
                          LateAnswer);

        test.store(0, addr, low);
        test.store(0, addr + 40'd8, high);
        env.cores[0].set_answer_delay(LateAnswer, LateAnswer);
        write = test.make_op(OpStore, addr + 40'd8, 8, theirs);
        env.cores[1].push(write);
        wait_done(test, write, env.ref_model.request_timeout, done);
        if (!done) stop(test, {where, ": core1's store was never answered"});
        test.note(write);
        if (write.error) timeouts++;

        waited = 0;
        while (!env.cores[0].idle() && waited < 2 * LateAnswer) begin
          env.cycles(1);
          waited++;
        end
        if (!env.cores[0].idle()) stop(test, {where, ": core0 never answered its recall"});
        env.cores[0].set_answer_delay(1, 6);
        env.cycles(500);

        // Core 0's stores survive whether or not core 1's fill timed out
        test.expect_value(2, addr, low, where);
        test.expect_value(2, addr + 40'd8, write.error ? high : theirs, where);
      end
      $display("dir_c3: %0d of %0d stores of core 1 ended in a fill timeout", timeouts,
               lines.size());
      clear_timeout_errors(test);
    endtask

    // Probe against a power-down flush

    static task wait_node_back(lnc_directed test, int node, string where);
      bit reached;
      logic [31:0] status;
      int unsigned polls;
      polls = 0;
      do begin
        test.env.read_reg(lnc_reg_map::PowerStatus, status);
        polls++;
      end while (!status[24+node] && polls < 5000);
      wait_power_state(test, node, PowerOn, 100, reached);
      if (!status[24+node] || !reached)
        stop(test, $sformatf("%s: node %0d did not come back on (POWER_STATUS 0x%08h)", where, node,
                             status));
    endtask

    // A fresh line in one L2 set, of whichever home holds such lines
    static function addr_t fresh_in_set(lnc_directed test, int unsigned set);
      for (int unsigned tries = 0; tries < 4 * test.cfg.l2_sets; tries++) begin
        addr_t addr;
        addr = test.fresh(int'(tries % test.cfg.num_homes), int'(set % 2));
        if (line_of(addr) % test.cfg.l2_sets == set) return addr;
      end
      $fatal(1, "dir_c4: no fresh line in L2 set %0d", set);
      return '0;
    endfunction

    // Lines of one owner. The marker sits in the first set, which the flush
    // walks first. The last set holds a filler in every way but the last,
    // which the target then takes, so the walk reaches the target last.
    static function addr_t marker_line(lnc_directed test, addr_t first, int owner);
      return test.same_set(first, owner);
    endfunction

    static function addr_t owner_line(lnc_directed test, addr_t last_set, int owner, int way);
      return test.same_set(last_set, (owner - 1) * test.cfg.l2_ways + way + 1);
    endfunction

    static function addr_t target_line(lnc_directed test, addr_t last_set, int owner);
      return owner_line(test, last_set, owner, int'(test.cfg.l2_ways) - 1);
    endfunction

    static function logic [63:0] flush_value(int owner, int unsigned trial);
      return 64'h0c40_0000 + 64'(trial * 16 + owner);
    endfunction

    // The owner's core holds the target M and the marker S in its L1, and
    // the fillers are S in its L2 only. The S lines leave no message on the
    // flush, so the target's reply is the only one. The node upstream reads
    // the marker first, so that the owner's read is filled S.
    static task fill_owner(lnc_directed test, addr_t first, addr_t last_set, int owner,
                           int unsigned trial);
      addr_t marker;
      lnc_core_op op;
      marker = marker_line(test, first, owner);
      for (int way = 0; way + 1 < int'(test.cfg.l2_ways); way++) begin
        addr_t filler;
        filler = owner_line(test, last_set, owner, way);
        test.store(owner, filler, flush_value(owner, trial) + 64'h200);
        test.run_op(owner, test.make_op(OpClean, filler));
        test.run_op(owner, test.make_op(OpEvict, filler));
      end
      test.load(owner - 1, marker, op);
      test.load(owner, marker, op);
      test.require(op.fill_state == LineS, $sformatf("dir_c4: core%0d's read of 0x%010h was filled %s, not S",
                                                     owner, marker, state_name(op.fill_state)));
      test.run_op(owner - 1, test.make_op(OpEvict, marker));
      test.store(owner, target_line(test, last_set, owner), flush_value(owner, trial));
      test.env.wait_quiet("dir_c4", 10000);
    endtask

    // When the owner's core took the recall of a line, in cycles after
    // start, or -1
    static function longint recalled_after(lnc_directed test, int owner, addr_t addr, longint start);
      line_addr_t line;
      line = line_of(addr);
      if (!test.env.cores[owner].recall_taken.exists(line) ||
          test.env.cores[owner].recall_taken[line] < start)
        return -1;
      return test.env.cores[owner].recall_taken[line] - start;
    endfunction

    // A DataReply of the node for the line, acked at or after since and not
    // yet on the ring
    static function bit reply_owed(int node, line_addr_t line, longint since);
      for (int i = 0; i < lnc_ring_stats::reply_line[node].size(); i++)
        if (lnc_ring_stats::reply_line[node][i] == line && lnc_ring_stats::reply_acked[node][i] >= since)
          return 1'b1;
      return 1'b0;
    endfunction

    // Block slots that reach the node's stop holding a block, over one loop
    static task busy_slots(lnc_directed test, int node, output int unsigned busy);
      busy = 0;
      for (int unsigned i = 0; i < test.loop_cycles(); i++) begin
        test.env.cycles(1);
        if (lnc_ring_stats::sample_in[node].kind == SlotBlock && lnc_ring_stats::sample_in[node].valid)
          busy++;
      end
    endtask

    // Home 0's writes are held, so that once its buffers are full the
    // blocks for it stay on the ring. DMA writes go one at a time until one
    // is left on the ring, and the nodes that take no part in the trial
    // then write back lines until every block slot but one is taken. A
    // reply staged then waits up to a loop for the free slot.
    static task fill_block_slots(lnc_directed test, int owner, addr_t dma_lines[$],
                                 addr_t spare[$], string where, output lnc_axi_txn writes[$],
                                 output lnc_core_op flushes[$]);
      lnc_cluster_env env;
      lnc_core_op stores[$];
      int helpers[$];
      int unsigned busy;
      int unsigned loop;
      bit saturated;
      env = test.env;
      loop = test.loop_cycles();
      for (int node = 0; node < int'(test.nodes); node++)
        if (node != owner && node != owner - 1) helpers.push_back(node);
      foreach (spare[i]) begin
        stores.push_back(test.make_op(OpStore, spare[i], 8, 64'h0c43_0000 + 64'(i)));
        env.cores[helpers[i % helpers.size()]].push(stores[i]);
      end
      test.wait_all(stores);

      test.hold_writes(0);
      writes.delete();
      saturated = 1'b0;
      foreach (dma_lines[i]) begin
        lnc_axi_txn txn;
        int unsigned waited;
        if (saturated) break;
        txn = env.dma.make(1'b1, 4'd7, dma_lines[i], 1, 5, AxiBurstIncr);
        env.dma.expect_bridge(txn);
        env.dma.submit(txn);
        writes.push_back(txn);
        waited = 0;
        while (!txn.done && waited < 8 * loop) begin
          env.cycles(1);
          waited++;
        end
        saturated = !txn.done;
      end
      test.require(saturated, {where, ": home 0 took every DMA write while its writes were held"});

      flushes.delete();
      busy_slots(test, owner, busy);
      foreach (spare[i]) begin
        if (busy + 1 >= test.cfg.num_frames) break;
        flushes.push_back(test.make_op(OpFlush, spare[i]));
        env.cores[helpers[i % helpers.size()]].push(flushes[i]);
        env.cycles(2 * loop);
        busy_slots(test, owner, busy);
      end
      test.require(busy + 1 == test.cfg.num_frames, $sformatf(
                   "%s: %0d of %0d block slots were taken, not all but one", where, busy,
                   test.cfg.num_frames));
    endtask

    // Unhindered power-down of one owner: when the flush recalled the marker
    // and the target and when the stop went into bypass, in cycles after the
    // request. The recall times are read at the bypass, before the node's
    // reset clears them.
    static task unhindered_flush(lnc_directed test, addr_t first, addr_t last_set, int owner,
                                 output longint marker, output longint target,
                                 output longint bypassed);
      lnc_cluster_env env;
      longint core_start;
      longint ring_start;
      longint waited;
      bit reached;
      env = test.env;
      fill_owner(test, first, last_set, owner, 0);
      env.write_reg(lnc_reg_map::PowerRequest, 32'(1) << owner);
      core_start = env.cores[owner].cycle;
      ring_start = lnc_ring_stats::now;
      waited = 0;
      while (!lnc_ring_stats::sample_bypass[owner] && waited < HangCycles) begin
        env.cycles(1);
        waited++;
      end
      if (!lnc_ring_stats::sample_bypass[owner])
        stop(test, $sformatf("dir_c4: the stop of node %0d did not go into bypass in %0d cycles",
                             owner, HangCycles));
      bypassed = lnc_ring_stats::now - ring_start;
      marker = recalled_after(test, owner, marker_line(test, first, owner), core_start);
      target = recalled_after(test, owner, target_line(test, last_set, owner), core_start);
      if (marker < 0 || target < 0)
        stop(test, $sformatf(
             "dir_c4: the flush of node %0d did not recall both of its L1 lines (first %0d, last %0d cycles after the request, bypass after %0d)",
             owner, marker, target, bypassed));
      wait_power_state(test, owner, PowerOff, 3000, reached);
      if (!reached) stop(test, $sformatf("dir_c4: node %0d never went off", owner));
      env.write_reg(lnc_reg_map::PowerRequest, 32'h0);
      wait_node_back(test, owner, "dir_c4");
      $display(
          "dir_c4: node %0d's flush recalled the first line %0d and the last %0d cycles after the request, and its stop went into bypass after %0d",
          owner, marker, target, bypassed);
    endtask

    // One owner's trial. All block slots but one are filled, software
    // powers the owner down or resets it, and the node upstream of it
    // stores to the target probe cycles after the request. The owner's core
    // answers that recall delay cycles after taking it, once the walk has
    // come to the target, so the reply is ready with the rest of the flush
    // done and waits for the free block slot. Returns the cycles from the
    // reply leaving to the stop going into bypass.
    static task flush_trial(lnc_directed test, addr_t first, addr_t last_set, addr_t dma_lines[$],
                            addr_t spare[$], int owner, bit reset, longint probe,
                            int unsigned delay, int unsigned trial, output longint gap);
      lnc_cluster_env env;
      lnc_core_op write;
      lnc_core_op flushes[$];
      lnc_axi_txn writes[$];
      addr_t target;
      line_addr_t line;
      int requester;
      string where;
      longint core_start;
      longint ring_start;
      longint acked;
      longint left;
      longint bypassed;
      longint waited;
      longint bypass_seen;
      bit was_owed;
      bit owed;
      env = test.env;
      requester = owner - 1;
      target = target_line(test, last_set, owner);
      line = line_of(target);
      where = $sformatf(
          "dir_c4: %s of node %0d, core%0d stores to 0x%010h %0d cycles after it, recall answered after %0d",
          reset ? "NODE_RESET" : "DOWN", owner, requester, target, probe, delay);
      fill_owner(test, first, last_set, owner, trial);
      fill_block_slots(test, owner, dma_lines, spare, where, writes, flushes);

      write = test.make_op(OpStore, target + 40'd16, 8, 64'h0c42_0000 + 64'(trial * 16 + owner));
      lnc_ring_stats::watch(line);
      env.write_reg(lnc_reg_map::PowerRequest, 32'(1) << (reset ? 8 + owner : owner));
      core_start = env.cores[owner].cycle;
      ring_start = lnc_ring_stats::now;
      env.cycles(int'(probe));
      test.require(recalled_after(test, owner, marker_line(test, first, owner), core_start) >= 0,
                   {where, ": the flush had not begun before the store"});
      env.cores[owner].set_answer_delay(delay, delay);
      env.cores[requester].push(write);

      // Run until the store is answered and the owner's stop has gone into
      // bypass. A reply still owed one cycle after the bypass rose will
      // never leave.
      left = -1;
      bypassed = -1;
      bypass_seen = -1;
      was_owed = 1'b0;
      owed = 1'b0;
      waited = 0;
      while ((!write.done || bypass_seen < 0 || waited <= bypass_seen) && waited < HangCycles) begin
        bit now_owed;
        env.cycles(1);
        waited++;
        now_owed = reply_owed(owner, line, ring_start);
        if (now_owed) was_owed = 1'b1;
        if (was_owed && !now_owed && left < 0 && bypass_seen < 0) left = lnc_ring_stats::now - ring_start;
        if (bypass_seen >= 0 && waited == bypass_seen + 1) owed = now_owed;
        if (bypass_seen < 0 && lnc_ring_stats::sample_bypass[owner]) begin
          bypass_seen = waited;
          bypassed = lnc_ring_stats::now - ring_start;
        end
      end
      lnc_ring_stats::watching = 1'b0;
      test.release_writes(0);
      env.cores[owner].set_answer_delay(8, 8);
      foreach (writes[i]) env.dma.wait_done(writes[i]);
      test.wait_all(flushes);
      if (!write.done) stop(test, $sformatf("%s: the store was not answered in %0d cycles", where, HangCycles));
      if (bypass_seen < 0)
        stop(test, $sformatf("%s: the stop of node %0d did not go into bypass in %0d cycles", where,
                             owner, HangCycles));
      test.note(write);

      // The owner acked the store's probe during its flush, and its reply
      // was the last thing the node waited for
      acked = -1;
      for (int i = 0; i < lnc_ring_stats::watch_ack_cycle.size(); i++) begin
        if (lnc_ring_stats::watch_ack_stop[i] == stop_id_t'(owner) &&
            lnc_ring_stats::watch_ack_source[i] == stop_id_t'(requester) &&
            lnc_ring_stats::watch_ack_cycle[i] >= ring_start) begin
          acked = lnc_ring_stats::watch_ack_cycle[i] - ring_start;
          break;
        end
      end
      gap = left >= 0 ? bypassed - left : -1;
      test.require(acked >= 0 && left >= 0 && gap <= longint'(2 * test.loop_cycles()), $sformatf(
                   "%s: node %0d's ack came %0d cycles after the request, its reply left after %0d and its stop went into bypass after %0d",
                   where, owner, acked, left, bypassed));

      // Reply sent before the bypass, and the owner's data kept
      if (owed)
        stop(test, $sformatf("%s: the stop of node %0d went into bypass with its DataReply for core%0d unsent",
                             where, owner, requester));
      if (write.error) stop(test, {where, ": the store ended in Error"});
      test.expect_value(requester, target, flush_value(owner, trial), where);
      test.expect_value(requester, target + 40'd16, write.data, where);
      if (!reset) begin
        bit reached;
        wait_power_state(test, owner, PowerOff, 3000, reached);
        if (!reached) stop(test, {where, ": the node never went off"});
        env.write_reg(lnc_reg_map::PowerRequest, 32'h0);
      end
      wait_node_back(test, owner, where);

      // The target would take a way of the requester's last set in its own
      // trial
      test.run_op(requester, test.make_op(OpFlush, target));
    endtask

    // Nodes with a node upstream of them take turns as the owner, and the
    // node upstream stores. Every owner is back on before the next trial,
    // so the requester and the nodes that fill the ring are always on.
    static task dir_c4_probe_meets_power_down_flush(lnc_directed test);
      lnc_cluster_env env;
      addr_t first;
      addr_t last_set;
      addr_t dma_lines[$];
      addr_t spare[$];
      int owners[$];
      longint marker;
      longint target;
      longint bypassed;
      longint latest_marker;
      longint earliest_target;
      longint latest_bypass;
      longint probe;
      longint gap;
      longint most_gap;
      int unsigned trials;
      int unsigned rounds;
      int unsigned timeout;
      env = test.env;
      first = fresh_in_set(test, 0);
      last_set = fresh_in_set(test, test.cfg.l2_sets - 1);
      for (int i = 0; i < int'(BlockingWrites); i++) dma_lines.push_back(test.bulk(0));
      for (int i = 0; i < int'(SpareLines * (test.nodes - 2)); i++) spare.push_back(test.bulk(0));
      for (int node = int'(test.nodes) - 1; node >= 1; node--) begin
        if (test.cfg.num_homes > 1 && node == int'((test.nodes + 1) / 2)) continue;
        owners.push_back(node);
        env.cores[node].set_answer_delay(8, 8);
      end

      // Unhindered flushes, to find when they reach the target and put the
      // stop in bypass
      latest_marker = -1;
      earliest_target = -1;
      latest_bypass = 0;
      foreach (owners[k]) begin
        unhindered_flush(test, first, last_set, owners[k], marker, target, bypassed);
        if (latest_marker < 0 || marker > latest_marker) latest_marker = marker;
        if (earliest_target < 0 || target < earliest_target) earliest_target = target;
        if (bypassed > latest_bypass) latest_bypass = bypassed;
      end
      if (earliest_target <= latest_marker + 2)
        stop(test, $sformatf("dir_c4: the flush recalled the last line %0d cycles after the first",
                             earliest_target - latest_marker));
      probe = (latest_marker + earliest_target) / 2;

      // The store's fill waits for the late recall answer and the held writes
      timeout = int'(2 * latest_bypass) + test.cfg.fill_timeout_reset;
      env.write_reg(lnc_reg_map::FillTimeout, timeout);
      env.set_bounds(env.retry_limit, timeout);

      // The recall answers sweep one loop, so that the reply is ready at
      // every distance from the free block slot. Each answer time is used
      // once with a reset and once with a power-down.
      trials = 0;
      most_gap = 0;
      rounds = (test.loop_cycles() + owners.size() - 1) / owners.size();
      for (int unsigned round = 0; round < rounds; round++) begin
        for (int reset = 1; reset >= 0; reset--) begin
          foreach (owners[k]) begin
            int unsigned late;
            late = (round * owners.size() + k) % test.loop_cycles();
            trials++;
            flush_trial(test, first, last_set, dma_lines, spare, owners[k], reset != 0, probe,
                        int'(earliest_target - probe) + late, trials, gap);
            if (gap > most_gap) most_gap = gap;
          end
        end
      end
      env.write_reg(lnc_reg_map::FillTimeout, test.cfg.fill_timeout_reset);
      env.set_bounds(env.retry_limit, test.cfg.fill_timeout_reset);
      $display("dir_c4: %0d trials, stops in bypass at most %0d cycles after their reply left",
               trials, most_gap);
    endtask

    // Probe after a fill error

    // Core 1 reads a line whose memory read fails, and core 2 reads it 0 to
    // 110 cycles later
    static task dir_c8_probe_after_fill_error(lnc_directed test);
      lnc_cluster_env env;
      int unsigned errors_first;
      int unsigned bad_spacings;
      string spacings;
      logic [31:0] counted;
      env = test.env;
      env.ref_model.allow_error_responses = 1'b1;
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      errors_first = 0;
      bad_spacings = 0;
      spacings = "";
      for (int spacing = 0; spacing <= 110; spacing++) begin
        addr_t addr;
        lnc_core_op first;
        lnc_core_op second;
        longint bad_before;
        addr = test.fresh(0, spacing % 2);
        env.memories[0].inject_error(addr, addr + 40'd63, 1'b0, AxiRespSlverr, 1);
        bad_before = test.bad_response_total();
        first = test.make_op(OpLoad, addr);
        second = test.make_op(OpLoad, addr);
        test.pair(1, first, 2, second, spacing);
        if (first.error) errors_first++;
        if (test.bad_response_total() != bad_before) begin
          bad_spacings++;
          spacings = {spacings, $sformatf(" %0d", spacing)};
        end
      end
      lnc_ring_stats::measuring = 1'b0;
      env.read_reg(BadResponses, counted);
      $display("dir_c8: core 1's read ended in Error at %0d of 111 spacings", errors_first);
      test.require(errors_first != 0, "the memory error never reached core 1");
      if (bad_spacings != 0)
        env.fail($sformatf(
                 "dir_c8: a probe came back with neither ack nor nack at %0d spacings (cycles:%s), BAD_RESPONSES reads %0d",
                 bad_spacings, spacings, counted));
      else if (counted != 0)
        env.fail($sformatf("dir_c8: BAD_RESPONSES reads %0d", counted));
    endtask

    // Late blocks for a stop in bypass

    // A line of home 0 that node 0 reads first and the sharer then reads
    // from node 0, so that the home takes the owner's reply, sets the line's
    // cached bit and grants the next read S
    static task shared_line(lnc_directed test, int sharer, int unsigned index, string where,
                            output addr_t addr);
      lnc_core_op op;
      addr = test.fresh(0, int'(index % 2));
      test.load(0, addr, op);
      test.load(sharer, addr, op);
      test.require(op.fill_state == LineS, $sformatf(
                   "%s: core%0d's read of 0x%010h was filled %s, not S", where, sharer, addr,
                   state_name(op.fill_state)));
    endtask

    // No block may circulate for a stop in bypass, and each late reply for
    // one is counted once
    static task check_late_blocks(lnc_directed test, int unsigned late, string where);
      lnc_cluster_env env;
      logic [31:0] busy_before;
      logic [31:0] busy_after;
      logic [31:0] unmatched;
      int loop;
      env = test.env;
      loop = int'(test.loop_cycles());
      env.cycles(2 * loop);
      env.read_reg(lnc_reg_map::BlockBusy, busy_before);
      env.cycles(IdleLoops * loop);
      env.read_reg(lnc_reg_map::BlockBusy, busy_after);
      env.read_reg(UnmatchedBlocks, unmatched);
      $display("%s: BLOCK_BUSY rose by %0d in %0d loops of an idle ring, UNMATCHED_BLOCKS reads %0d",
               where, busy_after - busy_before, IdleLoops, unmatched);
      if (busy_after != busy_before)
        env.fail($sformatf(
                 "%s: BLOCK_BUSY rose by %0d in %0d loops of an idle ring while the nodes were off",
                 where, busy_after - busy_before, IdleLoops));
      if (unmatched != late)
        env.fail($sformatf("%s: UNMATCHED_BLOCKS reads %0d after %0d late replies for stops in bypass",
                           where, unmatched, late));
    endtask

    // S reads of nodes 1 and 2 whose memory reads outlive the fill timeout
    static task late_block_phase(lnc_directed test, int unsigned reads[2]);
      lnc_cluster_env env;
      lnc_core_op late[$];
      lnc_core_op others[$];
      addr_t lines[$];
      int requesters[$];
      int unsigned slow_before;
      logic [31:0] mask;
      longint waited;
      string where;
      int loop;
      env = test.env;
      loop = int'(test.loop_cycles());
      where = $sformatf("dir_c5: %0d late blocks for node 1 and %0d for node 2", reads[0], reads[1]);
      mask = 0;
      for (int node = 1; node <= 2; node++) begin
        for (int unsigned i = 0; i < reads[node-1]; i++) begin
          addr_t addr;
          shared_line(test, 3 - node, i, where, addr);
          lines.push_back(addr);
          requesters.push_back(node);
          late.push_back(test.make_op(OpLoad, addr));
          mask |= 32'(1) << node;
        end
      end
      foreach (lines[i]) env.memories[0].slow_reads(lines[i], lines[i] + 40'd63, SlowRead);
      slow_before = env.memories[0].slow_reads_done;
      env.write_reg(UnmatchedBlocks, 32'h0);

      foreach (late[i]) env.cores[requesters[i]].push(late[i]);
      env.cycles(2 * loop);
      env.write_reg(lnc_reg_map::PowerRequest, mask);
      foreach (late[i]) begin
        bit done;
        wait_done(test, late[i], 1000, done);
        if (!done) stop(test, {where, ": a read of a draining node was never answered"});
        test.note(late[i]);
        test.require(late[i].error, {where, ": an S read with 240-cycle memory did not time out"});
      end
      for (int node = 1; node <= 2; node++) begin
        bit reached;
        if (!mask[node]) continue;
        wait_power_state(test, node, PowerOff, 1000, reached);
        if (!reached) stop(test, $sformatf("%s: node %0d never went off", where, node));
      end
      test.require(env.memories[0].slow_reads_done == slow_before,
                   {where, ": memory answered a slow read before the nodes were off"});
      waited = 0;
      while (env.memories[0].slow_reads_done < slow_before + late.size() && waited < 1000) begin
        env.cycles(1);
        waited++;
      end
      test.require(env.memories[0].slow_reads_done == slow_before + late.size(),
                   {where, ": memory did not answer every slow read"});
      env.cycles(3 * loop);

      // The rest of the cluster keeps running
      for (int i = 0; i < 4; i++) begin
        lnc_core_op op;
        op = test.make_op(OpLoad, test.fresh(0, i % 2));
        env.cores[0].push(op);
        others.push_back(op);
      end
      foreach (others[i]) begin
        bit done;
        wait_done(test, others[i], 3000, done);
        if (!done) stop(test, {where, ": a read of node 0 was not answered in 3000 cycles"});
        test.note(others[i]);
        if (others[i].error)
          env.fail($sformatf("%s: node 0's read of 0x%010h ended in Error", where, others[i].addr));
      end
      check_late_blocks(test, late.size(), where);

      env.write_reg(lnc_reg_map::PowerRequest, 32'h0);
      for (int node = 1; node <= 2; node++) if (mask[node]) wait_node_back(test, node, where);
      env.memories[0].clear_slow_reads();
    endtask

    // Node 1 reads a line that core 0 holds M, and core 0 answers the recall
    // only after node 1's S grant has timed out and the node is off. The
    // owner's reply still carries the home's copy when it reaches node 1.
    static task late_owner_reply_phase(lnc_directed test);
      // Well past the fill timeout and the drain that follows it
      const int unsigned OwnerAnswer = 600;
      lnc_cluster_env env;
      lnc_core_op read;
      addr_t addr;
      logic [63:0] value;
      longint waited;
      string where;
      bit done;
      bit reached;
      int loop;
      env = test.env;
      loop = int'(test.loop_cycles());
      addr = test.fresh(0, 1);
      value = 64'h0c50_0001;
      where = $sformatf("dir_c5: late owner reply of 0x%010h for node 1", addr);
      test.store(0, addr, value);
      env.write_reg(UnmatchedBlocks, 32'h0);

      env.cores[0].set_answer_delay(OwnerAnswer, OwnerAnswer);
      read = test.make_op(OpLoad, addr);
      env.cores[1].push(read);
      env.cycles(2 * loop);
      env.write_reg(lnc_reg_map::PowerRequest, 32'h2);
      wait_done(test, read, 1000, done);
      if (!done) stop(test, {where, ": the read of the draining node was never answered"});
      test.note(read);
      test.require(read.error, {where, ": the S read did not time out"});
      wait_power_state(test, 1, PowerOff, 1000, reached);
      if (!reached) stop(test, {where, ": node 1 never went off"});
      test.require(!env.cores[0].idle(), {where, ": core0 answered its recall before node 1 was off"});
      waited = 0;
      while (!env.cores[0].idle() && waited < 2 * OwnerAnswer) begin
        env.cycles(1);
        waited++;
      end
      if (!env.cores[0].idle()) stop(test, {where, ": core0 never answered its recall"});
      env.cores[0].set_answer_delay(1, 6);
      check_late_blocks(test, 1, where);

      // The home took its copy as the reply went past
      env.write_reg(lnc_reg_map::PowerRequest, 32'h0);
      wait_node_back(test, 1, where);
      test.expect_value(2, addr, value, where);
      test.expect_value(1, addr, value, where);
    endtask

    // Reads of nodes 1 and 2, granted S, time out while their nodes power
    // down, and their data reaches the ring after the nodes are off
    static task dir_c5_late_blocks_for_bypassed_stop(lnc_directed test);
      lnc_cluster_env env;
      int unsigned reads[2];
      env = test.env;
      env.ref_model.allow_error_responses = 1'b1;
      env.set_memory(1, 0, 100);
      env.write_reg(lnc_reg_map::FillTimeout, ShortTimeout);
      env.set_bounds(env.retry_limit, ShortTimeout);
      reads = '{2, 2};
      late_block_phase(test, reads);
      reads = '{1, 0};
      late_block_phase(test, reads);
      late_owner_reply_phase(test);
      env.write_reg(lnc_reg_map::FillTimeout, test.cfg.fill_timeout_reset);
      env.set_bounds(env.retry_limit, test.cfg.fill_timeout_reset);
      clear_timeout_errors(test);
    endtask

    // Failed read of a state entry

    static task request_all(lnc_directed test, lnc_core_op ops[$], int cores[$], string where);
      foreach (ops[i]) test.env.cores[cores[i]].push(ops[i]);
      foreach (ops[i]) begin
        bit done;
        logic [31:0] bad;
        logic [31:0] reissues;
        wait_done(test, ops[i], test.env.ref_model.request_timeout, done);
        if (!done) begin
          test.env.read_reg(BadResponses, bad);
          test.env.read_reg(lnc_reg_map::node_counter(cores[i], lnc_reg_map::NodeReissues),
                            reissues);
          stop(test, $sformatf(
               "%s: core%0d %s was not answered in %0d cycles; BAD_RESPONSES reads %0d and node %0d's NODE_REISSUES %0d",
               where, cores[i], ops[i].describe(), test.env.ref_model.request_timeout, bad, cores[i],
               reissues));
        end
        test.note(ops[i]);
      end
    endtask

    // The home's read of the state entry behind line 0x81 fails once, and
    // then every core uses lines of that entry
    static task dir_c2_state_entry_read_error(lnc_directed test);
      lnc_cluster_env env;
      line_addr_t first;
      addr_t entry;
      addr_t region;
      lnc_core_op ops[$];
      int cores[$];
      logic [31:0] bad;
      env = test.env;
      env.ref_model.allow_error_responses = 1'b1;
      first = line_addr_t'('h81);
      region = state_region_base(test.cfg);
      if (test.cfg.num_homes == 1) begin
        entry = region + (addr_t'(first / EntryLines) << 5);
      end else begin
        addr_t number;
        number = addr_t'({first[LineAddrWidth-1:2], first[0]} / EntryLines);
        entry = region + ((number >> 2) << 8) + (addr_t'(line_home(test.cfg, first)) << 7) +
            ((number & 3) << 5);
      end
      env.memories[line_home(test.cfg, first)].inject_error(entry, entry + 40'd31, 1'b0,
                                                             AxiRespSlverr, 1);
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;

      ops.push_back(test.make_op(OpLoad, addr_of(first)));
      cores.push_back(0);
      request_all(test, ops, cores, "dir_c2: first read of line 0x81");

      ops.delete();
      cores.delete();
      ops.push_back(test.make_op(OpStore, addr_of(first) + 40'd8, 8, 64'h0c20_0001));
      cores.push_back(1);
      ops.push_back(test.make_op(OpLoad, addr_of(first + 64)));
      cores.push_back(2);
      ops.push_back(test.make_op(OpStore, addr_of(first + 34), 8, 64'h0c20_0002));
      cores.push_back(0);
      request_all(test, ops, cores, "dir_c2: requests to lines of the entry");

      ops.delete();
      cores.delete();
      ops.push_back(test.make_op(OpLoad, addr_of(first) + 40'd8));
      cores.push_back(2);
      ops.push_back(test.make_op(OpLoad, addr_of(first + 34)));
      cores.push_back(1);
      request_all(test, ops, cores, "dir_c2: reads after the stores");

      lnc_ring_stats::measuring = 1'b0;
      test.check_answered("dir_c2");
      env.read_reg(BadResponses, bad);
      if (bad != 0) env.fail($sformatf("dir_c2: BAD_RESPONSES reads %0d", bad));
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
