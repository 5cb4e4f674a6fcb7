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
    // Request times swept, in cycles before the unhindered flush recalls
    // the line that it reaches last
    localparam longint FlushEarliest = 60;
    localparam longint FlushLatest = 15;
    localparam longint FlushStep = 5;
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

    // Lines of one owner: the same L2 sets for every owner, so that the
    // flush reaches them at the same times
    static function addr_t flush_line(lnc_directed test, addr_t bases[4], int owner, int index);
      return test.same_set(bases[index], owner + 1);
    endfunction

    static function logic [63:0] flush_value(int owner, int index, int unsigned round);
      return 64'h0c40_0000 + 64'(round * 64 + owner * 4 + index);
    endfunction

    // One owner's trial: its core stores to the four lines, software powers
    // it down or resets it, and the node upstream of it stores to the line
    // that the flush reaches last, offset cycles after the request
    static task flush_trial(lnc_directed test, addr_t bases[4], int owner, int last, bit reset,
                            longint offset, int unsigned round, ref logic [31:0] down_mask);
      lnc_cluster_env env;
      lnc_core_op write;
      addr_t target;
      int requester;
      string where;
      bit done;
      env = test.env;
      requester = owner - 1;
      target = flush_line(test, bases, owner, last);
      where = $sformatf("dir_c4: %s of node %0d, core%0d stores to 0x%010h %0d cycles after it",
                        reset ? "NODE_RESET" : "DOWN", owner, requester, target, offset);
      for (int i = 0; i < 4; i++)
        test.store(owner, flush_line(test, bases, owner, i), flush_value(owner, i, round));
      env.wait_quiet("dir_c4", 10000);

      write = test.make_op(OpStore, target + 40'd16, 8, 64'h0c42_0000 + 64'(round * 8 + owner));
      if (!reset) down_mask |= 32'(1) << owner;
      env.write_reg(lnc_reg_map::PowerRequest, down_mask | (reset ? 32'(1) << (8 + owner) : 32'h0));
      env.cycles(int'(offset));
      env.cores[requester].push(write);
      wait_done(test, write, HangCycles, done);
      if (!done) stop(test, $sformatf("%s: the store was not answered in %0d cycles", where, HangCycles));
      test.note(write);
      test.expect_value(requester, target, flush_value(owner, last, round), where);
      if (!reset) begin
        bit reached;
        wait_power_state(test, owner, PowerOff, 3000, reached);
        if (!reached) stop(test, {where, ": the node never went off"});
      end
    endtask

    // Nodes with a node upstream of them take turns as the owner, so that
    // the cold init of one wake serves a trial of each
    static task dir_c4_probe_meets_power_down_flush(lnc_directed test);
      lnc_cluster_env env;
      addr_t bases[4];
      int owners[$];
      longint recalled[MaxNodes][4];
      longint latest;
      int last;
      logic [31:0] down_mask;
      int unsigned round;
      int unsigned trials;
      env = test.env;
      foreach (bases[i]) bases[i] = test.fresh(i % 2, i / 2);
      for (int node = 1; node < int'(test.nodes); node++) begin
        if (test.cfg.num_homes > 1 && node == int'((test.nodes + 1) / 2)) continue;
        owners.push_back(node);
        env.cores[node].set_answer_delay(8, 8);
      end

      // Unhindered flushes, to find the line that they reach last
      down_mask = 0;
      foreach (owners[k]) begin
        longint start;
        bit reached;
        for (int i = 0; i < 4; i++)
          test.store(owners[k], flush_line(test, bases, owners[k], i), flush_value(owners[k], i, 0));
        env.wait_quiet("dir_c4", 10000);
        down_mask |= 32'(1) << owners[k];
        env.write_reg(lnc_reg_map::PowerRequest, down_mask);
        start = env.cores[owners[k]].cycle;
        wait_power_state(test, owners[k], PowerOff, 3000, reached);
        if (!reached) stop(test, $sformatf("dir_c4: node %0d never went off", owners[k]));
        for (int i = 0; i < 4; i++) begin
          line_addr_t line;
          line = line_of(flush_line(test, bases, owners[k], i));
          if (!env.cores[owners[k]].recall_taken.exists(line) ||
              env.cores[owners[k]].recall_taken[line] < start)
            stop(test, $sformatf("dir_c4: the flush of node %0d never recalled 0x%010h", owners[k],
                                 addr_of(line)));
          recalled[owners[k]][i] = env.cores[owners[k]].recall_taken[line] - start;
        end
        $display("dir_c4: node %0d's flush recalled the lines %0d, %0d, %0d and %0d cycles after the request",
                 owners[k], recalled[owners[k]][0], recalled[owners[k]][1], recalled[owners[k]][2],
                 recalled[owners[k]][3]);
      end
      last = 0;
      for (int i = 1; i < 4; i++) if (recalled[owners[0]][i] > recalled[owners[0]][last]) last = i;
      latest = recalled[owners[0]][last];
      down_mask = 0;
      env.write_reg(lnc_reg_map::PowerRequest, down_mask);
      foreach (owners[k]) wait_node_back(test, owners[k], "dir_c4");

      // Every owner at every request time, a reset and a power-down each
      round = 1;
      trials = 0;
      for (longint offset = latest - FlushEarliest; offset <= latest - FlushLatest;
           offset += FlushStep) begin
        for (int reset = 1; reset >= 0; reset--) begin
          foreach (owners[k]) begin
            flush_trial(test, bases, owners[k], last, reset != 0, offset, round, down_mask);
            trials++;
          end
          down_mask = 0;
          env.write_reg(lnc_reg_map::PowerRequest, down_mask);
          foreach (owners[k]) wait_node_back(test, owners[k], "dir_c4");
          round++;
        end
      end
      $display("dir_c4: %0d trials", trials);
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

    static task late_block_phase(lnc_directed test, int unsigned reads[2]);
      lnc_cluster_env env;
      lnc_core_op late[$];
      lnc_core_op others[$];
      int unsigned slow_before;
      int unsigned slow_count;
      logic [31:0] mask;
      logic [31:0] busy_before;
      logic [31:0] busy_after;
      longint waited;
      string where;
      int loop;
      env = test.env;
      loop = int'(test.loop_cycles());
      where = $sformatf("dir_c5: %0d late blocks for node 1 and %0d for node 2", reads[0], reads[1]);
      slow_before = env.memories[0].slow_reads_done;
      slow_count = 0;
      mask = 0;
      for (int node = 1; node <= 2; node++) begin
        for (int unsigned i = 0; i < reads[node-1]; i++) begin
          addr_t addr;
          lnc_core_op op;
          addr = test.fresh(0, int'(i % 2));
          env.memories[0].slow_reads(addr, addr + 40'd63, SlowRead);
          op = test.make_op(OpLoad, addr);
          env.cores[node].push(op);
          late.push_back(op);
          slow_count++;
          mask |= 32'(1) << node;
        end
      end
      env.cycles(2 * loop);
      env.write_reg(lnc_reg_map::PowerRequest, mask);
      foreach (late[i]) begin
        bit done;
        wait_done(test, late[i], 1000, done);
        if (!done) stop(test, {where, ": a read of a draining node was never answered"});
        test.note(late[i]);
        test.require(late[i].error, {where, ": a read with 240-cycle memory did not time out"});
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
      while (env.memories[0].slow_reads_done < slow_before + slow_count && waited < 1000) begin
        env.cycles(1);
        waited++;
      end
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

      // Nothing is left on the ring for a stop in bypass
      env.cycles(2 * loop);
      env.read_reg(lnc_reg_map::BlockBusy, busy_before);
      env.cycles(IdleLoops * loop);
      env.read_reg(lnc_reg_map::BlockBusy, busy_after);
      $display("%s: BLOCK_BUSY rose by %0d in %0d loops of an idle ring", where,
               busy_after - busy_before, IdleLoops);
      if (busy_after != busy_before)
        env.fail($sformatf(
                 "%s: BLOCK_BUSY rose by %0d in %0d loops of an idle ring while the nodes were off",
                 where, busy_after - busy_before, IdleLoops));

      env.write_reg(lnc_reg_map::PowerRequest, 32'h0);
      for (int node = 1; node <= 2; node++) if (mask[node]) wait_node_back(test, node, where);
      env.memories[0].clear_slow_reads();
    endtask

    // Reads of nodes 1 and 2 time out while their nodes power down, and
    // their data reaches the ring after the nodes are off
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
