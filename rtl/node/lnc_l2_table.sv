// Core request table of the L2, one entry per core request id. An entry waits
// here to be picked by the L2 sequencer, then for its miss to be taken by the
// request engine, then for the fill of its line. Misses leave in id order of
// the lowest waiting entry, and the chosen miss is held until it is taken.
module lnc_l2_table #(
  // The table is sized by the core id width alone
  // verilator lint_off UNUSEDPARAM
  parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
  // verilator lint_on UNUSEDPARAM
  localparam int unsigned Entries = 1 << lnc_pkg::CoreIdWidth
) (
  input  logic                          clk_i,
  // Assertions sample the reset in disable iff
  // verilator lint_off SYNCASYNCNET
  input  logic                          rst_ni,
  // verilator lint_on SYNCASYNCNET
  // New core requests
  input  logic                          accept_valid_i,
  output logic                          accept_ready_o,
  input  lnc_pkg::core_request_t        accept_req_i,
  // Sequencer side
  output logic                          pick_valid_o,
  output lnc_pkg::core_id_t             pick_id_o,
  output lnc_pkg::core_request_t        pick_req_o,
  input  logic                          pick_take_i,
  input  logic                          done_valid_i,
  input  lnc_pkg::core_id_t             done_id_i,
  input  logic                          replay_valid_i,
  input  lnc_pkg::core_id_t             replay_id_i,
  input  logic                          recheck_valid_i,
  input  lnc_pkg::line_addr_t           recheck_line_i,
  input  logic                          miss_set_i,
  input  lnc_pkg::core_id_t             miss_set_id_i,
  input  lnc_pkg::msg_e                 miss_set_msg_i,
  // Invalidating probe that left this node unnacked
  input  logic                          lost_valid_i,
  input  lnc_pkg::line_addr_t           lost_line_i,
  // Entries waiting on a line
  input  lnc_pkg::line_addr_t           match_line_i,
  output logic                  [Entries-1:0] match_waiting_o,
  output logic                  [Entries-1:0] pending_upgrade_o,
  output logic                  [Entries-1:0] valid_o,
  output lnc_pkg::core_request_t [Entries-1:0] req_o,
  // Miss channel to the request engine
  output logic                          miss_valid_o,
  input  logic                          miss_ready_i,
  output lnc_node_pkg::miss_req_t       miss_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  typedef enum logic [1:0] {
    EntryReady    = 2'd0,
    EntryBusy     = 2'd1,
    EntryNeedMiss = 2'd2,
    EntryWaitFill = 2'd3
  } entry_phase_e;

  logic          [Entries-1:0] valid_q;
  entry_phase_e  [Entries-1:0] phase_q;
  core_request_t [Entries-1:0] req_q;
  msg_e          [Entries-1:0] msg_q;
  logic          [Entries-1:0] lost_q;

  // Miss issue register
  logic     miss_valid_q;
  core_id_t miss_id_q;

  logic miss_fire;
  assign miss_fire = miss_valid_q && miss_ready_i;

  logic accept_fire;
  assign accept_ready_o = !valid_q[accept_req_i.id];
  assign accept_fire = accept_valid_i && accept_ready_o;

  // Pick the lowest ready entry
  logic [Entries-1:0] ready_mask;
  logic [Entries-1:0] need_miss_mask;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_masks
    assign ready_mask[entry] = valid_q[entry] && phase_q[entry] == EntryReady;
    assign need_miss_mask[entry] = valid_q[entry] && phase_q[entry] == EntryNeedMiss &&
        !(miss_valid_q && miss_id_q == core_id_t'(entry));
    // A miss taken in this cycle already counts as waiting
    assign match_waiting_o[entry] = valid_q[entry] &&
        (phase_q[entry] == EntryWaitFill || (miss_fire && miss_id_q == core_id_t'(entry))) &&
        req_q[entry].addr[AddrWidth-1:LineOffsetWidth] == match_line_i;
    assign pending_upgrade_o[entry] = valid_q[entry] &&
        (phase_q[entry] == EntryWaitFill || phase_q[entry] == EntryNeedMiss) &&
        msg_q[entry] == MsgUpgrade;
  end

  // An entry not yet taken by the request engine loses its Read-Only copy
  // when an invalidating probe passes unnacked. The snoop command that drops
  // the copy reaches the sequencer later, so an Upgrade decided or offered in
  // between goes out as ReadUnique. Once taken, the request engine converts it.
  logic [Entries-1:0] lost_hit;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_lost
    assign lost_hit[entry] = lost_valid_i && valid_q[entry] &&
        (phase_q[entry] != EntryWaitFill) &&
        !(miss_fire && miss_id_q == core_id_t'(entry)) &&
        req_q[entry].addr[AddrWidth-1:LineOffsetWidth] == lost_line_i;
  end

  always_comb begin
    pick_id_o = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (ready_mask[entry]) begin
        pick_id_o = core_id_t'(entry);
      end
    end
  end

  assign pick_valid_o = ready_mask != '0;
  assign pick_req_o = req_q[pick_id_o];
  assign valid_o = valid_q;
  assign req_o = req_q;

  core_id_t next_miss_id;
  always_comb begin
    next_miss_id = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (need_miss_mask[entry]) begin
        next_miss_id = core_id_t'(entry);
      end
    end
  end


  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_valid_q <= 1'b0;
      miss_id_q <= '0;
    end else if (!miss_valid_q || miss_fire) begin
      miss_valid_q <= need_miss_mask != '0 && !recheck_valid_i;
      miss_id_q <= next_miss_id;
    end
  end

  assign miss_valid_o = miss_valid_q;
  // The ordering bits of an atomic are not needed for a miss
  // verilator lint_off UNUSEDSIGNAL
  core_request_t request;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    request = req_q[miss_id_q];
    miss_o = '{
        msg: msg_q[miss_id_q],
        line: request.addr[AddrWidth-1:LineOffsetWidth],
        id: request.id,
        op: request.op,
        amo: request.amo,
        double_word: request.double_word,
        data: request.data,
        offset: request.addr[LineOffsetWidth-1:0]
    };
  end

  // Entry phases
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
      phase_q <= '{default: EntryReady};
    end else begin
      if (accept_fire) begin
        valid_q[accept_req_i.id] <= 1'b1;
        phase_q[accept_req_i.id] <= EntryReady;
      end
      if (pick_take_i) begin
        phase_q[pick_id_o] <= EntryBusy;
      end
      if (miss_set_i) begin
        phase_q[miss_set_id_i] <= EntryNeedMiss;
      end
      if (miss_fire) begin
        phase_q[miss_id_q] <= EntryWaitFill;
      end
      // Misses not yet offered go back to a lookup once their line is filled
      for (int entry = 0; entry < Entries; entry++) begin
        if (recheck_valid_i && need_miss_mask[entry] &&
            req_q[entry].addr[AddrWidth-1:LineOffsetWidth] == recheck_line_i) begin
          phase_q[entry] <= EntryReady;
        end
      end
      if (replay_valid_i) begin
        phase_q[replay_id_i] <= EntryReady;
      end
      if (done_valid_i) begin
        valid_q[done_id_i] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      lost_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (lost_hit[entry]) lost_q[entry] <= 1'b1;
      end
      if (accept_fire) lost_q[accept_req_i.id] <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_fire) begin
      req_q[accept_req_i.id] <= accept_req_i;
    end
    for (int entry = 0; entry < Entries; entry++) begin
      if (lost_hit[entry] && msg_q[entry] == MsgUpgrade) msg_q[entry] <= MsgReadUnique;
    end
    if (miss_set_i) begin
      msg_q[miss_set_id_i] <= (miss_set_msg_i == MsgUpgrade &&
                               (lost_q[miss_set_id_i] || lost_hit[miss_set_id_i])) ?
          MsgReadUnique : miss_set_msg_i;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // An offered miss stays as it is, except that an Upgrade whose copy was
  // lost turns into ReadUnique
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   miss_valid_o && !miss_ready_i |=> miss_valid_o &&
                   $stable({miss_o.line, miss_o.id, miss_o.op, miss_o.amo, miss_o.double_word,
                            miss_o.data, miss_o.offset}) &&
                   ($stable(miss_o.msg) ||
                    ($past(miss_o.msg) == MsgUpgrade && miss_o.msg == MsgReadUnique)))
  else $error("lnc_l2_table: miss dropped or changed before it was taken");

  // No Upgrade offered after its copy was lost
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   miss_valid_o && lost_q[miss_id_q] |-> miss_o.msg != MsgUpgrade)
  else $error("lnc_l2_table: Upgrade offered for entry %0d whose copy was lost", miss_id_q);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pick_take_i |-> pick_valid_o)
  else $error("lnc_l2_table: pick without a ready entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_valid_i |-> valid_q[done_id_i] && phase_q[done_id_i] != EntryNeedMiss)
  else $error("lnc_l2_table: entry %0d freed while its miss waits", done_id_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   miss_set_i |-> valid_q[miss_set_id_i] && phase_q[miss_set_id_i] == EntryBusy)
  else $error("lnc_l2_table: miss set for entry %0d that is not in the sequencer", miss_set_id_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   miss_valid_q |-> valid_q[miss_id_q] && phase_q[miss_id_q] == EntryNeedMiss)
  else $error("lnc_l2_table: issued miss has no waiting entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_fire |-> !(pick_take_i && pick_id_o == accept_req_i.id))
  else $error("lnc_l2_table: entry accepted and picked together");
`endif

endmodule
