// Stress tests of L1 give-ups around a core's requests and of owner replies
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_stress_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;
  import lnc_dma_master_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_victim_tests_pkg::*;

  class lnc_stress_tests extends lnc_victim_tests;
    localparam int unsigned StressSets = 2;
    // Lines of each stressed set beyond the L2's ways
    localparam int unsigned ExtraWays = 2;
    localparam int unsigned OwnedLines = 3;
    // Cycles over which the requests of one owner round start
    localparam int unsigned RoundSpread = 12;

    function new(lnc_cluster_env env);
      super.new(env);
    endfunction

    // Lines of a few L2 sets, more of them than a set has ways
    function void set_lines(int unsigned sets, int unsigned per_set, ref addr_t lines[$]);
      addr_t bases[$];
      while (bases.size() < sets) begin
        addr_t base;
        bit clash;
        base  = case_line(bases.size() % cfg.num_homes, bases.size() % 2);
        clash = 1'b0;
        foreach (bases[i])
        if (line_of(bases[i]) % cfg.l2_sets == line_of(base) % cfg.l2_sets) clash = 1'b1;
        if (!clash) bases.push_back(base);
      end
      foreach (bases[s]) begin
        for (int unsigned way = 0; way < per_set; way++) lines.push_back(same_set(bases[s], way));
      end
    endfunction

    function void queue_op(int core, lnc_core_op op, ref lnc_core_op ops[$]);
      env.cores[core].push(op);
      ops.push_back(op);
    endfunction

    // A core's next accesses to the stressed lines. Most are a load and then
    // a store of one line, so that the store finds an S copy and sends an
    // Upgrade while other cores share the line.
    function void push_set_ops(int core, addr_t lines[$], int unsigned count,
                               ref lnc_core_op ops[$]);
      lnc_random draw;
      draw = env.cores[core].stimulus;
      for (int unsigned i = 0; i < count; i++) begin
        addr_t addr;
        int unsigned roll;
        addr = lines[draw.below(lines.size())] + addr_t'(8 * draw.below(LineBytes / 8));
        roll = draw.below(100);
        if (roll < 45) begin
          queue_op(core, make_op(OpLoad, addr), ops);
          queue_op(core, make_op(OpStore, addr, 8, draw.next64()), ops);
        end else if (roll < 80) begin
          queue_op(core, make_op(OpLoad, addr), ops);
        end else if (roll < 95) begin
          queue_op(core, make_op(OpStore, addr, 8, draw.next64()), ops);
        end else begin
          queue_op(core, make_op(OpEvict, addr), ops);
        end
      end
    endfunction

    // Node 0 takes twice the accesses of the others into a few of its sets,
    // and every L1 gives up copies of the lines it has no request of open,
    // so that give-ups land next to requests of the same line and set
    task evict_upgrade_stress(int unsigned rounds);
      addr_t lines[$];
      int unsigned upgrades;
      int unsigned upgrades_with_data;
      int unsigned given_up;
      int unsigned written_back;
      int unsigned after_response;
      int unsigned beside_request;
      int unsigned requests_after;
      bit complete;
      set_lines(StressSets, cfg.l2_ways + ExtraWays, lines);
      env.set_core_backpressure(80);
      env.set_memory(40, 60, 70);
      for (int n = 0; n < int'(nodes); n++) begin
        env.cores[n].set_answer_delay(1, 12);
        env.cores[n].l1_lines = cfg.l2_ways;
        env.cores[n].give_up_percent = env.cores[n].stimulus.pick(2, 12);
      end
      upgrades = 0;
      upgrades_with_data = 0;
      for (int unsigned round = 0; round < rounds; round++) begin
        lnc_core_op ops[$];
        for (int n = 0; n < int'(nodes); n++) push_set_ops(n, lines, n == 0 ? 6 : 3, ops);
        wait_round("evict_upgrade_stress", ops, complete);
        if (!complete) return;
        foreach (ops[i]) begin
          if (ops[i].sent == CoreUpgrade) upgrades++;
          if (ops[i].sent == CoreUpgrade && ops[i].answer == RspFill) upgrades_with_data++;
        end
      end
      given_up = 0;
      written_back = 0;
      after_response = 0;
      beside_request = 0;
      requests_after = 0;
      for (int n = 0; n < int'(nodes); n++) begin
        given_up += env.cores[n].give_ups;
        written_back += env.cores[n].give_up_write_backs;
        after_response += env.cores[n].give_ups_after_response;
        beside_request += env.cores[n].give_ups_beside_request;
        requests_after += env.cores[n].requests_after_give_up;
      end
      $display(
          "evict_upgrade_stress: %0d lines in %0d sets, %0d Upgrades (%0d answered with data), %0d copies given up with no request of the line open (%0d written back, %0d within %0d cycles after a response of the line, %0d beside an open request of the set), %0d requests within %0d cycles after a give-up of their line",
          lines.size(), StressSets, upgrades, upgrades_with_data, given_up, written_back,
          after_response, lnc_core_model::NearCycles, beside_request, requests_after,
          lnc_core_model::NearCycles);
      require(upgrades != 0, "no store went out as an Upgrade");
      require(given_up != 0, "no L1 gave up a copy");
      require(written_back != 0, "no L1 gave up an M copy");
      require(after_response != 0, "no give-up came right after a response of its line");
      require(beside_request != 0, "no give-up came beside an open request of its set");
      require(requests_after != 0, "no request came right after a give-up of its line");
      check_max_reissues("evict_upgrade_stress", int'(lnc_ring_stats::reissue_bound));
    endtask

    // Once a round's requests are answered: no two L1s hold the line E or
    // M, an E or M copy is the only one, and every copy that the reference
    // model does not expect to be recalled holds a value the line may have
    function void check_holders(string test, addr_t addr);
      line_addr_t  line;
      int unsigned holders;
      int unsigned writable;
      line = line_of(addr);
      holders = 0;
      writable = 0;
      for (int n = 0; n < int'(nodes); n++) begin
        if (!env.cores[n].holds(line)) continue;
        holders++;
        if (env.cores[n].l1[line].state inside {LineE, LineM}) writable++;
        if (env.ref_model.lines.exists(
                line
            ) && env.ref_model.lines[line].recall_due[n] == 0 &&
                !env.ref_model.lines[line].has_value(
                env.cores[n].l1[line].data
            )) begin
          env.fail($sformatf(
                   "%s: core%0d holds line 0x%010h %s with a value the line never had",
                   test,
                   n,
                   addr,
                   state_name(
                       env.cores[n].l1[line].state
                   )
                   ));
        end
      end
      if (writable > 1 || (writable == 1 && holders > 1))
        env.fail(
            $sformatf(
            "%s: line 0x%010h is held by %0d L1s, %0d of them E or M", test, addr, holders, writable
            ));
    endfunction

    // Two requests of other cores that missed and were accepted within one
    // ring loop of each other, so both probes met the owner close together
    function bit close_misses(lnc_core_op others[$]);
      foreach (others[a]) begin
        foreach (others[b]) begin
          longint apart;
          if (b <= a || others[a].hit || others[b].hit) continue;
          if (others[a].accepted < 0 || others[b].accepted < 0) continue;
          apart = others[a].accepted - others[b].accepted;
          if (apart < 0) apart = -apart;
          if (apart <= longint'(loop_cycles())) return 1'b1;
        end
      end
      return 1'b0;
    endfunction

    // The owner holds a few lines M with its L1 copy dirty and stores on,
    // while the other cores read and write the same line at once. Recalls
    // of the owner are answered slowly, so that owner replies park, and
    // the owner's L1 sometimes writes the line back or a DMA read fetches
    // it in the middle of a round.
    task owner_reply_stress(int unsigned rounds);
      addr_t lines[$];
      int owner;
      int unsigned close_rounds;
      int unsigned supplied_rounds;
      int unsigned owner_recalls;
      int unsigned write_backs;
      int unsigned dma_reads;
      logic [31:0] c2c[MaxNodes];
      longint c2c_total;
      lnc_random draw;
      bit complete;
      owner = int'(nodes) - 1;
      draw  = env.cores[owner].stimulus;
      for (int i = 0; i < int'(OwnedLines); i++)
        lines.push_back(case_line(i % int'(cfg.num_homes), i % 2));
      env.set_core_backpressure(85);
      env.set_memory(20, 20, 80);
      for (int n = 0; n < int'(nodes); n++) env.cores[n].set_answer_delay(1, 12);
      env.cores[owner].set_answer_delay(4, 40);
      env.cores[owner].rcl_ready = new(70, 20);
      env.cores[owner].rsp_ready = new(60, 20);
      foreach (lines[i]) store(owner, lines[i], {32'h0e0e_0000, 32'(i)});
      close_rounds = 0;
      supplied_rounds = 0;
      write_backs = 0;
      dma_reads = 0;
      owner_recalls = env.cores[owner].recalls;

      for (int unsigned round = 0; round < rounds; round++) begin
        addr_t line;
        lnc_core_op ops[$];
        lnc_core_op others[$];
        int unsigned start[MaxNodes];
        bit joins[MaxNodes];
        int unsigned joined;
        int unsigned owner_stores;
        int unsigned evict_at;
        bit together;
        logic [31:0] fills_before[MaxNodes];
        logic [31:0] fills_after[MaxNodes];
        longint supplied;
        int unsigned dma_at;
        lnc_axi_txn txn;
        line = lines[round%lines.size()];

        // The owner's copy is dirty again before the others come, or in
        // every other round its store misses at the same time as theirs
        together = draw.chance(50);
        if (!together)
          store(owner, line + addr_t'(8 * draw.below(LineBytes / 8)), {16'h0dd0, 16'(round), 32'h0
                });
        read_node_counters(lnc_reg_map::NodeC2cFills, fills_before);

        joined = 0;
        for (int n = 0; n < int'(nodes); n++) begin
          joins[n] = n != owner && draw.chance(70);
          start[n] = draw.below(RoundSpread);
          if (joins[n]) joined++;
        end
        for (int n = 0; joined < 2 && n < int'(nodes); n++) begin
          if (n != owner && !joins[n]) begin
            joins[n] = 1'b1;
            joined++;
          end
        end
        owner_stores = draw.pick(2, 5);
        if (together && draw.chance(50)) evict_at = 1;
        else evict_at = draw.chance(40) ? draw.below(RoundSpread) : RoundSpread;
        dma_at = draw.chance(40) ? draw.below(RoundSpread) : RoundSpread;
        txn = null;

        for (int unsigned t = 0; t < RoundSpread; t++) begin
          for (int n = 0; n < int'(nodes); n++) begin
            lnc_core_op op;
            addr_t addr;
            if (!joins[n] || start[n] != t) continue;
            addr = line + addr_t'(8 * env.cores[n].stimulus.below(LineBytes / 8));
            if (env.cores[n].stimulus.chance(50)) op = make_op(OpLoad, addr);
            else op = make_op(OpStore, addr, 8, {8'h0b, 8'(n), 16'(round), 32'(t)});
            queue_op(n, op, ops);
            others.push_back(op);
          end
          if (t < owner_stores) begin
            addr_t target;
            logic [63:0] value;
            target = line + addr_t'(8 * draw.below(LineBytes / 8));
            value  = {8'h0a, 8'(owner), 16'(round), 32'(t)};
            queue_op(owner, make_op(OpStore, target, 8, value), ops);
          end
          if (t == evict_at) begin
            queue_op(owner, make_op(OpEvict, line), ops);
            write_backs++;
          end
          if (t == dma_at) begin
            txn = env.dma.make(1'b0, 4'd5, line, 1, 5, AxiBurstIncr);
            env.dma.expect_bridge(txn);
            env.dma.submit_when_free(txn);
            dma_reads++;
          end
          env.cycles(1);
        end

        wait_round("owner_reply_stress", ops, complete);
        if (!complete) return;
        if (txn != null) env.dma.wait_done(txn);
        if (close_misses(others)) close_rounds++;
        read_node_counters(lnc_reg_map::NodeC2cFills, fills_after);
        supplied = 0;
        for (int n = 0; n < int'(nodes); n++)
        supplied += longint'(fills_after[n] - fills_before[n]);
        if (supplied >= 2) supplied_rounds++;
        check_holders("owner_reply_stress", line);
      end

      owner_recalls = env.cores[owner].recalls - owner_recalls;
      read_node_counters(lnc_reg_map::NodeC2cFills, c2c);
      c2c_total = 0;
      for (int n = 0; n < int'(nodes); n++) c2c_total += c2c[n];
      $display(
          "owner_reply_stress: owner node %0d, %0d rounds, %0d with two misses of other nodes within a loop, %0d with two or more fills from another node, %0d owner recalls, %0d owner write-backs, %0d DMA reads, %0d fills from another node",
          owner, rounds, close_rounds, supplied_rounds, owner_recalls, write_backs, dma_reads,
          c2c_total);
      require(close_rounds != 0, "no two probes of other nodes reached the owner within a loop");
      require(owner_recalls != 0, "no owner reply recalled the owner's L1");
      require(c2c_total != 0, "no fill came from the owner");
      require(supplied_rounds != 0, "no round had two fills from another node");
    endtask

    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "evict_upgrade_stress": evict_upgrade_stress(size);
        "owner_reply_stress": owner_reply_stress(size);
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
