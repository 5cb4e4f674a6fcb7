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

  // The counts step by one, so both neighbours are formed from the
  // registers and the late up and down decisions only pick one
  count_t [1:0] count_plus;
  count_t [1:0] count_minus;
  logic [1:0] count_inc;
  logic [1:0] count_dec;

  for (genvar epoch = 0; epoch < 2; epoch++) begin : g_count_step
    assign count_plus[epoch]  = count_q[epoch] + count_t'(1);
    assign count_minus[epoch] = count_q[epoch] - count_t'(1);
    assign count_inc[epoch]   = up_valid_i && up_epoch_i == 1'(epoch);
    assign count_dec[epoch]   = down_valid_i && down_epoch_i == 1'(epoch);
  end

  assign all_clear = count_q[0] == '0 && count_q[1] == '0;
  assign fill_clear_o = (all_clear && quiet_q == QuietCycles[$bits(
      quiet_q
  )-1:0]) || (fill_wait_q && epoch_q != wait_epoch_q && count_q[wait_epoch_q] == '0);
  assign flip = fill_wait_q && epoch_q == wait_epoch_q && flip_timer_q == '0 &&
      count_q[!epoch_q] == '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_q <= '{default: '0};
      epoch_q <= 1'b0;
      quiet_q <= '0;
      fill_wait_q <= 1'b0;
      wait_epoch_q <= 1'b0;
      flip_timer_q <= '0;
    end else begin
      for (int epoch = 0; epoch < 2; epoch++) begin
        if (count_inc[epoch] && !count_dec[epoch]) count_q[epoch] <= count_plus[epoch];
        if (count_dec[epoch] && !count_inc[epoch]) count_q[epoch] <= count_minus[epoch];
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
                   down_valid_i |-> count_q[down_epoch_i] != '0 ||
                   (up_valid_i && epoch_q == down_epoch_i))
  else $error("lnc_l2_barrier: probe mark count underflow");
`endif

endmodule
