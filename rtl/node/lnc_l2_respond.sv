// Response queue of the L2 towards the core, with the line of every entry
module lnc_l2_respond #(
    parameter int unsigned Depth = 4,
    localparam int unsigned IndexWidth = $clog2(Depth),
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                                     clk_i,
    input  logic                                     rst_ni,
    // Atomic's response and the response stage's
    input  logic                                     amo_push_i,
    input  lnc_pkg::core_response_t                  amo_rsp_i,
    input  lnc_pkg::line_addr_t                      amo_line_i,
    input  logic                                     push_i,
    input  lnc_pkg::core_response_t                  rsp_i,
    input  lnc_pkg::line_addr_t                      line_i,
    // Core side
    output logic                                     rsp_valid_o,
    input  logic                                     rsp_ready_i,
    output lnc_pkg::core_response_t                  rsp_o,
    output logic                                     pop_o,
    output lnc_pkg::core_id_t                        pop_id_o,
    output logic                    [CountWidth-1:0] count_o,
    output logic                    [     Depth-1:0] used_o,
    output logic                    [     Depth-1:0] install_o,
    output logic                    [     Depth-1:0] owed_o,
    output lnc_pkg::line_addr_t     [     Depth-1:0] lines_o
);

  import lnc_pkg::*;

  core_response_t [Depth-1:0] rsp_q;
  line_addr_t [Depth-1:0] rsp_line_q;
  logic [IndexWidth-1:0] rsp_head_q;
  logic [IndexWidth-1:0] rsp_tail_q;
  logic [CountWidth-1:0] rsp_count;
  logic [1:0] rsp_pushes;
  logic [IndexWidth-1:0] rsp_push_slot;
  logic [Depth-1:0] rsp_used_q;

  // An atomic's response and a later operation's can arrive together, and
  // the atomic, being older, goes first
  assign rsp_pushes = 2'(push_i) + 2'(amo_push_i);
  assign rsp_push_slot = rsp_tail_q + IndexWidth'(amo_push_i);

  assign rsp_valid_o = rsp_count != '0;
  assign rsp_o = rsp_q[rsp_head_q];
  assign pop_o = rsp_valid_o && rsp_ready_i;
  assign pop_id_o = rsp_q[rsp_head_q].id;
  assign count_o = rsp_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_head_q <= '0;
      rsp_tail_q <= '0;
      rsp_count  <= '0;
    end else begin
      rsp_tail_q <= rsp_tail_q + IndexWidth'(rsp_pushes);
      if (pop_o) rsp_head_q <= rsp_head_q + 1'b1;
      rsp_count <= rsp_count + CountWidth'(rsp_pushes) - CountWidth'(pop_o);
    end
  end

  always_ff @(posedge clk_i) begin
    if (amo_push_i) begin
      rsp_q[rsp_tail_q] <= amo_rsp_i;
      rsp_line_q[rsp_tail_q] <= amo_line_i;
    end
    if (push_i) begin
      rsp_q[rsp_push_slot] <= rsp_i;
      rsp_line_q[rsp_push_slot] <= line_i;
    end
  end

  // Entries whose line no recall may pass, because no recall overtakes a
  // response of its line
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_used_q <= '0;
    end else begin
      for (int entry = 0; entry < Depth; entry++) begin
        if ((amo_push_i && rsp_tail_q == IndexWidth'(entry)) ||
            (push_i && rsp_push_slot == IndexWidth'(entry))) begin
          rsp_used_q[entry] <= 1'b1;
        end else if (pop_o && rsp_head_q == IndexWidth'(entry)) begin
          rsp_used_q[entry] <= 1'b0;
        end
      end
    end
  end

  assign used_o  = rsp_used_q;
  assign lines_o = rsp_line_q;

  // Entries that give the L1 a copy, and those that make it the owner
  for (genvar entry = 0; entry < Depth; entry++) begin : g_install
    assign install_o[entry] = rsp_used_q[entry] && rsp_q[entry].state != LineI &&
        rsp_q[entry].kind inside {RspFill, RspGrant};
    assign owed_o[entry] = rsp_used_q[entry] && rsp_q[entry].state == LineM &&
        rsp_q[entry].kind inside {RspFill, RspGrant};
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Depth == (1 << IndexWidth))
    else $fatal(1, "lnc_l2_respond: the queue depth must be a power of two");
  end

  // Handshakes held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_o && !rsp_ready_i |=> rsp_valid_o && $stable(
      rsp_o
  ))
  else $error("lnc_l2_respond: response dropped or changed before it was taken");

  // Room for responses was reserved at the compare stage
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   32'(rsp_count) + 32'(rsp_pushes) <= Depth + 32'(pop_o))
  else $error("lnc_l2_respond: response queue overflow");
`endif

endmodule
