// Core port of one node, with handshake checks
interface lnc_core_if (
    input logic clk_i,
    input logic rst_ni
);
  import lnc_pkg::*;

  core_req_t req;
  core_rsp_t rsp;

  int node = 0;

  property p_hold(logic valid, logic ready, logic [1023:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  // Requests and releases come from our own model, the rest from the node
  a_request_hold :
  assert property (p_hold(req.req_valid, rsp.req_ready, 1024'(req.req)))
  else $error("core%0d: request changed before it was accepted", node);
  a_release_hold :
  assert property (p_hold(req.rel_valid, rsp.rel_ready, 1024'(req.rel)))
  else $error("core%0d: release changed before it was accepted", node);
  a_response_hold :
  assert property (p_hold(rsp.rsp_valid, req.rsp_ready, 1024'(rsp.rsp)))
  else $error("core%0d: response changed or dropped before it was accepted", node);
  a_recall_hold :
  assert property (p_hold(rsp.rcl_valid, req.rcl_ready, 1024'(rsp.rcl)))
  else $error("core%0d: recall changed or dropped before it was accepted", node);

  // Nothing is accepted or offered while the cluster is in reset. The
  // node's flops sit behind a clock gate, so the first reset is checked
  // from its third edge.
  lnc_tb_reset_settle #(
      .Edges(2)
  ) u_reset_settle (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  a_reset_quiet :
  assert property (@(posedge clk_i)
                                  !rst_ni && u_reset_settle.settled |-> !rsp.req_ready && !rsp.rel_ready && !rsp.rsp_valid &&
                                  !rsp.rcl_valid)
  else $error("core%0d: port active during reset", node);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rsp.req_ready, rsp.rel_ready, rsp.rsp_valid, rsp.rcl_valid}
  ))
  else $error("core%0d: unknown ready or valid from the node", node);
  a_response_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp.rsp_valid |-> !$isunknown(
      {rsp.rsp.id, rsp.rsp.kind, rsp.rsp.state}
  ))
  else $error("core%0d: unknown response header", node);
  a_recall_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp.rcl_valid |-> !$isunknown(rsp.rcl))
  else $error("core%0d: unknown recall", node);

  // The core gives up no copy of a line while a request of its own to that
  // line is open (Interface document, Core port). Recall answers are exempt.
  logic [(1 << CoreIdWidth)-1:0] open_q;
  line_addr_t open_line_q[1 << CoreIdWidth];
  logic give_up;
  logic give_up_crossed;

  assign give_up = req.rel_valid && rsp.rel_ready &&
      req.rel.kind inside {ReleaseEvict, ReleaseWriteBack};

  always_comb begin
    give_up_crossed = 1'b0;
    for (int id = 0; id < (1 << CoreIdWidth); id++) begin
      if (open_q[id] && open_line_q[id] == req.rel.line) give_up_crossed = 1'b1;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      open_q <= '0;
    end else begin
      if (rsp.rsp_valid && req.rsp_ready) open_q[rsp.rsp.id] <= 1'b0;
      if (req.req_valid && rsp.req_ready) begin
        open_q[req.req.id] <= 1'b1;
        open_line_q[req.req.id] <= line_addr_t'(req.req.addr >> LineOffsetWidth);
      end
    end
  end

  a_no_give_up_while_open :
  assert property (@(posedge clk_i) disable iff (!rst_ni) give_up |-> !give_up_crossed)
  else $error("core%0d: L1 gave up line %0h while a request of it was open", node, req.rel.line);

endinterface
