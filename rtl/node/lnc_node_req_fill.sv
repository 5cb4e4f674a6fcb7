// Fill offer of the node request engine. We pick a ready MSHR round robin and
// hold its fill until the L2 takes it. While the L2 reports the offered fill
// asleep and another MSHR is ready, we offer that one instead, so a fill
// that waits on a way protected for an Upgrade never keeps that Upgrade's
// own fill out. The sleeping fill is offered again once its turn comes.
module lnc_node_req_fill #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type fill_t = lnc_node_pkg::fill_t,
    localparam int unsigned NumMshrs = Cfg.num_mshrs,
    localparam int unsigned IndexWidth = lnc_node_pkg::MshrIndexWidth
) (
    input  logic                                 clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    // MSHRs
    input  logic                [  NumMshrs-1:0] ready_i,
    input  lnc_pkg::line_addr_t [  NumMshrs-1:0] line_i,
    input  lnc_pkg::msg_e       [  NumMshrs-1:0] msg_i,
    input  logic                [  NumMshrs-1:0] exclusive_i,
    input  logic                [  NumMshrs-1:0] error_i,
    input  logic                [  NumMshrs-1:0] has_data_i,
    input  logic                [  NumMshrs-1:0] stale_i,
    input  lnc_pkg::line_data_t [  NumMshrs-1:0] data_i,
    // L2
    output logic                                 fill_valid_o,
    input  logic                                 fill_ready_i,
    input  logic                                 fill_sleeping_i,
    output fill_t                                fill_o,
    output logic                                 fill_fire_o,
    output logic                [IndexWidth-1:0] fill_index_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  typedef logic [IndexWidth-1:0] index_t;

  // The L2's admission and compare stage read the fill's line and state, so
  // these are registered at the selection, apart from the index that
  // selects the data. Only the stale mark of a Read-Only fill can change
  // while the fill is offered, and it is read through a one-hot copy of the
  // index.
  logic fill_active_q;
  index_t fill_index_q;
  logic [NumMshrs-1:0] fill_select_q;
  line_addr_t fill_line_q;
  line_state_e fill_base_q;
  logic fill_grant_q;
  logic fill_error_q;
  index_t fill_pointer_q;
  index_t ready_index;
  line_state_e ready_state;
  logic fill_swap;
  logic fill_load;

  assign ready_index = index_t'(mshr_rotate_pick(MaxMshrs'(ready_i), fill_pointer_q));

  // State of the picked fill, leaving out the stale mark
  always_comb begin
    if (error_i[ready_index] || msg_i[ready_index] inside {MsgCleanLine, MsgFlushLine}) begin
      ready_state = LineI;
    end else if (msg_i[ready_index] != MsgReadShared) begin
      ready_state = LineM;
    end else if (exclusive_i[ready_index]) begin
      ready_state = LineE;
    end else begin
      ready_state = LineS;
    end
  end

  // Another ready MSHR replaces a sleeping fill. The pointer already lies
  // past the offered MSHR, so the pick lands on another one.
  assign fill_fire_o = fill_active_q && fill_ready_i;
  assign fill_swap   = fill_active_q && fill_sleeping_i && (ready_i & ~fill_select_q) != '0;
  assign fill_load   = fill_fire_o || !fill_active_q || fill_swap;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      fill_active_q  <= 1'b0;
      fill_index_q   <= '0;
      fill_select_q  <= '0;
      fill_line_q    <= '0;
      fill_base_q    <= LineI;
      fill_grant_q   <= 1'b0;
      fill_error_q   <= 1'b0;
      fill_pointer_q <= '0;
    end else if (fill_load) begin
      fill_active_q <= !fill_fire_o && |ready_i;
      fill_index_q  <= ready_index;
      fill_select_q <= NumMshrs'(1) << ready_index;
      fill_line_q   <= line_i[ready_index];
      fill_base_q   <= ready_state;
      fill_grant_q  <= !has_data_i[ready_index];
      fill_error_q  <= error_i[ready_index];
      if (!fill_fire_o && |ready_i) fill_pointer_q <= ready_index + 1'b1;
    end
  end

  logic fill_stale;

  assign fill_stale = (stale_i & fill_select_q) != '0;

  always_comb begin
    fill_o = '0;
    fill_o.mshr = fill_index_q;
    fill_o.line = fill_line_q;
    fill_o.state = (fill_base_q == LineS && fill_stale) ? LineI : fill_base_q;
    fill_o.grant = fill_grant_q;
    fill_o.error = fill_error_q;
    fill_o.data = data_i[fill_index_q];
  end

  assign fill_valid_o = fill_active_q;
  assign fill_index_o = fill_index_q;

  // Assertions

  // The registered fill fields match the MSHR they were taken from
  fill_registered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_o |-> ready_i[fill_index_q] && fill_select_q == NumMshrs'(1) << fill_index_q &&
    fill_line_q == line_i[fill_index_q] && fill_grant_q == !has_data_i[fill_index_q] &&
    fill_error_q == error_i[fill_index_q])
  else $error("lnc_node_req_fill: fill registers differ from MSHR %0d", fill_index_q);

  // An offered fill stays until it is taken or the L2 reports it asleep
  fill_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_valid_o && !fill_ready_i && !fill_sleeping_i |=> fill_valid_o && $stable(
      fill_o.mshr
  ) && $stable(
      fill_o.line
  ) && $stable(
      fill_o.data
  ))
  else $error("lnc_node_req_fill: fill dropped or changed before it was taken");

  // A replaced fill leaves for another ready MSHR
  fill_swap_other :
  assert property (@(posedge clk_i) disable iff (!rst_ni) fill_swap |=> fill_valid_o && $past(
      fill_index_q
  ) != fill_index_q)
  else $error("lnc_node_req_fill: sleeping fill replaced by itself");

  // Sleep is reported only for an offered fill that was not taken
  fill_sleep_offered :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    fill_sleeping_i |-> fill_valid_o && !fill_ready_i)
  else $error("lnc_node_req_fill: sleep reported without an offered fill");

endmodule
