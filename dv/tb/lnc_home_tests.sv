// Home tests of the cluster
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_home_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_axi_mem_model_pkg::*;
  import lnc_dma_master_pkg::*;
  import lnc_core_model_pkg::*;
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

    // Cores on 16 lines spread over every state-cache entry of home 0, with
    // slow memory, a low retry limit and long DMA bursts, mostly writes, into
    // the same entries and now and then into the state region. Escalation
    // records pin whole state-cache sets, so the home's block buffers keep
    // missing while DMA writes and write-backs wait on the ring.
    task home_pins_dma(int unsigned per_core, int unsigned retry_limit);
      addr_t lines[16];
      int unsigned entries;
      int unsigned bursts;
      int unsigned errors_expected;
      lnc_core_op ops[$];
      bit traffic_done;
      entries = 1 << (cfg.mem_bytes_log2 - 6 - 7 - (cfg.num_homes > 1 ? 1 : 0));
      for (int unsigned i = 0; i < $size(lines); i++) begin
        int unsigned local_line;
        local_line = (i % entries) * 128 + 3 + 37 * (i / entries);
        if (cfg.num_homes > 1)
          lines[i] = addr_t'(((local_line >> 1) << 2) | (local_line & 1)) * LineBytes;
        else lines[i] = addr_t'(local_line) * LineBytes;
        if (line_home(cfg, line_of(lines[i])) != 0 || in_state_region(cfg, lines[i]))
          env.fail($sformatf("home_pins_dma: line %h is not plain home-0 memory", lines[i]
                   ));
      end
      env.set_retry_limit(retry_limit);
      env.set_memory(40, 0, 100);
      for (int h = 0; h < int'(cfg.num_homes); h++) env.memories[h].write_latency = 40;
      for (int n = 0; n < int'(nodes); n++) env.cores[n].max_outstanding = 10;
      env.dma.set_backpressure(100);
      bursts = 0;
      errors_expected = 0;
      traffic_done = 1'b0;
      fork
        begin
          for (int unsigned i = 0; i < per_core; i++) begin
            for (int n = 0; n < int'(nodes); n++) begin
              lnc_core_op op;
              addr_t addr;
              int unsigned roll;
              addr = lines[pick(0, $size(lines)-1)] + addr_t'(8 * pick(0, 7));
              roll = pick(0, 99);
              if (roll < 40) op = make_op(OpLoad, addr);
              else if (roll < 75) op = make_op(OpStore, addr, 8, {$urandom, $urandom});
              else if (roll < 85) op = make_op(OpEvict, addr);
              else if (roll < 93) op = make_op(OpClean, addr);
              else op = make_op(OpFlush, addr);
              while (env.cores[n].pending_ops.size() > 10) @(posedge env.clock_vif.clk_i);
              env.cores[n].push(op);
              ops.push_back(op);
            end
          end
          wait_all(ops);
          traffic_done = 1'b1;
        end
        while (!traffic_done) begin
          @(posedge env.clock_vif.clk_i);
          if (chance(6) && env.dma.pending() < 16) begin
            lnc_axi_txn txn;
            addr_t base;
            int unsigned size;
            int unsigned len;
            size = pick(0, 5);
            base = chance(10) ? state_region_base(cfg) : lines[pick(0, $size(lines)-1)];
            len  = pick(0, 170);
            while (len > 0 && addr_t'(len + 1) << size > 40'h1000 - (base & 40'hfff)) len--;
            txn = env.dma.make(chance(80), axi_id_t'(pick(0, (1 << AxiIdWidth) - 1)), base, len,
                               size, AxiBurstIncr);
            env.dma.expect_bridge(txn);
            if (txn.expect_resp != AxiRespOkay) errors_expected++;
            env.dma.submit(txn);
            bursts++;
          end
        end
      join
      env.wait_quiet("home_pins_dma", 200000);
      $display(
          "home_pins_dma: %0d core operations, %0d DMA bursts, %0d of them answered with an error",
          ops.size(), bursts, errors_expected);
      if (errors_expected == 0)
        env.fail("home_pins_dma: no DMA burst reached the state region");
      env.set_memory(20, 0, 100);
      for (int h = 0; h < int'(cfg.num_homes); h++) env.memories[h].write_latency = 4;
      env.set_retry_limit(cfg.retry_limit_reset);
    endtask

    virtual task run_named(string name, int unsigned size, output bit found);
      found = 1'b1;
      case (name)
        "home_write_hold": home_write_hold(size);
        "home_pins_dma": home_pins_dma(size, 1);
        "home_pins_dma_31": home_pins_dma(size, 31);
        default: super.run_named(name, size, found);
      endcase
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME
