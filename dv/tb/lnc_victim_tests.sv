// Directed tests of L2 victims met by requests of their own line
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_victim_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_bound_tests_pkg::*;

  class lnc_victim_tests extends lnc_bound_tests;

    function new(lnc_cluster_env env);
      super.new(env);
    endfunction

    // A fill recalls an S victim from node 0's L1 while the core's Upgrade
    // of that line waits for an MSHR. The other MSHR's fill completes a few
    // cycles around the recall, so the Upgrade takes that MSHR before the
    // recall reaches the core. We step the gap between the two misses to
    // move the fill across the recall.
    task dir_upgrade_meets_victim_recall();
      int unsigned upgrades;
      int unsigned with_data;
      int unsigned upgrades_sent;
      upgrades  = 0;
      with_data = 0;
      upgrades_sent = 0;
      for (int gap = 0; gap < 24; gap++) begin
        addr_t base;
        addr_t shared[2];
        addr_t incoming;
        addr_t other;
        lnc_core_op ops[$];
        logic [63:0] value;
        bit set_clash;
        longint pushed;
        bit recalled;
        msg_e last_msg;
        base = fresh(0, gap % 2);
        shared[0] = same_set(base, 0);
        shared[1] = same_set(base, 1);
        incoming = same_set(base, 2);
        do begin
          other = fresh(0, (gap + 1) % 2);
          set_clash = line_of(other) % cfg.l2_sets == line_of(base) % cfg.l2_sets;
        end while (set_clash);
        value = {32'h0f40_0000, 32'(gap)};

        // Both ways Read-Only in node 0's L1, the first shared with node 1
        begin
          lnc_core_op op;
          load(1, shared[0], op);
          load(0, shared[0], op);
          load(0, shared[1], op);
        end

        // The other set's miss first, then the fill that wants a way, then
        // the store, which waits for an MSHR
        env.set_memory(120, 0, 100);
        ops.push_back(make_op(OpLoad, other));
        env.cores[0].push(ops[0]);
        env.cycles(gap);
        ops.push_back(make_op(OpLoad, incoming));
        env.cores[0].push(ops[1]);
        env.cycles(8);
        lnc_ring_stats::watch(line_of(shared[0]));
        pushed = env.cores[0].cycle;
        ops.push_back(make_op(OpStore, shared[0], 8, value));
        env.cores[0].push(ops[2]);
        wait_all(ops);
        env.set_memory(20, 0, 100);
        // Nobody else touches the line during the trial, so a
        // RecallInvalidate of it can only come from the incoming fill's
        // victim choice. A victim recall decided while the Upgrade waits for
        // an MSHR turns it into a ReadUnique, and an Upgrade in an MSHR
        // keeps its way from the fill. If the store's last probe was an
        // Upgrade, the L1's copy must therefore never have been recalled.
        recalled = env.cores[0].invalidated_at.exists(line_of(shared[0])) &&
            env.cores[0].invalidated_at[line_of(shared[0])] > pushed;
        last_msg = MsgReadShared;
        foreach (lnc_ring_stats::watch_insert_cycle[i])
          if (lnc_ring_stats::watch_insert_stop[i] == 0) last_msg = lnc_ring_stats::watch_insert_msg[i];
        if (last_msg == MsgUpgrade) upgrades_sent++;
        if (last_msg == MsgUpgrade && recalled)
          env.fail($sformatf(
                   "dir_upgrade_meets_victim_recall: gap %0d, core 0's store to 0x%010h left node 0 as an Upgrade although the core took a RecallInvalidate of the line meanwhile (answered with %s)",
                   gap,
                   shared[0],
                   ops[2].answer.name()
                   ));
        if (ops[2].sent == CoreUpgrade) upgrades++;
        if (ops[2].sent == CoreUpgrade && ops[2].answer == RspFill) with_data++;
        expect_value(1, shared[0], value, "dir_upgrade_meets_victim_recall");
      end
      $display("dir_upgrade_meets_victim_recall: %0d Upgrades, %0d answered with data, %0d left the node as Upgrade",
               upgrades, with_data, upgrades_sent);
      require(with_data != 0, "no Upgrade lost its copy to the victim recall");
      require(upgrades_sent != 0, "no store left the node as an Upgrade");
    endtask

    // F16: core 0's CleanLine or FlushLine of X misses while the L2's miss
    // port holds a read of W, which waits for the MSHR of a FlushLine of W
    // whose grant is held behind the recall of Y. A read of X misses 20
    // cycles later. The ids are chosen so that a pick by id alone takes the
    // read of X first once the port frees: its fill would bring X back, and
    // the maintenance request would leave for a line that node 0 holds.
    task dir_f16_read_behind_maintenance();
      int unsigned reached;
      reached = 0;
      set_same_line(SameLineOpen);
      for (int trial = 0; trial < 4; trial++) begin
        core_op_e kind;
        addr_t x;
        addr_t w;
        addr_t y;
        lnc_core_op op;
        lnc_core_op steal;
        lnc_core_op flush;
        lnc_core_op blocked;
        lnc_core_op maintenance;
        lnc_core_op read;
        lnc_core_op ops[$];
        longint recalled;
        longint limit;
        longint waited;
        bit complete;
        kind = trial % 2 ? CoreFlushLine : CoreCleanLine;
        x = fresh(trial % 2, (trial / 2) % 2);
        w = fresh((trial + 1) % 2, 0);
        y = fresh((trial + 1) % 2, 1);

        // Fills of node 0 held behind the recall of Y
        load(0, y, op);
        slow_recalls(0, HoldStall);
        steal = make_op(OpStore, y, 8, 64'h0f16_0000 + 64'(trial));
        env.cores[5].push(steal);
        env.cycles(30);

        // The miss port held by the read of W
        flush = request_op(CoreFlushLine, w, '0);
        flush.want_id = 6;
        blocked = request_op(CoreReadShared, w, '0);
        blocked.want_id = 7;
        env.cores[0].push(flush);
        env.cores[0].push(blocked);
        env.cycles(6);

        // The maintenance request, then the read of its line
        maintenance = request_op(kind, x, '0);
        maintenance.want_id = 5;
        env.cores[0].push(maintenance);
        env.cycles(20);
        read = request_op(CoreReadShared, x, '0);
        read.want_id = 3;
        env.cores[0].push(read);

        ops = '{steal, flush, blocked, maintenance, read};
        limit = env.ref_model.request_timeout + 200;
        waited = 0;
        complete = 1'b0;
        while (!complete && waited < limit) begin
          env.cycles(1);
          waited++;
          complete = 1'b1;
          foreach (ops[i]) if (!ops[i].done) complete = 1'b0;
        end
        fast_recalls(0);
        recalled = env.cores[0].recall_taken.exists(line_of(y)) ?
            env.cores[0].recall_taken[line_of(y)] : -1;
        $display(
            "dir_f16: trial %0d %s: maintenance accepted %0d, done %0d; read accepted %0d, done %0d; recall of Y taken at %0d",
            trial, kind.name(), maintenance.accepted, maintenance.finished, read.accepted,
            read.finished, recalled);
        if (!complete) begin
          foreach (ops[i]) begin
            if (!ops[i].done)
              env.fail($sformatf(
                       "dir_f16: trial %0d: %s still open after %0d cycles",
                       trial,
                       ops[i].describe(),
                       limit
                       ));
          end
          break;
        end
        foreach (ops[i]) note(ops[i]);

        // Both requests of X waited for the port until the held grant came
        if (read.accepted >= 0 && read.accepted < recalled && maintenance.finished > recalled)
          reached++;
        if (read.finished < maintenance.finished)
          env.fail(
              $sformatf(
              "dir_f16: trial %0d: the read of X was answered before the %s", trial, kind.name()));
        env.cycles(2 * loop_cycles());
        check_copies("dir_f16", x);
        expect_value(6, x, initial_word(x), "dir_f16");
      end
      set_same_line(1);
      $display("dir_f16: %0d of 4 trials held both requests of X at the miss port", reached);
      require(reached == 4, "a read of X that did not wait beside the maintenance request");
    endtask

    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "dir_upgrade_meets_victim_recall": dir_upgrade_meets_victim_recall();
        "dir_f16_read_behind_maintenance": dir_f16_read_behind_maintenance();
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
