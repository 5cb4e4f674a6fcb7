// Line returns of the node request engine. An owner whose reply carried an
// error returns the line with an EvictNotice with error set once its error
// fill is done, and an owner whose reply came after its fill timeout writes
// the reply's data back. We pick one MSHR waiting to send, round robin, and
// hold the message until the send queue takes it.
module lnc_node_req_notice #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter lnc_pkg::stop_id_t StopId = '0,
    parameter type block_send_t = lnc_node_pkg::block_send_t,
    localparam int unsigned NumMshrs = Cfg.num_mshrs,
    localparam int unsigned IndexWidth = lnc_node_pkg::MshrIndexWidth
) (
    input  logic                                 clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    // MSHRs with a notice due, their lines and tags
    input  logic                [  NumMshrs-1:0] due_i,
    input  lnc_pkg::line_addr_t [  NumMshrs-1:0] line_i,
    input  lnc_pkg::tag_t       [  NumMshrs-1:0] tag_i,
    input  logic                [  NumMshrs-1:0] error_i,
    input  lnc_pkg::line_data_t [  NumMshrs-1:0] data_i,
    // Send queue
    output logic                                 block_send_valid_o,
    input  logic                                 block_send_ready_i,
    output block_send_t                          block_send_o,
    output lnc_pkg::line_data_t                  block_send_data_o,
    output logic                                 notice_fire_o,
    output logic                [IndexWidth-1:0] notice_index_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  typedef logic [IndexWidth-1:0] index_t;

  logic   notice_active_q;
  index_t notice_index_q;
  index_t notice_pick;
  index_t notice_pointer_q;

  assign notice_pick   = index_t'(mshr_rotate_pick(MaxMshrs'(due_i), notice_pointer_q));

  assign notice_fire_o = notice_active_q && block_send_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_active_q  <= 1'b0;
      notice_index_q   <= '0;
      notice_pointer_q <= '0;
    end else if (notice_fire_o || !notice_active_q) begin
      notice_active_q <= !notice_fire_o && |due_i;
      notice_index_q  <= notice_pick;
      if (!notice_fire_o && |due_i) notice_pointer_q <= notice_pick + 1'b1;
    end
  end

  logic notice_error;

  assign notice_error = error_i[notice_index_q];

  // The reply may be dirty and its dirty bit is not kept, so a write-back
  // always counts as dirty
  always_comb begin
    block_send_o = '0;
    block_send_o.hdr.valid = 1'b1;
    block_send_o.hdr.line = line_i[notice_index_q];
    block_send_o.hdr.source = StopId;
    block_send_o.hdr.tag = tag_i[notice_index_q];
    if (notice_error) begin
      block_send_o.hdr.msg   = MsgEvictNotice;
      block_send_o.hdr.error = 1'b1;
    end else begin
      block_send_o.hdr.msg   = MsgWriteBack;
      block_send_o.hdr.dest  = home_stop_id(line_home(Cfg, line_i[notice_index_q]));
      block_send_o.hdr.dirty = 1'b1;
    end
  end

  assign block_send_valid_o = notice_active_q;
  assign block_send_data_o  = notice_error ? '0 : data_i[notice_index_q];
  assign notice_index_o     = notice_index_q;

  // Assertions

  notice_due :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_send_valid_o |-> due_i[notice_index_q])
  else $error("lnc_node_req_notice: notice offered for MSHR %0d with none due", notice_index_q);

  notice_stable :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_send_valid_o && !block_send_ready_i |=> block_send_valid_o && $stable(
      block_send_o
  ) && $stable(
      block_send_data_o
  ))
  else $error("lnc_node_req_notice: notice dropped or changed before it was taken");

endmodule
