// Cluster top. The ring master and one stop per agent form the ring in the
// order lnc_pkg::stop_at_position gives, and each stop's agent is the node,
// home or I/O bridge that its stop number names. The register block sits
// beside the ring and collects every unit's events.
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
  slot_t      link[NumStops+1];
  stop_view_t view[NumStops];
  line_data_t view_data[NumStops];
  stop_cmd_t  cmd[NumStops];
  line_data_t insert_data[NumStops];
  logic       take[NumStops];
  // Slot occupancy per position, for the counters
  // verilator lint_off UNUSEDSIGNAL
  lnc_pkg::stop_events_t stop_events[NumStops];
  // verilator lint_on UNUSEDSIGNAL

  logic         ring_ready;
  ring_events_t ring_events;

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
        .clk_i        (clk_i),
        .rst_ni       (rst_sync_n),
        .slot_i       (link[position]),
        .slot_o       (link[position+1]),
        .bypass_i     (1'b0),
        .view_o       (view[position]),
        .view_data_o  (view_data[position]),
        .cmd_i        (cmd[position]),
        .insert_data_i(insert_data[position]),
        .take_i       (take[position]),
        .events_o     (stop_events[position])
    );
  end

  // Run-time settings and readiness
  rt_cfg_t rt_cfg;
  logic    [Cfg.num_homes-1:0] home_init_done;
  logic    agents_ready;

  assign agents_ready = ring_ready && (&home_init_done);

  // Agents
  node_events_t       node_events [Cfg.num_nodes];
  node_power_status_t node_power  [Cfg.num_nodes];
  home_events_t       home_events [Cfg.num_homes];
  bridge_events_t     bridge_events;
  // Power requests wait for the power manager, which is not built yet
  // verilator lint_off UNUSEDSIGNAL
  logic [Cfg.num_nodes-1:0] node_power_down;
  // verilator lint_on UNUSEDSIGNAL

  for (genvar position = 0; position < NumStops; position++) begin : g_agent
    localparam int unsigned Id = int'(stop_at_position(Cfg, position));

    if (Id < Cfg.num_nodes) begin : g_node
      lnc_node #(
          .Cfg       (Cfg),
          .StopId    (stop_id_t'(Id)),
          .core_req_t(core_req_t),
          .core_rsp_t(core_rsp_t)
      ) i_node (
          .clk_i        (clk_i),
          .rst_ni       (rst_sync_n),
          .core_req_i   (core_req_i[Id]),
          .core_rsp_o   (core_rsp_o[Id]),
          .view_i       (view[position]),
          .view_data_i  (view_data[position]),
          .cmd_o        (cmd[position]),
          .insert_data_o(insert_data[position]),
          .take_o       (take[position]),
          .ready_i      (agents_ready),
          .rt_cfg_i     (rt_cfg),
          .power_i      (node_power_ctrl_t'(0)),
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
      .clk_i              (clk_i),
      .rst_ni             (rst_sync_n),
      .apb_req_i          (apb_req_i),
      .apb_rsp_o          (apb_rsp_o),
      .node_events_i      (node_events),
      .ring_events_i      (ring_events),
      .home_events_i      (home_events),
      .bridge_events_i    (bridge_events),
      .node_power_status_i(node_power),
      .node_power_down_o  (node_power_down),
      .rt_cfg_o           (rt_cfg),
      .irq_o              (irq_o)
  );

endmodule
