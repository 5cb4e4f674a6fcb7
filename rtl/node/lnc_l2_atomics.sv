// Atomics path of the L2. The response stage hands an AMO, LR or SC with the
// line it read to the atomics unit, and two cycles later the result line is
// written back through the data port in a cycle that the compare stage
// leaves free. Until then it waits in a line register, which snoop reads of
// the line take instead of the array.
module lnc_l2_atomics #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned L2WayWidth = $clog2(Ways)
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Data and response stages
    input  logic                                        d_valid_i,
    // Only the atomic's fields and the forward marks are read
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_l2_pkg::late_t                           d_late_i,
    input  logic                                        r_valid_i,
    input  lnc_l2_pkg::late_t                           r_late_i,
    // verilator lint_on UNUSEDSIGNAL
    input  lnc_pkg::line_data_t                         data_rdata_i,
    // Compare stage, for the data port and the reservation
    input  logic                                        c_valid_i,
    input  lnc_l2_pkg::op_e                             c_op_i,
    input  logic                                        data_valid_i,
    input  logic                                        resv_clear_valid_i,
    input  lnc_pkg::line_addr_t                         resv_line_i,
    // Only the window length is used
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::rt_cfg_t                            rt_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // Result write through the data port
    output logic                                        write_want_o,
    output logic                                        write_go_o,
    output logic                                        write_window_o,
    output lnc_pkg::line_addr_t                         write_line_o,
    output logic                       [L2WayWidth-1:0] write_way_o,
    output lnc_pkg::line_data_t                         write_data_o,
    // Snoop reads of a line whose result is not written yet
    output logic                                        r_forward_o,
    output lnc_pkg::line_data_t                         line_data_o,
    // Atomics in flight
    output lnc_l2_pkg::amo_busy_t                       busy_o,
    output logic                                        hold_o,
    output logic                                        calc_valid_o,
    output lnc_pkg::line_addr_t                         calc_line_o,
    output logic                                        result_valid_o,
    // Response, reservation and counter events
    output logic                                        rsp_push_o,
    output lnc_pkg::core_response_t                     rsp_o,
    output lnc_pkg::line_addr_t                         rsp_line_o,
    output lnc_node_pkg::reservation_t                  reservation_o,
    output logic                                        amo_done_o,
    output logic                                        sc_success_o,
    output logic                                        sc_failure_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;
  import lnc_l2_pkg::*;

  typedef logic [L2WayWidth-1:0] l2_way_t;

  typedef struct packed {
    line_addr_t line;
    l2_way_t    way;
    core_id_t   id;
    core_op_e   op;
  } amo_track_t;

  logic d_amo;
  logic r_amo;
  logic amo_calc_valid_q;
  logic amo_result_valid_q;
  amo_track_t amo_calc_q;
  amo_track_t amo_result_q;
  line_data_t amo_line_data_q;
  amo_rsp_t amo_rsp;
  logic amo_rsp_valid;
  logic amo_result_write;
  logic amo_pending_q;
  line_addr_t amo_pending_line_q;
  l2_way_t amo_pending_way_q;
  logic d_forward;
  logic r_forward_q;

  assign d_amo = d_valid_i && d_late_i.amo;
  assign r_amo = r_valid_i && r_late_i.amo;

  lnc_node_amo #(
      .Cfg(Cfg)
  ) u_amo (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .op_valid_i   (r_amo),
      .op_i         (r_late_i.amo_req),
      .op_data_i    (data_rdata_i),
      .rsp_valid_o  (amo_rsp_valid),
      .rsp_o        (amo_rsp),
      .clear_valid_i(resv_clear_valid_i),
      .clear_line_i (resv_line_i),
      .reservation_o(reservation_o),
      .rt_cfg_i     (rt_cfg_i)
  );

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      amo_calc_valid_q <= 1'b0;
      amo_result_valid_q <= 1'b0;
      amo_pending_q <= 1'b0;
      r_forward_q <= 1'b0;
    end else begin
      amo_calc_valid_q <= r_amo;
      amo_result_valid_q <= amo_calc_valid_q;
      amo_pending_q <= write_want_o && !write_go_o;
      r_forward_q <= d_forward;
    end
  end

  always_ff @(posedge clk_i) begin
    if (r_amo) begin
      amo_calc_q <= '{
          line: r_late_i.amo_req.line,
          way: l2_way_t'(r_late_i.amo_way),
          id: r_late_i.rsp.id,
          op: r_late_i.amo_req.op
      };
    end
    if (amo_calc_valid_q) amo_result_q <= amo_calc_q;
    if (amo_result_write) begin
      amo_line_data_q <= amo_rsp.data;
      amo_pending_line_q <= amo_result_q.line;
      amo_pending_way_q <= amo_result_q.way;
    end
  end

  // A result waits in the line register until the port is free, and a later
  // result of the same line replaces it, because it was computed on it
  assign amo_result_write = amo_result_valid_q && amo_rsp.write;
  assign write_want_o = amo_result_write || amo_pending_q;
  assign write_go_o = write_want_o && !data_valid_i;

  // From the result on, the admission hold leaves only snoop reads in the
  // compare stage, so the data port's write data may be chosen by these
  // flops rather than by the compare stage's late data access
  assign write_window_o = amo_result_valid_q || amo_pending_q;
  assign write_line_o = amo_result_write ? amo_result_q.line : amo_pending_line_q;
  assign write_way_o = amo_result_write ? amo_result_q.way : amo_pending_way_q;
  assign write_data_o = amo_result_write ? amo_rsp.data : amo_line_data_q;
  assign line_data_o = amo_line_data_q;

  // Every atomic in flight is on one line. An SC that fails for want of
  // ownership carries no line data, so nothing may join behind it.
  always_comb begin
    busy_o.valid = d_amo || r_amo || amo_calc_valid_q || amo_result_valid_q || amo_pending_q;
    busy_o.joinable = !(amo_calc_valid_q || amo_result_valid_q || amo_pending_q) &&
        !(d_amo && d_late_i.data_sel == DataNone) && !(r_amo && r_late_i.data_sel == DataNone);
    if (d_amo) busy_o.line = d_late_i.amo_req.line;
    else if (r_amo) busy_o.line = r_late_i.amo_req.line;
    else if (amo_calc_valid_q) busy_o.line = amo_calc_q.line;
    else if (amo_result_valid_q) busy_o.line = amo_result_q.line;
    else busy_o.line = amo_pending_line_q;
  end

  assign hold_o = r_amo || amo_calc_valid_q || amo_result_valid_q || amo_pending_q;
  assign calc_valid_o = amo_calc_valid_q;
  assign calc_line_o = amo_calc_q.line;
  assign result_valid_o = amo_result_valid_q;

  // A snoop read that passed the compare stage before the result was written
  // takes the line register instead of the array
  assign d_forward = d_valid_i && (d_late_i.forward_now || (d_late_i.forward_calc &&
      amo_result_write && amo_result_q.line == d_late_i.rsp_line));
  assign r_forward_o = r_forward_q && r_valid_i;

  // Response and counter events
  assign rsp_push_o = amo_result_valid_q;
  assign rsp_o = '{
          id: amo_result_q.id,
          kind: RspDone,
          state: LineI,
          sc_fail: amo_rsp.sc_fail,
          data: line_data_t'(amo_rsp.old)
      };
  assign rsp_line_o = amo_result_q.line;
  assign amo_done_o = amo_result_valid_q && amo_result_q.op == CoreAmo;
  assign sc_success_o = amo_result_valid_q && amo_result_q.op == CoreStoreConditional &&
      !amo_rsp.sc_fail;
  assign sc_failure_o = amo_result_valid_q && amo_result_q.op == CoreStoreConditional &&
      amo_rsp.sc_fail;

`ifndef SYNTHESIS
  // Assertions
  // The unit keeps pace with the tracking registers, a result written waits
  // at most while snoop reads hold the port, and a successful SC was on a
  // line the node owns
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_rsp_valid == amo_result_valid_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amo_pending_q |-> !(c_valid_i && c_op_i != OpSnoop))
  else $error("lnc_l2_atomics: atomic result waits behind a non-snoop operation");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   amo_pending_q && amo_result_write |-> amo_result_q.line == amo_pending_line_q)
  else $error("lnc_l2_atomics: two lines of atomic results wait for the port");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_amo && r_late_i.amo_req.op == CoreStoreConditional && r_late_i.data_sel == DataNone
                   |-> !(reservation_o.valid && reservation_o.line == r_late_i.amo_req.line))
  else
    $error(
        "lnc_l2_atomics: reservation on line %h that the node does not own", r_late_i.amo_req.line
    );
`endif

endmodule
