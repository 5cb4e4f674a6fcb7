// Protocol invariants of the cluster, seen at its ports, ring links and dual tags

// Longest wait of a core request, in cycles: the attempts up to the retry
// limit, the other requesters' grants, the escalated reissues and the fill,
// once for every round of MSHRs that the core's requests can fill
function automatic int unsigned response_bound(lnc_pkg::cfg_t cfg, int unsigned outstanding);
  int unsigned loop;
  int unsigned escalated;
  int unsigned rounds;
  loop = lnc_pkg::ring_stages(cfg);
  escalated = 2 * (cfg.num_nodes + 3);
  rounds = (outstanding + cfg.num_mshrs - 1) / cfg.num_mshrs;
  return rounds * loop * ((cfg.retry_limit_reset + 1) * 2 + 1 +
                          cfg.num_nodes * (escalated + 3) + escalated + 2);
endfunction

module lnc_cluster_checks #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::FormalCfg,
    // Low data bits compared by the data checks
    parameter int unsigned DataBits = lnc_pkg::LineWidth,
    // Requests a core keeps in flight at most
    parameter int unsigned Outstanding = 1 << lnc_pkg::CoreIdWidth,
    // DMA writes of one AXI id in flight at most
    parameter int unsigned DmaDepth = 16,
    // Cycles a core request may stay unanswered, from the retry escalation
    // bound; zero takes the bound from response_bound_i at run time
    parameter int unsigned ResponseBound = response_bound(Cfg, Outstanding),
    // Reissues of one request, from the reissue bound of the Protocol document
    // at the environment's limits; zero leaves the count unchecked
    parameter int unsigned ReissueBound = 0,
    localparam int unsigned Nodes = Cfg.num_nodes,
    localparam int unsigned Stops = lnc_pkg::num_stops(Cfg),
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned WayWidth = (Ways > 1) ? $clog2(Ways) : 1
) (
    input logic                                                        clk_i,
    // Synchronized cluster reset
    input logic                                                        rst_ni,
    input lnc_pkg::core_req_t   [        Nodes-1:0]                    core_req_i,
    input lnc_pkg::core_rsp_t   [        Nodes-1:0]                    core_rsp_i,
    input lnc_pkg::axi_req_t                                           dma_req_i,
    input lnc_pkg::axi_rsp_t                                           dma_rsp_i,
    input lnc_pkg::slot_hdr_t   [        Stops-1:0]                    view_hdr_i,
    input logic                 [        Stops-1:0]                    view_valid_i,
    input lnc_pkg::stop_cmd_t   [        Stops-1:0]                    cmd_i,
    input logic                 [        Stops-1:0]                    take_i,
    input lnc_pkg::slot_hdr_t   [        Stops-1:0]                    out_hdr_i,
    input lnc_pkg::slot_hdr_t                                          master_hdr_i,
    input logic                 [        Nodes-1:0][1:0]               tag_write_i,
    input lnc_pkg::line_addr_t  [        Nodes-1:0][1:0]               tag_line_i,
    input logic                 [        Nodes-1:0][1:0][WayWidth-1:0] tag_way_i,
    input lnc_pkg::line_state_e [        Nodes-1:0][1:0]               tag_state_i,
    input logic                 [        Nodes-1:0][1:0]               tag_clear_i,
    // The two watched lines, even and odd
    input lnc_pkg::line_addr_t  [              1:0]                    line_i,
    // Picks the ownership-carrying message that is followed around the ring
    input logic                                                        watch_i,
    input logic                 [$clog2(Stops)-1:0]                    watch_stop_i,
    // Run-time response bound, read only when ResponseBound is zero
    input logic                 [             31:0]                    response_bound_i
);

  import lnc_pkg::*;

  localparam int unsigned Loop = ring_stages(Cfg);
  localparam int unsigned Padding = Loop - 2 * Stops;
  localparam int unsigned PositionWidth = $clog2(Loop);
  localparam int unsigned EdgeLimit = 2 * Loop + 1;
  localparam int unsigned EdgeWidth = $clog2(EdgeLimit + 1);
  localparam int unsigned Ids = 1 << CoreIdWidth;
  localparam int unsigned SetWidth = $clog2(Cfg.l2_sets);
  localparam int unsigned EpochWidth = 3;
  localparam int unsigned AgeWidth = (ResponseBound != 0) ? $clog2(ResponseBound + 2) : 33;

  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [EdgeWidth-1:0] edge_count_t;
  typedef logic [DataBits-1:0] value_t;
  typedef logic [EpochWidth-1:0] epoch_t;
  typedef logic [AgeWidth-1:0] age_t;

  // Each helper reads only some header fields
  // verilator lint_off UNUSEDSIGNAL

  function automatic position_t first_stage(int unsigned position);
    return position_t'(Padding + 2 * position);
  endfunction

  function automatic logic is_home(stop_id_t id);
    return id >= stop_id_t'(HomeStopBase) && id < stop_id_t'(IoStopId);
  endfunction

  function automatic logic is_block_msg(msg_e msg);
    return msg inside {MsgDataReply, MsgWriteBack, MsgDmaWrite};
  endfunction

  function automatic logic fits_slot(slot_hdr_t message, slot_kind_e kind);
    if (message.msg > MsgDmaWrite) return 1'b0;
    if (is_block_msg(message.msg)) return kind == SlotBlock;
    return kind == (line_parity(message.line) ? SlotProbeOdd : SlotProbeEven);
  endfunction

  function automatic logic insert_allowed(slot_hdr_t hdr, stop_cmd_t cmd, stop_id_t id);
    return cmd.insert && (!hdr.valid || (is_home(id) && hdr.kind == SlotBlock && cmd.remove)) &&
        fits_slot(cmd.insert_hdr, hdr.kind) && !(hdr.reserved && hdr.reserved_for != id);
  endfunction

  // A probe that asks for an answer: every probe-slot message but a notice
  function automatic logic is_request(slot_hdr_t hdr);
    return hdr.valid && is_probe_kind(hdr.kind) && hdr.msg <= MsgFlushLine;
  endfunction

  // A message that moves ownership to the home
  function automatic logic carries_ownership(slot_hdr_t hdr);
    return hdr.msg inside {MsgWriteBack, MsgDmaWrite, MsgEvictNotice} ||
        (hdr.msg == MsgDataReply && hdr.update_home);
  endfunction

  function automatic logic one_answer(probe_resp_t resp);
    return resp.ack != resp.nack;
  endfunction

  function automatic logic same_message(slot_hdr_t a, slot_hdr_t b);
    return a.valid == b.valid && a.msg == b.msg && a.line == b.line && a.source == b.source &&
        a.tag == b.tag && a.dest == b.dest && a.update_home == b.update_home &&
        a.dirty == b.dirty && a.keep_shared == b.keep_shared && a.exclusive == b.exclusive &&
        a.escalated == b.escalated && a.error == b.error && a.byte_mask == b.byte_mask;
  endfunction

  function automatic slot_kind_e kind_of_slot(position_t slot);
    kind_of_slot = SlotProbeEven;
    for (int unsigned s = 0; s < Loop; s++) begin
      if (slot == position_t'(s)) kind_of_slot = slot_kind_e'(s % 3);
    end
  endfunction

  function automatic frame_t frame_of_slot(position_t slot);
    frame_of_slot = '0;
    for (int unsigned s = 0; s < Loop; s++) begin
      if (slot == position_t'(s)) frame_of_slot = frame_t'(s / 3);
    end
  endfunction

  function automatic logic [SetWidth-1:0] set_of(line_addr_t line);
    return line[SetWidth-1:0];
  endfunction

  // Strongest state among the ways that hold the line
  function automatic line_state_e strongest(line_state_e [Ways-1:0] states);
    strongest = LineI;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (states[w] == LineM) strongest = LineM;
      else if (states[w] == LineE && strongest != LineM) strongest = LineE;
      else if (states[w] == LineS && strongest == LineI) strongest = LineS;
    end
  endfunction

  function automatic int unsigned ways_holding(line_state_e [Ways-1:0] states);
    ways_holding = 0;
    for (int unsigned w = 0; w < Ways; w++) begin
      if (states[w] != LineI) ways_holding++;
    end
  endfunction

  function automatic logic [1:0] which_line(line_addr_t line, line_addr_t [1:0] watched);
    return {line == watched[1], line == watched[0]};
  endfunction

  // Watched lines that a write burst can touch. A WRAP burst stays in its
  // container, and an INCR burst runs from its start to the end of its last
  // beat. A FIXED burst writes nothing but is counted like an INCR one.
  function automatic logic [1:0] burst_lines(axi_ax_t ax, line_addr_t [1:0] watched);
    logic [AddrWidth:0] total;
    logic [AddrWidth:0] first;
    logic [AddrWidth:0] last;
    total = (AddrWidth + 1)'(ax.len + 9'd1) << ax.size;
    if (ax.burst == AxiBurstWrap) begin
      first = (AddrWidth + 1)'(ax.addr) & ~(total - 1'b1);
    end else begin
      first = (AddrWidth + 1)'(ax.addr);
    end
    last = ((AddrWidth + 1)'(ax.addr) & ~(((AddrWidth + 1)'(1) << ax.size) - 1'b1)) + total - 1'b1;
    if (ax.burst == AxiBurstWrap) last = first + total - 1'b1;
    for (int unsigned b = 0; b < 2; b++) begin
      burst_lines[b] = (first >> LineOffsetWidth) <= (AddrWidth + 1)'(watched[b]) &&
          (last >> LineOffsetWidth) >= (AddrWidth + 1)'(watched[b]);
    end
  endfunction

  function automatic logic is_atomic_write(core_op_e op);
    return op inside {CoreAmo, CoreStoreConditional};
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Edges since reset and the slot the master wrote last
  edge_count_t edges;
  position_t   head;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      edges <= '0;
      head  <= position_t'(Loop - 1);
    end else begin
      if (edges != edge_count_t'(EdgeLimit)) edges <= edges + 1'b1;
      head <= (head == position_t'(Loop - 1)) ? '0 : head + 1'b1;
    end
  end

  // Every visible header in ring order; the master's first stage has no port
  slot_hdr_t [Loop-1:0] stage;

  for (genvar j = 0; j < Padding; j++) begin : g_padding
    if (j == Padding - 1) begin : g_out
      assign stage[j] = master_hdr_i;
    end else begin : g_hidden
      assign stage[j] = '0;
    end
  end
  for (genvar p = 0; p < Stops; p++) begin : g_stage
    assign stage[Padding+2*p]   = view_hdr_i[p];
    assign stage[Padding+2*p+1] = out_hdr_i[p];
  end

  // Headers one and two cycles back
  slot_hdr_t [Stops-1:0] out_last;
  slot_hdr_t [      1:0] master_in_last;

  always_ff @(posedge clk_i) begin
    out_last       <= out_hdr_i;
    master_in_last <= {master_in_last[0], out_hdr_i[Stops-1]};
  end

  // Dual-tag shadow of the watched lines: a way holds a watched line from a
  // write of that line until a write of another line to the same set and way
  line_state_e [Nodes-1:0][1:0][Ways-1:0] shadow;
  line_state_e [Nodes-1:0][1:0]           dual;
  logic        [Nodes-1:0][1:0]           dual_one_way;

  for (genvar n = 0; n < Nodes; n++) begin : g_shadow
    for (genvar b = 0; b < 2; b++) begin : g_bank
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          shadow[n][b] <= '{default: LineI};
        end else if (tag_clear_i[n][b]) begin
          shadow[n][b] <= '{default: LineI};
        end else if (tag_write_i[n][b] && set_of(tag_line_i[n][b]) == set_of(line_i[b])) begin
          shadow[n][b][tag_way_i[n][b]] <= (tag_line_i[n][b] == line_i[b]) ?
              tag_state_i[n][b] : LineI;
        end
      end

      assign dual[n][b] = strongest(shadow[n][b]);
      assign dual_one_way[n][b] = ways_holding(shadow[n][b]) <= 1;
    end
  end

  // Core-port view of each L1, and the data the cores last gave back
  logic        [Nodes-1:0][Ids-1:0][1:0] id_line;
  epoch_t      [Nodes-1:0][Ids-1:0]      id_epoch;
  logic        [Nodes-1:0][Ids-1:0]      id_busy;
  logic        [Nodes-1:0][Ids-1:0]      id_quiet;
  logic        [Nodes-1:0][Ids-1:0]      id_atomic;
  age_t        [Nodes-1:0][Ids-1:0]      id_age;
  age_t                                  response_limit;
  line_state_e [Nodes-1:0][    1:0]      l1;
  value_t      [Nodes-1:0][    1:0]      l1_data;
  value_t      [      1:0]               value;
  logic        [      1:0]               value_known;
  epoch_t      [      1:0]               epoch;
  logic        [      1:0]               dma_write_open;

  logic        [Nodes-1:0]               req_fire;
  logic        [Nodes-1:0]               rsp_fire;
  logic        [Nodes-1:0]               rcl_fire;
  logic        [Nodes-1:0]               rel_fire;

  for (genvar n = 0; n < Nodes; n++) begin : g_fire
    assign req_fire[n] = core_req_i[n].req_valid && core_rsp_i[n].req_ready;
    assign rsp_fire[n] = core_rsp_i[n].rsp_valid && core_req_i[n].rsp_ready;
    assign rcl_fire[n] = core_rsp_i[n].rcl_valid && core_req_i[n].rcl_ready;
    assign rel_fire[n] = core_req_i[n].rel_valid && core_rsp_i[n].rel_ready;
  end

  // Writes whose data the checks do not see: DMA writes and atomics. Each
  // makes the line's value unknown from its start until it is learnt again
  // after the write has ended. B responses of one AXI id come back in
  // request order, so a queue per id tells which lines each B closes.
  localparam int unsigned DmaIds = 1 << AxiIdWidth;
  localparam int unsigned DmaCountWidth = $clog2(DmaDepth + 1);

  typedef logic [DmaCountWidth-1:0] dma_count_t;

  logic                                       aw_fire;
  logic                                       b_fire;
  logic       [       1:0]                    aw_lines;
  logic       [       1:0]                    dma_write_start;
  logic       [DmaIds-1:0]                    dma_pop;
  logic       [       1:0]                    dma_inherited_open;
  logic       [       1:0]                    dma_inherited_start;
  logic       [DmaIds-1:0][DmaDepth-1:0][1:0] dma_queue;
  dma_count_t [DmaIds-1:0]                    dma_count;
  logic       [       1:0]                    atomic_start;
  logic       [       1:0]                    atomic_open;
  logic       [       1:0]                    write_open;
  logic       [       1:0]                    released;
  logic       [ Nodes-1:0][         1:0]      recall_in_write;
  logic       [       1:0]                    released_dropped;

  assign aw_fire = dma_req_i.aw_valid && dma_rsp_i.aw_ready;
  assign b_fire = dma_rsp_i.b_valid && dma_req_i.b_ready;
  assign aw_lines = aw_fire ? burst_lines(dma_req_i.aw, line_i) : 2'b00;
  assign dma_write_start = aw_lines | dma_inherited_start;

  for (genvar a = 0; a < DmaIds; a++) begin : g_dma_id
    logic push;
    logic pop;

    assign push = aw_fire && dma_req_i.aw.id == axi_id_t'(a);
    assign pop = b_fire && dma_rsp_i.b.id == axi_id_t'(a) && dma_count[a] != '0;
    assign dma_pop[a] = pop;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        dma_queue[a] <= '0;
        dma_count[a] <= '0;
      end else begin
        if (pop) begin
          for (int unsigned e = 0; e + 1 < DmaDepth; e++) dma_queue[a][e] <= dma_queue[a][e+1];
          dma_queue[a][DmaDepth-1] <= '0;
        end
        if (push && dma_count[a] != dma_count_t'(DmaDepth)) begin
          dma_queue[a][dma_count[a]-dma_count_t'(pop)] <= aw_lines;
        end
        dma_count[a] <= dma_count[a] + dma_count_t'(push) - dma_count_t'(pop);
      end
    end
  end

  // The simulation twin picks a watched line at the first core request of
  // its parity, when DMA writes to that line may already be in flight. Every
  // DMA write in flight then counts as one to the new line until its B.
`ifdef FORMAL
  assign dma_inherited_open  = '0;
  assign dma_inherited_start = '0;
`else
  line_addr_t [1:0]             line_last;
  logic       [1:0]             line_moved;
  dma_count_t [1:0][DmaIds-1:0] inherited;
  logic                         dma_in_flight;

  assign line_moved = {line_i[1] != line_last[1], line_i[0] != line_last[0]};

  always_comb begin
    dma_in_flight = 1'b0;
    dma_inherited_open = '0;
    for (int unsigned a = 0; a < DmaIds; a++) begin
      if (dma_count[a] != '0) dma_in_flight = 1'b1;
      for (int unsigned b = 0; b < 2; b++) begin
        if (inherited[b][a] != '0) dma_inherited_open[b] = 1'b1;
      end
    end
  end

  assign dma_inherited_start = line_moved & {2{dma_in_flight}};

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      line_last <= '0;
      inherited <= '0;
    end else begin
      line_last <= line_i;
      for (int unsigned b = 0; b < 2; b++) begin
        for (int unsigned a = 0; a < DmaIds; a++) begin
          if (line_moved[b]) begin
            inherited[b][a] <= dma_count[a] - dma_count_t'(dma_pop[a]);
          end else if (dma_pop[a] && inherited[b][a] != '0) begin
            inherited[b][a] <= inherited[b][a] - 1'b1;
          end
        end
      end
    end
  end
`endif

  always_comb begin
    dma_write_open = dma_inherited_open;
    for (int unsigned a = 0; a < DmaIds; a++) begin
      for (int unsigned e = 0; e < DmaDepth; e++) begin
        if (dma_count_t'(e) < dma_count[a]) dma_write_open = dma_write_open | dma_queue[a][e];
      end
    end
  end

  // A node that acks a WriteFull drops its data, but its L1 may answer the
  // recall only after the write's B. So a dirty release from an L1 whose
  // recall was taken while a DMA write of the line was open leaves the value
  // unknown, up to and including the recall's answer.
  for (genvar n = 0; n < Nodes; n++) begin : g_recall_in_write
    for (genvar b = 0; b < 2; b++) begin : g_line
      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          recall_in_write[n][b] <= 1'b0;
        end else if (rcl_fire[n] && core_rsp_i[n].rcl.line == line_i[b] &&
                     (dma_write_open[b] || dma_write_start[b])) begin
          recall_in_write[n][b] <= 1'b1;
        end else if (rel_fire[n] && core_req_i[n].rel.line == line_i[b] &&
                     core_req_i[n].rel.kind inside {ReleaseData, ReleaseAck}) begin
          recall_in_write[n][b] <= 1'b0;
        end
      end
    end
  end

  always_comb begin
    released         = '0;
    released_dropped = '0;
    atomic_start     = '0;
    atomic_open      = '0;
    for (int unsigned n = 0; n < Nodes; n++) begin
      if (rel_fire[n] && core_req_i[n].rel.dirty) begin
        released = released | which_line(core_req_i[n].rel.line, line_i);
        released_dropped = released_dropped |
            (which_line(core_req_i[n].rel.line, line_i) & recall_in_write[n]);
      end
      if (req_fire[n] && is_atomic_write(core_req_i[n].req.op)) begin
        atomic_start = atomic_start |
            which_line(line_addr_t'(core_req_i[n].req.addr >> LineOffsetWidth), line_i);
      end
      for (int unsigned i = 0; i < Ids; i++) begin
        if (id_busy[n][i] && id_atomic[n][i]) atomic_open = atomic_open | id_line[n][i];
      end
    end
  end

  assign write_open = dma_write_open | atomic_open;

  // A fill that no write overlapped: the request saw no write open when it
  // was accepted, and none started or was open since
  logic   [Nodes-1:0][1:0] fill_quiet;
  logic   [      1:0]      learn;
  value_t [      1:0]      learnt;

  for (genvar n = 0; n < Nodes; n++) begin : g_quiet
    for (genvar b = 0; b < 2; b++) begin : g_line
      core_id_t id;

      assign id = core_rsp_i[n].rsp.id;
      assign fill_quiet[n][b] = rsp_fire[n] && core_rsp_i[n].rsp.kind == RspFill &&
          id_busy[n][id] && id_line[n][id][b] && id_quiet[n][id] && id_epoch[n][id] == epoch[b] &&
          !write_open[b];
    end
  end

  always_comb begin
    learn  = '0;
    learnt = '0;
    for (int unsigned n = 0; n < Nodes; n++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (fill_quiet[n][b] && !value_known[b]) begin
          learn[b]  = 1'b1;
          learnt[b] = value_t'(core_rsp_i[n].rsp.data);
        end
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      value_known <= '0;
      epoch       <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (released[b] || dma_write_start[b] || atomic_start[b]) epoch[b] <= epoch[b] + 1'b1;
        // A release during a write is followed by the write
        if (dma_write_start[b] || atomic_start[b] || write_open[b] || released_dropped[b]) begin
          value_known[b] <= 1'b0;
        end else if (released[b] || learn[b]) begin
          value_known[b] <= 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int unsigned b = 0; b < 2; b++) begin
      if (learn[b]) value[b] <= learnt[b];
      for (int unsigned n = 0; n < Nodes; n++) begin
        if (rel_fire[n] && core_req_i[n].rel.dirty && core_req_i[n].rel.line == line_i[b]) begin
          value[b] <= value_t'(core_req_i[n].rel.data);
        end
      end
    end
  end

  // Response, then recall, then release, as the core takes them
  line_state_e [Nodes-1:0][1:0] l1_next;

  always_comb begin
    for (int unsigned n = 0; n < Nodes; n++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        l1_next[n][b] = l1[n][b];
        if (rsp_fire[n] && id_line[n][core_rsp_i[n].rsp.id][b]) begin
          if (core_rsp_i[n].rsp.kind == RspFill) l1_next[n][b] = core_rsp_i[n].rsp.state;
          else if (core_rsp_i[n].rsp.kind == RspGrant) l1_next[n][b] = LineM;
        end
        if (rcl_fire[n] && core_rsp_i[n].rcl.line == line_i[b]) begin
          if (core_rsp_i[n].rcl.kind == RecallInvalidate) l1_next[n][b] = LineI;
          else if (core_rsp_i[n].rcl.kind == RecallShare && l1_next[n][b] != LineI) begin
            l1_next[n][b] = LineS;
          end
        end
        if (rel_fire[n] && core_req_i[n].rel.line == line_i[b] &&
            core_req_i[n].rel.kind inside {ReleaseWriteBack, ReleaseEvict}) begin
          l1_next[n][b] = LineI;
        end
      end
    end
  end

  if (ResponseBound != 0) begin : g_static_limit
    assign response_limit = age_t'(ResponseBound);
  end else begin : g_run_time_limit
    assign response_limit = age_t'(response_bound_i);
  end

  for (genvar n = 0; n < Nodes; n++) begin : g_l1
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        id_busy[n] <= '0;
        id_age[n]  <= '0;
        l1[n]      <= '{default: LineI};
      end else begin
        for (int unsigned i = 0; i < Ids; i++) begin
          if (id_busy[n][i] && id_age[n][i] != response_limit + 1'b1) begin
            id_age[n][i] <= id_age[n][i] + 1'b1;
          end
        end
        if (req_fire[n]) begin
          id_busy[n][core_req_i[n].req.id] <= 1'b1;
          id_age[n][core_req_i[n].req.id]  <= '0;
        end
        l1[n] <= l1_next[n];
        if (rsp_fire[n]) id_busy[n][core_rsp_i[n].rsp.id] <= 1'b0;
      end
    end

    always_ff @(posedge clk_i) begin
      if (req_fire[n]) begin
        line_addr_t line;
        line = line_addr_t'(core_req_i[n].req.addr >> LineOffsetWidth);
        id_line[n][core_req_i[n].req.id] <= which_line(line, line_i);
        id_epoch[n][core_req_i[n].req.id] <= line_parity(line) ? epoch[1] : epoch[0];
        id_quiet[n][core_req_i[n].req.id] <= line_parity(
            line
        ) ? !write_open[1] && !dma_write_start[1] && !atomic_start[1] :
            !write_open[0] && !dma_write_start[0] && !atomic_start[0];
        id_atomic[n][core_req_i[n].req.id] <= is_atomic_write(core_req_i[n].req.op);
      end
      for (int unsigned b = 0; b < 2; b++) begin
        if (rsp_fire[n] && core_rsp_i[n].rsp.kind == RspFill &&
            id_line[n][core_rsp_i[n].rsp.id][b]) begin
          l1_data[n][b] <= value_t'(core_rsp_i[n].rsp.data);
        end
        // A recall answer with data shows what an L1 that keeps the line holds
        if (rel_fire[n] && core_req_i[n].rel.dirty && core_req_i[n].rel.line == line_i[b]) begin
          l1_data[n][b] <= value_t'(core_req_i[n].rel.data);
        end
      end
    end
  end

  // The answer a fill or grant must carry
  logic [Nodes-1:0][1:0] fill_checked;
  logic [Nodes-1:0][1:0] fill_current;
  logic [Nodes-1:0][1:0] grant_seen;
  logic [Nodes-1:0][1:0] grant_current;

  for (genvar n = 0; n < Nodes; n++) begin : g_fill
    for (genvar b = 0; b < 2; b++) begin : g_line
      logic     mine;
      core_id_t id;

      assign id = core_rsp_i[n].rsp.id;
      assign mine = rsp_fire[n] && id_busy[n][id] && id_line[n][id][b];
      assign fill_checked[n][b] = fill_quiet[n][b] && value_known[b];
      assign fill_current[n][b] = value_t'(core_rsp_i[n].rsp.data) == value[b];
      assign grant_seen[n][b] = mine && core_rsp_i[n].rsp.kind == RspGrant;
      assign grant_current[n][b] = l1[n][b] == LineS &&
          (!value_known[b] || write_open[b] || l1_data[n][b] == value[b]);
    end
  end

  // Probe answers: per stop, the probe it saw three cycles back and whether
  // that was its own probe coming home
  logic       [Stops-1:0]      seen_other;
  logic       [Stops-1:0]      seen_own;
  logic       [Stops-1:0][2:0] other_history;
  logic       [Stops-1:0][2:0] own_history;
  msg_e       [Stops-1:0][2:0] msg_history;
  line_addr_t [Stops-1:0][2:0] line_history;
  stop_id_t   [Stops-1:0][2:0] source_history;
  logic       [Stops-1:0][2:0] escalated_history;
  logic       [Stops-1:0]      answer;
  logic       [Stops-1:0]      erase;

  for (genvar p = 0; p < Stops; p++) begin : g_answer
    localparam stop_id_t Id = stop_at_position(Cfg, p);

    assign seen_other[p] = view_valid_i[p] && is_request(
        view_hdr_i[p]
    ) && view_hdr_i[p].source != Id;
    assign seen_own[p] = view_valid_i[p] && is_request(
        view_hdr_i[p]
    ) && view_hdr_i[p].source == Id && cmd_i[p].remove;
    assign answer[p] = view_valid_i[p] && cmd_i[p].resp_write && cmd_i[p].resp != RespNone;
    assign erase[p] = view_valid_i[p] && cmd_i[p].resp_write && cmd_i[p].resp == RespNone &&
        view_hdr_i[p].resp != RespNone;

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        other_history[p] <= '0;
        own_history[p]   <= '0;
      end else begin
        other_history[p] <= {other_history[p][1:0], seen_other[p]};
        own_history[p]   <= {own_history[p][1:0], seen_own[p]};
      end
    end

    always_ff @(posedge clk_i) begin
      msg_history[p] <= {msg_history[p][1:0], view_hdr_i[p].msg};
      line_history[p] <= {line_history[p][1:0], view_hdr_i[p].line};
      source_history[p] <= {source_history[p][1:0], view_hdr_i[p].source};
      escalated_history[p] <= {escalated_history[p][1:0], view_hdr_i[p].escalated};
    end
  end

  // Escalated requests: a node's own escalated probe comes home acked, and
  // the core's request for that line is answered later
  logic [Nodes-1:0][1:0] escalation_won;
  logic [      1:0]      escalated_done;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      escalation_won <= '0;
    end else begin
      for (int unsigned n = 0; n < Nodes; n++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (rsp_fire[n] && id_line[n][core_rsp_i[n].rsp.id][b]) escalation_won[n][b] <= 1'b0;
        end
      end
      for (int unsigned p = 0; p < Stops; p++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (stop_at_position(
                  Cfg, p
              ) < stop_id_t'(Nodes) && own_history[p][2] && escalated_history[p][2] &&
                  line_history[p][2] == line_i[b] && view_hdr_i[p].resp.ack) begin
            escalation_won[stop_at_position(Cfg, p)][b] <= 1'b1;
          end
        end
      end
    end
  end

  // Reissues: nacked passes of a node's own request probes of a watched line,
  // counted while a core request of that line is open at the node
  localparam int unsigned ReissueWidth = $clog2(ReissueBound + 2);

  typedef logic [ReissueWidth-1:0] reissue_t;

  logic     [Nodes-1:0][1:0] line_open;
  reissue_t [Nodes-1:0][1:0] reissues;

  always_comb begin
    line_open = '0;
    for (int unsigned n = 0; n < Nodes; n++) begin
      for (int unsigned i = 0; i < Ids; i++) begin
        if (id_busy[n][i]) line_open[n] = line_open[n] | id_line[n][i];
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reissues <= '0;
    end else begin
      for (int unsigned n = 0; n < Nodes; n++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (!line_open[n][b]) reissues[n][b] <= '0;
        end
      end
      for (int unsigned p = 0; p < Stops; p++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (stop_at_position(
                  Cfg, p
              ) < stop_id_t'(Nodes) && own_history[p][2] && line_history[p][2] == line_i[b] &&
                  view_hdr_i[p].resp.nack && line_open[stop_at_position(
                  Cfg, p
              )][b] && reissues[stop_at_position(
                  Cfg, p
              )][b] != '1) begin
            reissues[stop_at_position(Cfg, p)][b] <= reissues[stop_at_position(Cfg, p)][b] + 1'b1;
          end
        end
      end
    end
  end

  always_comb begin
    escalated_done = '0;
    for (int unsigned n = 0; n < Nodes; n++) begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (escalation_won[n][b] && rsp_fire[n] && id_line[n][core_rsp_i[n].rsp.id][b] &&
            core_rsp_i[n].rsp.kind inside {RspFill, RspGrant}) begin
          escalated_done[b] = 1'b1;
        end
      end
    end
  end

  // Core port rules of the Interface document on the watched lines. A
  // request is checked in the first cycle it is offered, because one that is
  // already offered when a recall of its line arrives cannot be withdrawn.
  // Recall answers the core still owes count as waiting releases, so a
  // request is not offered between a recall and its answer.
  localparam int unsigned OwedWidth = 3;

  typedef logic [OwedWidth-1:0] owed_t;

  logic  [Nodes-1:0]      request_held;
  owed_t [Nodes-1:0][1:0] recall_owed;
  logic  [Nodes-1:0][1:0] request_line;
  logic  [Nodes-1:0][1:0] release_line;
  logic  [Nodes-1:0]      give_up;
  logic  [Nodes-1:0][1:0] request_early;
  logic  [Nodes-1:0][1:0] give_up_crossed;

  for (genvar n = 0; n < Nodes; n++) begin : g_port_rules
    assign request_line[n] = core_req_i[n].req_valid ?
        which_line(line_addr_t'(core_req_i[n].req.addr >> LineOffsetWidth), line_i) : 2'b00;
    assign release_line[n] = core_req_i[n].rel_valid ? which_line(core_req_i[n].rel.line, line_i) : 2'b00;
    assign give_up[n] = rel_fire[n] && core_req_i[n].rel.kind inside {ReleaseEvict, ReleaseWriteBack};

    for (genvar b = 0; b < 2; b++) begin : g_line
      logic recall_taken;
      logic recall_answered;

      assign recall_taken = rcl_fire[n] && core_rsp_i[n].rcl.line == line_i[b];
      assign recall_answered = rel_fire[n] && release_line[n][b] &&
          core_req_i[n].rel.kind inside {ReleaseAck, ReleaseData};
      assign request_early[n][b] = request_line[n][b] && !request_held[n] &&
          (release_line[n][b] || recall_owed[n][b] != '0);
      assign give_up_crossed[n][b] = give_up[n] && release_line[n][b] &&
          (line_open[n][b] || request_line[n][b]);

      always_ff @(posedge clk_i or negedge rst_ni) begin
        if (!rst_ni) begin
          recall_owed[n][b] <= '0;
        end else if (recall_taken && !recall_answered) begin
          recall_owed[n][b] <= recall_owed[n][b] + 1'b1;
        end else if (recall_answered && !recall_taken && recall_owed[n][b] != '0) begin
          recall_owed[n][b] <= recall_owed[n][b] - 1'b1;
        end
      end
    end

    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) request_held[n] <= 1'b0;
      else request_held[n] <= core_req_i[n].req_valid && !core_rsp_i[n].req_ready;
    end
  end

  // verilog_format: off
  // Both forms in one: the proofs take a clocked assertion of one expression
  for (genvar n = 0; n < Nodes; n++) begin : g_port
    for (genvar b = 0; b < 2; b++) begin : g_line
      port_request_after_release :
      assert property (@(posedge clk_i) !rst_ni || !request_early[n][b]);

      port_no_give_up_while_open :
      assert property (@(posedge clk_i) !rst_ni || !give_up_crossed[n][b]);

      port_recall_owed_fits :
      assert property (@(posedge clk_i) !rst_ni || recall_owed[n][b] != '1);
    end
  end
  // verilog_format: on

  // Ownership-carrying message followed around the ring
  logic [Stops-1:0] insert_ok;
  logic [Stops-1:0] take_ok;
  logic [Stops-1:0] remove_ok;

  for (genvar p = 0; p < Stops; p++) begin : g_commands
    localparam stop_id_t Id = stop_at_position(Cfg, p);

    assign insert_ok[p] = view_valid_i[p] && insert_allowed(view_hdr_i[p], cmd_i[p], Id);
    assign remove_ok[p] = view_valid_i[p] && cmd_i[p].remove;
    assign take_ok[p] = view_valid_i[p] && take_i[p] && view_hdr_i[p].kind == SlotBlock &&
        view_hdr_i[p].valid && !cmd_i[p].remove;
  end

  logic                  watch_live;
  position_t             watch_position;
  slot_hdr_t             watch_message;
  logic      [      1:0] watch_accepts;
  logic                  watch_start;
  slot_hdr_t             watch_insert;
  logic      [Stops-1:0] watch_here;
  logic                  watch_accept_now;
  logic                  watch_remove_now;

  assign watch_insert = cmd_i[watch_stop_i].insert_hdr;
  assign watch_start = !watch_live && watch_i && int'(watch_stop_i) < Stops &&
      insert_ok[watch_stop_i] && carries_ownership(
      watch_insert
  );

  always_comb begin
    watch_accept_now = 1'b0;
    watch_remove_now = 1'b0;
    for (int unsigned p = 0; p < Stops; p++) begin
      watch_here[p] = watch_live && watch_position == first_stage(p);
      if (watch_here[p] && remove_ok[p]) watch_remove_now = 1'b1;
      if (watch_here[p] && is_home(stop_at_position(Cfg, p)) && (remove_ok[p] || take_ok[p])) begin
        watch_accept_now = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_live     <= 1'b0;
      watch_position <= '0;
      watch_message  <= '0;
      watch_accepts  <= '0;
    end else if (watch_start) begin
      watch_live     <= 1'b1;
      watch_position <= first_stage(int'(watch_stop_i)) + 1'b1;
      watch_message  <= watch_insert;
      watch_accepts  <= '0;
    end else if (watch_live) begin
      watch_position <= (watch_position == position_t'(Loop - 1)) ? '0 : watch_position + 1'b1;
      if (watch_accept_now && watch_accepts != 2'd3) watch_accepts <= watch_accepts + 1'b1;
      if (watch_remove_now) watch_live <= 1'b0;
      for (int unsigned p = 0; p < Stops; p++) begin
        if (watch_here[p] && take_ok[p]) begin
          if (is_home(stop_at_position(Cfg, p))) watch_message.home_taken <= 1'b1;
          else watch_message.requester_taken <= 1'b1;
        end
      end
    end
  end

  logic watch_in_slot;

  always_comb begin
    watch_in_slot = 1'b1;
    for (int unsigned p = 0; p < Stops; p++) begin
      if (watch_here[p]) begin
        watch_in_slot = view_hdr_i[p].valid && same_message(view_hdr_i[p], watch_message) &&
            view_hdr_i[p].requester_taken == watch_message.requester_taken &&
            view_hdr_i[p].home_taken == watch_message.home_taken;
      end
    end
  end

  // Corner-case bookkeeping for the cover points: messages of each watched
  // line travelling the ring, and the last acked ReadUnique
  logic     [      1:0]                  notice_travelling;
  logic     [      1:0]                  write_back_travelling;
  stop_id_t [      1:0]                  notice_sender;
  logic     [Nodes-1:0]                  reply_travelling;
  stop_id_t [Nodes-1:0]                  reply_dest;
  logic     [      1:0][PositionWidth:0] unique_acked;
  stop_id_t [      1:0]                  unique_source;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      notice_travelling     <= '0;
      write_back_travelling <= '0;
      notice_sender         <= '0;
      reply_travelling      <= '0;
      reply_dest            <= '0;
      unique_acked          <= '0;
      unique_source         <= '0;
    end else begin
      for (int unsigned b = 0; b < 2; b++) begin
        if (unique_acked[b] != '0) unique_acked[b] <= unique_acked[b] - 1'b1;
      end
      for (int unsigned p = 0; p < Stops; p++) begin
        for (int unsigned b = 0; b < 2; b++) begin
          if (insert_ok[p] && cmd_i[p].insert_hdr.line == line_i[b]) begin
            if (cmd_i[p].insert_hdr.msg == MsgEvictNotice) begin
              notice_travelling[b] <= 1'b1;
              notice_sender[b]     <= stop_at_position(Cfg, p);
            end
            if (cmd_i[p].insert_hdr.msg == MsgWriteBack) write_back_travelling[b] <= 1'b1;
          end
          if (remove_ok[p] && view_hdr_i[p].valid && view_hdr_i[p].line == line_i[b]) begin
            if (view_hdr_i[p].msg == MsgEvictNotice) notice_travelling[b] <= 1'b0;
            if (view_hdr_i[p].msg == MsgWriteBack) write_back_travelling[b] <= 1'b0;
          end
          if (own_history[p][2] && msg_history[p][2] == MsgReadUnique &&
              line_history[p][2] == line_i[b] && view_hdr_i[p].resp.ack) begin
            unique_acked[b]  <= (PositionWidth + 1)'(Loop);
            unique_source[b] <= stop_at_position(Cfg, p);
          end
        end
        if (insert_ok[p] && cmd_i[p].insert_hdr.msg == MsgDataReply && stop_at_position(
                Cfg, p
            ) < stop_id_t'(Nodes)) begin
          reply_travelling[stop_at_position(Cfg, p)] <= 1'b1;
          reply_dest[stop_at_position(Cfg, p)]       <= cmd_i[p].insert_hdr.dest;
        end
        if (remove_ok[p] && view_hdr_i[p].valid && view_hdr_i[p].msg == MsgDataReply &&
            view_hdr_i[p].source < stop_id_t'(Nodes)) begin
          reply_travelling[view_hdr_i[p].source] <= 1'b0;
        end
      end
    end
  end

  // verilog_format: off
  // Hand-wrapped, the formatter breaks these expressions at every call

`ifdef FORMAL
  // One-expression forms for the proofs

  // Slots: every visible stage holds the slot the master stamped for it
  for (genvar j = Padding - 1; j < Loop; j++) begin : g_stamp
    position_t slot;

    assign slot = (head >= position_t'(j)) ? head - position_t'(j) : head + position_t'(Loop - j);

    slot_kind_frame :
    assert property (@(posedge clk_i) !rst_ni ||
                     (edges > edge_count_t'(j) ?
                        stage[j].kind == kind_of_slot(slot) && stage[j].frame == frame_of_slot(slot) :
                        stage[j].kind == SlotProbeEven && stage[j].frame == '0 && !stage[j].valid));

    slot_ring_ready :
    assert property (@(posedge clk_i) !rst_ni ||
                     stage[j].ring_ready == (edges > edge_count_t'(j + Loop)));
  end

  for (genvar p = 0; p < Stops; p++) begin : g_slot_link
    if (p > 0) begin : g_after_stop
      slot_message_link :
      assert property (@(posedge clk_i) !rst_ni || edges == '0 ||
                       (same_message(view_hdr_i[p], out_last[p-1]) &&
                        view_hdr_i[p].resp == out_last[p-1].resp));
    end
  end

  slot_message_master :
  assert property (@(posedge clk_i) !rst_ni || edges < edge_count_t'(2) ||
                   (same_message(master_hdr_i, master_in_last[1]) &&
                    master_hdr_i.resp == master_in_last[1].resp));

  slot_helper_edges :
  assert property (@(posedge clk_i) !rst_ni || edges <= edge_count_t'(EdgeLimit));

  slot_helper_head :
  assert property (@(posedge clk_i) !rst_ni || head < position_t'(Loop));

  // Probes: one answer, written only by a responder into an empty field,
  // and read and cleared by the sender
  for (genvar p = 0; p < Stops; p++) begin : g_probe
    probe_answer_empty :
    assert property (@(posedge clk_i) !rst_ni || !answer[p] || view_hdr_i[p].resp == RespNone);

    probe_answer_for_probe :
    assert property (@(posedge clk_i) !rst_ni || !answer[p] || other_history[p][2]);

    probe_answer_single :
    assert property (@(posedge clk_i) !rst_ni || !answer[p] || one_answer(cmd_i[p].resp));

    probe_erase_by_sender :
    assert property (@(posedge clk_i) !rst_ni || !erase[p] || own_history[p][2]);

    probe_received :
    assert property (@(posedge clk_i) !rst_ni || !own_history[p][2] ||
                     (view_valid_i[p] && one_answer(view_hdr_i[p].resp) &&
                      cmd_i[p].resp_write && cmd_i[p].resp == RespNone));
  end

  // Ownership-carrying messages: taken by the home exactly once
  block_in_slot :
  assert property (@(posedge clk_i) !rst_ni || watch_in_slot);

  block_taken_once :
  assert property (@(posedge clk_i) !rst_ni || !watch_live ||
                   (watch_accepts + 2'(watch_accept_now)) <= 2'd1);

  block_not_lost :
  assert property (@(posedge clk_i) !rst_ni || !watch_live || !watch_remove_now ||
                   (watch_accepts + 2'(watch_accept_now)) == 2'd1);

  block_helper_position :
  assert property (@(posedge clk_i) !rst_ni || watch_position < position_t'(Loop));

  // Ownership: one owner, alone, in the dual tags and in the L1s
  for (genvar n = 0; n < Nodes; n++) begin : g_owner
    for (genvar b = 0; b < 2; b++) begin : g_line
      owner_one_way :
      assert property (@(posedge clk_i) !rst_ni || dual_one_way[n][b]);

      for (genvar m = 0; m < Nodes; m++) begin : g_other
        if (m != n) begin : g_pair
          owner_alone :
          assert property (@(posedge clk_i) !rst_ni ||
                           !(dual[n][b] inside {LineE, LineM}) || dual[m][b] == LineI);

          owner_l1_single_writer :
          assert property (@(posedge clk_i) !rst_ni || l1[n][b] != LineM || l1[m][b] != LineM);

          owner_l1_alone :
          assert property (@(posedge clk_i) !rst_ni || l1[n][b] != LineM || dual[m][b] == LineI);
        end
      end
    end
  end

  // Data: a fill carries the latest value given back, and a grant goes only
  // to an L1 whose copy is current
  for (genvar n = 0; n < Nodes; n++) begin : g_data
    for (genvar b = 0; b < 2; b++) begin : g_line
      data_fill_latest :
      assert property (@(posedge clk_i) !rst_ni || !fill_checked[n][b] || fill_current[n][b]);

      data_grant_current :
      assert property (@(posedge clk_i) !rst_ni || !grant_seen[n][b] || grant_current[n][b]);
    end
  end

  // Progress: every core request is answered within the bound
  for (genvar n = 0; n < Nodes; n++) begin : g_progress
    for (genvar i = 0; i < Ids; i++) begin : g_id
      progress_response :
      assert property (@(posedge clk_i) !rst_ni || !id_busy[n][i] ||
                       id_age[n][i] <= response_limit);
    end
  end

  for (genvar n = 0; n < Nodes; n++) begin : g_reissues
    for (genvar b = 0; b < 2; b++) begin : g_line
      progress_reissues :
      assert property (@(posedge clk_i) !rst_ni || ReissueBound == 0 ||
                       reissues[n][b] <= reissue_t'(ReissueBound));
    end
  end

  // Traffic reached by the proofs: a probe answered, one nacked, and a node's
  // own request probe home with an ack
  logic [Stops-1:0] nacked;
  logic [Stops-1:0] acked;

  for (genvar p = 0; p < Stops; p++) begin : g_nacked
    assign nacked[p] = answer[p] && cmd_i[p].resp.nack;
    assign acked[p] = stop_at_position(Cfg, p) < stop_id_t'(Nodes) && own_history[p][2] &&
        view_hdr_i[p].resp.ack;
  end

  cover_answer :
  cover property (@(posedge clk_i) rst_ni && answer != '0);

  cover_conflict :
  cover property (@(posedge clk_i) rst_ni && nacked != '0);

  cover_ack :
  cover property (@(posedge clk_i) rst_ni && acked != '0);

  cover_escalated_done :
  cover property (@(posedge clk_i) rst_ni && escalated_done != '0);

`ifdef LNC_FORMAL_REACH
  reach_answer :
  assert property (@(posedge clk_i) !(rst_ni && answer != '0));

  reach_conflict :
  assert property (@(posedge clk_i) !(rst_ni && nacked != '0));

  reach_ack :
  assert property (@(posedge clk_i) !(rst_ni && acked != '0));

  reach_escalated_done :
  assert property (@(posedge clk_i) !(rst_ni && escalated_done != '0));
`endif

  // Corner cases reached by the proofs
  for (genvar b = 0; b < 2; b++) begin : g_corner
    logic upgrade_loses;
    logic third_probe;
    logic write_back_crosses;
    logic notice_crosses;

    always_comb begin
      upgrade_loses = 1'b0;
      third_probe = 1'b0;
      write_back_crosses = 1'b0;
      notice_crosses = 1'b0;
      for (int unsigned p = 0; p < Stops; p++) begin
        if (own_history[p][2] && msg_history[p][2] == MsgUpgrade && line_history[p][2] == line_i[b] &&
            view_hdr_i[p].resp.nack && unique_acked[b] != '0 &&
            unique_source[b] != stop_at_position(Cfg, p)) begin
          upgrade_loses = 1'b1;
        end
        if (stop_at_position(Cfg, p) < stop_id_t'(Nodes) && answer[p] && cmd_i[p].resp.nack &&
            reply_travelling[stop_at_position(Cfg, p)] && other_history[p][2] &&
            line_history[p][2] == line_i[b] &&
            source_history[p][2] != reply_dest[stop_at_position(Cfg, p)]) begin
          third_probe = 1'b1;
        end
        if (is_home(stop_at_position(Cfg, p)) && write_back_travelling[b] && seen_other[p] &&
            view_hdr_i[p].msg == MsgReadShared && view_hdr_i[p].line == line_i[b]) begin
          write_back_crosses = 1'b1;
        end
        if (notice_travelling[b] && stop_at_position(Cfg, p) == notice_sender[b] && seen_other[p] &&
            view_hdr_i[p].line == line_i[b]) begin
          notice_crosses = 1'b1;
        end
      end
    end

    cover_upgrade_loses :
    cover property (@(posedge clk_i) rst_ni && upgrade_loses);

    cover_third_probe :
    cover property (@(posedge clk_i) rst_ni && third_probe);

    cover_write_back_crosses_read :
    cover property (@(posedge clk_i) rst_ni && write_back_crosses);

    cover_notice_crosses_probe :
    cover property (@(posedge clk_i) rst_ni && notice_crosses);

`ifdef LNC_FORMAL_REACH
    reach_upgrade_loses :
    assert property (@(posedge clk_i) !(rst_ni && upgrade_loses));

    reach_third_probe :
    assert property (@(posedge clk_i) !(rst_ni && third_probe));

    reach_write_back_crosses_read :
    assert property (@(posedge clk_i) !(rst_ni && write_back_crosses));

    reach_notice_crosses_probe :
    assert property (@(posedge clk_i) !(rst_ni && notice_crosses));
`endif
  end
`else
  `include "lnc_cluster_checks_sva.svh"
`endif

  // verilog_format: on

endmodule
