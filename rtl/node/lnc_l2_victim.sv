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
    input  lnc_l2_pkg::op_e                                              c_op_q,
    input  lnc_pkg::line_addr_t                                          c_line_q,
    input  lnc_pkg::core_op_e                                            c_core_op_i,
    input  logic                                                         result_hit,
    input  logic                      [L2WayWidth-1:0]                   hit_way,
    input  lnc_pkg::line_state_e                                         hit_state,
    input  logic                      [      Ways-1:0][LineTagWidth-1:0] result_tags,
    input  lnc_pkg::line_state_e      [      Ways-1:0]                   result_states,
    input  logic                      [      Ways-1:0]                   result_l1,
    input  logic                      [      Ways-1:0]                   busy_ways,
    input  lnc_pkg::line_state_e                                         fill_state,
    input  logic                      [L2WayWidth-1:0]                   walk_way_q,
    // Snoop commands ahead of it and the snoop lock
    input  logic                                                         a_snoop_valid,
    input  lnc_pkg::line_addr_t                                          a_snoop_line,
    input  logic                                                         b_valid_q,
    input  lnc_l2_pkg::op_e                                              b_op_q,
    input  lnc_pkg::line_addr_t                                          b_line_q,
    input  lnc_node_pkg::snoop_lock_t [           1:0]                   snoop_lock_i,
    // Way used by this pass, and whether it offers the update
    input  logic                                                         dir_update_valid_i,
    input  logic                                                         plru_touch,
    input  logic                      [L2WayWidth-1:0]                   plru_touch_way,
    // Choices
    output logic                      [      Ways-1:0]                   zombies,
    output logic                      [      Ways-1:0]                   victim_free,
    output logic                                                         victim_valid,
    output logic                      [L2WayWidth-1:0]                   victim_way,
    output lnc_pkg::line_addr_t                                          victim_line,
    output logic                                                         snoop_hazard,
    output logic                                                         victim_hazard,
    output logic                                                         walk_hazard,
    output lnc_node_pkg::dir_update_t                                    dir_update_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;
  import lnc_l2_pkg::*;

  typedef logic [SetWidth-1:0] set_t;

  set_t c_set;

  assign c_set = c_line_q[SetWidth-1:0];

  for (genvar way = 0; way < Ways; way++) begin : g_zombies
    assign zombies[way] = result_states[way] == LineI && result_l1[way];
  end

  // A snoop command decided before this operation but not yet applied: in
  // stage A or B, or still behind a snoop lock. Stage A's command is taken
  // from the L2's input rather than the admission choice, which keeps the
  // other sources' pick off the compare stage.
  logic [3:0] pending_valid;
  line_addr_t [3:0] pending_line;

  assign pending_valid = {
    snoop_lock_i[1].valid, snoop_lock_i[0].valid, b_valid_q && b_op_q == OpSnoop, a_snoop_valid
  };
  assign pending_line = {snoop_lock_i[1].line, snoop_lock_i[0].line, b_line_q, a_snoop_line};

  assign snoop_hazard = snoop_pending(c_line_q, pending_valid, pending_line);
  assign victim_hazard = snoop_pending(victim_line, pending_valid, pending_line);
  assign walk_hazard = snoop_pending({result_tags[walk_way_q], c_set}, pending_valid, pending_line);

  // Victim choice: free ways first, then ways the L1 does not hold
  logic [Ways-1:0] victim_eligible;
  logic [Ways-1:0] victim_preferred;

  assign victim_eligible  = ~(zombies | busy_ways);
  assign victim_preferred = victim_eligible & ~result_l1;
  for (genvar way = 0; way < Ways; way++) begin : g_free
    assign victim_free[way] = result_states[way] == LineI && !result_l1[way];
  end

  lnc_l2_plru #(
      .Cfg(Cfg)
  ) u_plru (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .clear_i         (clear_i),
      .victim_set_i    (c_set),
      .victim_free_i   (victim_free),
      .victim_exclude_i((victim_preferred != '0) ? ~victim_preferred : ~victim_eligible),
      .victim_valid_o  (victim_valid),
      .victim_way_o    (victim_way),
      .early_touch_i   (1'b0),
      .early_set_i     ('0),
      .early_way_i     ('0),
      .late_touch_i    (plru_touch),
      .late_set_i      (c_set),
      .late_way_i      (plru_touch_way)
  );

  assign victim_line = {result_tags[victim_way], c_set};

  // Directory update of the operation, if it wants one. The payload does not
  // depend on the hazards or on the snoop unit's ready, because the snoop
  // unit's ready depends on the payload.
  always_comb begin
    dir_update_o = '{op: DirState, line: c_line_q, way: way_t'(hit_way), state: LineM};
    unique case (c_op_q)
      OpFill: begin
        if (result_hit) begin
          dir_update_o.state = fill_state;
        end else if (victim_free[victim_way]) begin
          dir_update_o = '{
              op: DirFill,
              line: c_line_q,
              way: way_t'(victim_way),
              state: fill_state
          };
        end else begin
          dir_update_o = '{
              op: DirEvict,
              line: victim_line,
              way: way_t'(victim_way),
              state: result_states[victim_way]
          };
        end
      end
      OpCore: begin
        if (c_core_op_i == CoreCleanLine) begin
          dir_update_o.state = LineS;
        end else if (c_core_op_i == CoreFlushLine) begin
          dir_update_o = '{
              op: DirEvict,
              line: c_line_q,
              way: way_t'(hit_way),
              state: hit_state
          };
        end
      end
      OpWalk: begin
        dir_update_o = '{
            op: DirEvict,
            line: {result_tags[walk_way_q], c_set},
            way: way_t'(walk_way_q),
            state: result_states[walk_way_q]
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
