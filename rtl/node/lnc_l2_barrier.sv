// Fill barrier of the L2. Marks that probes leave on L1 copies are counted
// in one of two epochs. A fill passes when no mark is counted and no
// invalidating probe has been seen for a few cycles; otherwise it closes the
// current epoch and waits until every mark of the closed epoch is answered.
module lnc_l2_barrier #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned CountWidth = $clog2(Cfg.l2_sets * Cfg.l2_ways + 1) + 1
) (
    input  logic clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    // A mark counted, and a mark answered, each in its epoch
    input  logic up_valid_i,
    input  logic up_epoch_i,
    input  logic down_valid_i,
    input  logic down_epoch_i,
    // Invalidating probes seen, and the fill on offer
    input  logic probe_seen_i,
    input  logic fill_check_i,
    input  logic fill_taken_i,
    output logic epoch_o,
    output logic fill_clear_o
);

  localparam int unsigned QuietCycles = 6;

  typedef logic [CountWidth-1:0] count_t;

  count_t [1:0] count_q;
  logic epoch_q;

  assign epoch_o = epoch_q;

  // Fill barrier: a blocked fill closes the current epoch once every probe
  // that passed before it has committed, and then waits for that epoch only
  logic [$clog2(QuietCycles+1)-1:0] quiet_q;
  logic fill_wait_q;
  logic wait_epoch_q;
  logic [$clog2(QuietCycles+1)-1:0] flip_timer_q;
  logic all_clear;
  logic flip;

  // The up and down decisions come late in stage C, so they are registered
  // and reach the counts a cycle later. Every zero test reads the count with
  // the registered step applied, from flags kept beside the counts, so no
  // fill passes early.
  count_t [1:0] count_next;
  logic [1:0] count_inc;
  logic [1:0] count_dec;
  logic [1:0] inc_q;
  logic [1:0] dec_q;
  logic [1:0] zero_q;
  logic [1:0] one_q;
  logic [1:0] count_zero;

  for (genvar epoch = 0; epoch < 2; epoch++) begin : g_count_step
    assign count_inc[epoch] = up_valid_i && up_epoch_i == 1'(epoch);
    assign count_dec[epoch] = down_valid_i && down_epoch_i == 1'(epoch);

    always_comb begin
      count_next[epoch] = count_q[epoch];
      if (inc_q[epoch] && !dec_q[epoch]) count_next[epoch] = count_q[epoch] + count_t'(1);
      if (dec_q[epoch] && !inc_q[epoch]) count_next[epoch] = count_q[epoch] - count_t'(1);
    end

    // A step up leaves a mark, and a step down alone empties only a count of one
    assign count_zero[epoch] = (inc_q[epoch] == dec_q[epoch]) ? zero_q[epoch] :
        dec_q[epoch] && one_q[epoch];
  end

  assign all_clear = count_zero[0] && count_zero[1];
  assign fill_clear_o = (all_clear && quiet_q == QuietCycles[$bits(
      quiet_q
  )-1:0]) || (fill_wait_q && epoch_q != wait_epoch_q && count_zero[wait_epoch_q]);
  assign flip = fill_wait_q && epoch_q == wait_epoch_q && flip_timer_q == '0 &&
      count_zero[!epoch_q];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '{default: '0};
      inc_q <= '0;
      dec_q <= '0;
      zero_q <= '1;
      one_q <= '0;
      epoch_q <= 1'b0;
      quiet_q <= '0;
      fill_wait_q <= 1'b0;
      wait_epoch_q <= 1'b0;
      flip_timer_q <= '0;
    end else begin
      inc_q <= count_inc;
      dec_q <= count_dec;
      for (int epoch = 0; epoch < 2; epoch++) begin
        count_q[epoch] <= count_next[epoch];
        zero_q[epoch]  <= count_next[epoch] == '0;
        one_q[epoch]   <= count_next[epoch] == count_t'(1);
      end
      if (probe_seen_i) begin
        quiet_q <= '0;
      end else if (quiet_q != QuietCycles[$bits(quiet_q)-1:0]) begin
        quiet_q <= quiet_q + 1'b1;
      end
      if (flip) epoch_q <= !epoch_q;
      if (flip_timer_q != '0) flip_timer_q <= flip_timer_q - 1'b1;
      if (fill_taken_i) begin
        fill_wait_q <= 1'b0;
      end else if (fill_check_i && !fill_clear_o && !fill_wait_q) begin
        fill_wait_q  <= 1'b1;
        wait_epoch_q <= epoch_q;
        flip_timer_q <= QuietCycles[$bits(flip_timer_q)-1:0];
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   down_valid_i |-> !count_zero[down_epoch_i] ||
                   (up_valid_i && epoch_q == down_epoch_i))
  else $error("lnc_l2_barrier: probe mark count underflow");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   dec_q != '0 |-> (dec_q & ~inc_q & zero_q) == '0);

  // The flags follow the lagging counts
  for (genvar epoch = 0; epoch < 2; epoch++) begin : g_flag_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     zero_q[epoch] == (count_q[epoch] == '0) &&
                     one_q[epoch] == (count_q[epoch] == count_t'(1)));
  end
`endif

endmodule
