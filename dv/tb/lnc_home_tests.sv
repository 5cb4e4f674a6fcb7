// Home tests of the cluster
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_home_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_axi_mem_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_system_tests_pkg::*;

  class lnc_home_tests extends lnc_system_tests;

    function new(lnc_cluster_env env);
      super.new(env);
    endfunction

    // Holds AW and W of one home's memory for whole ring loops. The memory
    // model drives ready a cycle ahead, so the bursts are counted from the
    // second cycle of the hold.
    task hold_writes(int unsigned home, int unsigned loops, int unsigned holds, int unsigned gap,
                     string test);
      int unsigned hold_cycles;
      hold_cycles = loops * 3 * cfg.num_frames;
      for (int unsigned h = 0; h < holds; h++) begin
        lnc_backpressure aw_saved;
        lnc_backpressure w_saved;
        int unsigned bursts_before;
        env.cycles(gap);
        aw_saved = env.memories[home].aw_ready;
        w_saved = env.memories[home].w_ready;
        env.memories[home].aw_ready = new(0, 2 * hold_cycles);
        env.memories[home].w_ready = new(0, 2 * hold_cycles);
        env.cycles(2);
        bursts_before = env.memories[home].write_bursts;
        env.cycles(hold_cycles);
        if (env.memories[home].write_bursts != bursts_before) begin
          env.fail($sformatf(
                   "%s: home %0d memory took %0d write bursts while its write channel was held",
                   test,
                   home,
                   env.memories[home].write_bursts - bursts_before
                   ));
        end
        env.memories[home].aw_ready = aw_saved;
        env.memories[home].w_ready  = w_saved;
        $display(
            "%s: hold %0d of home %0d's write channel for %0d loops done, %0d write bursts so far",
            test, h, home, loops, env.memories[home].write_bursts);
      end
    endtask

    // Stores over four times the L2s' capacity, so that evictions write back,
    // with DMA writes to the shared lines, while home 0 cannot write memory
    // for 20 loops at a time
    task home_write_hold(int unsigned per_core);
      env.set_core_backpressure(90);
      env.dma.set_backpressure(90);
      fork
        stream(per_core, env.plan.random_base, env.plan.random_span, 60, 1'b0, 1'b0, 0);
        dma_stream(per_core / 4, env.plan.shared_base, env.plan.shared_span, 1'b0);
        hold_writes(0, 20, 4, per_core / 2, "home_write_hold");
      join
    endtask

    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "home_write_hold": home_write_hold(size);
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
