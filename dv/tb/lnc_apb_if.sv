// APB4 link from the testbench to the register block, with protocol checks
interface lnc_apb_if (
    input logic clk_i,
    input logic rst_ni
);
  import lnc_pkg::*;

  apb_req_t req;
  apb_rsp_t rsp;

  // The block's interrupt, so that tests can check it against the status
  logic irq;

  // The block synchronizes rst_ni and leaves reset two edges after it
  // rises; block_ready mirrors that, high from the first cycle after the
  // internal reset ends
  logic [1:0] reset_sync;
  logic block_ready;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_sync <= '0;
    else reset_sync <= {reset_sync[0], 1'b1};
  end

  assign block_ready = reset_sync[1];

  // The driver starts no transfer while the block is in reset
  a_no_select_in_reset :
  assert property (@(posedge clk_i) !block_ready |-> !req.psel)
  else $error("apb: PSEL high while the block is in reset");

  // Setup is followed by access, and the transfer holds still until PREADY
  a_setup_then_access :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                        req.psel && !req.penable |=> req.psel && req.penable)
  else $error("apb: setup phase not followed by access phase");
  a_hold :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                           req.psel && req.penable && !rsp.pready |=> $stable(
      req
  ))
  else $error("apb: transfer changed before PREADY");
  a_enable_needs_select :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req.penable |-> req.psel)
  else $error("apb: PENABLE without PSEL");
  a_first_cycle :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req.psel && !$past(
      req.psel
  ) |-> !req.penable)
  else $error("apb: transfer started in the access phase");
  // Exactly one wait state: PREADY low in the first access cycle, high in
  // the second
  a_one_wait_state :
  assert property (@(posedge clk_i) disable iff (!block_ready)
                   req.psel && !req.penable ##1 req.psel && req.penable |-> !rsp.pready ##1 rsp.pready)
  else $error("apb: PREADY not in the second access cycle");
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req.psel && req.penable |-> !$isunknown(
      {rsp.pready, rsp.pslverr}
  ))
  else $error("apb: unknown PREADY or PSLVERR");
  a_read_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                                 req.psel && req.penable && rsp.pready && !req.pwrite && !rsp.pslverr
                                 |-> !$isunknown(
      rsp.prdata
  ))
  else $error("apb: unknown PRDATA on a read");

endinterface
