// Memory controller for the proofs: one burst at a time, two lines and the
// state entry that holds their bits, narrowed to the low data bits
module lnc_cluster_formal_memory #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::FormalCfg,
    parameter int unsigned DataBits = 2,
    parameter int unsigned Stall = 4
) (
    input  logic                                    clk_i,
    input  logic                                    rst_ni,
    input  lnc_pkg::line_addr_t [1:0]               line_i,
    input  lnc_pkg::axi_req_t                       req_i,
    output lnc_pkg::axi_rsp_t                       rsp_o,
    // Free choices of the solver
    input  logic                                    accept_i,
    input  logic                                    answer_i,
    input  logic                [1:0][DataBits-1:0] contents_i
);

  import lnc_pkg::*;

  typedef logic [DataBits-1:0] value_t;
  typedef enum logic [1:0] {
    MemIdle,
    MemRead,
    MemWrite,
    MemDone
  } phase_e;

  localparam int unsigned StallWidth = $clog2(Stall + 1);
  localparam int unsigned StateBits = 4;

  phase_e                   phase_q;
  logic                     write_turn_q;
  axi_id_t                  id_q;
  addr_t                    addr_q;
  logic    [           7:0] beat_q;
  logic    [           7:0] len_q;
  logic    [StallWidth-1:0] wait_q;

  // Contents are unknown at reset: the lines take a free value
  value_t  [           1:0] line_data_q;
  logic    [ StateBits-1:0] state_bits_q;

  logic                     go;
  logic                     ar_fire;
  logic                     aw_fire;
  logic                     w_fire;
  logic                     r_fire;
  logic                     b_fire;
  addr_t                    beat_addr;

  assign go = accept_i || answer_i || wait_q == StallWidth'(Stall);
  assign beat_addr = addr_q + (addr_t'(beat_q) << 5);

  always_comb begin
    rsp_o          = '0;
    rsp_o.ar_ready = phase_q == MemIdle && go && !(write_turn_q && req_i.aw_valid);
    rsp_o.aw_ready = phase_q == MemIdle && go && (!req_i.ar_valid || write_turn_q);
    rsp_o.w_ready  = phase_q == MemWrite && go;
    rsp_o.r_valid  = phase_q == MemRead && go;
    rsp_o.r.id     = id_q;
    rsp_o.r.resp   = AxiRespOkay;
    rsp_o.r.last   = beat_q == len_q;
    rsp_o.b_valid  = phase_q == MemDone;
    rsp_o.b.id     = id_q;
    rsp_o.b.resp   = AxiRespOkay;
    for (int unsigned l = 0; l < 2; l++) begin
      if (beat_addr == addr_t'(line_i[l]) << LineOffsetWidth) begin
        rsp_o.r.data = axi_data_t'(line_data_q[l]);
      end
    end
    if (beat_addr == state_region_base(Cfg)) rsp_o.r.data = axi_data_t'(state_bits_q);
  end

  assign ar_fire = req_i.ar_valid && rsp_o.ar_ready;
  assign aw_fire = req_i.aw_valid && rsp_o.aw_ready;
  assign w_fire  = req_i.w_valid && rsp_o.w_ready;
  assign r_fire  = rsp_o.r_valid && req_i.r_ready;
  assign b_fire  = rsp_o.b_valid && req_i.b_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= MemIdle;
      write_turn_q <= 1'b0;
      id_q    <= '0;
      addr_q  <= '0;
      beat_q  <= '0;
      len_q   <= '0;
      wait_q  <= '0;
    end else begin
      wait_q <= (phase_q != MemDone && !go) ? wait_q + 1'b1 : '0;

      // A write passed over by a read goes before the next read, so that
      // neither kind waits for more than one burst of the other
      if (ar_fire && req_i.aw_valid) write_turn_q <= 1'b1;
      if (aw_fire) write_turn_q <= 1'b0;
      if (ar_fire) begin
        phase_q <= MemRead;
        id_q    <= req_i.ar.id;
        addr_q  <= req_i.ar.addr;
        len_q   <= req_i.ar.len;
        beat_q  <= '0;
      end else if (aw_fire) begin
        phase_q <= MemWrite;
        id_q    <= req_i.aw.id;
        addr_q  <= req_i.aw.addr;
        len_q   <= req_i.aw.len;
        beat_q  <= '0;
      end
      if (r_fire) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == len_q) phase_q <= MemIdle;
      end
      if (w_fire) begin
        beat_q <= beat_q + 1'b1;
        if (beat_q == len_q) phase_q <= MemDone;
      end
      if (b_fire) phase_q <= MemIdle;
    end
  end

  always_ff @(posedge clk_i) begin
    if (!rst_ni) begin
      line_data_q <= contents_i;
    end else if (w_fire && req_i.w.strb[0]) begin
      for (int unsigned l = 0; l < 2; l++) begin
        if (beat_addr == addr_t'(line_i[l]) << LineOffsetWidth) begin
          line_data_q[l] <= value_t'(req_i.w.data);
        end
      end
      if (beat_addr == state_region_base(Cfg)) state_bits_q <= StateBits'(req_i.w.data);
    end
  end

endmodule
