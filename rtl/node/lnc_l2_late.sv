// Data and response stages of the L2 pipeline. The compare stage's data
// access goes to the array, and two cycles later its line, from the array,
// the release or the fill, goes with the work the compare stage left: a
// response to the core, an owner reply, an eviction or an atomic. The
// response queue and the send queue for evictions sit here, and so do the
// room checks that the compare stage reads for them.
module lnc_l2_late #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter lnc_pkg::stop_id_t StopId = '0,
    parameter int unsigned RspDepth = 4,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Cfg.l2_sets),
    localparam int unsigned L2WayWidth = $clog2(Ways),
    localparam int unsigned BlockLines = RspDepth + 4
) (
    input  logic                                        clk_i,
    input  logic                                        rst_ni,
    // Compare stage
    input  logic                                        c_valid_i,
    input  lnc_l2_pkg::op_e                             c_op_i,
    input  lnc_pkg::line_addr_t                         c_line_i,
    input  logic                                        c_core_i,
    input  lnc_l2_pkg::late_t                           c_late_i,
    input  logic                                        data_valid_i,
    input  logic                                        data_write_i,
    input  logic                       [L2WayWidth-1:0] data_way_i,
    input  lnc_l2_pkg::data_sel_e                       data_wsel_i,
    input  lnc_pkg::line_data_t                         fill_data_i,
    input  lnc_pkg::line_data_t                         release_data_i,
    input  logic                                        resv_clear_valid_i,
    input  lnc_pkg::line_addr_t                         resv_line_i,
    // Only the window length is used
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::rt_cfg_t                            rt_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // Stages and the line they hand on
    output logic                                        d_valid_o,
    output lnc_l2_pkg::late_t                           d_late_o,
    output logic                                        r_valid_o,
    output lnc_l2_pkg::late_t                           r_late_o,
    output lnc_pkg::line_data_t                         late_data_o,
    // Room and atomics for the compare stage
    output logic                                        rsp_room_o,
    output logic                                        room_wb_o,
    output logic                                        room_send_o,
    output lnc_l2_pkg::amo_busy_t                       amo_busy_o,
    output logic                                        amo_hold_o,
    output logic                                        amo_calc_valid_o,
    output lnc_pkg::line_addr_t                         amo_calc_line_o,
    output logic                                        amo_write_want_o,
    output lnc_pkg::line_addr_t                         amo_write_line_o,
    // Lines that no recall may pass
    output logic                       [BlockLines-1:0] block_valid_o,
    output lnc_pkg::line_addr_t        [BlockLines-1:0] block_line_o,
    // A fill or grant of the compare stage's line not yet taken by the core
    output logic                                        rsp_install_o,
    // Fills of M and grants not yet taken by the core, for the snoop unit
    output lnc_node_pkg::owed_t                         owed_o,
    // Responses to the core
    output logic                                        rsp_valid_o,
    input  logic                                        rsp_ready_i,
    output lnc_pkg::core_response_t                     rsp_o,
    output logic                                        rsp_pop_o,
    output lnc_pkg::core_id_t                           rsp_pop_id_o,
    // Write-backs and notices
    output logic                                        block_send_valid_o,
    input  logic                                        block_send_ready_i,
    output lnc_node_pkg::block_send_t                   block_send_o,
    output lnc_pkg::line_data_t                         block_send_data_o,
    // Atomics: the reservation and counter events
    output lnc_node_pkg::reservation_t                  reservation_o,
    output logic                                        amo_done_o,
    output logic                                        sc_success_o,
    output logic                                        sc_failure_o,
    output logic                                        idle_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;
  import lnc_l2_pkg::*;

  typedef logic [L2WayWidth-1:0] l2_way_t;
  typedef logic [SetWidth-1:0] set_t;

  logic d_valid_q;
  logic r_valid_q;
  late_t d_late_q;
  // The forward marks are used in the data stage
  // verilator lint_off UNUSEDSIGNAL
  late_t r_late_q;
  // verilator lint_on UNUSEDSIGNAL
  logic d_resp;
  logic r_resp;
  logic d_amo;
  logic r_amo;
  line_data_t late_data;

  assign d_amo = d_valid_q && d_late_q.amo;
  assign r_amo = r_valid_q && r_late_q.amo;

  // Atomic results waiting for the data port
  logic amo_calc_valid;
  logic amo_result_valid;
  logic amo_write_want;
  logic amo_write_go;
  logic amo_write_window;
  line_addr_t amo_write_line;
  l2_way_t amo_write_way;
  line_data_t amo_write_data;
  line_data_t amo_line_data;
  logic r_forward;
  amo_busy_t amo_busy;
  logic amo_hold;

  // Responses on their way to the queue are counted from flops of their
  // own, so that the room check does not wait for the stage valids' fan-out
  logic [$clog2(RspDepth+1)-1:0] rsp_count;
  logic [1:0] d_claim_q;
  logic [1:0] r_claim_q;

  assign rsp_room_o = 32'(rsp_count) + 32'(d_claim_q[0]) + 32'(d_claim_q[1]) +
      32'(r_claim_q[0]) + 32'(r_claim_q[1]) + 32'(amo_calc_valid) + 32'(amo_result_valid) <
      RspDepth;

  // Data array, one line access per cycle from the compare stage
  logic data_ready;
  logic data_rvalid;
  line_data_t data_rdata;
  line_data_t data_wdata;

  logic array_valid;
  logic array_write;
  set_t array_set;
  l2_way_t array_way;

  // An atomic result takes the port in a cycle the compare stage leaves free
  assign array_valid = data_valid_i || amo_write_go;
  assign array_write = data_valid_i ? data_write_i : 1'b1;
  assign array_set = data_valid_i ? c_line_i[SetWidth-1:0] : amo_write_line[SetWidth-1:0];
  assign array_way = data_valid_i ? data_way_i : amo_write_way;
  assign data_wdata = amo_write_window ? amo_write_data :
      (data_wsel_i == DataFill) ? fill_data_i : release_data_i;

  // The snoop port and word writes are not used by the pipeline
  // verilator lint_off PINCONNECTEMPTY
  lnc_l2_data #(
      .Cfg(Cfg)
  ) u_data (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .core_valid_i      (array_valid),
      .core_ready_o      (data_ready),
      .core_write_i      (array_write),
      .core_word_i       (1'b0),
      .core_set_i        (array_set),
      .core_way_i        (array_way),
      .core_wdata_i      (data_wdata),
      .core_word_index_i ('0),
      .core_word_data_i  ('0),
      .core_byte_enable_i('0),
      .core_rvalid_o     (data_rvalid),
      .core_rdata_o      (data_rdata),
      .snoop_valid_i     (1'b0),
      .snoop_set_i       ('0),
      .snoop_way_i       ('0),
      .snoop_rvalid_o    (),
      .snoop_rdata_o     (),
      .bank_conflict_o   ()
  );
  // verilator lint_on PINCONNECTEMPTY

  // Stage registers
  line_data_t d_rel_data_q;
  line_data_t r_rel_data_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      d_valid_q <= 1'b0;
      r_valid_q <= 1'b0;
      d_late_q  <= '0;
      r_late_q  <= '0;
      d_claim_q <= '0;
      r_claim_q <= '0;
    end else begin
      d_valid_q <= c_valid_i && (c_late_i.resp || c_late_i.reply || c_late_i.evict || c_late_i.amo);
      r_valid_q <= d_valid_q;
      d_late_q <= c_late_i;
      r_late_q <= d_late_q;
      d_claim_q <= {c_valid_i && c_late_i.amo, c_valid_i && c_late_i.resp};
      r_claim_q <= d_claim_q;
    end
  end

  always_ff @(posedge clk_i) begin
    d_rel_data_q <= release_data_i;
    r_rel_data_q <= d_rel_data_q;
  end

  assign d_resp = d_valid_q && d_late_q.resp;
  assign r_resp = r_valid_q && r_late_q.resp;

  always_comb begin
    unique case (r_late_q.data_sel)
      DataRelease: late_data = r_rel_data_q;
      DataFill: late_data = fill_data_i;
      DataArray: late_data = r_forward ? amo_line_data : data_rdata;
      default: late_data = '0;
    endcase
  end

  assign d_valid_o   = d_valid_q;
  assign d_late_o    = d_late_q;
  assign r_valid_o   = r_valid_q;
  assign r_late_o    = r_late_q;
  assign late_data_o = late_data;

  // Atomics unit, fed from the response stage with the line just read
  logic amo_rsp_push;
  core_response_t amo_rsp_data;
  line_addr_t amo_rsp_line;

  lnc_l2_atomics #(
      .Cfg(Cfg)
  ) u_atomics (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .d_valid_i         (d_valid_q),
      .d_late_i          (d_late_q),
      .r_valid_i         (r_valid_q),
      .r_late_i          (r_late_q),
      .data_rdata_i      (data_rdata),
      .c_valid_i         (c_valid_i),
      .c_op_i            (c_op_i),
      .data_valid_i      (data_valid_i),
      .resv_clear_valid_i(resv_clear_valid_i),
      .resv_line_i       (resv_line_i),
      .rt_cfg_i          (rt_cfg_i),
      .write_want_o      (amo_write_want),
      .write_go_o        (amo_write_go),
      .write_window_o    (amo_write_window),
      .write_line_o      (amo_write_line),
      .write_way_o       (amo_write_way),
      .write_data_o      (amo_write_data),
      .r_forward_o       (r_forward),
      .line_data_o       (amo_line_data),
      .busy_o            (amo_busy),
      .hold_o            (amo_hold),
      .calc_valid_o      (amo_calc_valid),
      .calc_line_o       (amo_calc_line_o),
      .result_valid_o    (amo_result_valid),
      .rsp_push_o        (amo_rsp_push),
      .rsp_o             (amo_rsp_data),
      .rsp_line_o        (amo_rsp_line),
      .reservation_o     (reservation_o),
      .amo_done_o        (amo_done_o),
      .sc_success_o      (sc_success_o),
      .sc_failure_o      (sc_failure_o)
  );

  assign amo_busy_o       = amo_busy;
  assign amo_hold_o       = amo_hold;
  assign amo_calc_valid_o = amo_calc_valid;
  assign amo_write_want_o = amo_write_want;
  assign amo_write_line_o = amo_write_line;

  // Evictions
  logic [1:0] inflight_wb;
  logic [1:0] inflight_send;
  logic evict_idle;

  always_comb begin
    inflight_wb   = '0;
    inflight_send = '0;
    if (d_valid_q && d_late_q.evict) begin
      inflight_send = inflight_send + 1'b1;
      if (!d_late_q.evict_notice) inflight_wb = inflight_wb + 1'b1;
    end
    if (r_valid_q && r_late_q.evict) begin
      inflight_send = inflight_send + 1'b1;
      if (!r_late_q.evict_notice) inflight_wb = inflight_wb + 1'b1;
    end
  end

  lnc_l2_evict #(
      .Cfg   (Cfg),
      .StopId(StopId)
  ) u_evict (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .inflight_wb_i      (inflight_wb),
      .inflight_send_i    (inflight_send),
      .room_wb_o          (room_wb_o),
      .room_send_o        (room_send_o),
      .evict_valid_i      (r_valid_q && r_late_q.evict),
      .evict_line_i       (r_late_q.evict_line),
      .evict_notice_i     (r_late_q.evict_notice),
      .evict_keep_shared_i(r_late_q.evict_keep_shared),
      .evict_data_i       (late_data),
      .block_send_valid_o (block_send_valid_o),
      .block_send_ready_i (block_send_ready_i),
      .block_send_o       (block_send_o),
      .block_send_data_o  (block_send_data_o),
      .idle_o             (evict_idle)
  );

  // Responses to the core, with their lines for the recall order check
  core_response_t rsp_push_data;
  logic [RspDepth-1:0] rsp_used;
  logic [RspDepth-1:0] rsp_install;
  logic [RspDepth-1:0] rsp_owed;
  line_addr_t [RspDepth-1:0] rsp_lines;

  always_comb begin
    rsp_push_data = r_late_q.rsp;
    rsp_push_data.data = late_data;
  end

  lnc_l2_respond #(
      .Depth(RspDepth)
  ) u_respond (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .amo_push_i (amo_rsp_push),
      .amo_rsp_i  (amo_rsp_data),
      .amo_line_i (amo_rsp_line),
      .push_i     (r_resp),
      .rsp_i      (rsp_push_data),
      .line_i     (r_late_q.rsp_line),
      .rsp_valid_o(rsp_valid_o),
      .rsp_ready_i(rsp_ready_i),
      .rsp_o      (rsp_o),
      .pop_o      (rsp_pop_o),
      .pop_id_o   (rsp_pop_id_o),
      .count_o    (rsp_count),
      .used_o     (rsp_used),
      .install_o  (rsp_install),
      .owed_o     (rsp_owed),
      .lines_o    (rsp_lines)
  );

  // Lines with a response on its way to the core, which no recall may pass
  assign block_valid_o = {rsp_used, amo_busy.valid, r_claim_q[0], d_claim_q[0], c_core_i};
  assign block_line_o  = {rsp_lines, amo_busy.line, r_late_q.rsp_line, d_late_q.rsp_line, c_line_i};

  // Fills and grants of the compare stage's line that the core has not taken
  function automatic logic installs(core_rsp_kind_e kind, line_state_e state);
    return state != LineI && kind inside {RspFill, RspGrant};
  endfunction

  logic d_install;
  logic r_install;

  assign d_install = d_resp && installs(d_late_q.rsp.kind, d_late_q.rsp.state);
  assign r_install = r_resp && installs(r_late_q.rsp.kind, r_late_q.rsp.state);

  always_comb begin
    rsp_install_o = (d_install && d_late_q.rsp_line == c_line_i) ||
        (r_install && r_late_q.rsp_line == c_line_i);
    for (int entry = 0; entry < RspDepth; entry++) begin
      if (rsp_install[entry] && rsp_lines[entry] == c_line_i) rsp_install_o = 1'b1;
    end
  end

  // Fills of M and grants on their way to the core. The snoop unit nacks
  // probes to these lines from its decision, which reads them straight
  // from these flops. A response decided at stage C in the cycle before a
  // probe's decision is already in stage D then, and one decided in the
  // same cycle was parked by the probe's lock.
  function automatic logic owes(core_rsp_kind_e kind, line_state_e state);
    return state == LineM && kind inside {RspFill, RspGrant};
  endfunction

  always_comb begin
    owed_o[0] = '{
        valid: d_resp && owes(d_late_q.rsp.kind, d_late_q.rsp.state),
        line: d_late_q.rsp_line
    };
    owed_o[1] = '{
        valid: r_resp && owes(r_late_q.rsp.kind, r_late_q.rsp.state),
        line: r_late_q.rsp_line
    };
    for (int entry = 0; entry < RspDepth; entry++) begin
      owed_o[entry+2] = '{valid: rsp_owed[entry], line: rsp_lines[entry]};
    end
  end

  assign idle_o = evict_idle && !d_valid_q && !r_valid_q && rsp_count == '0 && !amo_hold;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (RspDepth + 2 == OwedEntries)
    else $fatal(1, "lnc_l2_late: the owed lines need one entry per queue place and stage");
  end

  // The response claims match the data and response stages
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   d_claim_q == {d_amo, d_resp} && r_claim_q == {r_amo, r_resp})
  else $error("lnc_l2_late: response claims differ from the stages");

  // Write data chosen by the atomics' window goes to the right writer
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_valid_i && data_write_i |-> !amo_write_window)
  else $error("lnc_l2_late: compare-stage data write inside an atomic result's window");
  assert property (@(posedge clk_i) disable iff (!rst_ni) amo_write_go |-> amo_write_window);

  // The data array never refuses
  assert property (@(posedge clk_i) disable iff (!rst_ni) array_valid |-> data_ready)
  else $error("lnc_l2_late: data array refused an access");
  assert property (@(posedge clk_i) disable iff (!rst_ni) r_valid_q && r_late_q.data_sel ==
                   DataArray && (r_late_q.resp || r_late_q.reply || (r_late_q.evict &&
                   !r_late_q.evict_notice)) |-> data_rvalid)
  else $error("lnc_l2_late: data stage without its read");
`endif

endmodule
