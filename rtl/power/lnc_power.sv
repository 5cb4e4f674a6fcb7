// Power manager: one sequencer per node, each with the synchronizer of its
// node-local reset. The reset asserts as soon as the sequencer asks for it
// and is released two edges later, and the cluster reset asserts it too.
module lnc_power #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type ctrl_t = lnc_pkg::node_power_ctrl_t,
    parameter type status_t = lnc_pkg::node_power_status_t
) (
    input  logic                                             clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                             rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                         [Cfg.num_nodes-1:0] down_i,
    input  logic                         [Cfg.num_nodes-1:0] reset_i,
    input  status_t                                          status_i   [Cfg.num_nodes],
    output ctrl_t                                            ctrl_o     [Cfg.num_nodes],
    output logic                         [Cfg.num_nodes-1:0] node_rst_no,
    output lnc_power_pkg::power_report_t                     report_o   [Cfg.num_nodes]
);

  for (genvar node = 0; node < Cfg.num_nodes; node++) begin : g_node
    logic reset_request_n;
    logic sync_rst_n;

    lnc_power_node #(
        .ctrl_t  (ctrl_t),
        .status_t(status_t)
    ) i_sequencer (
        .clk_i           (clk_i),
        .rst_ni          (rst_ni),
        .down_i          (down_i[node]),
        .reset_i         (reset_i[node]),
        .status_i        (status_i[node]),
        .node_rst_ni     (node_rst_no[node]),
        .ctrl_o          (ctrl_o[node]),
        .reset_request_no(reset_request_n),
        .report_o        (report_o[node])
    );

    // Both inputs come from flops of one clock and never move in opposite
    // directions at one edge, so the gate cannot glitch the reset
    assign sync_rst_n = rst_ni && reset_request_n;

    lnc_reset_sync i_reset_sync (
        .clk_i (clk_i),
        .rst_ni(sync_rst_n),
        .rst_no(node_rst_no[node])
    );
  end

endmodule
