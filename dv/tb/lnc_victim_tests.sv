// Directed tests of L2 victims met by requests of their own line
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_victim_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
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
      upgrades  = 0;
      with_data = 0;
      for (int gap = 0; gap < 24; gap++) begin
        addr_t base;
        addr_t shared[2];
        addr_t incoming;
        addr_t other;
        lnc_core_op ops[$];
        logic [63:0] value;
        bit set_clash;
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
        ops.push_back(make_op(OpStore, shared[0], 8, value));
        env.cores[0].push(ops[2]);
        wait_all(ops);
        env.set_memory(20, 0, 100);
        if (ops[2].sent == CoreUpgrade) upgrades++;
        if (ops[2].sent == CoreUpgrade && ops[2].answer == RspFill) with_data++;
        expect_value(1, shared[0], value, "dir_upgrade_meets_victim_recall");
      end
      $display("dir_upgrade_meets_victim_recall: %0d Upgrades, %0d answered with data", upgrades,
               with_data);
      require(with_data != 0, "no Upgrade lost its copy to the victim recall");
    endtask

    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "dir_upgrade_meets_victim_recall": dir_upgrade_meets_victim_recall();
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
