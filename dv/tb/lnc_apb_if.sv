// APB4 link from the testbench to the register block, with protocol checks
interface lnc_apb_if (
    input logic clk_i,
    input logic rst_ni
);
  import lnc_pkg::*;

  apb_req_t req;
  apb_rsp_t rsp;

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
