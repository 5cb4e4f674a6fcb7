// Core requests of the L2, one entry per core id, from acceptance until the
// core takes the response. An entry is picked into the pipeline by a rotating
// priority, comes back when it parks, misses or is answered, and waits here
// for its miss to be taken and for the fill of its line. Entries answered by
// a fill stay bound to its MSHR, and fill done pulses once none is left.
module lnc_l2_table #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter int unsigned NumLost = 3,
    localparam int unsigned Entries = 1 << lnc_pkg::CoreIdWidth,
    localparam int unsigned Mshrs = Cfg.num_mshrs
) (
    input  logic                                    clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                    rst_ni,
    // verilator lint_on SYNCASYNCNET
    // New core requests
    input  logic                                    accept_valid_i,
    output logic                                    accept_ready_o,
    input  lnc_pkg::core_request_t                  accept_req_i,
    // Pick into the pipeline; align_i says which parity may change state next
    input  logic                      [        1:0] align_i,
    output logic                                    pick_valid_o,
    output lnc_pkg::core_id_t                       pick_id_o,
    output lnc_pkg::core_request_t                  pick_req_o,
    output logic                                    pick_answer_o,
    output logic                                    pick_lost_o,
    input  logic                                    pick_take_i,
    // Outcome of the pipeline pass
    input  logic                                    outcome_valid_i,
    input  lnc_pkg::core_id_t                       outcome_id_i,
    input  lnc_l2_pkg::outcome_e                    outcome_i,
    input  lnc_pkg::msg_e                           outcome_msg_i,
    input  logic                                    outcome_lost_i,
    input  logic                                    wake_i,
    // A fill of a line: replay its waiting entries or answer them from the fill
    input  logic                                    fill_mark_valid_i,
    input  lnc_pkg::line_addr_t                     fill_mark_line_i,
    input  lnc_node_pkg::mshr_index_t               fill_mark_mshr_i,
    input  logic                                    fill_mark_answer_i,
    input  logic                                    fill_mark_install_i,
    output logic                                    answer_left_o,
    input  logic                                    hold_valid_i,
    input  lnc_pkg::line_addr_t                     hold_line_i,
    input  logic                                    fill_taken_valid_i,
    input  lnc_node_pkg::mshr_index_t               fill_taken_mshr_i,
    output logic                                    fill_done_valid_o,
    output lnc_node_pkg::fill_done_t                fill_done_o,
    // Response taken by the core
    input  logic                                    pop_valid_i,
    input  lnc_pkg::core_id_t                       pop_id_i,
    // The L1 copy of a line is gone
    input  logic                      [NumLost-1:0] lost_valid_i,
    input  lnc_pkg::line_addr_t       [NumLost-1:0] lost_line_i,
    // A victim recall decided in the last cycle
    input  logic                                    recalled_valid_i,
    input  lnc_pkg::line_addr_t                     recalled_line_i,
    // A victim whose line an Upgrade still needs
    input  lnc_pkg::line_addr_t                     victim_line_i,
    output logic                                    victim_upgrade_o,
    // A miss of the compare stage's line is on its way or waits for its fill,
    // and the line entering that stage
    input  lnc_pkg::line_addr_t                     query_line_i,
    input  lnc_pkg::line_addr_t                     next_line_i,
    output logic                                    line_waiting_o,
    // Misses to the request engine
    output logic                                    miss_valid_o,
    input  logic                                    miss_ready_i,
    output lnc_node_pkg::miss_req_t                 miss_o,
    output logic                                    empty_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;
  import lnc_l2_pkg::*;

  typedef enum logic [2:0] {
    PhaseReady    = 3'd0,
    PhaseParked   = 3'd1,
    PhaseBusy     = 3'd2,
    PhaseNeedMiss = 3'd3,
    PhaseWaitFill = 3'd4,
    PhaseRespond  = 3'd5
  } phase_e;

  logic          [Entries-1:0] valid_q;
  phase_e        [Entries-1:0] phase_q;
  core_request_t [Entries-1:0] req_q;
  msg_e          [Entries-1:0] msg_q;
  logic          [Entries-1:0] lost_q;
  logic          [Entries-1:0] answer_q;
  logic          [Entries-1:0] bound_q;
  mshr_index_t   [Entries-1:0] bound_mshr_q;
  line_addr_t    [Entries-1:0] line;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_line
    assign line[entry] = req_q[entry].addr[AddrWidth-1:LineOffsetWidth];
  end

  // Both picks use a rotating priority. The lowest request at or above the
  // priority position and the lowest of all are found side by side, each bit
  // from one flat test of the requests below it, and the first wins when
  // there is one. This keeps the picks off an adder chain. Priority then
  // moves past the granted entry.
  typedef logic [Entries-1:0] entry_vector_t;

  function automatic entry_vector_t passed_by(entry_vector_t request);
    entry_vector_t passed;
    for (int entry = 0; entry < Entries; entry++) begin
      passed[entry] = (request & ((entry_vector_t'(1) << entry) - entry_vector_t'(1))) != '0;
    end
    return passed;
  endfunction

  function automatic core_id_t encode(entry_vector_t grant);
    core_id_t index;
    index = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (grant[entry]) index = index | core_id_t'(entry);
    end
    return index;
  endfunction

  // Miss issue register, with a one-hot copy of the id for the next pick
  logic miss_valid_q;
  core_id_t miss_id_q;
  logic [Entries-1:0] miss_select_q;
  logic miss_fire;

  assign miss_fire = miss_valid_q && miss_ready_i;

  logic accept_fire;
  assign accept_ready_o = !valid_q[accept_req_i.id];
  assign accept_fire = accept_valid_i && accept_ready_o;

  // Lost copies
  logic [Entries-1:0] lost_hit;
  logic [Entries-1:0] recalled_hit;

  always_comb begin
    for (int entry = 0; entry < Entries; entry++) begin
      recalled_hit[entry] = recalled_valid_i && valid_q[entry] && line[entry] == recalled_line_i;
      lost_hit[entry] = recalled_hit[entry];
      for (int source = 0; source < NumLost; source++) begin
        if (lost_valid_i[source] && valid_q[entry] && line[entry] == lost_line_i[source]) begin
          lost_hit[entry] = 1'b1;
        end
      end
    end
  end

  // Pick into the pipeline
  entry_vector_t pick_request;
  entry_vector_t pick_priority_q;
  entry_vector_t pick_upper;
  entry_vector_t pick_upper_passed;
  entry_vector_t pick_lower_passed;
  entry_vector_t pick_upper_grant;
  entry_vector_t pick_lower_grant;
  entry_vector_t pick_grant;
  logic pick_upper_any;
  logic pick_any;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_pick
    logic needs_align;
    assign needs_align = !answer_q[entry] && req_q[entry].op != CoreReadShared;
    assign pick_request[entry] = valid_q[entry] && phase_q[entry] == PhaseReady &&
        (!needs_align || align_i[line_parity(
        line[entry]
    )]);
  end

  assign pick_upper = pick_request & pick_priority_q;
  assign pick_upper_passed = passed_by(pick_upper);
  assign pick_lower_passed = passed_by(pick_request);
  assign pick_upper_any = pick_upper != '0;
  assign pick_any = pick_request != '0;
  assign pick_upper_grant = pick_upper & ~pick_upper_passed;
  assign pick_lower_grant = pick_request & ~pick_lower_passed;
  assign pick_grant = pick_upper_any ? pick_upper_grant : pick_lower_grant;
  assign pick_id_o = pick_upper_any ? encode(pick_upper_grant) : encode(pick_lower_grant);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pick_priority_q <= '1;
    end else if (pick_take_i) begin
      pick_priority_q <= pick_upper_any ? pick_upper_passed : pick_lower_passed;
    end
  end

  // The picked request goes straight to the tag lookup, so it is selected
  // by the one-hot grant rather than by the encoded index
  assign pick_valid_o = pick_any;

  always_comb begin
    pick_req_o = '0;
    pick_answer_o = 1'b0;
    pick_lost_o = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (pick_grant[entry]) begin
        pick_req_o = pick_req_o | req_q[entry];
        pick_answer_o = pick_answer_o | answer_q[entry];
        pick_lost_o = pick_lost_o | lost_q[entry] | lost_hit[entry];
      end
    end
  end

  // Entries of the fill's line
  logic [Entries-1:0] hold_match;
  logic [Entries-1:0] mark_match;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_fill_match
    assign hold_match[entry] = line[entry] == hold_line_i;
    assign mark_match[entry] = line[entry] == fill_mark_line_i;
  end

  // Entries of the compare stage's line, compared a cycle ahead with the line
  // entering that stage because the stage decides on them late. An entry
  // accepted in that cycle is compared by its new line.
  logic [Entries-1:0] query_match_q;
  line_addr_t accept_line;

  assign accept_line = accept_req_i.addr[AddrWidth-1:LineOffsetWidth];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      query_match_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (accept_fire && accept_req_i.id == core_id_t'(entry)) begin
          query_match_q[entry] <= accept_line == next_line_i;
        end else begin
          query_match_q[entry] <= line[entry] == next_line_i;
        end
      end
    end
  end

  // Misses of one line are offered in the order they missed. A read that
  // passed a waiting CleanLine or FlushLine of its line would bring the line
  // back with its fill, and the maintenance request would then leave for a
  // line the node holds. Each entry keeps the set of older misses of its
  // line, taken when the compare stage decides the miss. The pick reads the
  // set as registered, so an entry waits one cycle more after the last older
  // miss has gone, and its AND with the waiting misses stays off the pick.
  logic [Entries-1:0] miss_waiting;
  logic [Entries-1:0][Entries-1:0] older_q;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_older
    assign miss_waiting[entry] = valid_q[entry] && phase_q[entry] == PhaseNeedMiss;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      older_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        older_q[entry] <= older_q[entry] & miss_waiting;
      end
      if (outcome_valid_i && outcome_i == OutcomeMiss) begin
        older_q[outcome_id_i] <= miss_waiting & query_match_q;
      end
    end
  end

  // Miss choice
  entry_vector_t miss_request;
  entry_vector_t miss_priority_q;
  entry_vector_t miss_upper;
  entry_vector_t miss_upper_passed;
  entry_vector_t miss_lower_passed;
  entry_vector_t miss_upper_grant;
  entry_vector_t miss_lower_grant;
  entry_vector_t miss_grant;
  core_id_t miss_next_id;
  logic miss_upper_any;
  logic miss_any;
  logic miss_open;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_miss
    assign miss_request[entry] = miss_waiting[entry] && !(miss_valid_q && miss_select_q[entry]) &&
        older_q[entry] == '0;
  end

  assign miss_upper = miss_request & miss_priority_q;
  assign miss_upper_passed = passed_by(miss_upper);
  assign miss_lower_passed = passed_by(miss_request);
  assign miss_upper_any = miss_upper != '0;
  assign miss_any = miss_request != '0;
  assign miss_upper_grant = miss_upper & ~miss_upper_passed;
  assign miss_lower_grant = miss_request & ~miss_lower_passed;
  assign miss_grant = miss_upper_any ? miss_upper_grant : miss_lower_grant;
  assign miss_next_id = miss_upper_any ? encode(miss_upper_grant) : encode(miss_lower_grant);

  // Priority moves past the granted entry whenever the issue register takes
  // a pick, also one that the fill checks below drop
  assign miss_open = !miss_valid_q || miss_fire;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_priority_q <= '1;
    end else if (miss_open && miss_any) begin
      miss_priority_q <= miss_upper_any ? miss_upper_passed : miss_lower_passed;
    end
  end

  // A fill mark in this cycle sends unoffered misses of its line back to a
  // lookup. No miss of a line whose fill is still answering is offered, or
  // it would merge too late; the pick moves on and the entry waits for its
  // turn again. Both checks act on the pick, so that the fill's line stays
  // off the arbiter.
  logic miss_load;
  assign miss_load = miss_open && miss_any &&
      !(fill_mark_valid_i && (miss_grant & mark_match) != '0) &&
      !(hold_valid_i && (miss_grant & hold_match) != '0);

  // The miss's request is copied into the issue register, so that the
  // request engine's merge compare starts from flops. Only its message can
  // change while it is offered, when an Upgrade loses its copy.
  // The ordering bits of an atomic are not needed for a miss
  // verilator lint_off UNUSEDSIGNAL
  core_request_t miss_req_q;
  core_request_t miss_next_req;
  // verilator lint_on UNUSEDSIGNAL

  always_comb begin
    miss_next_req = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (miss_grant[entry]) miss_next_req = miss_next_req | req_q[entry];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      miss_valid_q <= 1'b0;
      miss_id_q <= '0;
      miss_select_q <= '0;
    end else if (miss_open) begin
      miss_valid_q <= miss_load;
      miss_id_q <= miss_next_id;
      miss_select_q <= miss_grant;
    end
  end

  // Loaded whether or not a miss is taken in, so the late fill mark stays
  // off the register's enable
  always_ff @(posedge clk_i) begin
    if (miss_open) miss_req_q <= miss_next_req;
  end

  assign miss_valid_o = miss_valid_q;
  always_comb begin
    miss_o = '{
        msg:
        (
        msg_q[miss_id_q] == MsgUpgrade && lost_hit[miss_id_q]
        ) ?
        MsgReadUnique
        :
        msg_q[miss_id_q],
        line: miss_req_q.addr[AddrWidth-1:LineOffsetWidth],
        id: miss_req_q.id,
        op: miss_req_q.op,
        amo: miss_req_q.amo,
        double_word: miss_req_q.double_word,
        data: miss_req_q.data,
        offset: miss_req_q.addr[LineOffsetWidth-1:0]
    };
  end

  // Entries bound to each MSHR, and fills taken whose done is still owed
  logic [Mshrs-1:0] bound_any;
  logic [Mshrs-1:0] taken_q;
  logic [Mshrs-1:0] done_ready;
  mshr_index_t done_index;

  always_comb begin
    bound_any = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (valid_q[entry] && bound_q[entry]) begin
        bound_any[bound_mshr_q[entry]] = 1'b1;
      end
    end
  end

  assign done_ready = taken_q & ~bound_any;

  always_comb begin
    done_index = '0;
    for (int mshr = Mshrs - 1; mshr >= 0; mshr--) begin
      if (done_ready[mshr]) done_index = mshr_index_t'(mshr);
    end
  end

  assign fill_done_valid_o = done_ready != '0;
  assign fill_done_o = '{mshr: done_index};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken_q <= '0;
    end else begin
      if (fill_done_valid_o) taken_q[done_index] <= 1'b0;
      if (fill_taken_valid_i) taken_q[fill_taken_mshr_i] <= 1'b1;
    end
  end

  // Entry phases
  logic [Entries-1:0] mark_hit;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_mark
    assign mark_hit[entry] = fill_mark_valid_i && valid_q[entry] && mark_match[entry] &&
        (phase_q[entry] == PhaseWaitFill || (miss_fire && miss_select_q[entry]));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q  <= '0;
      phase_q  <= '{default: PhaseReady};
      lost_q   <= '0;
      answer_q <= '0;
      bound_q  <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (lost_hit[entry]) lost_q[entry] <= 1'b1;

        if (wake_i && phase_q[entry] == PhaseParked) phase_q[entry] <= PhaseReady;

        if (miss_fire && miss_select_q[entry]) phase_q[entry] <= PhaseWaitFill;

        // Misses not yet offered look again once their line is filled
        if (fill_mark_valid_i && (!fill_mark_answer_i || fill_mark_install_i) && valid_q[entry] &&
            phase_q[entry] == PhaseNeedMiss && mark_match[entry] &&
            !(miss_valid_q && miss_select_q[entry])) begin
          phase_q[entry] <= PhaseReady;
        end

        if (mark_hit[entry]) begin
          phase_q[entry] <= PhaseReady;
          answer_q[entry] <= fill_mark_answer_i;
          bound_q[entry] <= 1'b1;
          bound_mshr_q[entry] <= fill_mark_mshr_i;
        end

        if (pick_take_i && pick_grant[entry]) phase_q[entry] <= PhaseBusy;
      end

      if (outcome_valid_i) begin
        if (outcome_i != OutcomePark) answer_q[outcome_id_i] <= 1'b0;
        unique case (outcome_i)
          OutcomeRespond: phase_q[outcome_id_i] <= PhaseRespond;
          OutcomePark: phase_q[outcome_id_i] <= PhaseParked;
          OutcomeRetry: phase_q[outcome_id_i] <= PhaseReady;
          default: begin
            phase_q[outcome_id_i] <= PhaseNeedMiss;
            bound_q[outcome_id_i] <= 1'b0;
            // An Upgrade that finds no copy is answered with data
            if (outcome_msg_i == MsgReadUnique || outcome_lost_i) lost_q[outcome_id_i] <= 1'b1;
          end
        endcase
        if (outcome_i == OutcomeRetry && answer_q[outcome_id_i]) begin
          bound_q[outcome_id_i] <= 1'b0;
        end
      end

      if (pop_valid_i) begin
        valid_q[pop_id_i] <= 1'b0;
        bound_q[pop_id_i] <= 1'b0;
      end

      if (accept_fire) begin
        valid_q[accept_req_i.id]  <= 1'b1;
        phase_q[accept_req_i.id]  <= PhaseReady;
        lost_q[accept_req_i.id]   <= 1'b0;
        answer_q[accept_req_i.id] <= 1'b0;
        bound_q[accept_req_i.id]  <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (accept_fire) begin
      req_q[accept_req_i.id] <= accept_req_i;
    end
    // The victim's recall was decided before the Upgrade took its MSHR, so
    // the request engine converts that MSHR too, and the line loses its
    // protection. The message of a miss taken in this cycle is converted
    // like the one offered.
    for (int entry = 0; entry < Entries; entry++) begin
      if (msg_q[entry] == MsgUpgrade && ((lost_hit[entry] && phase_q[entry] == PhaseNeedMiss) ||
                                         (recalled_hit[entry] && phase_q[entry] == PhaseWaitFill))) begin
        msg_q[entry] <= MsgReadUnique;
      end
    end
    if (outcome_valid_i && outcome_i == OutcomeMiss) begin
      msg_q[outcome_id_i] <= (outcome_msg_i == MsgUpgrade &&
                              (lost_q[outcome_id_i] || lost_hit[outcome_id_i] || outcome_lost_i)) ?
          MsgReadUnique : outcome_msg_i;
    end
  end

  // Answers from a held fill still to pass the pipeline
  assign answer_left_o = |(valid_q & answer_q);

  // Lines whose Upgrade is on the ring, or that a fill installed for waiting
  // entries. An Upgrade still waiting for an MSHR does not keep its copy:
  // the fill that wants the way holds an MSHR of its own, and with every
  // MSHR held that way neither could move. The victim's recall marks the
  // Upgrade lost, so it goes out as a ReadUnique.
  always_comb begin
    victim_upgrade_o = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (valid_q[entry] && line[entry] == victim_line_i &&
          ((msg_q[entry] == MsgUpgrade && phase_q[entry] == PhaseWaitFill) || bound_q[entry])) begin
        victim_upgrade_o = 1'b1;
      end
    end
  end

  assign empty_o = valid_q == '0;

  // Misses of the queried line still out
  always_comb begin
    line_waiting_o = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      if (valid_q[entry] && phase_q[entry] inside {PhaseNeedMiss, PhaseWaitFill} &&
          query_match_q[entry]) begin
        line_waiting_o = 1'b1;
      end
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // An offered miss stays as it is, except that an Upgrade whose copy was
  // lost turns into ReadUnique
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   miss_valid_o && !miss_ready_i |=> miss_valid_o &&
                   $stable(
      {miss_o.line, miss_o.id, miss_o.op, miss_o.amo, miss_o.double_word,
                            miss_o.data, miss_o.offset}
  ) && ($stable(
      miss_o.msg
  ) || ($past(
      miss_o.msg
  ) == MsgUpgrade && miss_o.msg == MsgReadUnique)))
  else $error("lnc_l2_table: miss dropped or changed before it was taken");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   miss_valid_o |-> miss_req_q == req_q[miss_id_q] &&
                   miss_select_q == Entries'(1) << miss_id_q)
  else $error("lnc_l2_table: miss register differs from entry %0d", miss_id_q);

  // A waiting CleanLine or FlushLine has no miss of its line out ahead of it
  logic maintenance_passed;

  always_comb begin
    maintenance_passed = 1'b0;
    for (int entry = 0; entry < Entries; entry++) begin
      for (int other = 0; other < Entries; other++) begin
        if (miss_waiting[entry] && req_q[entry].op inside {CoreCleanLine, CoreFlushLine} &&
            valid_q[other] && phase_q[other] == PhaseWaitFill && line[other] == line[entry]) begin
          maintenance_passed = 1'b1;
        end
      end
    end
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) !maintenance_passed)
  else
    $error("lnc_l2_table: a miss of its line went out ahead of a waiting CleanLine or FlushLine");

  // One-hot grants exactly when an entry requests, and a waiting request
  // passed over by fewer picks than there are entries
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      pick_grant
  ) && (pick_grant != '0) == pick_any && (pick_grant & ~pick_request) == '0 &&
      (!pick_any || pick_grant == Entries'(1) << pick_id_o))
  else $error("lnc_l2_table: pick grant %b for requests %b", pick_grant, pick_request);

  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      miss_grant
  ) && (miss_grant != '0) == miss_any && (miss_grant & ~miss_request) == '0 &&
      (!miss_any || miss_grant == Entries'(1) << miss_next_id))
  else $error("lnc_l2_table: miss grant %b for requests %b", miss_grant, miss_request);

  int unsigned pick_passed_q[Entries];
  int unsigned miss_passed_q[Entries];

  for (genvar entry = 0; entry < Entries; entry++) begin : g_fairness
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        pick_passed_q[entry] <= 0;
      end else if (!pick_request[entry] || (pick_take_i && pick_grant[entry])) begin
        pick_passed_q[entry] <= 0;
      end else if (pick_take_i) begin
        pick_passed_q[entry] <= pick_passed_q[entry] + 1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) pick_passed_q[entry] < Entries)
    else
      $error(
          "lnc_l2_table: entry %0d passed over %0d times by the pick", entry, pick_passed_q[entry]
      );

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        miss_passed_q[entry] <= 0;
      end else if (!miss_request[entry] || (miss_open && miss_grant[entry])) begin
        miss_passed_q[entry] <= 0;
      end else if (miss_open && miss_any) begin
        miss_passed_q[entry] <= miss_passed_q[entry] + 1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) miss_passed_q[entry] < Entries)
    else
      $error("lnc_l2_table: miss of entry %0d passed over %0d times", entry, miss_passed_q[entry]);
  end

  // The early line matches stand for the compares of the compare stage
  for (genvar entry = 0; entry < Entries; entry++) begin : g_query_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[entry] |-> query_match_q[entry] == (line[entry] == query_line_i))
    else $error("lnc_l2_table: early line match of entry %0d differs from its compare", entry);
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) pick_take_i |-> pick_valid_o)
  else $error("lnc_l2_table: pick without a ready entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   outcome_valid_i |-> valid_q[outcome_id_i] && phase_q[outcome_id_i] == PhaseBusy)
  else $error("lnc_l2_table: outcome for entry %0d that is not in the pipeline", outcome_id_i);

  // A read bound to the fill installed for it is answered from that fill or
  // the line, and never waits for an MSHR again
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   outcome_valid_i && outcome_i == OutcomeMiss |->
                   !(bound_q[outcome_id_i] && req_q[outcome_id_i].op == CoreReadShared))
  else $error("lnc_l2_table: read of entry %0d missed after its fill was installed", outcome_id_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pop_valid_i |-> valid_q[pop_id_i] && phase_q[pop_id_i] == PhaseRespond)
  else $error("lnc_l2_table: response for entry %0d that was not answered", pop_id_i);

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   miss_valid_q |-> valid_q[miss_id_q] && phase_q[miss_id_q] == PhaseNeedMiss)
  else $error("lnc_l2_table: issued miss has no waiting entry");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   accept_fire |-> !(pick_take_i && pick_id_o == accept_req_i.id))
  else $error("lnc_l2_table: entry accepted and picked together");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   fill_taken_valid_i |-> !taken_q[fill_taken_mshr_i])
  else $error("lnc_l2_table: second fill of MSHR %0d before its done", fill_taken_mshr_i);
`endif

endmodule
