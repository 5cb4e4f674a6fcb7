// Directed tests of the design-review rows and the protocol model's counterexamples
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_directed_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;
  import lnc_axi_mem_model_pkg::*;
  import lnc_dma_master_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_workloads_pkg::*;

  // Ring positions of the product: master, I/O stop, home 0, nodes 0 to 3,
  // home 1, nodes 4 to 7. A probe from a node of one half reaches the home
  // of the other half before the nodes behind that home.
  class lnc_directed extends lnc_workloads;
    int unsigned next_fresh[2];

    // Two write-backs from each node but the one under test
    localparam int HeldFillers = 14;
    localparam int HoldLoops = 20;
    localparam int NoticeLoops = 6;
    localparam int DrainLoops = 3;
    localparam int StreamLoads = 300;

    function new(lnc_cluster_env env);
      super.new(env);
      next_fresh[0] = 0;
      next_fresh[1] = 0;
    endfunction

    // Lines never used before, of one home and one probe parity. Region 6
    // serves the tests, region 7 the bulk streams.
    function addr_t fresh_in(int region, int home, int parity);
      addr_t addr;
      int unsigned slot;
      slot = region == 6 ? 0 : 1;
      home = home % int'(cfg.num_homes);
      do begin
        addr = line_addr(env.plan.directed(region), next_fresh[slot]++);
      end while (line_home(
          cfg, line_of(addr)
      ) != home || int'(line_parity(
          line_of(addr)
      )) != parity);
      return addr;
    endfunction

    function addr_t fresh(int home, int parity);
      return fresh_in(6, home, parity);
    endfunction

    function int unsigned loop_cycles();
      return 3 * cfg.num_frames;
    endfunction

    function addr_t bulk(int home);
      return fresh_in(7, home, next_fresh[1] % 2);
    endfunction

    task expect_value(int core, addr_t addr, logic [63:0] value, string what);
      lnc_core_op op;
      load(core, addr, op);
      if (op.result !== value)
        env.fail($sformatf(
                 "%s: core%0d read %0h at 0x%010h, expected %0h", what, core, op.result, addr, value
                 ));
    endtask

    // A load that must miss in the L1 because the copy had to be recalled
    task expect_recalled(int core, addr_t addr, string what);
      lnc_core_op op;
      load(core, addr, op);
      if (op.hit) env.fail($sformatf("%s: core%0d still held 0x%010h in its L1", what, core, addr));
    endtask

    // Start two operations offset cycles apart (b first when negative)
    task pair(int core_a, lnc_core_op a, int core_b, lnc_core_op b, int offset);
      if (offset < 0) begin
        env.cores[core_b].push(b);
        env.cycles(-offset);
        env.cores[core_a].push(a);
      end else begin
        env.cores[core_a].push(a);
        env.cycles(offset);
        env.cores[core_b].push(b);
      end
      while (!a.done || !b.done) env.cycles(1);
      note(a);
      note(b);
    endtask

    task wait_all(lnc_core_op ops[$]);
      foreach (ops[i]) while (!ops[i].done) env.cycles(1);
      foreach (ops[i]) note(ops[i]);
    endtask

    // DMA write of one line: a whole line in two beats, or 8 bytes at offset 8
    task dma_write(addr_t line_base, bit whole, bit wait_done);
      lnc_axi_txn txn;
      if (whole) txn = env.dma.make(1'b1, 4'd3, line_base, 1, 5, AxiBurstIncr);
      else txn = env.dma.make(1'b1, 4'd3, line_base + 40'd8, 0, 3, AxiBurstIncr);
      env.dma.expect_bridge(txn);
      env.dma.submit_when_free(txn);
      if (wait_done) env.dma.wait_done(txn);
    endtask

    task dma_read(addr_t line_base);
      lnc_axi_txn txn;
      txn = env.dma.make(1'b0, 4'd5, line_base, 1, 5, AxiBurstIncr);
      env.dma.expect_bridge(txn);
      env.dma.submit_when_free(txn);
      env.dma.wait_done(txn);
    endtask

    // Recalls of one core held back: rcl_ready low for stall cycles at a time
    function void slow_recalls(int core, int unsigned stall);
      env.cores[core].rcl_ready = new(0, stall);
    endfunction

    function void fast_recalls(int core);
      env.cores[core].rcl_ready = new(100);
    endfunction

    task read_home_nacks(output logic [31:0] total);
      logic [31:0] value;
      total = 0;
      for (int h = 0; h < int'(cfg.num_homes); h++) begin
        env.read_reg('h0f0 + 4 * h, value);
        total += value;
      end
    endtask

    function longint escalated_total();
      longint sum;
      sum = 0;
      for (int s = 0; s < NumStopIds; s++) sum += lnc_ring_stats::escalated[s];
      return sum;
    endfunction

    // The test must reach its collision; a run that never did proves nothing
    function void require(bit condition, string what);
      if (!condition) env.fail({"collision not reached: ", what});
    endfunction

    // A home's AW and W channels held closed. Its block buffers cannot write
    // memory, so once they and the memory port's queues are full every later
    // block or notice for the home is left on the ring and comes round again.
    function void hold_writes(int home);
      env.memories[home].aw_ready = new(0, 32'hffff_ffff);
      env.memories[home].w_ready  = new(0, 32'hffff_ffff);
    endfunction

    function void release_writes(int home);
      env.memories[home].aw_ready = new(100);
      env.memories[home].w_ready  = new(100);
    endfunction

    // Lines of a home held M by every node but one, two per node at most
    task own_fillers(int home, int skip, int count, output addr_t lines[$], output int owners[$]);
      int node;
      lnc_core_op ops[$];
      lines.delete();
      owners.delete();
      node = 0;
      for (int i = 0; i < count; i++) begin
        if (node == skip) node = (node + 1) % int'(nodes);
        lines.push_back(bulk(home));
        owners.push_back(node);
        ops.push_back(make_op(OpStore, lines[i], 8, 64'h0f00_0000 + 64'(i)));
        env.cores[node].push(ops[i]);
        node = (node + 1) % int'(nodes);
      end
      wait_all(ops);
    endtask

    // Filler lines flushed one at a time until a block is seen leaving the
    // held home, which happens only when the home has left it on the ring.
    // The home took more than its four buffers' worth of blocks in our runs,
    // so the count is found on the ring rather than assumed.
    task flush_fillers(int home, addr_t lines[$], int owners[$]);
      stop_id_t home_stop;
      bit circulating;
      home_stop   = home_stop_id(home);
      circulating = 1'b0;
      foreach (lines[i]) begin
        lnc_core_op op;
        longint busy;
        op = make_op(OpFlush, lines[i]);
        run_op(owners[i], op);
        env.cycles(2 * loop_cycles());
        busy = lnc_ring_stats::block_busy[home_stop];
        env.cycles(loop_cycles());
        if (lnc_ring_stats::block_busy[home_stop] != busy) begin
          circulating = 1'b1;
          break;
        end
      end
      require(circulating, $sformatf(
              "home %0d took every filler write-back while its writes were held", home));
    endtask

    function longint bad_response_total();
      longint sum;
      sum = 0;
      for (int s = 0; s < NumStopIds; s++) sum += lnc_ring_stats::bad_responses[s];
      return sum;
    endfunction

    // No probe may come back with neither or both response bits
    function void check_answered(string test);
      if (bad_response_total() != 0)
        env.fail($sformatf(
                 "%s: %0d probes came back without exactly one answer", test, bad_response_total()
                 ));
    endfunction

    // Several cores store to one line in rounds, the rest read it
    task contend(addr_t addr, int unsigned rounds, int unsigned writers, bit readers);
      lnc_core_op ops[$];
      for (int unsigned r = 0; r < rounds; r++) begin
        ops.delete();
        for (int n = 0; n < int'(nodes); n++) begin
          lnc_core_op op;
          if (n < int'(writers)) op = make_op(OpStore, addr, 8, {32'(r), 32'(n)});
          else if (readers) op = make_op(OpLoad, addr);
          else continue;
          env.cores[n].push(op);
          ops.push_back(op);
        end
        wait_all(ops);
      end
    endtask

    // R1: sharers downstream of the acking home still invalidate
    task dir_r1_sharer_downstream_of_home();
      for (int home = 0; home < int'(cfg.num_homes); home++) begin
        int writer;
        int sharer [2];
        writer = home == 0 ? 6 : 2;
        sharer[0] = home == 0 ? 1 : 5;
        sharer[1] = home == 0 ? 3 : 7;
        for (int variant = 0; variant < 4; variant++) begin
          addr_t addr;
          lnc_core_op op;
          logic [63:0] value;
          addr  = fresh(home, variant % 2);
          value = 64'h0100_0000 + 64'(home * 16 + variant);
          load(sharer[0], addr, op);
          load(sharer[1], addr, op);
          if (variant == 1) load(writer, addr, op);
          env.cycles(60);
          case (variant)
            0, 1: store(writer, addr, value);
            2: run_op(writer, make_op(OpFlush, addr));
            default: dma_write(addr, 1'b1, 1'b1);
          endcase
          env.cycles(300);
          foreach (sharer[i]) expect_recalled(sharer[i], addr, "dir_r1");
          if (variant < 2) foreach (sharer[i]) expect_value(sharer[i], addr, value, "dir_r1");
        end
      end
    endtask

    // R2: a read acked by the home while a write miss passes the reader
    task dir_r2_read_fill_passed_by_write();
      int unsigned stale;
      stale = cover_fill_stale;
      for (int offset = 0; offset <= 26; offset += 2) begin
        addr_t addr;
        lnc_core_op read;
        lnc_core_op write;
        logic [63:0] value;
        addr  = fresh(0, offset % 4 == 0);
        value = 64'h0200_0000 + 64'(offset);
        read  = make_op(OpLoad, addr);
        write = make_op(OpStore, addr, 8, value);
        pair(0, read, 4, write, offset);
        env.cycles(300);
        expect_value(0, addr, value, "dir_r2");
      end
      // Whether a fill comes back use-once depends on whether the home's
      // ordering nacked the write, which the ports do not show
      $display("dir_r2: %0d reads returned use-once (state I)", cover_fill_stale - stale);

      // On a home-1 line that nodes 2 and 6 already share, home 1 acks node
      // 0's ReadShared with S and leaves the line clean. Node 4's ReadUnique
      // passes node 0 before it reaches home 1, so when it passes after node
      // 0's insertion it reaches home 1 behind the read and is acked as well.
      // Rule 7 then makes node 0's fill use-once.
      stale = cover_fill_stale;
      for (int offset = -8; offset <= 40; offset += 2) begin
        addr_t addr;
        lnc_core_op op;
        lnc_core_op read;
        lnc_core_op write;
        logic [63:0] value;
        addr  = fresh(1, offset % 4 == 0);
        value = 64'h0201_0000 + 64'(offset + 8);
        load(2, addr, op);
        load(6, addr, op);
        env.cycles(60);
        read  = make_op(OpLoad, addr);
        write = make_op(OpStore, addr, 8, value);
        pair(0, read, 4, write, offset);
        env.cycles(300);
        expect_value(0, addr, value, "dir_r2");
      end
      $display("dir_r2: %0d reads of shared home-1 lines returned use-once",
               cover_fill_stale - stale);
      require(cover_fill_stale != stale, "no read of a shared home-1 line was passed by the write");
    endtask

    // R3: a clean keeps an S copy, so the next reader may not get E
    task dir_r3_clean_keeps_shared();
      int pairs[3][2] = '{'{2, 5}, '{5, 2}, '{0, 7}};
      foreach (pairs[p]) begin
        addr_t addr;
        lnc_core_op op;
        int cleaner;
        int reader;
        cleaner = pairs[p][0];
        reader = pairs[p][1];
        addr = fresh(p % 2, p % 2);
        store(cleaner, addr, 64'h0300_0000 + 64'(p));
        run_op(cleaner, make_op(OpClean, addr));
        load(cleaner, addr, op);
        load(reader, addr, op);
        store(reader, addr, 64'h0300_1000 + 64'(p));
        env.cycles(300);
        expect_value(cleaner, addr, 64'h0300_1000 + 64'(p), "dir_r3");
      end
    endtask

    // R4: a partial DMA write to sharers, an E owner, an M owner and the home
    task dir_r4_partial_write_sharers_and_e();
      for (int variant = 0; variant < 4; variant++) begin
        addr_t addr;
        lnc_core_op op;
        addr = fresh(variant % 2, variant / 2);
        case (variant)
          0: begin
            load(1, addr, op);
            load(5, addr, op);
          end
          1: begin
            load(3, addr, op);
            run_op(3, make_op(OpEvict, addr));
          end
          2: store(6, addr, 64'h0400_0000);
          default: ;
        endcase
        env.cycles(60);
        dma_write(addr, 1'b0, 1'b1);
        env.cycles(200);
        if (variant == 0) begin
          expect_recalled(1, addr, "dir_r4");
          expect_recalled(5, addr, "dir_r4");
        end
        load(3, addr, op);
        load(6, addr, op);
        dma_read(addr);
      end
    endtask

    // R5: notices keep flowing while another stop holds the escalation grant
    task dir_r5_notice_under_grant();
      addr_t hot;
      addr_t lines[2][$];
      logic [31:0] grants;
      lnc_core_op ops[$];
      longint notices_before[2];
      env.set_retry_limit(1);
      hot = fresh(0, 0);
      for (int n = 0; n < 2; n++) begin
        for (int i = 0; i < 16; i++) begin
          lnc_core_op op;
          lines[n].push_back(fresh(i % 2, i / 8));
          load(6 + n, lines[n][i], op);
        end
      end
      env.clear_counters();
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      fork
        contend(hot, 12, 6, 1'b0);
        begin
          env.cycles(200);
          for (int n = 0; n < 2; n++) begin
            for (int i = 0; i < lines[n].size(); i++) begin
              lnc_core_op op;
              op = make_op(OpFlush, lines[n][i]);
              env.cores[6+n].push(op);
              ops.push_back(op);
            end
          end
          wait_all(ops);
        end
      join
      lnc_ring_stats::measuring = 1'b0;
      env.read_reg(lnc_reg_map::GrantChanges, grants);
      $display(
          "dir_r5: %0d grant changes, %0d escalated probes, notices from nodes 6 and 7: %0d %0d",
          grants, escalated_total(), lnc_ring_stats::notices[6], lnc_ring_stats::notices[7]);
      for (int n = 0; n < 2; n++) begin
        if (lnc_ring_stats::notices[6+n] < 16)
          env.fail($sformatf(
                   "dir_r5: node %0d sent %0d notices for 16 E lines flushed",
                   6 + n,
                   lnc_ring_stats::notices[6+n]
                   ));
      end
      require(grants != 0, "no escalation grant while the notices were sent");
      env.set_retry_limit(cfg.retry_limit_reset);
    endtask

    // R6: pending Upgrades against an escalated requester
    task dir_r6_upgrade_against_escalation();
      addr_t  addr;
      longint escalated;
      env.set_retry_limit(1);
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      addr = fresh(0, 1);
      for (int round = 0; round < 10; round++) begin
        lnc_core_op ops[$];
        for (int n = 0; n < int'(nodes); n++) begin
          lnc_core_op op;
          load(n, addr, op);
        end
        for (int n = 0; n < int'(nodes); n++) begin
          lnc_core_op op;
          op = make_op(OpStore, addr, 8, {32'(round), 32'(n)});
          env.cores[n].push(op);
          ops.push_back(op);
        end
        wait_all(ops);
      end
      lnc_ring_stats::measuring = 1'b0;
      escalated = escalated_total();
      $display("dir_r6: %0d escalated probes, most reissues %0d", escalated,
               lnc_ring_stats::most_reissues_total);
      require(escalated != 0, "no escalated probe among the Upgrades");
      env.set_retry_limit(cfg.retry_limit_reset);
    endtask

    // R7: starving stops hold their requests until granted
    task dir_r7_starving_stops_hold();
      addr_t  addr;
      longint escalated;
      env.set_retry_limit(2);
      env.clear_counters();
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      addr = fresh(1, 0);
      contend(addr, 24, nodes, 1'b0);
      lnc_ring_stats::measuring = 1'b0;
      wait_requests_counted("dir_r7");
      env.freeze_counters();
      escalated = escalated_total();
      $display("dir_r7: %0d escalated probes", escalated);
      check_max_reissues("dir_r7", int'(lnc_ring_stats::reissue_bound));
      env.write_reg(lnc_reg_map::CounterControl, 32'h1);
      require(escalated != 0, "no request was escalated");
      env.set_retry_limit(cfg.retry_limit_reset);
    endtask

    // R8: a cluster reset in mid-traffic, then accesses from the first cycle
    longint first_ready;
    longint memory_violations;
    bit watching_init;

    task watch_init_ports();
      while (watching_init) begin
        @(posedge env.clock_vif.clk_i);
        if (!env.clock_vif.rst_ni) continue;
        for (int n = 0; n < int'(nodes); n++) begin
          if (env.core_vifs[n].rsp.req_ready && first_ready < 0) first_ready = env.ref_model.cycle;
        end
        for (int h = 0; h < int'(cfg.num_homes); h++) begin
          axi_req_t req;
          req = env.memories[h].vif.req;
          if (req.ar_valid || (req.aw_valid && !in_state_region(cfg, req.aw.addr)))
            memory_violations++;
        end
      end
    endtask

    task dir_r8_reset_then_first_access();
      lnc_core_op ops[$];
      logic [31:0] value;
      bit slverr;
      longint last_not_done;
      logic [31:0] all_homes;
      all_homes = (32'h1 << cfg.num_homes) - 1;
      for (int n = 0; n < int'(nodes); n++) begin
        for (int i = 0; i < 6; i++)
        env.cores[n].push(make_op(i % 2 ? OpLoad : OpStore, fresh(i % 2, n % 2), 8, 64'(i)));
      end
      env.cycles(150);
      fork
        env.reset_cluster(6);
      join_none
      while (env.clock_vif.rst_ni) @(posedge env.clock_vif.clk_i);
      // Requests wait on every core port from the first cycle after reset
      while (!env.clock_vif.rst_ni) @(posedge env.clock_vif.clk_i);
      for (int n = 0; n < int'(nodes); n++) begin
        lnc_core_op op;
        op = make_op(OpLoad, fresh(n % 2, 0));
        env.cores[n].push(op);
        ops.push_back(op);
      end
      first_ready = -1;
      memory_violations = 0;
      watching_init = 1'b1;
      fork
        watch_init_ports();
      join_none
      // The register port works from the first cycle after the internal reset
      @(posedge env.clock_vif.clk_i);
      env.apb.read(ApbAddrWidth'(lnc_reg_map::Id), value, slverr);
      if (slverr || value != 32'h4c4e_4352)
        env.fail($sformatf(
                 "dir_r8: first ID read after reset returned 0x%08h (PSLVERR %0d)", value, slverr));
      last_not_done = -1;
      do begin
        longint setup;
        setup = env.ref_model.cycle;
        env.read_reg(lnc_reg_map::HomeInit, value);
        if ((value & all_homes) != all_homes) last_not_done = setup;
      end while ((value & all_homes) != all_homes && env.ref_model.cycle < 200000);
      watching_init = 1'b0;
      wait_all(ops);
      $display("dir_r8: last HOME_INIT poll not done at cycle %0d, first core port ready at %0d",
               last_not_done, first_ready);
      // A poll whose setup cycle is s shows the events up to s - 1, so a
      // ready port before s means a port opened before the homes were done
      if (first_ready >= 0 && first_ready < last_not_done)
        env.fail("dir_r8: a core port was ready before every home had zeroed its state region");
      if (memory_violations != 0)
        env.fail($sformatf(
                 "dir_r8: %0d memory-port cycles carried other traffic than state-region writes during initialization",
                 memory_violations
                 ));
      env.enable_error_irq(1'b0);
      foreach (ops[i])
        if (ops[i].lost) env.fail("dir_r8: a request presented after reset was lost");
      require(first_ready >= 0 && last_not_done >= 0, "reset did not restart initialization");
    endtask

    // R9: an acked fill that misses the fill timeout
    task dir_r9_lost_fill_times_out();
      addr_t addr;
      lnc_core_op op;
      logic [31:0] status;
      logic [31:0] timeouts;
      logic [31:0] unmatched;
      env.ref_model.allow_error_responses = 1'b1;
      addr = fresh(0, 0);
      env.set_memory(120, 0, 100);
      env.write_reg(lnc_reg_map::FillTimeout, 32'd8);
      load(4, addr, op);
      env.cycles(400);
      env.write_reg(lnc_reg_map::FillTimeout, 32'(cfg.fill_timeout_reset));
      env.set_memory(20, 0, 100);
      if (!op.error)
        env.fail("dir_r9: a fill 120 cycles late completed without error under an 8-cycle timeout");
      env.read_reg(lnc_reg_map::ErrorStatus, status);
      env.read_reg(lnc_reg_map::ErrorCounters + 4, timeouts);
      env.read_reg(lnc_reg_map::ErrorCounters + 12, unmatched);
      $display("dir_r9: ERROR_STATUS 0x%08h, FILL_TIMEOUTS %0d, UNMATCHED_BLOCKS %0d", status,
               timeouts, unmatched);
      if (!status[1] || timeouts == 0) env.fail("dir_r9: the fill timeout was not reported");
      // The load was granted E, so the late reply is taken and written back
      if (status[3] || unmatched != 0)
        env.fail("dir_r9: the late reply of an E grant was removed as unmatched");
      // Ownership came back to the home: the line reads as memory holds it
      env.ref_model.allow_error_responses = 1'b0;
      expect_value(6, addr, take_word(env.memories[0].peek_line(line_of(addr)), 0, 8), "dir_r9");
      store(2, addr, 64'h0900_0000);
      expect_value(7, addr, 64'h0900_0000, "dir_r9");
      env.write_reg(lnc_reg_map::ErrorStatus, 32'h0000_000f);
      for (int i = 0; i < 4; i++) env.write_reg(lnc_reg_map::ErrorCounters + 4 * i, 32'h0);
      require(op.error, "the fill did not time out");
    endtask

    // R10: the presence filter skips bank reads for lines a node never held
    task dir_r10_filter_gates_bank_read();
      logic [31:0] seen[MaxNodes];
      logic [31:0] reads[MaxNodes];
      addr_t owned;
      for (int phase = 0; phase < 2; phase++) begin
        env.write_reg(lnc_reg_map::Config,
                      32'(env.retry_limit) | (32'(cfg.resv_window_reset) << 8) |
                      (phase == 0 ? 32'h1_0000 : 32'h0));
        env.clear_counters();
        for (int i = 0; i < 24; i++) begin
          lnc_core_op op;
          load(i % 6, fresh(i % 2, (i / 2) % 2), op);
        end
        env.freeze_counters();
        read_node_counters(lnc_reg_map::NodeProbesSeen, seen);
        read_node_counters(lnc_reg_map::NodeBankReads, reads);
        $display("dir_r10: filter %s: node 7 saw %0d probes and read its banks %0d times",
                 phase == 0 ? "on" : "off", seen[7], reads[7]);
        if (seen[7] == 0) env.fail("dir_r10: node 7 counted no probes");
        if (phase == 0 && reads[7] != 0)
          env.fail("dir_r10: node 7 read its banks for lines it never held");
        if (phase == 1 && reads[7] != seen[7])
          env.fail("dir_r10: with the filter off node 7 skipped bank reads");
      end
      env.write_reg(lnc_reg_map::Config,
                    32'(env.retry_limit) | (32'(cfg.resv_window_reset) << 8) | 32'h1_0000);
      env.write_reg(lnc_reg_map::CounterControl, 32'h1);
      // Lines node 7 does hold are still found
      owned = fresh(0, 1);
      store(7, owned, 64'h0a00_0000);
      for (int n = 0; n < 7; n++) expect_value(n, owned, 64'h0a00_0000, "dir_r10");
    endtask

    // R11: every node reads home 0's lines at once
    task dir_r11_block_slots_from_home0();
      lnc_core_op ops[$];
      longint busiest;
      string delays;
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      for (int i = 0; i < 48; i++) begin
        for (int n = 0; n < int'(nodes); n++) begin
          lnc_core_op op;
          op = make_op(OpLoad, bulk(0));
          env.cores[n].push(op);
          ops.push_back(op);
        end
      end
      wait_all(ops);
      lnc_ring_stats::measuring = 1'b0;
      busiest = 0;
      for (int s = 0; s < NumStopIds; s++) begin
        if (lnc_ring_stats::present[s] && lnc_ring_stats::block_use(stop_id_t'(s)) > busiest)
          busiest = lnc_ring_stats::block_use(stop_id_t'(s));
      end
      $display("dir_r11: block-slot occupancy leaving home 0 %0d.%02d%%, busiest link %0d.%02d%%",
               lnc_ring_stats::block_use(home_stop_id(0)) / 100, lnc_ring_stats::block_use(
               home_stop_id(0)) % 100, busiest / 100, busiest % 100);
      if (lnc_ring_stats::block_use(home_stop_id(0)) < busiest)
        env.fail("dir_r11: a link other than the one leaving home 0 carried more blocks");
      require(lnc_ring_stats::block_busy[home_stop_id(0)] != 0, "no block left home 0");

      // The ring monitor compares the cycle in which each probe reaches a
      // stop with the order of the Ring document. Every node's probes must
      // have been timed at every stop.
      delays = "";
      for (int s = 0; s < NumStopIds; s++) begin
        if (!lnc_ring_stats::present[s]) continue;
        delays = {delays, $sformatf(" %0d:%0d", s, lnc_ring_stats::order_first_delay[0][s] - 1)};
        for (int n = 0; n < int'(nodes); n++)
        require(lnc_ring_stats::order_first_delay[n][s] != 0, $sformatf(
                "no probe of node %0d was seen at stop %0d", n, s));
      end
      $display("dir_r11: cycles from node 0's link to each stop's link (stop:cycles)%s", delays);
    endtask

    // D1: a partial write to an E owner whose L1 holds the line
    task dir_d1_partial_write_to_exclusive_l1();
      for (int variant = 0; variant < 4; variant++) begin
        addr_t addr;
        lnc_core_op op;
        addr = fresh(variant % 2, variant / 2);
        load(3, addr, op);
        if (variant < 2) store(3, addr + 40'd16, 64'h0d10_0000 + 64'(variant));
        env.cycles(60);
        dma_write(addr, 1'b0, 1'b1);
        env.cycles(200);
        expect_recalled(3, addr, "dir_d1");
        load(6, addr, op);
        dma_read(addr);
      end
    endtask

    // D2: home block buffers drain while write-backs and reads pour in
    task dir_d2_home_buffers_drain();
      lnc_core_op ops[$];
      env.set_memory(60, 60, 30);
      for (int n = 0; n < int'(nodes); n++) begin
        for (int i = 0; i < 12; i++) begin
          addr_t addr;
          addr = bulk(0);
          env.cores[n].push(make_op(OpStore, addr, 8, {32'(n), 32'(i)}));
          ops.push_back(make_op(OpFlush, addr));
          env.cores[n].push(ops[ops.size()-1]);
          ops.push_back(make_op(OpLoad, bulk(0)));
          env.cores[(n+3)%nodes].push(ops[ops.size()-1]);
        end
      end
      wait_all(ops);
      env.set_memory(20, 0, 100);
    endtask

    // D3: no fill reaches a core ahead of an older recall
    task dir_d3_recall_before_fill();
      int unsigned ordered;
      ordered = 0;
      for (int trial = 0; trial < 8; trial++) begin
        addr_t flag;
        addr_t data;
        lnc_core_op op;
        lnc_core_op flag_read;
        int reader;
        int writer;
        reader = trial % 2 ? 5 : 2;
        writer = trial % 2 ? 1 : 6;
        data   = fresh(trial % 2, 0);
        flag   = fresh(trial % 2, 1);
        load(reader, data, op);
        slow_recalls(reader, 200);
        store(writer, data, 64'h0d30_0000 + 64'(trial));
        store(writer, flag, 64'h1);
        flag_read = make_op(OpLoad, flag);
        run_op(reader, flag_read);
        load(reader, data, op);
        fast_recalls(reader);
        if (flag_read.result == 64'h1) begin
          ordered++;
          if (op.result != 64'h0d30_0000 + 64'(trial))
            env.fail($sformatf(
                     "dir_d3: core%0d saw the flag set and then old data %0h", reader, op.result));
        end
      end
      require(ordered != 0, "the reader never saw the flag set");
    endtask

    // D4: an owner's reply leaves while home 0 fills the block slots
    task dir_d4_block_slot_starvation();
      addr_t owned[$];
      lnc_core_op ops[$];
      logic [31:0] c2c[MaxNodes];
      for (int i = 0; i < 16; i++) begin
        owned.push_back(fresh(0, i % 2));
        store(0, owned[i], 64'h0d40_0000 + 64'(i));
      end
      env.clear_counters();
      for (int i = 0; i < 40; i++) begin
        for (int n = 1; n < int'(nodes); n++) begin
          lnc_core_op op;
          if (n == 4) continue;
          op = make_op(OpLoad, bulk(0));
          env.cores[n].push(op);
          ops.push_back(op);
        end
      end
      env.cycles(100);
      foreach (owned[i]) begin
        lnc_core_op op;
        op = make_op(OpLoad, owned[i]);
        env.cores[4].push(op);
        ops.push_back(op);
      end
      wait_all(ops);
      env.freeze_counters();
      read_node_counters(lnc_reg_map::NodeC2cFills, c2c);
      env.write_reg(lnc_reg_map::CounterControl, 32'h1);
      $display("dir_d4: node 4 took %0d fills from another node", c2c[4]);
      require(c2c[4] != 0, "node 4 took no fill from node 0");
    endtask

    // D5: escalated probes whose state-cache entry the rest of its set
    // keeps evicting. Home 0's state cache has two ways, and lines 4 MiB
    // apart fall in one set, so the set holds the entry of the written lines
    // and three others. Nodes 4 and 5 keep reading lines of those three
    // entries, and a read that misses the state cache evicts a way. Nodes 0
    // to 3 write fresh lines of the first entry. With a retry limit of 2 most
    // reads get in on their second try, and a request that escalates is
    // nacked on every pass once its entry is evicted between two passes,
    // unless the record's pin keeps the entry. With a retry limit of 1
    // nearly every read escalates, so a reading node always has a held
    // request, and the writes wait for the probe grant. A stop starts at
    // most one escalation of each parity in its turn of the grant, and a
    // reading node has at most two turns while a writer asks for the grant
    // (the one under way and one before the writer's), so it may start at
    // most four escalations in that time. We count from the writer's own
    // starving bit rather than from the start of the round, because at a
    // higher retry limit a write is reissued for several hundred cycles
    // before it asks, and the readers' turns in that time are not owed to it.
    //
    // In the slow-fill form only the pin keeps an escalated write from being
    // nacked pass after pass. With 40-cycle memory a state-cache fill
    // outlasts the two loops between escalated passes, and nodes 4 to 7,
    // each with eight reads open and a retry limit of 12 so that few of
    // their reads are held, keep missing the other entries. Without the pin
    // the written entry is evicted again before the write's next pass.
    localparam int unsigned D5TurnEscalations = 4;
    localparam int unsigned D5Rounds = 16;
    localparam int unsigned D5ThrashLines = 96;
    localparam int unsigned D5RetryLimit = 2;
    localparam int unsigned D5ThrashNodes = 2;
    localparam int unsigned D5ThrashOpen = 2;
    localparam int unsigned D5SlowRetryLimit = 12;
    localparam int unsigned D5SlowMemory = 40;

    function addr_t home0_line(addr_t base, int unsigned index);
      // Lines alternate between the homes in pairs
      return base + addr_t'((index / 2) * 4 + index % 2) * LineBytes;
    endfunction

    task dir_d5_escalated_probe_state_cache(int unsigned retry_limit = D5RetryLimit,
                                            bit dma_reader = 1'b0,
                                            int unsigned memory_latency = 0,
                                            int unsigned thrash_nodes = D5ThrashNodes,
                                            int unsigned thrash_open = D5ThrashOpen);
      addr_t hot;
      longint escalated;
      logic [31:0] state_nacks;
      logic [31:0] state_misses;
      lnc_core_op thrash[$];
      lnc_axi_txn dma_reads[$];
      stop_id_t readers[$];
      int unsigned open_before[MaxNodes];
      longint most_started[NumStopIds];
      longint longest_round;
      hot = env.plan.dma_base;
      if (line_home(
              cfg, line_of(hot)
          ) != 0 || !in_memory(
              cfg, hot + 40'hc0_0000
          ) || in_state_region(
              cfg, hot + 40'hc0_0000
          ))
        env.fail("dir_d5: the lines picked are not plain home-0 memory");
      for (int n = 4; n < 4 + int'(thrash_nodes); n++) begin
        open_before[n] = env.cores[n].max_outstanding;
        env.cores[n].max_outstanding = thrash_open;
      end
      env.set_retry_limit(retry_limit);
      if (memory_latency != 0) env.set_memory(memory_latency, 0, 100);
      env.clear_counters();
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;

      // Every thrash line is read by each thrash node in turn, so each read
      // is a probe that the home must look up
      for (int pass = 0; pass < 4; pass++) begin
        for (int n = 4; n < 4 + int'(thrash_nodes); n++) begin
          for (int unsigned i = 0; i < D5ThrashLines; i++) begin
            addr_t addr;
            addr = home0_line(hot + addr_t'(1 + i % 3) * 40'h40_0000,
                              (i / 3 + 32 * ((n + pass) % 4)) % 128);
            thrash.push_back(make_op(OpLoad, addr));
            env.cores[n].push(thrash[thrash.size()-1]);
          end
        end
      end
      for (int n = 4; n < 4 + int'(thrash_nodes); n++) readers.push_back(stop_id_t'(n));

      // The bridge reads the same lines, with every AXI ID in use
      if (dma_reader) begin
        for (int unsigned i = 0; i < 4 * D5ThrashLines; i++) begin
          lnc_axi_txn txn;
          addr_t addr;
          addr = home0_line(hot + addr_t'(1 + i % 3) * 40'h40_0000, (i / 3 + 64) % 128);
          txn  = env.dma.make(1'b0, axi_id_t'(i), addr, 1, 5, AxiBurstIncr);
          env.dma.expect_bridge(txn);
          env.dma.submit(txn);
          dma_reads.push_back(txn);
        end
        readers.push_back(stop_id_t'(IoStopId));
      end
      env.cycles(100);

      // Escalations that the readers start while a round of writes is open
      foreach (most_started[n]) most_started[n] = 0;
      longest_round = 0;
      for (int round = 0; round < int'(D5Rounds); round++) begin
        lnc_core_op writes[$];
        longint started[NumStopIds];
        longint round_start;
        round_start = lnc_ring_stats::now;
        foreach (readers[r]) started[readers[r]] = lnc_ring_stats::escalations_started[readers[r]];
        for (int n = 0; n < 4; n++) begin
          writes.push_back(make_op(
                           OpStore, home0_line(hot, 1 + round * 4 + n), 8, {32'(round), 32'(n)}));
          env.cores[n].push(writes[n]);
        end
        wait_all(writes);
        if (lnc_ring_stats::now - round_start > longest_round)
          longest_round = lnc_ring_stats::now - round_start;
        foreach (readers[r]) begin
          stop_id_t s;
          s = readers[r];
          started[s] = lnc_ring_stats::escalations_started[s] - started[s];
          if (started[s] > most_started[s]) most_started[s] = started[s];
        end
      end
      wait_all(thrash);
      foreach (dma_reads[i]) env.dma.wait_done(dma_reads[i]);
      lnc_ring_stats::measuring = 1'b0;
      env.freeze_counters();
      env.read_reg('h218, state_nacks);
      env.read_reg('h214, state_misses);
      env.write_reg(lnc_reg_map::CounterControl, 32'h1);
      escalated = escalated_total();
      $display(
          "dir_d5: %0d escalated probes, most reissues %0d (bound %0d), home 0: %0d state-cache misses, %0d nacks for them",
          escalated, lnc_ring_stats::most_reissues_total, lnc_ring_stats::reissue_bound,
          state_misses, state_nacks);
      for (int n = 0; n < int'(nodes); n++)
        $display(
            "dir_d5: node %0d sent %0d escalated probes, most reissues %0d, most nacks of escalated sends %0d",
            n,
            lnc_ring_stats::escalated[n],
            lnc_ring_stats::most_reissues[n],
            lnc_ring_stats::most_escalated_nacks[n]
        );
      $display("dir_d5: longest round of writes %0d cycles", longest_round);
      foreach (readers[r]) begin
        stop_id_t s;
        longint worst;
        int unsigned writer;
        s = readers[r];
        worst = 0;
        writer = 0;
        for (int w = 0; w < 4; w++) begin
          if (lnc_ring_stats::most_started_while_asked[w][s] > worst) begin
            worst = lnc_ring_stats::most_started_while_asked[w][s];
            writer = w;
          end
        end
        $display(
            "dir_d5: stop %0d started at most %0d escalations during one round of writes, %0d while one writer asked for the grant",
            s, most_started[s], worst);
        if (worst > D5TurnEscalations)
          env.fail($sformatf(
                   "dir_d5: stop %0d started %0d escalations while node %0d asked for the grant, more than %0d turns of the grant allow",
                   s,
                   worst,
                   writer,
                   D5TurnEscalations
                   ));
      end
      if (dma_reader)
        require(lnc_ring_stats::escalated[IoStopId] != 0, "the bridge escalated no read");
      require(escalated != 0, "no request was escalated");
      require(state_nacks != 0, "home 0 nacked no probe for a state-cache miss");
      for (int n = 4; n < 4 + int'(thrash_nodes); n++)
        env.cores[n].max_outstanding = open_before[n];
      if (memory_latency != 0) env.set_memory(20, 0, 100);
      env.set_retry_limit(cfg.retry_limit_reset);
    endtask

    // D6: with the state cached and distinct lines, the homes never nack
    task dir_d6_home_nacks_only_by_rule();
      addr_t base;
      logic [31:0] home_nacks;
      lnc_core_op ops[$];
      base = env.plan.directed(7) + 40'h8_0000;
      for (int n = 0; n < int'(nodes); n++) begin
        for (int i = 0; i < 32; i++)
        env.cores[n].push(make_op(OpLoad, base + addr_t'((n * 32 + i) * 2) * LineBytes));
      end
      env.wait_quiet("dir_d6 warm-up", 200000);
      env.clear_counters();
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      for (int n = 0; n < int'(nodes); n++) begin
        for (int i = 0; i < 32; i++) begin
          ops.push_back(make_op(OpLoad, base + addr_t'((n * 32 + i) * 2 + 1) * LineBytes));
          env.cores[n].push(ops[ops.size()-1]);
        end
      end
      wait_all(ops);
      lnc_ring_stats::measuring = 1'b0;
      env.freeze_counters();
      read_home_nacks(home_nacks);
      env.write_reg(lnc_reg_map::CounterControl, 32'h1);
      $display("dir_d6: %0d probes, HOME_NACKS %0d, nacks on the ring %0d",
               lnc_ring_stats::total_issued(), home_nacks, lnc_ring_stats::total_nacks());
      if (home_nacks != 0 || lnc_ring_stats::total_nacks() != 0)
        env.fail("dir_d6: a home nacked a probe to a distinct line whose state was cached");
      require(lnc_ring_stats::total_issued() >= 64'(nodes) * 32, "fewer probes than misses");

      // Slow memory keeps every node's eight misses open at home 0 at once.
      // The home holds a tracker for every miss that can be outstanding, so
      // 64 misses to distinct cached lines still draw no nack.
      begin
        addr_t home0_base;
        lnc_core_op misses[$];
        int unsigned open_most;
        home0_base = env.plan.directed(5);
        if (line_home(
                cfg, line_of(home0_base)
            ) != 0 || line_home(
                cfg, line_of(home0_base + LineBytes)
            ) != 0 || !in_memory(
                cfg, home0_base + 40'h4000
            ) || in_state_region(
                cfg, home0_base + 40'h4000
            ))
          env.fail("dir_d6: the lines picked for home 0 are not plain home-0 memory");
        for (int n = 0; n < int'(nodes); n++) begin
          for (int i = 0; i < int'(cfg.num_mshrs); i++)
          env.cores[n].push(
              make_op(OpLoad, home0_base + addr_t'((n * int'(cfg.num_mshrs) + i) * 4) * LineBytes));
        end
        env.wait_quiet("dir_d6 warm-up of home 0", 200000);
        env.set_memory(200, 0, 100);
        env.clear_counters();
        lnc_ring_stats::clear();
        lnc_ring_stats::measuring = 1'b1;
        for (int n = 0; n < int'(nodes); n++) begin
          for (int i = 0; i < int'(cfg.num_mshrs); i++) begin
            misses.push_back(
                make_op(
                OpLoad, home0_base + addr_t'((n * int'(cfg.num_mshrs) + i) * 4 + 1) * LineBytes));
            env.cores[n].push(misses[misses.size()-1]);
          end
        end
        wait_all(misses);
        lnc_ring_stats::measuring = 1'b0;
        env.freeze_counters();
        read_home_nacks(home_nacks);
        env.write_reg(lnc_reg_map::CounterControl, 32'h1);
        env.set_memory(20, 0, 100);
        // Most misses open at the core ports at one time
        open_most = 0;
        foreach (misses[i]) begin
          int unsigned open;
          open = 0;
          foreach (misses[j])
          if (misses[j].accepted <= misses[i].accepted && misses[j].finished > misses[i].accepted)
            open++;
          if (open > open_most) open_most = open;
        end
        $display(
            "dir_d6: home 0 with 200-cycle memory: %0d misses open at once, HOME_NACKS %0d, nacks on the ring %0d",
            open_most, home_nacks, lnc_ring_stats::total_nacks());
        if (home_nacks != 0 || lnc_ring_stats::total_nacks() != 0)
          env.fail(
              "dir_d6: home 0 nacked a miss to a distinct cached line with every node's misses open");
        require(open_most > 16, "no more than 16 misses were open at home 0 at once");
      end
    endtask

    // M1: an EvictNotice comes round as the owner's window ends
    task model_notice_returns_at_window_end();
      int probers[6] = '{2, 0, 6, 1, 3, 7};
      for (int offset = -6; offset <= 12; offset++) begin
        addr_t addr;
        lnc_core_op op;
        lnc_core_op flush;
        lnc_core_op probe;
        addr = fresh(0, offset & 1);
        load(5, addr, op);
        run_op(5, make_op(OpEvict, addr));
        for (int i = 0; i < 6; i++) env.cores[6+i%2].push(make_op(OpLoad, bulk(0)));
        flush = make_op(OpFlush, addr);
        probe =
            make_op(offset % 3 == 0 ? OpLoad : OpStore, addr, 8, 64'h0e10_0000 + 64'(offset + 6));
        pair(5, flush, 2, probe, offset);
      end

      // Home 0's writes held, so node 5's notice comes round a few times
      // before the home takes it. Six probers sent 0 to 23 cycles after
      // the flush land in different frames, and move back a frame or more
      // at each reissue, so that in some trials a probe commits at node 5
      // in the cycle the notice returns.
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      for (int offset = 0; offset < int'(loop_cycles()); offset++) begin
        addr_t addr;
        addr_t fillers[$];
        int owners[$];
        lnc_core_op op;
        lnc_core_op flush;
        lnc_core_op probes[$];
        addr = fresh(0, offset & 1);
        load(5, addr, op);
        run_op(5, make_op(OpEvict, addr));
        own_fillers(0, 5, HeldFillers, fillers, owners);
        hold_writes(0);
        flush_fillers(0, fillers, owners);
        env.cycles(2 * loop_cycles());
        flush = make_op(OpFlush, addr);
        env.cores[5].push(flush);
        env.cycles(offset);
        foreach (probers[p]) begin
          if (p == 0)
            probes.push_back(
                make_op(offset % 3 == 0 ? OpStore : OpLoad, addr, 8, 64'h0e11_0000 + 64'(offset)));
          else probes.push_back(make_op(OpLoad, addr));
          env.cores[probers[p]].push(probes[p]);
          env.cycles(1);
        end
        env.cycles(NoticeLoops * loop_cycles());
        release_writes(0);
        while (!flush.done) env.cycles(1);
        note(flush);
        wait_all(probes);
      end
      lnc_ring_stats::measuring = 1'b0;
      $display("model_notice: %0d notices from node 5, most reissues %0d",
               lnc_ring_stats::notices[5], lnc_ring_stats::most_reissues_total);
      $display(
          "model_notice: %0d probes answered inside node 5's windows, %0d of them in the window's last cycle, %0d of those as the notice came round",
          lnc_ring_stats::window_checks[5], lnc_ring_stats::window_edge_probes[5],
          lnc_ring_stats::window_edge_returns[5]);
      check_answered("model_notice_returns_at_window_end");
      require(lnc_ring_stats::window_edge_probes[5] != 0,
              "no probe was answered at node 5 one loop after its notice last passed");
    endtask

    // M2: the owner misses again on a line its write-back still carries
    task model_request_inside_own_window();
      for (int trial = 0; trial < 16; trial++) begin
        addr_t addr;
        lnc_core_op evict;
        lnc_core_op again;
        logic [63:0] value;
        addr  = fresh(trial % 2, (trial / 2) % 2);
        value = 64'h0e20_0000 + 64'(trial);
        store(3, addr, value);
        if (trial < 8) begin
          evict = make_op(OpFlush, addr);
        end else begin
          for (int way = 1; way <= int'(cfg.l2_ways); way++)
          env.cores[3].push(make_op(OpLoad, same_set(addr, way)));
          evict = make_op(OpLoad, same_set(addr, cfg.l2_ways + 1));
        end
        again = make_op(OpLoad, addr);
        env.cores[3].push(evict);
        env.cores[3].push(again);
        while (!evict.done || !again.done) env.cycles(1);
        if (again.result != value)
          env.fail($sformatf("dir_m2: core3 read back %0h, expected %0h", again.result, value));
      end

      // Home's writes held, so node 3's WriteBack is still going round when
      // its core reads the line again. Rule 10 keeps the read in the MSHR
      // until the home has taken the block and the window has closed.
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      for (int trial = 0; trial < 8; trial++) begin
        int home;
        addr_t addr;
        addr_t fillers[$];
        int owners[$];
        lnc_core_op evict;
        lnc_core_op again;
        logic [63:0] value;
        longint released;
        home  = trial % 2;
        addr  = fresh(home, (trial / 2) % 2);
        value = 64'h0e21_0000 + 64'(trial);
        store(3, addr, value);
        own_fillers(home, 3, HeldFillers, fillers, owners);
        hold_writes(home);
        flush_fillers(home, fillers, owners);
        env.cycles(2 * loop_cycles());
        evict = make_op(OpFlush, addr);
        again = make_op(OpLoad, addr);
        env.cores[3].push(evict);
        env.cores[3].push(again);
        env.cycles(HoldLoops * loop_cycles());
        released = env.cores[3].cycle;
        release_writes(home);
        while (!evict.done || !again.done) env.cycles(1);
        note(evict);
        note(again);
        if (again.result != value)
          env.fail($sformatf(
                   "dir_m2: core3 read back %0h after a held write-back, expected %0h",
                   again.result,
                   value
                   ));
        // The read can only be served once home takes the block, so an
        // earlier finish means the WriteBack never went round
        require(again.finished > released, $sformatf(
                "home %0d took node 3's WriteBack while its writes were held", home));
      end
      lnc_ring_stats::measuring = 1'b0;
      check_answered("model_request_inside_own_window");
    endtask

    // M3: an escalated request against plain reads one frame ahead
    task model_record_outlives_reissue();
      addr_t addr;
      longint escalated;
      stop_id_t home1;
      env.set_retry_limit(1);
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      addr = fresh(1, 1);
      contend(addr, 16, 4, 1'b1);
      lnc_ring_stats::measuring = 1'b0;
      escalated = escalated_total();
      $display("model_record: %0d escalated probes, most reissues %0d", escalated,
               lnc_ring_stats::most_reissues_total);
      require(escalated != 0, "no request was escalated");

      // Node 3 holds a home-1 line M under an LR with a 255-cycle
      // reservation window, so node 0's read is nacked until it escalates.
      // Node 3 acks the escalated read and sends the line with update_home
      // to home 1, the next stop, which then owns it again with cached set
      // and answers only by its record. Reads of four other nodes, sent 0 to
      // 45 cycles after the escalated probe passed home 1, reach it in the
      // record's third loop, where the ring monitor checks that home 1 does
      // not ack them.
      home1 = home_stop_id(1);
      env.write_reg(lnc_reg_map::Config, 32'(cfg.retry_limit_reset) | (32'd255 << 8) | 32'h1_0000);
      env.set_bounds(cfg.retry_limit_reset, cfg.fill_timeout_reset);
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      for (int delay = 0; delay <= 45; delay += 3) begin
        int readers[4] = '{1, 2, 5, 7};
        logic [63:0] value;
        longint passes;
        lnc_core_op lr;
        lnc_core_op first;
        lnc_core_op reads[$];
        int unsigned waited;
        addr  = fresh(1, (delay / 3) % 2);
        value = 64'h0e30_0000 + 64'(delay);
        store(3, addr, value);
        lr = make_op(OpLoadReserved, addr);
        run_op(3, lr);
        if (lr.error) env.fail("model_record: node 3's LR ended in Error");
        passes = lnc_ring_stats::escalated_passes[home1];
        first  = make_op(OpLoad, addr);
        env.cores[0].push(first);
        waited = 0;
        while (lnc_ring_stats::escalated_passes[home1] == passes && waited < 2000) begin
          env.cycles(1);
          waited++;
        end
        require(lnc_ring_stats::escalated_passes[home1] != passes,
                "node 0's read never passed home 1 escalated");
        env.cycles(delay);
        foreach (readers[r]) begin
          reads.push_back(make_op(OpLoad, addr));
          env.cores[readers[r]].push(reads[r]);
        end
        reads.push_back(first);
        wait_all(reads);
        foreach (reads[r]) begin
          if (reads[r].result != value)
            env.fail($sformatf(
                     "model_record: a read of 0x%010h returned %0h, expected node 3's %0h",
                     addr,
                     reads[r].result,
                     value
                     ));
        end
      end
      lnc_ring_stats::measuring = 1'b0;
      $display(
          "model_record: %0d probes of other nodes passed home 1 in a record's third loop, %0d answers checked against records",
          lnc_ring_stats::record_gap_passes[home1], lnc_ring_stats::record_checks[home1]);
      require(lnc_ring_stats::record_gap_passes[home1] != 0,
              "no read passed home 1 in the third loop of a record");
      env.set_retry_limit(cfg.retry_limit_reset);
    endtask

    // M4: an Upgrade inserted just before an acked FlushLine passes it
    task model_upgrade_after_acked_flush();
      // The sweep runs on a home-0 line and then on a home-1 line. On the
      // home-1 line node 1's flush is acked at home 1 before it passes node
      // 4, so a pending Upgrade of node 4 cannot nack it (rule 6) and node 4
      // drops its copy. The Upgrade then reaches home 1 less than a loop
      // after the ack, inside the home's window (rule 11).
      for (int home = 0; home < 2; home++) begin
        for (int offset = -12; offset <= 12; offset++) begin
          addr_t addr;
          lnc_core_op op;
          lnc_core_op flush;
          lnc_core_op upgrade;
          logic [63:0] value;
          addr  = fresh(home, offset & 1);
          value = 64'h0e40_0000 + (64'(home) << 16) + 64'(offset + 12);
          load(1, addr, op);
          load(4, addr, op);
          env.cycles(60);
          flush   = make_op(OpFlush, addr);
          upgrade = make_op(OpStore, addr, 8, value);
          pair(1, flush, 4, upgrade, offset);
          env.cycles(100);
          expect_value(6, addr, value, "model_upgrade_after_acked_flush");
        end
      end
      $display("model_upgrade: %0d Upgrades answered with data", cover_upgrade_with_data);
    endtask

    // A1: a release crosses the recall that an owner reply waits for
    task dir_a1_release_during_recall();
      for (int offset = -8; offset <= 16; offset++) begin
        addr_t addr;
        lnc_core_op release_op;
        lnc_core_op steal;
        addr = fresh(0, offset & 1);
        store(2, addr, 64'h0a10_0000 + 64'(offset + 8));
        env.cycles(40);
        release_op = make_op(OpEvict, addr);
        steal = make_op(OpStore, addr + 40'd8, 8, 64'h0a11_0000 + 64'(offset + 8));
        pair(2, release_op, 5, steal, offset);
        expect_value(7, addr, 64'h0a10_0000 + 64'(offset + 8), "dir_a1");
      end
    endtask

    // A2: a core store enters the L2 while the owner reply is on its way
    task dir_a2_core_store_during_owner_reply();
      // Node 6's ReadUnique needs its request path and six stages to reach
      // node 1, while node 1's store reaches its L2 within a few cycles. The
      // store is therefore sent up to 40 cycles after the ReadUnique, so
      // that some offsets put it between node 1's decision and its command.
      for (int offset = -40; offset <= 20; offset++) begin
        addr_t addr;
        lnc_core_op store_op;
        lnc_core_op steal;
        addr = fresh(1, offset & 1);
        store(1, addr, 64'h0a20_0000);
        run_op(1, make_op(OpEvict, addr));
        env.cycles(40);
        store_op = make_op(OpStore, addr, 8, 64'h0a21_0000 + 64'(offset + 40));
        steal = make_op(OpStore, addr + 40'd8, 8, 64'h0a22_0000 + 64'(offset + 40));
        pair(1, store_op, 6, steal, offset);
        env.cycles(100);
        expect_value(3, addr, 64'h0a21_0000 + 64'(offset + 40), "dir_a2");
        expect_value(3, addr + 40'd8, 64'h0a22_0000 + 64'(offset + 40), "dir_a2");
      end

      // The same with the store timed from the ring: node 6's ReadUnique is
      // seen leaving node 6, and the ring order puts it on the link into
      // node 1 ten cycles later. Node 1's store follows 0 to 30 cycles after
      // the insert, one cycle apart, so that it reaches the L2 in every
      // cycle around node 1's decision and command.
      for (int delay = 0; delay <= 30; delay++) begin
        addr_t addr;
        lnc_core_op store_op;
        lnc_core_op steal;
        int unsigned waited;
        addr = fresh(1, delay & 1);
        store(1, addr, 64'h0a23_0000);
        run_op(1, make_op(OpEvict, addr));
        env.cycles(40);
        store_op = make_op(OpStore, addr, 8, 64'h0a24_0000 + 64'(delay));
        steal = make_op(OpStore, addr + 40'd8, 8, 64'h0a25_0000 + 64'(delay));
        env.cores[6].push(steal);
        waited = 0;
        while (!lnc_ring_stats::probe_out(
            6, line_of(addr)
        ) && waited < 1000) begin
          env.cycles(1);
          waited++;
        end
        require(lnc_ring_stats::probe_out(6, line_of(addr)),
                "node 6's ReadUnique never left node 6");
        env.cycles(delay);
        env.cores[1].push(store_op);
        while (!store_op.done || !steal.done) env.cycles(1);
        note(store_op);
        note(steal);
        env.cycles(100);
        expect_value(3, addr, 64'h0a24_0000 + 64'(delay), "dir_a2");
        expect_value(3, addr + 40'd8, 64'h0a25_0000 + 64'(delay), "dir_a2");
      end
    endtask

    // Rule 5: a node that won a line acks no probe of another stop to it
    // until its core has accepted the fill. The ring monitor logs the acks
    // of the watched line in its own cycle count, which runs a fixed number
    // of cycles ahead of the core model's, and two cycles of slack cover
    // the order of the two counts within one edge.
    function void check_held_fill(int node, lnc_core_op op, longint offset, string test);
      for (int i = 0; i < lnc_ring_stats::watch_ack_cycle.size(); i++) begin
        if (int'(lnc_ring_stats::watch_ack_stop[i]) != node || int'(lnc_ring_stats::watch_ack_source[i]) == node)
          continue;
        if (lnc_ring_stats::watch_ack_cycle[i] + 2 < op.finished + offset)
          env.fail($sformatf(
                   "%s: node %0d acked a probe of stop %0d to 0x%010h at cycle %0d, before its core accepted the fill at %0d",
                   test,
                   node,
                   lnc_ring_stats::watch_ack_source[i],
                   op.addr,
                   lnc_ring_stats::watch_ack_cycle[i] - offset,
                   op.finished
                   ));
      end
    endfunction

    function longint monitor_offset(int core);
      return lnc_ring_stats::now - env.cores[core].cycle;
    endfunction

    // A3: a fill held behind an unanswered recall keeps the line protected
    task dir_a3_fill_held_behind_recall();
      for (int offset = 0; offset <= 40; offset += 2) begin
        addr_t shared_line;
        addr_t addr;
        lnc_core_op op;
        lnc_core_op mine;
        lnc_core_op theirs;
        shared_line = fresh(0, 0);
        addr = fresh(0, 1);
        load(3, shared_line, op);
        slow_recalls(3, 120);
        env.cores[0].push(make_op(OpStore, shared_line, 8, 64'h0a30_0000));
        env.cycles(30);
        mine   = make_op(OpStore, addr, 8, 64'h0a31_0000 + 64'(offset));
        theirs = make_op(OpStore, addr + 40'd8, 8, 64'h0a32_0000 + 64'(offset));
        lnc_ring_stats::watch(line_of(addr));
        pair(3, mine, 6, theirs, offset);
        check_held_fill(3, mine, monitor_offset(3), "dir_a3");
        fast_recalls(3);
        env.cycles(100);
        expect_value(7, addr, 64'h0a31_0000 + 64'(offset), "dir_a3");
      end

      // Node 3's fill reaches its L2 about one loop and a memory read after
      // its store, and its core takes it only once the recall of B is
      // answered. A 200-cycle recall stall and node 6's write sent 20 to 140
      // cycles later put node 6's probe inside that interval.
      for (int offset = 20; offset <= 140; offset += 4) begin
        addr_t shared_line;
        addr_t addr;
        lnc_core_op op;
        lnc_core_op mine;
        lnc_core_op theirs;
        shared_line = fresh(0, 0);
        addr = fresh(0, 1);
        load(3, shared_line, op);
        slow_recalls(3, 200);
        env.cores[0].push(make_op(OpStore, shared_line, 8, 64'h0a33_0000));
        env.cycles(30);
        mine   = make_op(OpStore, addr, 8, 64'h0a34_0000 + 64'(offset));
        theirs = make_op(OpStore, addr + 40'd8, 8, 64'h0a35_0000 + 64'(offset));
        lnc_ring_stats::watch(line_of(addr));
        pair(3, mine, 6, theirs, offset);
        check_held_fill(3, mine, monitor_offset(3), "dir_a3");
        fast_recalls(3);
        env.cycles(100);
        expect_value(7, addr, 64'h0a34_0000 + 64'(offset), "dir_a3");
        expect_value(7, addr + 40'd8, 64'h0a35_0000 + 64'(offset), "dir_a3");
      end

      // The same with node 3 reading A, so that its held fill is an E grant
      for (int offset = 20; offset <= 140; offset += 4) begin
        addr_t shared_line;
        addr_t addr;
        lnc_core_op op;
        lnc_core_op mine;
        lnc_core_op theirs;
        shared_line = fresh(0, 0);
        addr = fresh(0, 1);
        load(3, shared_line, op);
        slow_recalls(3, 200);
        env.cores[0].push(make_op(OpStore, shared_line, 8, 64'h0a36_0000));
        env.cycles(30);
        mine   = make_op(OpLoad, addr);
        theirs = make_op(OpStore, addr + 40'd8, 8, 64'h0a37_0000 + 64'(offset));
        lnc_ring_stats::watch(line_of(addr));
        pair(3, mine, 6, theirs, offset);
        check_held_fill(3, mine, monitor_offset(3), "dir_a3");
        fast_recalls(3);
        env.cycles(100);
        expect_value(7, addr + 40'd8, 64'h0a37_0000 + 64'(offset), "dir_a3");
      end
    endtask

    // A4: forced invalidations pile up while the core holds recalls back
    task dir_a4_forced_invalidations_recall_blocked();
      addr_t lines[$];
      lnc_core_op ops[$];
      for (int i = 0; i < 48; i++) begin
        lnc_core_op op;
        lines.push_back(fresh(0, i % 2));
        load(3, lines[i], op);
      end
      slow_recalls(3, 1500);
      foreach (lines[i]) begin
        ops.push_back(make_op(OpStore, lines[i], 8, 64'h0a40_0000 + 64'(i)));
        env.cores[5+i%3].push(ops[ops.size()-1]);
      end
      wait_all(ops);
      fast_recalls(3);
      env.cycles(300);
      foreach (lines[i]) expect_value(3, lines[i], 64'h0a40_0000 + 64'(i), "dir_a4");
    endtask

    // A5: an owner reply waits behind home 0's stream while the line is contended
    // A5: the bridge's reads, kept in class members because a forked
    // process may see a copy of the task's own variables
    bit streaming;
    int unsigned dma_reads;

    task stream_dma_reads();
      while (streaming) begin
        if (env.dma.pending() < 16) begin
          lnc_axi_txn txn;
          txn = env.dma.make(1'b0, 4'(dma_reads % 16), bulk(0), 1, 5, AxiBurstIncr);
          env.dma.expect_bridge(txn);
          env.dma.submit(txn);
          dma_reads++;
        end
        env.cycles(1);
      end
    endtask

    task dir_a5_owner_reply_behind_home_stream();
      addr_t hot;
      lnc_core_op ops[$];
      env.set_retry_limit(1);
      hot = fresh(0, 0);
      store(0, hot, 64'h0a50_0000);
      fork
        for (int i = 0; i < 40; i++) begin
          lnc_core_op batch[$];
          for (int n = 1; n < 4; n++) begin
            batch.push_back(make_op(OpLoad, bulk(0)));
            env.cores[n].push(batch[batch.size()-1]);
          end
          wait_all(batch);
        end
        begin
          env.cycles(100);
          contend(hot, 8, 8, 1'b0);
        end
      join
      env.set_retry_limit(cfg.retry_limit_reset);

      // Blocks in every block slot that passes node 0: with 2-cycle memory
      // nodes 1 to 3 keep eight home-0 reads each in flight, the bridge
      // keeps DMA reads of home-0 lines in flight, whose replies pass every
      // node, and nodes 4 to 7 write back home-1 lines, whose blocks pass
      // home 0 and node 0. Home 0 fills what the write-backs leave. Node 0's
      // owner replies then leave only through the block grant. The fill
      // timeout is cut to twice the grant's bound, and the stream runs well
      // past it after the owned lines are read. The ring monitor measures
      // the longest stretch in which no block slot left home 0 empty and
      // unreserved, which must exceed the timeout for the test to count.
      begin
        addr_t owned[$];
        lnc_core_op stream_ops[$];
        lnc_core_op steals[$];
        int unsigned timeout;
        longint stream_end;
        longint steals_start;
        stop_id_t home0;
        home0   = home_stop_id(0);
        timeout = 2 * env.write_back_bound();
        for (int i = 0; i < 8; i++) begin
          owned.push_back(fresh(0, i % 2));
          store(0, owned[i], 64'h0a51_0000 + 64'(i));
        end
        env.set_memory(2, 0, 100);
        env.write_reg(lnc_reg_map::FillTimeout, 32'(timeout));
        lnc_ring_stats::clear();
        lnc_ring_stats::measuring = 1'b1;
        for (int i = 0; i < StreamLoads; i++) begin
          for (int n = 1; n < int'(nodes); n++) begin
            addr_t line;
            if (n < 4) begin
              stream_ops.push_back(make_op(OpLoad, bulk(0)));
              env.cores[n].push(stream_ops[stream_ops.size()-1]);
            end else if (i % 3 == 0) begin
              line = bulk(1);
              stream_ops.push_back(make_op(OpStore, line, 8, 64'h0a53_0000 + 64'(i * 8 + n)));
              env.cores[n].push(stream_ops[stream_ops.size()-1]);
              stream_ops.push_back(make_op(OpFlush, line));
              env.cores[n].push(stream_ops[stream_ops.size()-1]);
            end
          end
        end
        streaming = 1'b1;
        dma_reads = 0;
        fork
          stream_dma_reads();
        join_none
        env.cycles(20 * loop_cycles());
        steals_start = env.cores[0].cycle;
        foreach (owned[i]) begin
          steals.push_back(make_op(i % 2 ? OpStore : OpLoad, owned[i], 8, 64'h0a52_0000 + 64'(i)));
          env.cores[4+i%4].push(steals[i]);
        end
        wait_all(steals);
        wait_all(stream_ops);
        streaming  = 1'b0;
        stream_end = env.cores[0].cycle;
        while (env.dma.pending() != 0) env.cycles(1);
        lnc_ring_stats::measuring = 1'b0;
        env.write_reg(lnc_reg_map::FillTimeout, 32'(cfg.fill_timeout_reset));
        env.set_memory(20, 0, 100);
        $display(
            "dir_a5: block slots leaving home 0 %0d of %0d busy, longest stretch without a free one %0d cycles, %0d DMA reads, stream ran %0d cycles past the owned reads",
            lnc_ring_stats::block_busy[home0], lnc_ring_stats::block_slots[home0],
            lnc_ring_stats::full_run(home0), dma_reads, stream_end - steals_start);
        $display(
            "dir_a5: node 0's longest wait from an owner ack to its DataReply %0d cycles (block grant bound %0d)",
            lnc_ring_stats::longest_reply_wait[0], env.write_back_bound());
        foreach (steals[i]) begin
          if (steals[i].error)
            env.fail($sformatf(
                     "dir_a5: core%0d's access to 0x%010h owned by node 0 ended in Error",
                     4 + i % 4,
                     owned[i]
                     ));
          else if (i % 2 == 0 && steals[i].result != 64'h0a51_0000 + 64'(i))
            env.fail($sformatf(
                     "dir_a5: core%0d read %0h at 0x%010h, expected node 0's %0h",
                     4 + i % 4,
                     steals[i].result,
                     owned[i],
                     64'h0a51_0000 + 64'(i)
                     ));
        end
        require(stream_end - steals_start > 64'(timeout) + 64'(loop_cycles()),
                "home 0's stream ended before a held reply could time out");
        require(lnc_ring_stats::full_run(home0) > 64'(timeout) + 64'(loop_cycles()),
                "a free block slot left home 0 within every fill timeout");
      end
    endtask

    // F1: escalated requests to one line while every node keeps the probe
    // slots busy with misses of its own. Each escalated request must go out
    // again every second loop, or the records that hold the line for it
    // lapse between its passes and another requester takes the line.
    task dir_f1_escalation_in_busy_ring();
      localparam int unsigned Rounds = 24;
      localparam int unsigned PoolLines = 16;
      localparam int unsigned Steps = 12;
      addr_t pool[PoolLines];
      longint escalated;
      longint gap_bound;
      env.set_retry_limit(1);
      for (int i = 0; i < int'(PoolLines); i++) pool[i] = bulk(i % int'(cfg.num_homes));
      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      for (int round = 0; round < int'(Rounds); round++) begin
        addr_t addr;
        lnc_core_op ops[$];
        lnc_axi_txn writes[$];
        addr = fresh(round % int'(cfg.num_homes), round % 2);
        for (int i = 0; i < int'(Steps); i++) begin
          for (int n = 0; n < int'(nodes); n++) begin
            lnc_core_op op;
            addr_t line;
            line = pool[(n*3+i+round)%PoolLines];
            if (i % 4 == 1) op = make_op(OpStore, addr, 8, {32'(round), 16'(n), 16'(i) | 16'h8000});
            else
              op = make_op(
                  (i + n) % 3 == 0 ? OpStore : OpLoad, line, 8, {32'(round), 16'(n), 16'(i)}
              );
            env.cores[n].push(op);
            ops.push_back(op);
          end
          if (i % 4 == 2) begin
            lnc_axi_txn txn;
            txn = env.dma.make(1'b1, 4'd3, addr + 40'd8, 0, 3, AxiBurstIncr);
            env.dma.expect_bridge(txn);
            env.dma.submit_when_free(txn);
            writes.push_back(txn);
          end
        end
        wait_all(ops);
        foreach (writes[i]) env.dma.wait_done(writes[i]);
      end
      lnc_ring_stats::measuring = 1'b0;
      escalated = escalated_total();
      gap_bound = 2 * loop_cycles();
      $display(
          "dir_f1: %0d escalated probes, most reissues %0d (bound %0d), longest wait between escalated sends %0d cycles (bound %0d)",
          escalated, lnc_ring_stats::most_reissues_total, lnc_ring_stats::reissue_bound,
          lnc_ring_stats::most_escalated_gap, gap_bound);
      if (lnc_ring_stats::most_escalated_gap > gap_bound)
        env.fail($sformatf(
                 "dir_f1: an escalated request of stop %0d waited %0d cycles between two sends, over two loops",
                 lnc_ring_stats::most_escalated_gap_stop,
                 lnc_ring_stats::most_escalated_gap
                 ));
      require(escalated != 0, "no request was escalated");
      env.set_retry_limit(cfg.retry_limit_reset);
    endtask

    // F3: a fill whose set holds only lines with Upgrades that wait for an
    // MSHR, while every MSHR is taken by the fill and misses behind it. With
    // fills_in_set the misses behind it fall into the same set, so every
    // MSHR's fill needs a victim there. No other fill is then ready to take
    // the place of a sleeping one, and only the recall of a victim whose
    // Upgrade waits can free an MSHR.
    task dir_f3_fill_against_waiting_upgrades(bit fills_in_set = 1'b0);
      int unsigned ways;
      int unsigned mshrs;
      int unsigned upgrades;
      addr_t shared[$];
      addr_t other[$];
      addr_t incoming;
      lnc_core_op ops[$];
      ways = cfg.l2_ways;
      mshrs = cfg.num_mshrs;
      upgrades = 0;
      for (int trial = 0; trial < 4; trial++) begin
        addr_t base;
        base = fresh(trial % int'(cfg.num_homes), trial % 2);
        shared.delete();
        other.delete();
        ops.delete();
        for (int way = 0; way < int'(ways); way++) shared.push_back(same_set(base, way));
        incoming = same_set(base, ways);
        while (other.size() < mshrs - 1) begin
          addr_t candidate;
          if (fills_in_set) begin
            other.push_back(same_set(base, ways + 1 + other.size()));
            continue;
          end
          candidate = fresh(trial % int'(cfg.num_homes), other.size() % 2);
          if ((line_of(candidate) % cfg.l2_sets) != (line_of(base) % cfg.l2_sets))
            other.push_back(candidate);
        end

        // Node 0 holds the whole set Read-Only in its L1, shared with node 1
        foreach (shared[i]) begin
          lnc_core_op op;
          load(1, shared[i], op);
          load(0, shared[i], op);
        end

        // Slow memory keeps every MSHR busy while the stores ask for Upgrades
        env.set_memory(200, 0, 100);
        ops.push_back(make_op(OpLoad, incoming));
        env.cores[0].push(ops[0]);
        env.cycles(8);
        foreach (other[i]) begin
          ops.push_back(make_op(OpLoad, other[i]));
          env.cores[0].push(ops[ops.size()-1]);
        end
        foreach (shared[i]) begin
          ops.push_back(make_op(OpStore, shared[i], 8, {32'h0f30_0000 + 32'(trial), 32'(i)}));
          env.cores[0].push(ops[ops.size()-1]);
        end
        wait_all(ops);
        env.set_memory(20, 0, 100);
        foreach (ops[i]) if (ops[i].kind == OpStore && ops[i].sent == CoreUpgrade) upgrades++;
        foreach (shared[i])
        expect_value(1, shared[i], {32'h0f30_0000 + 32'(trial), 32'(i)}, "dir_f3");
      end
      require(upgrades != 0, "no store was sent as an Upgrade");
    endtask

    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "dir_r1_sharer_downstream_of_home": dir_r1_sharer_downstream_of_home();
        "dir_r2_read_fill_passed_by_write": dir_r2_read_fill_passed_by_write();
        "dir_r3_clean_keeps_shared": dir_r3_clean_keeps_shared();
        "dir_r4_partial_write_sharers_and_e": dir_r4_partial_write_sharers_and_e();
        "dir_r5_notice_under_grant": dir_r5_notice_under_grant();
        "dir_r6_upgrade_against_escalation": dir_r6_upgrade_against_escalation();
        "dir_r7_starving_stops_hold": dir_r7_starving_stops_hold();
        "dir_r8_reset_then_first_access": dir_r8_reset_then_first_access();
        "dir_r9_lost_fill_times_out": dir_r9_lost_fill_times_out();
        "dir_r10_filter_gates_bank_read": dir_r10_filter_gates_bank_read();
        "dir_r11_block_slots_from_home0": dir_r11_block_slots_from_home0();
        "dir_d1_partial_write_to_exclusive_l1": dir_d1_partial_write_to_exclusive_l1();
        "dir_d2_home_buffers_drain": dir_d2_home_buffers_drain();
        "dir_d3_recall_before_fill": dir_d3_recall_before_fill();
        "dir_d4_block_slot_starvation": dir_d4_block_slot_starvation();
        "dir_d5_escalated_probe_state_cache": dir_d5_escalated_probe_state_cache();
        "dir_d5_escalated_probe_state_cache_limit1": dir_d5_escalated_probe_state_cache(1);
        "dir_d5_escalated_probe_state_cache_dma": dir_d5_escalated_probe_state_cache(1, 1'b1);
        "dir_d5_escalated_probe_state_cache_slow_fill":
        dir_d5_escalated_probe_state_cache(D5SlowRetryLimit, 1'b0, D5SlowMemory, 4, 8);
        "dir_d5_escalated_probe_state_cache_slow_fill_limit20":
        dir_d5_escalated_probe_state_cache(20, 1'b0, D5SlowMemory, 4, 8);
        "dir_d5_escalated_probe_state_cache_slow_fill_limit31":
        dir_d5_escalated_probe_state_cache(31, 1'b0, D5SlowMemory, 4, 8);
        "dir_d6_home_nacks_only_by_rule": dir_d6_home_nacks_only_by_rule();
        "model_notice_returns_at_window_end": model_notice_returns_at_window_end();
        "model_request_inside_own_window": model_request_inside_own_window();
        "model_record_outlives_reissue": model_record_outlives_reissue();
        "model_upgrade_after_acked_flush": model_upgrade_after_acked_flush();
        "dir_a1_release_during_recall": dir_a1_release_during_recall();
        "dir_a2_core_store_during_owner_reply": dir_a2_core_store_during_owner_reply();
        "dir_a3_fill_held_behind_recall": dir_a3_fill_held_behind_recall();
        "dir_a4_forced_invalidations_recall_blocked": dir_a4_forced_invalidations_recall_blocked();
        "dir_a5_owner_reply_behind_home_stream": dir_a5_owner_reply_behind_home_stream();
        "dir_f1_escalation_in_busy_ring": dir_f1_escalation_in_busy_ring();
        "dir_f3_fill_against_waiting_upgrades": dir_f3_fill_against_waiting_upgrades();
        "dir_f3_fills_in_one_set": dir_f3_fill_against_waiting_upgrades(1'b1);
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
