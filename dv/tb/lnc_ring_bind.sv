// Monitor bound into every ring stop of the cluster under test
module lnc_ring_stop_monitor #(
    parameter lnc_pkg::cfg_t     Cfg    = lnc_pkg::DefaultCfg,
    parameter lnc_pkg::stop_id_t StopId = '0
) (
    input logic           clk_i,
    input logic           rst_ni,
    input lnc_pkg::slot_t slot_i,
    input lnc_pkg::slot_t slot_o,
    input logic           bypass_i
);
  import lnc_ring_monitor_pkg::*;

  // Clock edges since time 0, the same count at every stop
  longint cycle = 0;

  initial lnc_ring_stats::attach(StopId, Cfg);

  // Every stop reports at every edge, in reset or not; the monitor uses the
  // views once all stops have reported
  always @(posedge clk_i) begin
    lnc_ring_stats::sample (StopId, slot_i.hdr, slot_o.hdr, bypass_i, !rst_ni, cycle);
    cycle++;
  end

endmodule

bind lnc_ring_stop lnc_ring_stop_monitor #(
    .Cfg   (Cfg),
    .StopId(StopId)
) u_ring_monitor (
    .clk_i(clk_i),
    .rst_ni(rst_ni),
    .slot_i(slot_i),
    .slot_o(slot_o),
    .bypass_i(bypass_i)
);
