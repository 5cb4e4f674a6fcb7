// Probe issue of the node request engine. For every empty probe slot that
// this stop may fill we pick one waiting MSHR of the slot's parity, round
// robin, and in a slot reserved for this stop a held request goes first.
// One escalation of each parity is open at a time, and the starvation
// request to the master is raised from here.
module lnc_node_req_issue #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter lnc_pkg::stop_id_t StopId = '0,
    localparam int unsigned NumMshrs = Cfg.num_mshrs,
    localparam int unsigned IndexWidth = lnc_node_pkg::MshrIndexWidth
) (
    input  logic                                 clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Only the slot's kind, valid and reservation are read here
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::stop_view_t                  view_i,
    input  lnc_pkg::rt_cfg_t                     rt_cfg_i,
    // verilator lint_on UNUSEDSIGNAL
    // MSHRs by state, the parity of their line, and which are held back
    input  logic                [  NumMshrs-1:0] queued_i,
    input  logic                [  NumMshrs-1:0] held_i,
    input  logic                [  NumMshrs-1:0] parity_i,
    input  logic                [  NumMshrs-1:0] blocked_i,
    input  logic                [  NumMshrs-1:0] escalation_live_i,
    // Staged notice of each parity past its wait limit
    input  logic                [           1:0] notice_starving_i,
    output logic                                 insert_fire_o,
    output logic                [IndexWidth-1:0] insert_index_o,
    output logic                [  NumMshrs-1:0] insert_select_o,
    output logic                                 insert_escalated_o,
    output logic                                 starving_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam int unsigned LoopCycles = 3 * Cfg.num_frames;
  localparam int unsigned LoopCountWidth = RetryCountWidth + 1;

  typedef logic [IndexWidth-1:0] index_t;

  // Slot classification
  logic view_probe;
  logic view_parity;
  logic slot_open;
  logic slot_mine;

  assign view_probe  = view_i.valid && is_probe_kind(view_i.hdr.kind);
  assign view_parity = view_i.hdr.kind == SlotProbeOdd;
  assign slot_mine   = view_i.hdr.reserved && view_i.hdr.reserved_for == StopId;
  assign slot_open   = view_probe && !view_i.hdr.valid && (!view_i.hdr.reserved || slot_mine);

  // Probe candidates by parity, normal and held
  logic [1:0][NumMshrs-1:0] normal_ok;
  logic [1:0][NumMshrs-1:0] held_ok;
  logic [1:0] normal_any;
  logic [1:0] held_any;
  index_t [1:0] normal_index;
  index_t [1:0] held_index;
  index_t [1:0] normal_pointer_q;
  index_t [1:0] held_pointer_q;

  always_comb begin
    for (int i = 0; i < NumMshrs; i++) begin
      for (int p = 0; p < 2; p++) begin
        normal_ok[p][i] = queued_i[i] && parity_i[i] == p[0] && !blocked_i[i];
        held_ok[p][i]   = held_i[i] && parity_i[i] == p[0] && !blocked_i[i];
      end
    end
    for (int p = 0; p < 2; p++) begin
      normal_any[p] = |normal_ok[p];
      held_any[p] = |held_ok[p];
      normal_index[p] = index_t'(mshr_rotate_pick(MaxMshrs'(normal_ok[p]), normal_pointer_q[p]));
      held_index[p] = index_t'(mshr_rotate_pick(MaxMshrs'(held_ok[p]), held_pointer_q[p]));
    end
  end

  // The same picks one-hot, which drive the MSHR updates without decoding
  // an index that also selects the header
  function automatic logic [NumMshrs-1:0] rotate_select(logic [NumMshrs-1:0] candidates,
                                                        index_t pointer);
    logic [NumMshrs-1:0] upper;
    logic [NumMshrs-1:0] select;
    logic found;
    for (int i = 0; i < NumMshrs; i++) begin
      upper[i] = candidates[i] && index_t'(i) >= pointer;
    end
    select = '0;
    found  = 1'b0;
    for (int i = 0; i < NumMshrs; i++) begin
      if (upper[i] && !found) begin
        select[i] = 1'b1;
        found = 1'b1;
      end
    end
    for (int i = 0; i < NumMshrs; i++) begin
      if (candidates[i] && !found) begin
        select[i] = 1'b1;
        found = 1'b1;
      end
    end
    return select;
  endfunction

  logic [1:0][NumMshrs-1:0] normal_select;
  logic [1:0][NumMshrs-1:0] held_select;

  for (genvar p = 0; p < 2; p++) begin : g_select
    assign normal_select[p] = rotate_select(normal_ok[p], normal_pointer_q[p]);
    assign held_select[p]   = rotate_select(held_ok[p], held_pointer_q[p]);
  end

  // Escalation of each parity, one request at a time
  // The first held request sent in a reserved slot keeps that parity's
  // reserved slot until it is acked, even while its own window holds it
  // back. Its passes come two loops apart and the records that hold its
  // line live three, so any other use of the slot lets them lapse.
  logic [1:0] escalation_valid_q;
  index_t [1:0] escalation_index_q;
  logic [1:0] escalation_locked;
  logic starving_steady;
  logic turn_over_q;

  for (genvar p = 0; p < 2; p++) begin : g_escalation_locked
    assign escalation_locked[p] = escalation_valid_q[p] && escalation_live_i[escalation_index_q[p]];
  end

  // Probe insertion
  // A reserved slot takes the locked request, else a starving notice of the
  // node, else a new escalation, and a normal request only while no
  // escalation of its parity is open.
  logic locked;
  logic use_held;
  logic use_normal;

  assign locked = escalation_locked[view_parity];
  assign use_held = slot_mine && (locked ? held_ok[view_parity][escalation_index_q[view_parity]] :
      held_any[view_parity] && !notice_starving_i[view_parity] && starving_steady && !turn_over_q);
  assign use_normal = normal_any[view_parity] &&
      (!slot_mine || (!locked && !notice_starving_i[view_parity]));
  assign insert_fire_o = slot_open && (use_held || use_normal);
  assign insert_escalated_o = use_held;
  assign insert_index_o = !use_held ? normal_index[view_parity] :
      locked ? escalation_index_q[view_parity] : held_index[view_parity];
  assign insert_select_o = !use_held ? normal_select[view_parity] :
      locked ? NumMshrs'(1) << escalation_index_q[view_parity] : held_select[view_parity];

  // A request that was just inserted goes behind every other of its parity.
  // The pointers take the picks before the final select, because
  // insert_index_o also drives the engine's header select and is slow.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      normal_pointer_q <= '0;
      held_pointer_q   <= '0;
    end else if (insert_fire_o) begin
      if (use_held) begin
        held_pointer_q[view_parity] <= (locked ? escalation_index_q[view_parity] :
            held_index[view_parity]) + 1'b1;
      end else begin
        normal_pointer_q[view_parity] <= normal_index[view_parity] + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      escalation_valid_q <= '0;
      escalation_index_q <= '0;
    end else begin
      for (int p = 0; p < 2; p++) begin
        if (!escalation_locked[p]) escalation_valid_q[p] <= 1'b0;
      end
      if (insert_fire_o && use_held) begin
        escalation_valid_q[view_parity] <= 1'b1;
        escalation_index_q[view_parity] <= insert_index_o;
      end
    end
  end

  // Wait for a free probe slot, counted in loops
  logic [$clog2(LoopCycles)-1:0] wait_cycles_q;
  logic [LoopCountWidth-1:0] wait_loops_q;
  logic wait_starving_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      wait_cycles_q   <= '0;
      wait_loops_q    <= '0;
      wait_starving_q <= 1'b0;
    end else if (insert_fire_o || queued_i == '0) begin
      wait_cycles_q   <= '0;
      wait_loops_q    <= '0;
      wait_starving_q <= 1'b0;
    end else begin
      if (wait_cycles_q == ($clog2(LoopCycles))'(LoopCycles - 1)) begin
        wait_cycles_q <= '0;
        if (wait_loops_q != '1) wait_loops_q <= wait_loops_q + 1'b1;
      end else begin
        wait_cycles_q <= wait_cycles_q + 1'b1;
      end
      if (wait_loops_q > LoopCountWidth'(rt_cfg_i.retry_limit)) wait_starving_q <= 1'b1;
    end
  end

  // One turn of the grant
  // A node whose held requests keep coming would keep its bit up and hold
  // the grant for ever. Once an escalation has been acked we start no new
  // one, and when the last open one has ended we drop the request for two
  // loops, which always contain a whole window of the master.
  localparam int unsigned RestCycles = 2 * LoopCycles;
  localparam int unsigned RestWidth = $clog2(RestCycles + 1);

  logic [1:0] escalation_ended;
  logic [RestWidth-1:0] rest_count_q;
  logic resting;

  for (genvar p = 0; p < 2; p++) begin : g_escalation_ended
    assign escalation_ended[p] = escalation_valid_q[p] && !escalation_locked[p];
  end

  assign resting = rest_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      turn_over_q  <= 1'b0;
      rest_count_q <= '0;
    end else if (resting) begin
      rest_count_q <= rest_count_q - 1'b1;
      if (rest_count_q == RestWidth'(1)) turn_over_q <= 1'b0;
    end else if (turn_over_q && escalation_locked == '0) begin
      rest_count_q <= RestWidth'(RestCycles);
    end else if (escalation_ended != '0) begin
      turn_over_q <= 1'b1;
    end
  end

  // Starvation request, kept up while an escalated request is unresolved
  logic starving_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) starving_q <= 1'b0;
    else starving_q <= (wait_starving_q || escalation_live_i != '0) && !resting;
  end

  assign starving_o = starving_q;

  // A new escalation starts only once the request has stood for a few
  // cycles. It then rides a slot that reaches the master inside the window
  // of the next decision, which keeps the grant for the later passes. A
  // reserved slot stamped for a grant that is ending would otherwise carry
  // the first pass, and the second would wait for the grant to come round
  // again. The command register and the end of the master's window need
  // two cycles, and eight leave a margin.
  localparam int unsigned SteadyCycles = 8;
  localparam int unsigned SteadyWidth = $clog2(SteadyCycles + 1);

  logic [SteadyWidth-1:0] steady_count_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) steady_count_q <= '0;
    else if (!starving_q) steady_count_q <= '0;
    else if (!starving_steady) steady_count_q <= steady_count_q + 1'b1;
  end

  assign starving_steady = steady_count_q == SteadyWidth'(SteadyCycles);

  // Assertions

  // A held request goes out only in a slot reserved for this stop
  issue_held_in_reserved :
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_fire_o && use_held |-> slot_mine)
  else $error("lnc_node_req_issue: held request outside a reserved slot");

  // The locked request alone uses the reserved slot of its parity
  for (genvar p = 0; p < 2; p++) begin : g_locked_checks
    issue_locked_slot :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
      insert_fire_o && slot_mine && view_parity == p[0] && escalation_locked[p] |->
      insert_index_o == escalation_index_q[p])
    else $error("lnc_node_req_issue: reserved slot taken from the escalated request");
  end

  // The one-hot pick names the same MSHR as the index
  issue_select_index :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_fire_o |-> insert_select_o == NumMshrs'(1) << insert_index_o)
  else $error("lnc_node_req_issue: one-hot pick differs from the index");

  // No new escalation after one has been acked in this turn
  issue_turn_over :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_fire_o && use_held && !locked |-> !turn_over_q)
  else $error("lnc_node_req_issue: new escalation after one was acked in this turn");

  // A new escalation waits for a steady starvation request
  issue_steady_escalation :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    insert_fire_o && use_held && !locked |-> starving_q && starving_steady)
  else $error("lnc_node_req_issue: escalation started before the grant was steady");

endmodule
