// AXI4 front end of the I/O-coherent bridge. Every DMA burst is decoded and
// split into 64-byte line operations, each in one of Cfg.bridge_inflight
// slots, that the ring side carries out and completes in any order. Read
// lines are reassembled into R beats in order per ID, write lines are
// gathered from the W strobes, and same-ID writes issue one burst after the
// other. Nothing is accepted before init_done_i has been seen high.
module lnc_io_axi #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type axi_req_t = lnc_pkg::axi_req_t,
    parameter type axi_rsp_t = lnc_pkg::axi_rsp_t,
    parameter type line_op_t = lnc_io_pkg::line_op_t,
    parameter type line_done_t = lnc_io_pkg::line_done_t,
    parameter type line_write_t = lnc_io_pkg::line_write_t,
    parameter type events_t = lnc_pkg::bridge_events_t
) (
    input  logic                    clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                    init_done_i,
    // DMA port
    input  axi_req_t                axi_req_i,
    output axi_rsp_t                axi_rsp_o,
    // Line operations to the ring side
    output logic                    op_valid_o,
    input  logic                    op_ready_i,
    output line_op_t                op_o,
    input  logic                    done_valid_i,
    input  line_done_t              done_i,
    input  logic                    buffer_read_i,
    input  lnc_io_pkg::slot_index_t buffer_slot_i,
    output line_write_t             buffer_o,
    output events_t                 events_o
);

  import lnc_pkg::*;
  import lnc_io_pkg::*;

  localparam int unsigned NumSlots = Cfg.bridge_inflight;

  // Ports open once the homes have zeroed their state regions
  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else if (init_done_i) begin
      active_q <= 1'b1;
    end
  end

  // Address queues
  // Queue fill levels are not needed here
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] aw_count;
  logic [1:0] ar_count;
  // verilator lint_on UNUSEDSIGNAL
  logic aw_queue_ready;
  logic ar_queue_ready;
  logic aw_valid;
  logic aw_pop;
  axi_ax_t aw_head;
  logic ar_valid;
  logic ar_pop;
  axi_ax_t ar_head;

  lnc_fifo #(
      .Depth (2),
      .data_t(axi_ax_t)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_req_i.aw_valid && active_q),
      .in_ready_o (aw_queue_ready),
      .in_data_i  (axi_req_i.aw),
      .out_valid_o(aw_valid),
      .out_ready_i(aw_pop),
      .out_data_o (aw_head),
      .count_o    (aw_count)
  );

  lnc_fifo #(
      .Depth (2),
      .data_t(axi_ax_t)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_req_i.ar_valid && active_q),
      .in_ready_o (ar_queue_ready),
      .in_data_i  (axi_req_i.ar),
      .out_valid_o(ar_valid),
      .out_ready_i(ar_pop),
      .out_data_o (ar_head),
      .count_o    (ar_count)
  );

  // Burst decoders
  logic   write_burst_valid;
  logic   write_burst_ready;
  burst_t write_burst;
  logic   read_burst_valid;
  logic   read_burst_ready;
  burst_t read_burst;

  lnc_io_axi_decode #(
      .Cfg     (Cfg),
      .axi_ax_t(axi_ax_t),
      .burst_t (burst_t)
  ) u_aw_decode (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (aw_valid),
      .in_ready_o (aw_pop),
      .ax_i       (aw_head),
      .out_valid_o(write_burst_valid),
      .out_ready_i(write_burst_ready),
      .burst_o    (write_burst)
  );

  lnc_io_axi_decode #(
      .Cfg     (Cfg),
      .axi_ax_t(axi_ax_t),
      .burst_t (burst_t)
  ) u_ar_decode (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (ar_valid),
      .in_ready_o (ar_pop),
      .ax_i       (ar_head),
      .out_valid_o(read_burst_valid),
      .out_ready_i(read_burst_ready),
      .burst_o    (read_burst)
  );

  // Completions are registered on entry, since they fan out to the slot
  // table, the entry counts and the read buffer's write enables
  logic done_valid_q;
  line_done_t done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_q <= 1'b0;
    end else begin
      done_valid_q <= done_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (done_valid_i) begin
      done_q <= done_i;
    end
  end

  // Slot pool
  logic read_alloc_req;
  logic read_alloc_start;
  logic read_alloc_hold;
  line_addr_t read_alloc_line;
  axi_id_t read_alloc_id;
  logic read_alloc_grant;
  slot_index_t read_alloc_slot;
  logic write_alloc_req;
  logic write_alloc_take;
  logic write_alloc_start;
  logic write_alloc_hold;
  line_addr_t write_alloc_line;
  axi_id_t write_alloc_id;
  logic write_alloc_grant;
  slot_index_t write_alloc_slot;
  logic write_filled;
  slot_index_t write_filled_slot;
  logic [NumSlots-1:0] write_allowed;
  line_mask_t [NumSlots-1:0] write_mask;
  logic read_free;
  slot_index_t read_free_slot;
  logic read_done;
  logic write_done;
  logic [NumSlots-1:0] read_ready;
  logic [NumSlots-1:0] read_error;

  lnc_io_axi_slots #(
      .Cfg        (Cfg),
      .line_op_t  (line_op_t),
      .line_done_t(line_done_t)
  ) u_slots (
      .clk_i              (clk_i),
      .rst_ni             (rst_ni),
      .read_alloc_req_i   (read_alloc_req),
      .read_start_i       (read_alloc_start),
      .read_hold_i        (read_alloc_hold),
      .read_alloc_line_i  (read_alloc_line),
      .read_alloc_id_i    (read_alloc_id),
      .read_alloc_grant_o (read_alloc_grant),
      .read_alloc_slot_o  (read_alloc_slot),
      .write_alloc_req_i  (write_alloc_req),
      .write_alloc_take_i (write_alloc_take),
      .write_start_i      (write_alloc_start),
      .write_hold_i       (write_alloc_hold),
      .write_alloc_line_i (write_alloc_line),
      .write_alloc_id_i   (write_alloc_id),
      .write_alloc_grant_o(write_alloc_grant),
      .write_alloc_slot_o (write_alloc_slot),
      .write_filled_i     (write_filled),
      .write_filled_slot_i(write_filled_slot),
      .write_allowed_i    (write_allowed),
      .write_mask_i       (write_mask),
      .read_free_i        (read_free),
      .read_free_slot_i   (read_free_slot),
      .op_valid_o         (op_valid_o),
      .op_ready_i         (op_ready_i),
      .op_o               (op_o),
      .done_valid_i       (done_valid_q),
      .done_i             (done_q),
      .read_done_o        (read_done),
      .write_done_o       (write_done),
      .read_ready_o       (read_ready),
      .read_error_o       (read_error)
  );

  // Read path
  lnc_io_axi_read #(
      .Cfg        (Cfg),
      .axi_r_t    (axi_r_t),
      .burst_t    (burst_t),
      .line_done_t(line_done_t)
  ) u_read (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(read_burst_valid),
      .burst_ready_o(read_burst_ready),
      .burst_i      (read_burst),
      .alloc_req_o  (read_alloc_req),
      .alloc_start_o(read_alloc_start),
      .alloc_hold_o (read_alloc_hold),
      .alloc_line_o (read_alloc_line),
      .alloc_id_o   (read_alloc_id),
      .alloc_grant_i(read_alloc_grant),
      .alloc_slot_i (read_alloc_slot),
      .slot_ready_i (read_ready),
      .slot_error_i (read_error),
      .done_valid_i (read_done),
      .done_i       (done_q),
      .free_o       (read_free),
      .free_slot_o  (read_free_slot),
      .r_valid_o    (axi_rsp_o.r_valid),
      .r_ready_i    (axi_req_i.r_ready),
      .r_o          (axi_rsp_o.r)
  );

  // Write path
  logic w_ready;

  lnc_io_axi_write #(
      .Cfg         (Cfg),
      .axi_w_t     (axi_w_t),
      .axi_b_t     (axi_b_t),
      .burst_t     (burst_t),
      .line_done_t (line_done_t),
      .line_write_t(line_write_t)
  ) u_write (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .burst_valid_i(write_burst_valid),
      .burst_ready_o(write_burst_ready),
      .burst_i      (write_burst),
      .w_valid_i    (axi_req_i.w_valid),
      .w_ready_o    (w_ready),
      .w_i          (axi_req_i.w),
      .alloc_req_o  (write_alloc_req),
      .alloc_start_o(write_alloc_start),
      .alloc_hold_o (write_alloc_hold),
      .alloc_take_o (write_alloc_take),
      .alloc_line_o (write_alloc_line),
      .alloc_id_o   (write_alloc_id),
      .alloc_grant_i(write_alloc_grant),
      .alloc_slot_i (write_alloc_slot),
      .filled_o     (write_filled),
      .filled_slot_o(write_filled_slot),
      .allowed_o    (write_allowed),
      .mask_o       (write_mask),
      .done_valid_i (write_done),
      .done_i       (done_q),
      .buffer_read_i(buffer_read_i),
      .buffer_slot_i(buffer_slot_i),
      .buffer_o     (buffer_o),
      .b_valid_o    (axi_rsp_o.b_valid),
      .b_ready_i    (axi_req_i.b_ready),
      .b_o          (axi_rsp_o.b)
  );

  // Ready outputs. W opens only behind an accepted AW, so it needs no gate.
  assign axi_rsp_o.aw_ready = aw_queue_ready && active_q;
  assign axi_rsp_o.ar_ready = ar_queue_ready && active_q;
  assign axi_rsp_o.w_ready  = w_ready;

  // Events
  logic read_burst_take;
  logic write_burst_take;

  assign read_burst_take  = read_burst_valid && read_burst_ready;
  assign write_burst_take = write_burst_valid && write_burst_ready;

  always_comb begin
    events_o = '0;
    events_o.read_line = op_valid_o && op_ready_i && !op_o.write;
    events_o.write_line = op_valid_o && op_ready_i && op_o.write;
    events_o.decode_error = (read_burst_take && read_burst.resp == AxiRespDecerr) ||
                            (write_burst_take && write_burst.resp == AxiRespDecerr);
    events_o.slave_error = (read_burst_take && read_burst.resp == AxiRespSlverr) ||
                           (write_burst_take && write_burst.resp == AxiRespSlverr) ||
                           (done_valid_q && done_q.error);
  end

`ifndef SYNTHESIS
  localparam int unsigned NumIds = 1 << AxiIdWidth;
  localparam int unsigned LengthDepth = 64;

  // Nothing accepted in reset or before initialization
  // An internal reset can start low without a falling edge, and then the
  // flops take it only at the first clock edge, so the reset check starts one
  // edge later.
  assert property (@(posedge clk_i) 1'b1 |=>
                   rst_ni || (!axi_rsp_o.aw_ready && !axi_rsp_o.w_ready && !axi_rsp_o.ar_ready &&
                              !axi_rsp_o.b_valid && !axi_rsp_o.r_valid && !op_valid_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !active_q |-> !axi_rsp_o.aw_ready && !axi_rsp_o.w_ready && !axi_rsp_o.ar_ready);

  // Controls known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        init_done_i,
        axi_req_i.aw_valid,
        axi_req_i.w_valid,
        axi_req_i.ar_valid,
        axi_req_i.b_ready,
        axi_req_i.r_ready,
        op_ready_i,
        done_valid_i,
        buffer_read_i
      }
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        axi_rsp_o.aw_ready,
        axi_rsp_o.w_ready,
        axi_rsp_o.ar_ready,
        axi_rsp_o.b_valid,
        axi_rsp_o.r_valid,
        op_valid_o
      }
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_o.b_valid |-> !$isunknown(
      axi_rsp_o.b
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_o.r_valid |-> !$isunknown(
      {axi_rsp_o.r.id, axi_rsp_o.r.resp, axi_rsp_o.r.last}
  ));

  // Master channels held until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.aw_valid && !axi_rsp_o.aw_ready |=> axi_req_i.aw_valid && $stable(
      axi_req_i.aw
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.w_valid && !axi_rsp_o.w_ready |=> axi_req_i.w_valid && $stable(
      axi_req_i.w
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.ar_valid && !axi_rsp_o.ar_ready |=> axi_req_i.ar_valid && $stable(
      axi_req_i.ar
  ));

  // Responses held until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_o.b_valid && !axi_req_i.b_ready |=> axi_rsp_o.b_valid && $stable(
      axi_rsp_o.b
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_o.r_valid && !axi_req_i.r_ready |=> axi_rsp_o.r_valid && $stable(
      axi_rsp_o.r
  ));

  // Exclusive accesses are never acknowledged as exclusive
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_o.b_valid |-> axi_rsp_o.b.resp != AxiRespExokay);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_o.r_valid |-> axi_rsp_o.r.resp != AxiRespExokay);

  // Burst lengths per ID: R beats and B responses only for outstanding
  // bursts, with RLAST on exactly the last beat
  logic [8:0] read_length_q[NumIds][LengthDepth];
  int unsigned read_head_q[NumIds];
  int unsigned read_tail_q[NumIds];
  int unsigned read_beats_q[NumIds];
  int unsigned writes_q[NumIds];
  logic r_take;
  logic b_take;
  axi_id_t r_id;
  axi_id_t b_id;
  int unsigned r_outstanding;
  logic [8:0] r_length;

  assign r_take = axi_rsp_o.r_valid && axi_req_i.r_ready;
  assign b_take = axi_rsp_o.b_valid && axi_req_i.b_ready;
  assign r_id = axi_rsp_o.r.id;
  assign b_id = axi_rsp_o.b.id;
  assign r_outstanding = read_tail_q[r_id] - read_head_q[r_id];
  assign r_length = read_length_q[r_id][read_head_q[r_id]%LengthDepth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int id = 0; id < NumIds; id++) begin
        read_head_q[id]  <= 0;
        read_tail_q[id]  <= 0;
        read_beats_q[id] <= 0;
        writes_q[id]     <= 0;
      end
    end else begin
      if (axi_req_i.ar_valid && axi_rsp_o.ar_ready) begin
        read_length_q[axi_req_i.ar.id][read_tail_q[axi_req_i.ar.id]%LengthDepth] <=
            9'(axi_req_i.ar.len) + 9'd1;
        read_tail_q[axi_req_i.ar.id] <= read_tail_q[axi_req_i.ar.id] + 1;
      end
      if (r_take) begin
        read_beats_q[r_id] <= axi_rsp_o.r.last ? 0 : read_beats_q[r_id] + 1;
        if (axi_rsp_o.r.last) begin
          read_head_q[r_id] <= read_head_q[r_id] + 1;
        end
      end
      if (axi_req_i.aw_valid && axi_rsp_o.aw_ready && !(b_take && b_id == axi_req_i.aw.id)) begin
        writes_q[axi_req_i.aw.id] <= writes_q[axi_req_i.aw.id] + 1;
      end else if (b_take && !(axi_req_i.aw_valid && axi_rsp_o.aw_ready && b_id == axi_req_i.aw.id)) begin
        writes_q[b_id] <= writes_q[b_id] - 1;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_i.ar_valid && axi_rsp_o.ar_ready |->
                   read_tail_q[axi_req_i.ar.id] - read_head_q[axi_req_i.ar.id] < LengthDepth);
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_o.r_valid |-> r_outstanding != 0)
  else $error("lnc_io_axi: R beat for ID %0d with no read outstanding", r_id);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_take && r_outstanding != 0 |->
                   axi_rsp_o.r.last == (read_beats_q[r_id] + 1 == 32'(r_length)))
  else
    $error(
        "lnc_io_axi: RLAST %0b on beat %0d of %0d for ID %0d",
        axi_rsp_o.r.last,
        read_beats_q[r_id] + 1,
        r_length,
        r_id
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni) axi_rsp_o.b_valid |-> writes_q[b_id] != 0)
  else $error("lnc_io_axi: B response for ID %0d with no write outstanding", b_id);

  // Line operations: slots in range, none reused while in flight, completions
  // only of operations in flight, buffer reads only of writes in flight
  localparam int unsigned SlotNumbers = 1 << TagWidth;
  logic [SlotNumbers-1:0] in_flight_q;
  logic [SlotNumbers-1:0] write_flight_q;
  logic op_take;

  assign op_take = op_valid_o && op_ready_i;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      in_flight_q <= '0;
      write_flight_q <= '0;
    end else begin
      if (done_valid_i) begin
        in_flight_q[done_i.slot] <= 1'b0;
        write_flight_q[done_i.slot] <= 1'b0;
      end
      if (op_take) begin
        in_flight_q[op_o.slot] <= 1'b1;
        write_flight_q[op_o.slot] <= op_o.write;
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_o |-> 32'(op_o.slot) < NumSlots && !in_flight_q[op_o.slot]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_i |-> 32'(done_i.slot) < NumSlots && in_flight_q[done_i.slot])
  else $error("lnc_io_axi: completion for slot %0d, which is not in flight", done_i.slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   buffer_read_i |-> 32'(buffer_slot_i) < NumSlots && write_flight_q[buffer_slot_i])
  else $error("lnc_io_axi: buffer read of slot %0d, which holds no write in flight", buffer_slot_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_o && !op_o.write |-> op_o.mask == '0);
`endif

endmodule
