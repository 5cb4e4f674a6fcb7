// Cluster top. The ring master and one stop per agent form the ring in the
// order lnc_pkg::stop_at_position gives, and each stop's agent is the node,
// home or I/O bridge that its stop number names. The register block sits
// beside the ring and collects every unit's events, and the power manager
// between the two gives each node its clock, reset and stop bypass.
module lnc_cluster #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type core_req_t = lnc_pkg::core_req_t,
    parameter type core_rsp_t = lnc_pkg::core_rsp_t,
    parameter type axi_req_t = lnc_pkg::axi_req_t,
    parameter type axi_rsp_t = lnc_pkg::axi_rsp_t,
    parameter type apb_req_t = lnc_pkg::apb_req_t,
    parameter type apb_rsp_t = lnc_pkg::apb_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  core_req_t core_req_i[Cfg.num_nodes],
    output core_rsp_t core_rsp_o[Cfg.num_nodes],
    output axi_req_t  mem_req_o [Cfg.num_homes],
    input  axi_rsp_t  mem_rsp_i [Cfg.num_homes],
    input  axi_req_t  dma_req_i,
    output axi_rsp_t  dma_rsp_o,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output logic      irq_o
);

  import lnc_pkg::*;

  localparam int unsigned NumStops = num_stops(Cfg);

  if (!cfg_valid(Cfg)) begin : g_bad_cfg
    $fatal(1, "lnc_cluster: configuration out of range");
  end

  // Reset
  logic rst_sync_n;

  lnc_reset_sync i_reset_sync (
      .clk_i (clk_i),
      .rst_ni(rst_ni),
      .rst_no(rst_sync_n)
  );

  // Ring links, indexed by position after the master
  slot_t                                            link               [   NumStops+1];
  stop_view_t                                       view               [     NumStops];
  line_data_t                                       view_data          [     NumStops];
  stop_view_t                                       link_view          [     NumStops];
  line_data_t                                       link_view_data     [     NumStops];
  stop_cmd_t                                        cmd                [     NumStops];
  line_data_t                                       insert_data        [     NumStops];
  logic                                             take               [     NumStops];

  logic                                             ring_ready;
  ring_events_t                                     ring_events;

  // Occupancy of the slot leaving each stop, indexed by ring position
  stop_events_t                                     stop_events        [     NumStops];

  // Power control of the nodes
  node_power_ctrl_t                                 power_ctrl         [Cfg.num_nodes];
  node_power_status_t                               node_power         [Cfg.num_nodes];
  logic                         [Cfg.num_nodes-1:0] node_power_down;
  logic                         [Cfg.num_nodes-1:0] node_reset_request;
  logic                         [Cfg.num_nodes-1:0] node_local_rst_n;
  logic                                             stop_bypass        [     NumStops];

  lnc_power_pkg::power_report_t                     power_report       [Cfg.num_nodes];

  lnc_power #(
      .Cfg     (Cfg),
      .ctrl_t  (node_power_ctrl_t),
      .status_t(node_power_status_t)
  ) i_power (
      .clk_i      (clk_i),
      .rst_ni     (rst_sync_n),
      .down_i     (node_power_down),
      .reset_i    (node_reset_request),
      .status_i   (node_power),
      .ctrl_o     (power_ctrl),
      .node_rst_no(node_local_rst_n),
      .report_o   (power_report)
  );

  // Only node stops go into bypass
  for (genvar position = 0; position < NumStops; position++) begin : g_bypass
    localparam int unsigned Id = int'(stop_at_position(Cfg, position));

    if (Id < Cfg.num_nodes) begin : g_node
      assign stop_bypass[position] = power_ctrl[Id].bypass;
    end else begin : g_other
      assign stop_bypass[position] = 1'b0;
    end
  end

  lnc_ring_master #(
      .Cfg(Cfg)
  ) i_master (
      .clk_i        (clk_i),
      .rst_ni       (rst_sync_n),
      .slot_i       (link[NumStops]),
      .slot_o       (link[0]),
      .ring_ready_o (ring_ready),
      // The grant reaches the stops in the slot headers
      // verilator lint_off PINCONNECTEMPTY
      .grant_valid_o(),
      .grant_stop_o (),
      // verilator lint_on PINCONNECTEMPTY
      .events_o     (ring_events)
  );

  for (genvar position = 0; position < NumStops; position++) begin : g_stop
    localparam stop_id_t StopId = stop_at_position(Cfg, position);

    lnc_ring_stop #(
        .Cfg   (Cfg),
        .StopId(StopId)
    ) i_stop (
        .clk_i           (clk_i),
        .rst_ni          (rst_sync_n),
        .slot_i          (link[position]),
        .slot_o          (link[position+1]),
        .bypass_i        (stop_bypass[position]),
        .view_o          (view[position]),
        .view_data_o     (view_data[position]),
        .link_view_o     (link_view[position]),
        .link_view_data_o(link_view_data[position]),
        .cmd_i           (cmd[position]),
        .insert_data_i   (insert_data[position]),
        .take_i          (take[position]),
        .events_o        (stop_events[position])
    );
  end

  // Run-time settings and readiness
  rt_cfg_t rt_cfg;
  logic    [Cfg.num_homes-1:0] home_init_done;
  logic    agents_ready;

  assign agents_ready = ring_ready && (&home_init_done);

  // Agents
  node_events_t   node_events   [Cfg.num_nodes];
  home_events_t   home_events   [Cfg.num_homes];
  bridge_events_t bridge_events;
  logic           node_rst_n    [Cfg.num_nodes];

  for (genvar position = 0; position < NumStops; position++) begin : g_agent
    localparam int unsigned Id = int'(stop_at_position(Cfg, position));

    if (Id < Cfg.num_nodes) begin : g_node
      logic node_clk;

      lnc_clock_gate i_clock_gate (
          .clk_i        (clk_i),
          .enable_i     (power_ctrl[Id].clock_enable),
          .test_enable_i(1'b0),
          .clk_o        (node_clk)
      );

      assign node_rst_n[Id] = rst_sync_n && node_local_rst_n[Id];

      lnc_node #(
          .Cfg       (Cfg),
          .StopId    (stop_id_t'(Id)),
          .core_req_t(core_req_t),
          .core_rsp_t(core_rsp_t)
      ) i_node (
          .clk_i        (node_clk),
          .rst_ni       (node_rst_n[Id]),
          .core_req_i   (core_req_i[Id]),
          .core_rsp_o   (core_rsp_o[Id]),
          .view_i       (link_view[position]),
          .view_data_i  (link_view_data[position]),
          .cmd_o        (cmd[position]),
          .insert_data_o(insert_data[position]),
          .take_o       (take[position]),
          .ready_i      (agents_ready),
          .rt_cfg_i     (rt_cfg),
          .power_i      (power_ctrl[Id]),
          .power_o      (node_power[Id]),
          .events_o     (node_events[Id])
      );
    end else if (Id == IoStopId) begin : g_bridge
      lnc_io_bridge #(
          .Cfg      (Cfg),
          .axi_req_t(axi_req_t),
          .axi_rsp_t(axi_rsp_t)
      ) i_bridge (
          .clk_i        (clk_i),
          .rst_ni       (rst_sync_n),
          .view_i       (view[position]),
          .view_data_i  (view_data[position]),
          .cmd_o        (cmd[position]),
          .insert_data_o(insert_data[position]),
          .take_o       (take[position]),
          .ready_i      (agents_ready),
          .rt_cfg_i     (rt_cfg),
          .dma_req_i    (dma_req_i),
          .dma_rsp_o    (dma_rsp_o),
          .events_o     (bridge_events)
      );
    end else begin : g_home
      localparam int unsigned Home = Id - HomeStopBase;

      lnc_home #(
          .Cfg      (Cfg),
          .axi_req_t(axi_req_t),
          .axi_rsp_t(axi_rsp_t),
          .HomeIndex(Home)
      ) i_home (
          .clk_i        (clk_i),
          .rst_ni       (rst_sync_n),
          .view_i       (view[position]),
          .view_data_i  (view_data[position]),
          .cmd_o        (cmd[position]),
          .insert_data_o(insert_data[position]),
          .take_o       (take[position]),
          .axi_req_o    (mem_req_o[Home]),
          .axi_rsp_i    (mem_rsp_i[Home]),
          .init_done_o  (home_init_done[Home]),
          .events_o     (home_events[Home])
      );
    end
  end

  // Registers
  lnc_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) i_regs (
      .clk_i            (clk_i),
      .rst_ni           (rst_sync_n),
      .apb_req_i        (apb_req_i),
      .apb_rsp_o        (apb_rsp_o),
      .node_events_i    (node_events),
      .ring_events_i    (ring_events),
      .stop_events_i    (stop_events),
      .home_events_i    (home_events),
      .bridge_events_i  (bridge_events),
      .power_report_i   (power_report),
      .node_power_down_o(node_power_down),
      .node_reset_o     (node_reset_request),
      .rt_cfg_o         (rt_cfg),
      .irq_o            (irq_o)
  );

`ifndef SYNTHESIS
  // verilog_format: off
  // A node's core port accepts nothing while the node is in reset, and a
  // node whose clock is stopped sits behind a stop in bypass
  for (genvar node = 0; node < Cfg.num_nodes; node++) begin : g_power_check
    cluster_node_port_closed :
    assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      !node_rst_n[node] |-> !core_rsp_o[node].req_ready && !core_rsp_o[node].rel_ready);

    cluster_node_off_bypassed :
    assert property (@(posedge clk_i) disable iff (!rst_sync_n)
      !power_ctrl[node].clock_enable |-> power_ctrl[node].bypass && !node_rst_n[node]);
  end
  // verilog_format: on
`endif

endmodule
