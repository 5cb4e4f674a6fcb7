// Directed test of a notice held back by its node's own misses and by upstream traffic
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_notice_tests_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_core_model_pkg::*;
  import lnc_cluster_env_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_directed_pkg::*;

  // What the watchers bound into the nodes and the master saw while measuring
  class lnc_notice_stats;
    static bit measuring;
    static stop_id_t watched;
    static longint staged_at[NumStopIds][2];
    static longint most_wait[NumStopIds];
    static int unsigned notices[NumStopIds];
    static int unsigned starved[NumStopIds];
    static int unsigned starved_reserved[NumStopIds];
    static longint other_grant_cycles;

    static function void clear();
      foreach (most_wait[stop]) begin
        most_wait[stop] = 0;
        notices[stop] = 0;
        starved[stop] = 0;
        starved_reserved[stop] = 0;
      end
      other_grant_cycles = 0;
    endfunction

    // A notice register of one parity loaded, or a staged notice inserted
    static function void staged(stop_id_t stop, bit parity, longint cycle);
      staged_at[stop][parity] = cycle;
    endfunction

    static function void inserted(stop_id_t stop, bit parity, bit starving, bit reserved,
                                  longint cycle);
      longint wait_cycles;
      if (!measuring) return;
      wait_cycles = cycle - staged_at[stop][parity];
      notices[stop]++;
      if (wait_cycles > most_wait[stop]) most_wait[stop] = wait_cycles;
      if (starving) begin
        starved[stop]++;
        if (reserved) starved_reserved[stop]++;
      end
    endfunction

    static function void grant(bit valid, stop_id_t stop);
      if (measuring && valid && stop != watched) other_grant_cycles++;
    endfunction
  endclass

  class lnc_notice_tests;

    // B3: a node keeps misses of one parity queued while the nodes upstream
    // of it keep the probe slots of that parity busy, and its own evictions
    // of E lines stage notices of that parity. The request engine has the
    // first claim on every empty slot, so a notice can find none for many
    // loops. Past the retry limit in loops it asks for the grant and leaves
    // in the node's reserved slot. With no other stop holding the grant
    // and no escalation of the node open, it is inserted within the retry
    // limit plus one loops of waiting, two loops for the master to see the
    // request and decide, and one loop for the reserved slot to come round.
    static task dir_b3_notice_starved(lnc_directed test);
      localparam int unsigned Victim = 3;
      localparam int unsigned Sets = 4;
      localparam int unsigned Rounds = 6;
      localparam int unsigned UpstreamLoads = 160;
      localparam int unsigned GrantLoops = 4;
      lnc_cluster_env env;
      addr_t bases[Sets];
      lnc_core_op ops[$];
      stop_id_t victim;
      longint bound;
      longint escalated;
      int unsigned loop;
      env = test.env;
      victim = stop_id_t'(Victim);
      loop = test.loop_cycles();

      // The victim's sets full of E lines of even parity
      for (int s = 0; s < int'(Sets); s++) begin
        bases[s] = test.fresh(s % int'(test.cfg.num_homes), 0);
        for (int way = 0; way < int'(test.cfg.l2_ways); way++) begin
          ops.push_back(test.make_op(OpLoad, test.same_set(bases[s], way)));
          env.cores[Victim].push(ops[ops.size()-1]);
        end
      end
      test.wait_all(ops);
      ops.delete();

      lnc_ring_stats::clear();
      lnc_ring_stats::measuring = 1'b1;
      lnc_notice_stats::clear();
      lnc_notice_stats::watched   = victim;
      lnc_notice_stats::measuring = 1'b1;
      // Even misses from the nodes upstream of the victim
      for (int n = 0; n < int'(Victim); n++) begin
        for (int i = 0; i < int'(UpstreamLoads); i++) begin
          ops.push_back(test.make_op(OpLoad, test.fresh_in(7, i % int'(test.cfg.num_homes), 0)));
          env.cores[n].push(ops[ops.size()-1]);
        end
      end

      // The victim evicts E lines between misses of its own
      for (int round = 0; round < int'(Rounds); round++) begin
        for (int s = 0; s < int'(Sets); s++) begin
          for (int way = 0; way < int'(test.cfg.l2_ways); way++) begin
            ops.push_back(test.make_op(
                          OpLoad, test.same_set(bases[s], test.cfg.l2_ways * (round + 1) + way)));
            env.cores[Victim].push(ops[ops.size()-1]);
            ops.push_back(test.make_op(OpLoad, test.fresh_in(7, way % int'(test.cfg.num_homes), 0)
                          ));
            env.cores[Victim].push(ops[ops.size()-1]);
          end
        end
      end
      test.wait_all(ops);
      lnc_notice_stats::measuring = 1'b0;
      lnc_ring_stats::measuring = 1'b0;

      escalated = lnc_ring_stats::escalated[victim];
      bound = longint'(env.retry_limit + 1 + GrantLoops) * loop;
      $display(
          "dir_b3: node %0d sent %0d notices, %0d after asking for the grant (%0d of them in its reserved slot), longest wait %0d cycles (bound %0d)",
          Victim, lnc_notice_stats::notices[victim], lnc_notice_stats::starved[victim],
          lnc_notice_stats::starved_reserved[victim], lnc_notice_stats::most_wait[victim], bound);
      $display("dir_b3: %0d escalated probes from node %0d, %0d cycles of grant to other stops",
               escalated, Victim, lnc_notice_stats::other_grant_cycles);
      if (lnc_notice_stats::most_wait[victim] > bound)
        env.fail($sformatf(
                 "dir_b3: a notice of node %0d waited %0d cycles for a slot, over the bound of %0d",
                 Victim,
                 lnc_notice_stats::most_wait[victim],
                 bound
                 ));
      test.require(lnc_notice_stats::starved_reserved[victim] != 0,
                   "no notice went out in the reserved slot after waiting past the retry limit");
      test.require(
          escalated == 0 && lnc_notice_stats::other_grant_cycles == 0,
          "the grant was held by another stop or for an escalation while the notices waited");
      test.check_answered("dir_b3_notice_starved");
    endtask
  endclass

endpackage
// verilator lint_on DECLFILENAME

// Watches the notice registers of every node
module lnc_notice_watch #(
    parameter lnc_pkg::stop_id_t StopId = '0
) (
    input logic                      clk_i,
    input logic                      rst_ni,
    input logic                [1:0] notice_valid_q,
    input logic                      notice_insert,
    input logic                      notice_parity,
    input logic                [1:0] notice_starving_q,
    input lnc_pkg::stop_view_t       view_i
);
  import lnc_notice_tests_pkg::*;

  longint cycle = 0;
  logic [1:0] valid_seen = '0;

  always @(posedge clk_i) begin
    if (rst_ni) begin
      for (int parity = 0; parity < 2; parity++) begin
        if (notice_valid_q[parity] && !valid_seen[parity])
          lnc_notice_stats::staged(StopId, 1'(parity), cycle);
      end
      if (notice_insert)
        lnc_notice_stats::inserted(StopId, notice_parity, notice_starving_q[notice_parity],
                                   view_i.hdr.reserved, cycle);
      valid_seen <= notice_valid_q;
    end else begin
      valid_seen <= '0;
    end
    cycle++;
  end
endmodule

// Watches the escalation grant
module lnc_grant_watch (
    input logic              clk_i,
    input logic              grant_valid_o,
    input lnc_pkg::stop_id_t grant_stop_o
);
  import lnc_notice_tests_pkg::*;

  always @(posedge clk_i) lnc_notice_stats::grant(grant_valid_o, grant_stop_o);
endmodule

bind lnc_node lnc_notice_watch #(
    .StopId(StopId)
) u_notice_watch (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .notice_valid_q(notice_valid_q),
    .notice_insert(notice_insert),
    .notice_parity(notice_parity),
    .notice_starving_q(notice_starving_q),
    .view_i(view_i)
);

bind lnc_ring_master lnc_grant_watch u_grant_watch (
    .clk_i(clk_i),
    .grant_valid_o(grant_valid_o),
    .grant_stop_o(grant_stop_o)
);
