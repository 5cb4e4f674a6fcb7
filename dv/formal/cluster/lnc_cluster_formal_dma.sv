// DMA master for the proofs: whole-line reads and writes of the two lines,
// one of each in flight, any byte strobes
module lnc_cluster_formal_dma #(
    parameter int unsigned DataBits = 2,
    parameter bit Reads = 1'b1,
    parameter bit Writes = 1'b1,
    parameter int unsigned Stall = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  lnc_pkg::line_addr_t [         1:0] line_i,
    output lnc_pkg::axi_req_t                  req_o,
    input  lnc_pkg::axi_rsp_t                  rsp_i,
    // Free choices of the solver
    input  logic                               read_i,
    input  logic                               write_i,
    input  logic                               line_choice_i,
    input  lnc_pkg::axi_strb_t                 strb_i,
    input  logic                [DataBits-1:0] data_i,
    input  logic                               ready_i
);

  import lnc_pkg::*;

  localparam int unsigned StallWidth = $clog2(Stall + 1);

  logic                     ar_valid_q;
  logic                     reading_q;
  logic                     aw_valid_q;
  logic                     writing_q;
  logic                     w_valid_q;
  logic                     w_beat_q;
  logic                     b_wait_q;
  axi_ax_t                  ar_q;
  axi_ax_t                  aw_q;
  axi_w_t                   w_q;
  logic    [StallWidth-1:0] wait_q;

  logic                     ready;

  assign ready = ready_i || wait_q == StallWidth'(Stall);

  function automatic axi_ax_t line_burst(line_addr_t line, axi_id_t id);
    axi_ax_t burst;
    burst       = '0;
    burst.id    = id;
    burst.addr  = addr_t'(line) << LineOffsetWidth;
    burst.len   = 8'd1;
    burst.size  = 3'd5;
    burst.burst = AxiBurstIncr;
    burst.cache = 4'b0011;
    return burst;
  endfunction

  always_comb begin
    req_o          = '0;
    req_o.ar_valid = ar_valid_q;
    req_o.ar       = ar_q;
    req_o.r_ready  = ready;
    req_o.aw_valid = aw_valid_q;
    req_o.aw       = aw_q;
    req_o.w_valid  = w_valid_q;
    req_o.w        = w_q;
    req_o.b_ready  = ready;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ar_valid_q <= 1'b0;
      reading_q  <= 1'b0;
      aw_valid_q <= 1'b0;
      writing_q  <= 1'b0;
      w_valid_q  <= 1'b0;
      w_beat_q   <= 1'b0;
      ar_q       <= '0;
      aw_q       <= '0;
      w_q        <= '0;
      wait_q     <= '0;
    end else begin
      wait_q <= ((rsp_i.r_valid || rsp_i.b_valid) && !ready) ? wait_q + 1'b1 : '0;

      // Reads
      if (Reads && !reading_q && read_i) begin
        reading_q  <= 1'b1;
        ar_valid_q <= 1'b1;
        ar_q       <= line_burst(line_i[line_choice_i], axi_id_t'(0));
      end
      if (ar_valid_q && rsp_i.ar_ready) ar_valid_q <= 1'b0;
      if (rsp_i.r_valid && ready && rsp_i.r.last) reading_q <= 1'b0;

      // Writes, data after the address
      if (Writes && !writing_q && write_i) begin
        writing_q  <= 1'b1;
        aw_valid_q <= 1'b1;
        aw_q       <= line_burst(line_i[line_choice_i], axi_id_t'(1));
      end
      if (aw_valid_q && rsp_i.aw_ready) begin
        aw_valid_q <= 1'b0;
        w_valid_q  <= 1'b1;
        w_beat_q   <= 1'b0;
        w_q        <= '{data: axi_data_t'(data_i), strb: strb_i, last: 1'b0};
      end
      if (w_valid_q && rsp_i.w_ready) begin
        w_beat_q <= 1'b1;
        w_q      <= '{data: '0, strb: strb_i, last: 1'b1};
        if (w_beat_q) w_valid_q <= 1'b0;
      end
      if (rsp_i.b_valid && ready) writing_q <= 1'b0;
    end
  end

endmodule
