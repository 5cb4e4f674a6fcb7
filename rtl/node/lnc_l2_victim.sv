// Victim choice, snoop hazards and the directory update payload of the L2's
// compare stage. A fill's victim is a free way first, then a way the L1
// does not hold, by pseudo-LRU. A line is under a snoop hazard while a
// command for it is in stage A or B or behind the snoop lock, because the
// snoop unit has already changed its directory copy.
module lnc_l2_victim #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Cfg.l2_sets),
    localparam int unsigned L2WayWidth = $clog2(Ways),
    localparam int unsigned LineTagWidth = lnc_pkg::LineAddrWidth - SetWidth
) (
    input  logic                                                         clk_i,
    input  logic                                                         rst_ni,
    input  logic                                                         clear_i,
    // Operation in the compare stage and the tags of its set
    input  lnc_l2_pkg::op_e                                              c_op_i,
    input  lnc_pkg::line_addr_t                                          c_line_i,
    input  lnc_pkg::core_op_e                                            c_core_op_i,
    input  logic                                                         result_hit_i,
    input  logic                      [L2WayWidth-1:0]                   hit_way_i,
    input  lnc_pkg::line_state_e                                         hit_state_i,
    input  logic                      [      Ways-1:0][LineTagWidth-1:0] result_tags_i,
    input  lnc_pkg::line_state_e      [      Ways-1:0]                   result_states_i,
    input  logic                      [      Ways-1:0]                   result_l1_i,
    input  logic                      [      Ways-1:0]                   busy_ways_i,
    input  lnc_pkg::line_state_e                                         fill_state_i,
    input  logic                                                         fill_error_i,
    input  logic                      [L2WayWidth-1:0]                   walk_way_i,
    // Snoop commands ahead of it and the snoop lock
    input  logic                                                         a_snoop_valid_i,
    input  lnc_pkg::line_addr_t                                          a_snoop_line_i,
    input  logic                                                         b_valid_i,
    input  lnc_l2_pkg::op_e                                              b_op_i,
    input  lnc_pkg::line_addr_t                                          b_line_i,
    input  lnc_node_pkg::snoop_lock_t [           1:0]                   snoop_lock_i,
    // Way used by this pass, and whether it offers the update
    input  logic                                                         dir_update_valid_i,
    input  logic                                                         plru_touch_i,
    input  logic                      [L2WayWidth-1:0]                   plru_touch_way_i,
    // Choices
    output logic                      [      Ways-1:0]                   zombies_o,
    output logic                      [      Ways-1:0]                   victim_free_o,
    output logic                                                         victim_valid_o,
    output logic                      [L2WayWidth-1:0]                   victim_way_o,
    output lnc_pkg::line_addr_t                                          victim_line_o,
    output logic                                                         snoop_hazard_o,
    output logic                                                         victim_hazard_o,
    output logic                                                         walk_hazard_o,
    output lnc_node_pkg::dir_update_t                                    dir_update_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;
  import lnc_l2_pkg::*;

  typedef logic [SetWidth-1:0] set_t;

  set_t c_set;

  assign c_set = c_line_i[SetWidth-1:0];

  for (genvar way = 0; way < Ways; way++) begin : g_zombies
    assign zombies_o[way] = result_states_i[way] == LineI && result_l1_i[way];
  end

  // A snoop command decided before this operation but not yet applied: in
  // stage A or B, or still behind a snoop lock. Stage A's command is taken
  // from the L2's input rather than the admission choice, which keeps the
  // other sources' pick off the compare stage.
  logic [3:0] pending_valid;
  line_addr_t [3:0] pending_line;

  assign pending_valid = {
    snoop_lock_i[1].valid, snoop_lock_i[0].valid, b_valid_i && b_op_i == OpSnoop, a_snoop_valid_i
  };
  assign pending_line = {snoop_lock_i[1].line, snoop_lock_i[0].line, b_line_i, a_snoop_line_i};

  assign snoop_hazard_o = snoop_pending(c_line_i, pending_valid, pending_line);
  assign victim_hazard_o = snoop_pending(victim_line_o, pending_valid, pending_line);
  assign walk_hazard_o = snoop_pending(
      {result_tags_i[walk_way_i], c_set}, pending_valid, pending_line
  );

  // Victim choice: free ways first, then ways the L1 does not hold
  logic [Ways-1:0] victim_eligible;
  logic [Ways-1:0] victim_preferred;

  assign victim_eligible  = ~(zombies_o | busy_ways_i);
  assign victim_preferred = victim_eligible & ~result_l1_i;
  for (genvar way = 0; way < Ways; way++) begin : g_free
    assign victim_free_o[way] = result_states_i[way] == LineI && !result_l1_i[way];
  end

  lnc_l2_plru #(
      .Cfg(Cfg)
  ) u_plru (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .victim_set_i    (c_set),
      .victim_free_i   (victim_free_o),
      .victim_exclude_i((victim_preferred != '0) ? ~victim_preferred : ~victim_eligible),
      .victim_valid_o  (victim_valid_o),
      .victim_way_o    (victim_way_o),
      .early_touch_i   (1'b0),
      .early_set_i     ('0),
      .early_way_i     ('0),
      .late_touch_i    (plru_touch_i),
      .late_set_i      (c_set),
      .late_way_i      (plru_touch_way_i)
  );

  assign victim_line_o = {result_tags_i[victim_way_o], c_set};

  // Directory update of the operation, if it wants one. The payload does not
  // depend on the hazards or on the snoop unit's ready, because the snoop
  // unit's ready depends on the payload.
  always_comb begin
    dir_update_o = '{op: DirState, line: c_line_i, way: way_t'(hit_way_i), state: LineM};
    unique case (c_op_i)
      OpFill: begin
        if (result_hit_i && fill_error_i) begin
          dir_update_o = '{
              op: DirEvict,
              line: c_line_i,
              way: way_t'(hit_way_i),
              state: hit_state_i
          };
        end else if (result_hit_i) begin
          dir_update_o.state = fill_state_i;
        end else if (victim_free_o[victim_way_o]) begin
          dir_update_o = '{
              op: DirFill,
              line: c_line_i,
              way: way_t'(victim_way_o),
              state: fill_state_i
          };
        end else begin
          dir_update_o = '{
              op: DirEvict,
              line: victim_line_o,
              way: way_t'(victim_way_o),
              state: result_states_i[victim_way_o]
          };
        end
      end
      OpCore: begin
        if (c_core_op_i == CoreCleanLine) begin
          dir_update_o.state = LineS;
        end else if (c_core_op_i == CoreFlushLine) begin
          dir_update_o = '{
              op: DirEvict,
              line: c_line_i,
              way: way_t'(hit_way_i),
              state: hit_state_i
          };
        end
      end
      OpWalk: begin
        dir_update_o = '{
            op: DirEvict,
            line: {result_tags_i[walk_way_i], c_set},
            way: way_t'(walk_way_i),
            state: result_states_i[walk_way_i]
        };
      end
      default: ;
    endcase
  end

`ifndef SYNTHESIS
  // Assertions
  // Directory updates never for a line with a snoop command pending
  assert property (@(posedge clk_i) disable iff (!rst_ni) dir_update_valid_i |-> !snoop_pending(
      dir_update_o.line, pending_valid, pending_line
  ))
  else
    $error("lnc_l2_victim: directory update of line %h under a snoop command", dir_update_o.line);
`endif

endmodule
