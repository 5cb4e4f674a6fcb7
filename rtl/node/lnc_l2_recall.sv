// L1 recalls of the L2 and the owner replies that wait for them. Recalls
// live in a few entries until the L1 answers, and an invalidation that finds
// no free entry leaves only its mark in the tags and a bit per set, from
// which a scan pass fetches it later. Owner replies take a slot in command
// order and leave in that order once their data is in. Two of the reply
// places are held back for escalated probes, which the snoop unit never
// nacks for lack of room. Marks made by probes are counted per epoch in the
// fill barrier, which lets a fill pass only once every older mark is answered.
module lnc_l2_recall #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter int unsigned RecallEntries = 4,
    parameter int unsigned ReplyEntries = 4,
    parameter int unsigned BlockLines = 8,
    localparam int unsigned Sets = Cfg.l2_sets,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned WayWidth = $clog2(Ways),
    localparam int unsigned EntryWidth = $clog2(RecallEntries),
    localparam int unsigned SlotWidth = (ReplyEntries > 1) ? $clog2(ReplyEntries) : 1
) (
    input  logic                                       clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Queries of the pipeline's compare stage, and the line entering it
    input  logic                      [  SetWidth-1:0] query_set_i,
    output logic                      [      Ways-1:0] busy_ways_o,
    output logic                      [      Ways-1:0] entry_ways_o,
    input  lnc_pkg::line_addr_t                        query_line_i,
    input  lnc_pkg::line_addr_t                        next_line_i,
    output logic                                       line_locked_o,
    output logic                                       answer_hit_o,
    output logic                                       answer_sent_o,
    output logic                                       answer_reply_o,
    output logic                      [ SlotWidth-1:0] answer_slot_o,
    output lnc_pkg::recall_kind_e                      answer_kind_o,
    output lnc_pkg::recall_kind_e                      answer_action_o,
    output logic                                       answer_dirty_o,
    output logic                                       answer_inval_o,
    output logic                                       answer_epoch_o,
    output logic                                       answer_entry_o,
    output logic                                       answer_crossed_o,
    output logic                                       slot_hit_o,
    input  logic                                       slot_invalidate_i,
    input  logic                                       mark_own_epoch_i,
    input  logic                                       mark_epoch_i,
    output logic                                       epoch_o,
    output logic                                       room_o,
    // Compare-stage events
    input  logic                                       mark_valid_i,
    input  lnc_pkg::line_addr_t                        mark_line_i,
    input  logic                      [  WayWidth-1:0] mark_way_i,
    input  logic                                       unmark_valid_i,
    input  logic                                       unmark_epoch_i,
    input  logic                                       recall_valid_i,
    input  lnc_pkg::line_addr_t                        recall_line_i,
    input  logic                      [  WayWidth-1:0] recall_way_i,
    input  lnc_pkg::recall_kind_e                      recall_kind_i,
    input  logic                                       found_valid_i,
    input  lnc_pkg::line_addr_t                        found_line_i,
    input  logic                      [  WayWidth-1:0] found_way_i,
    input  logic                                       found_epoch_i,
    input  logic                                       scan_done_valid_i,
    input  logic                      [  SetWidth-1:0] scan_done_set_i,
    input  logic                                       scan_keep_i,
    input  logic                                       answer_valid_i,
    input  logic                                       cancel_i,
    input  logic                                       cross_i,
    output logic                                       cancel_hit_o,
    // Owner replies
    input  logic                                       reply_alloc_i,
    input  logic                                       reply_park_i,
    input  lnc_pkg::line_addr_t                        reply_line_i,
    input  logic                      [  WayWidth-1:0] reply_way_i,
    input  logic                                       reply_dirty_i,
    input  lnc_pkg::recall_kind_e                      reply_kind_i,
    output logic                      [ SlotWidth-1:0] reply_tail_o,
    output logic                                       reply_room_o,
    input  logic                      [           1:0] reply_coming_i,
    input  logic                                       reply_fill_valid_i,
    input  logic                      [ SlotWidth-1:0] reply_fill_slot_i,
    input  lnc_pkg::line_data_t                        reply_fill_data_i,
    input  logic                                       reply_fill_dirty_i,
    output logic                                       snoop_data_valid_o,
    input  logic                                       snoop_data_ready_i,
    output lnc_node_pkg::snoop_data_t                  snoop_data_o,
    // Scan source
    output logic                                       scan_valid_o,
    output logic                      [  SetWidth-1:0] scan_set_o,
    input  logic                                       scan_take_i,
    // Fill barrier
    input  logic                                       probe_seen_i,
    input  logic                                       fill_check_i,
    output logic                                       fill_clear_o,
    input  logic                                       fill_taken_i,
    // Recall channel
    output logic                                       rcl_valid_o,
    input  logic                                       rcl_ready_i,
    output lnc_pkg::core_recall_t                      rcl_o,
    input  logic                      [BlockLines-1:0] block_valid_i,
    input  lnc_pkg::line_addr_t       [BlockLines-1:0] block_line_i,
    output logic                                       send_lost_o,
    output logic                                       idle_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam int unsigned ReservedEntries = 2;
  localparam int unsigned NormalEntries = ReplyEntries - ReservedEntries;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [WayWidth-1:0] l2_way_t;
  typedef logic [EntryWidth-1:0] entry_index_t;
  typedef logic [SlotWidth-1:0] slot_t;

  // Recall entries
  logic         [RecallEntries-1:0] valid_q;
  logic         [RecallEntries-1:0] sent_q;
  logic         [RecallEntries-1:0] probe_q;
  logic         [RecallEntries-1:0] epoch_q;
  line_addr_t   [RecallEntries-1:0] line_q;
  l2_way_t      [RecallEntries-1:0] way_q;
  recall_kind_e [RecallEntries-1:0] kind_q;
  logic         [RecallEntries-1:0] crossed_q;

  // Reply slots
  logic         [ ReplyEntries-1:0] slot_valid_q;
  logic         [ ReplyEntries-1:0] slot_park_q;
  logic         [ ReplyEntries-1:0] slot_sent_q;
  logic         [ ReplyEntries-1:0] slot_epoch_q;
  logic         [ ReplyEntries-1:0] slot_reserved_q;
  logic         [ ReplyEntries-1:0] slot_counted_q;
  logic         [ ReplyEntries-1:0] slot_inval_q;
  logic         [ ReplyEntries-1:0] slot_piggy_q;
  logic         [ ReplyEntries-1:0] slot_dirty_park_q;
  logic         [ ReplyEntries-1:0] slot_ready_q;
  logic         [ ReplyEntries-1:0] slot_dirty_q;
  line_addr_t   [ ReplyEntries-1:0] slot_line_q;
  l2_way_t      [ ReplyEntries-1:0] slot_way_q;
  recall_kind_e [ ReplyEntries-1:0] slot_kind_q;
  line_data_t   [ ReplyEntries-1:0] slot_data_q;
  slot_t                            slot_head_q;
  slot_t                            slot_tail_q;

  // Current epoch of the fill barrier
  logic                             epoch_cur;

  assign epoch_o = epoch_cur;

  // A mark that an owner reply left behind keeps the reply's epoch
  logic up_epoch;

  assign up_epoch = (mark_valid_i && mark_own_epoch_i) ? mark_epoch_i : epoch_cur;

  // Free entry
  entry_index_t free_index;
  logic free_any;

  always_comb begin
    free_index = '0;
    free_any   = 1'b0;
    for (int entry = RecallEntries - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_index = entry_index_t'(entry);
        free_any   = 1'b1;
      end
    end
  end

  assign room_o = free_any;

  // Compare-stage queries
  // The lines and sets of the entries and slots are compared a cycle ahead
  // with the line that enters the compare stage, because the compare stage
  // decides on them late. An entry or slot written in that cycle is compared
  // by the line it takes.
  logic [RecallEntries-1:0] entry_line_match_q;
  logic [RecallEntries-1:0] entry_set_match_q;
  logic [ ReplyEntries-1:0] slot_line_match_q;
  logic [ ReplyEntries-1:0] slot_set_match_q;

  always_comb begin
    entry_ways_o = '0;
    for (int entry = 0; entry < RecallEntries; entry++) begin
      if (valid_q[entry] && entry_set_match_q[entry]) begin
        entry_ways_o[way_q[entry]] = 1'b1;
      end
    end
  end

  always_comb begin
    busy_ways_o   = '0;
    line_locked_o = 1'b0;
    for (int entry = 0; entry < RecallEntries; entry++) begin
      if (valid_q[entry] && entry_set_match_q[entry]) begin
        busy_ways_o[way_q[entry]] = 1'b1;
      end
      if (valid_q[entry] && entry_line_match_q[entry]) line_locked_o = 1'b1;
    end
    for (int slot = 0; slot < ReplyEntries; slot++) begin
      if (slot_valid_q[slot] && slot_park_q[slot] && slot_set_match_q[slot]) begin
        busy_ways_o[slot_way_q[slot]] = 1'b1;
      end
      if (slot_valid_q[slot] && slot_park_q[slot] && slot_line_match_q[slot]) begin
        line_locked_o = 1'b1;
      end
    end
  end

  // An answer settles the one recall of its line that is out: a sent entry
  // with the replies riding on it, or a reply's own recall
  logic [RecallEntries-1:0] answer_entry;
  logic [RecallEntries-1:0] answer_sent_entry;
  logic [ ReplyEntries-1:0] line_slot;
  logic [ ReplyEntries-1:0] answer_candidate;
  logic [ ReplyEntries-1:0] answer_slot;

  // A cancel settles the recalls of the line that are not sent yet instead
  logic [RecallEntries-1:0] unsent_entry;
  logic [ ReplyEntries-1:0] unsent_slot;

  for (genvar entry = 0; entry < RecallEntries; entry++) begin : g_answer_entry
    assign answer_entry[entry] = valid_q[entry] && entry_line_match_q[entry];
    assign unsent_entry[entry] = answer_entry[entry] && !sent_q[entry];
    assign answer_sent_entry[entry] = cancel_i ? unsent_entry[entry] :
        answer_entry[entry] && sent_q[entry];
  end

  for (genvar slot = 0; slot < ReplyEntries; slot++) begin : g_answer_slot
    assign line_slot[slot] = slot_valid_q[slot] && slot_park_q[slot] && slot_line_match_q[slot];
    assign unsent_slot[slot] = line_slot[slot] &&
        (slot_piggy_q[slot] ? unsent_entry != '0 : !slot_sent_q[slot]);
    assign answer_candidate[slot] = cancel_i ? unsent_slot[slot] : line_slot[slot] &&
        ((answer_sent_entry != '0) ? slot_piggy_q[slot] : slot_sent_q[slot]);
  end

  // Replies of one line act in command order, so each parked reply notes
  // the older parked replies of its line and waits until they have left.
  logic [ReplyEntries-1:0][ReplyEntries-1:0] slot_wait_q;
  logic [ReplyEntries-1:0] slot_first;

  for (genvar slot = 0; slot < ReplyEntries; slot++) begin : g_slot_first
    assign slot_first[slot] = slot_wait_q[slot] == '0;
  end

  // Two replies of a line can ride on one entry, but an answer carries data
  // for one reply only. It settles the oldest, and the others leave the
  // entry and send recalls of their own later.
  always_comb begin
    answer_slot = '0;
    for (int step = ReplyEntries - 1; step >= 0; step--) begin
      int unsigned slot;
      slot = 32'(slot_head_q) + 32'(step);
      if (slot >= ReplyEntries) slot = slot - ReplyEntries;
      if (answer_candidate[slot] && slot_first[slot]) begin
        answer_slot = '0;
        answer_slot[slot] = 1'b1;
      end
    end
  end

  assign slot_hit_o = line_slot != '0;

  always_comb begin
    answer_hit_o = answer_sent_entry != '0 || answer_slot != '0;
    answer_sent_o = answer_hit_o;
    answer_reply_o = answer_slot != '0;
    answer_slot_o = '0;
    answer_kind_o = RecallInvalidate;
    answer_action_o = RecallInvalidate;
    answer_dirty_o = 1'b0;
    answer_inval_o = 1'b0;
    answer_epoch_o = 1'b0;
    for (int slot = 0; slot < ReplyEntries; slot++) begin
      if (answer_slot[slot]) begin
        answer_slot_o   = slot_t'(slot);
        answer_kind_o   = slot_kind_q[slot];
        answer_action_o = slot_kind_q[slot];
        answer_dirty_o  = slot_dirty_park_q[slot];
        answer_inval_o  = slot_inval_q[slot];
        answer_epoch_o  = slot_epoch_q[slot];
      end
    end
    for (int entry = 0; entry < RecallEntries; entry++) begin
      if (answer_sent_entry[entry]) answer_kind_o = kind_q[entry];
    end
    answer_entry_o   = answer_sent_entry != '0;
    answer_crossed_o = (answer_sent_entry & crossed_q) != '0;
    // An unanswered line still shows as hit, so an L1 eviction leaves its mark alone
    if (!answer_hit_o && (answer_entry != '0 || line_slot != '0)) begin
      answer_hit_o  = 1'b1;
      answer_sent_o = 1'b0;
    end
  end

  // A mark or a waiting reply on a line that already has a recall entry
  // shares that entry's recall rather than sending a second one. A waiting
  // reply rides only on an entry whose answer leaves the L1 without the line.
  logic line_has_entry;
  logic [RecallEntries-1:0] adoptable;
  logic [RecallEntries-1:0] join_entry;

  for (genvar entry = 0; entry < RecallEntries; entry++) begin : g_adoptable
    assign adoptable[entry] = answer_entry[entry] &&
        (!sent_q[entry] || kind_q[entry] == RecallInvalidate || crossed_q[entry]);
    assign join_entry[entry] = (mark_valid_i && answer_entry[entry]) ||
        (reply_alloc_i && reply_park_i && adoptable[entry]);
  end

  assign line_has_entry = |answer_entry;

  // An entry sent with another kind counts a mark only once one has joined
  // it. Its answer leaves the L1 a copy, so the entry then goes out again as
  // a RecallInvalidate and keeps the mark's count. An L1 eviction that
  // crossed the entry has taken that copy, and its answer settles the mark.
  logic [RecallEntries-1:0] again;

  for (genvar entry = 0; entry < RecallEntries; entry++) begin : g_again
    assign again[entry] = sent_q[entry] && probe_q[entry] && !crossed_q[entry] &&
        kind_q[entry] != RecallInvalidate;
  end

  // Owner-reply places
  logic [$clog2(ReplyEntries+1)-1:0] slot_count;
  logic [$clog2(ReplyEntries+1)-1:0] normal_count;
  logic reply_out;

  always_comb begin
    slot_count   = '0;
    normal_count = '0;
    for (int slot = 0; slot < ReplyEntries; slot++) begin
      slot_count = slot_count + $bits(slot_count)'(slot_valid_q[slot]);
      if (slot_valid_q[slot] && !slot_reserved_q[slot]) begin
        normal_count = normal_count + $bits(normal_count)'(1);
      end
    end
  end

  assign reply_tail_o = slot_tail_q;

  // The room promised covers the normal places only, and counts every
  // command on its way as taking one. A reply that finds them full can only
  // be escalated, so it takes a reserved place. Either reserved place serves
  // either parity: a reply keeps its place until it leaves in command
  // order, so a second escalated reply of one parity can come while the
  // first still waits, and the snoop unit shares its spare entries the same way.
  logic [$clog2(ReplyEntries+1)-1:0] normal_free;
  logic slot_next;
  logic take_reserved;

  assign normal_free = $bits(normal_free)'(NormalEntries) - normal_count;
  assign slot_next = !slot_valid_q[slot_tail_q];
  assign take_reserved = normal_free == '0;
  assign reply_room_o = 32'(normal_free) > 32'(reply_coming_i[0]) + 32'(reply_coming_i[1]);
  assign snoop_data_valid_o = slot_valid_q[slot_head_q] && slot_ready_q[slot_head_q];
  assign snoop_data_o = '{
          line: slot_line_q[slot_head_q],
          dirty: slot_dirty_q[slot_head_q],
          data: slot_data_q[slot_head_q]
      };
  assign reply_out = snoop_data_valid_o && snoop_data_ready_i;

  // One recall of a line is out at a time, so an answer names its recall
  function automatic logic outstanding(line_addr_t line);
    logic result;
    result = 1'b0;
    for (int entry = 0; entry < RecallEntries; entry++) begin
      if (valid_q[entry] && sent_q[entry] && line_q[entry] == line) result = 1'b1;
    end
    for (int slot = 0; slot < ReplyEntries; slot++) begin
      if (slot_valid_q[slot] && slot_park_q[slot] && slot_sent_q[slot] && slot_line_q[slot] == line) begin
        result = 1'b1;
      end
    end
    return result;
  endfunction

  // While a recall of the line is out, an L1 eviction cancels nothing. The
  // answer then finds the line as the eviction left it, and the recalls
  // queued behind it go out later and come back as ReleaseAck.
  logic line_out;

  assign line_out = (answer_entry & sent_q) != '0 || (line_slot & slot_sent_q) != '0;
  assign cancel_hit_o = (unsent_entry != '0 || unsent_slot != '0) && !line_out;

  // Lines with a response in the pipeline or the queue get no recall
  function automatic logic blocked(line_addr_t line, logic [BlockLines-1:0] valid,
                                   line_addr_t [BlockLines-1:0] lines);
    logic result;
    result = 1'b0;
    for (int source = 0; source < BlockLines; source++) begin
      if (valid[source] && lines[source] == line) result = 1'b1;
    end
    return result;
  endfunction

  // Recall choice: waiting replies first, then the lowest entry. Each
  // candidate checks its own line, so the choice waits for no compare of
  // the chosen line, and one settled in this cycle holds the send back.
  logic [RecallEntries-1:0] entry_ready;
  logic [ ReplyEntries-1:0] slot_ready;

  // In a process, so that simulation also follows the registers that
  // outstanding() reads
  always_comb begin
    for (int entry = 0; entry < RecallEntries; entry++) begin
      entry_ready[entry] = valid_q[entry] && !sent_q[entry] && !outstanding(line_q[entry]) &&
          !blocked(line_q[entry], block_valid_i, block_line_i);
    end
    for (int slot = 0; slot < ReplyEntries; slot++) begin
      slot_ready[slot] = slot_valid_q[slot] && slot_park_q[slot] && !slot_sent_q[slot] &&
          !slot_piggy_q[slot] && slot_first[slot] && !outstanding(slot_line_q[slot]) &&
          !blocked(slot_line_q[slot], block_valid_i, block_line_i);
    end
  end

  logic send_any;
  logic send_is_slot;
  logic send_settled;
  slot_t send_slot;
  entry_index_t send_entry;
  core_recall_t send_recall;

  always_comb begin
    send_any = 1'b0;
    send_is_slot = 1'b0;
    send_settled = 1'b0;
    send_slot = '0;
    send_entry = '0;
    send_recall = '{kind: RecallInvalidate, line: '0};
    for (int entry = RecallEntries - 1; entry >= 0; entry--) begin
      if (entry_ready[entry]) begin
        send_any = 1'b1;
        send_entry = entry_index_t'(entry);
        send_settled = answer_entry[entry];
        send_recall = '{kind: kind_q[entry], line: line_q[entry]};
      end
    end
    for (int slot = ReplyEntries - 1; slot >= 0; slot--) begin
      if (slot_ready[slot]) begin
        send_any = 1'b1;
        send_is_slot = 1'b1;
        send_settled = line_slot[slot];
        send_slot = slot_t'(slot);
        send_recall = '{kind: slot_kind_q[slot], line: slot_line_q[slot]};
      end
    end
  end

  logic rcl_valid_q;
  core_recall_t rcl_q;
  logic send_load;
  logic send_open;

  // A recall settled in this cycle is not sent. The recall register loads
  // whenever it is free, so only its valid waits for the late settle.
  assign send_open = !rcl_valid_q || rcl_ready_i;
  assign send_load = send_open && send_any && !((answer_valid_i || unmark_valid_i) && send_settled);
  assign send_lost_o = rcl_valid_q && rcl_ready_i && rcl_q.kind == RecallInvalidate;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rcl_valid_q <= 1'b0;
    end else if (!rcl_valid_q || rcl_ready_i) begin
      rcl_valid_q <= send_load;
    end
  end

  always_ff @(posedge clk_i) begin
    if (send_open) rcl_q <= send_recall;
  end

  assign rcl_valid_o = rcl_valid_q;
  assign rcl_o = rcl_q;

  // Entries
  logic entry_alloc;

  assign entry_alloc = free_any && ((mark_valid_i && !line_has_entry) || recall_valid_i || found_valid_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q   <= '0;
      sent_q    <= '0;
      probe_q   <= '0;
      epoch_q   <= '0;
      crossed_q <= '0;
    end else begin
      if (send_load && !send_is_slot) sent_q[send_entry] <= 1'b1;
      // An L1 eviction that crosses a sent recall
      if (cross_i) crossed_q <= crossed_q | (answer_entry & sent_q);
      for (int entry = 0; entry < RecallEntries; entry++) begin
        if (answer_valid_i && answer_sent_entry[entry] && again[entry]) begin
          sent_q[entry] <= 1'b0;
        end else if ((answer_valid_i && answer_sent_entry[entry]) ||
                     (unmark_valid_i && !sent_q[entry] && answer_entry[entry])) begin
          valid_q[entry] <= 1'b0;
        end
        if (join_entry[entry] && !probe_q[entry]) begin
          probe_q[entry] <= 1'b1;
          epoch_q[entry] <= up_epoch;
        end
      end
      if (entry_alloc) begin
        valid_q[free_index] <= 1'b1;
        sent_q[free_index] <= 1'b0;
        crossed_q[free_index] <= 1'b0;
        probe_q[free_index] <= !recall_valid_i;
        epoch_q[free_index] <= found_valid_i ? found_epoch_i : up_epoch;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int entry = 0; entry < RecallEntries; entry++) begin
      if ((join_entry[entry] && !sent_q[entry]) ||
          (answer_valid_i && answer_sent_entry[entry] && again[entry])) begin
        kind_q[entry] <= RecallInvalidate;
      end
    end
    if (entry_alloc) begin
      if (recall_valid_i) begin
        line_q[free_index] <= recall_line_i;
        way_q[free_index]  <= recall_way_i;
        kind_q[free_index] <= recall_kind_i;
      end else if (found_valid_i) begin
        line_q[free_index] <= found_line_i;
        way_q[free_index]  <= found_way_i;
        kind_q[free_index] <= RecallInvalidate;
      end else begin
        line_q[free_index] <= mark_line_i;
        way_q[free_index]  <= mark_way_i;
        kind_q[free_index] <= RecallInvalidate;
      end
    end
  end

  // Matches for the next compare stage. Each source of a new entry's line is
  // compared on its own, so the late choice of the source only picks a bit.
  set_t next_set;
  logic alloc_line_match;
  logic alloc_set_match;

  assign next_set = next_line_i[SetWidth-1:0];

  always_comb begin
    if (recall_valid_i) begin
      alloc_line_match = recall_line_i == next_line_i;
      alloc_set_match  = recall_line_i[SetWidth-1:0] == next_set;
    end else if (found_valid_i) begin
      alloc_line_match = found_line_i == next_line_i;
      alloc_set_match  = found_line_i[SetWidth-1:0] == next_set;
    end else begin
      alloc_line_match = mark_line_i == next_line_i;
      alloc_set_match  = mark_line_i[SetWidth-1:0] == next_set;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_line_match_q <= '0;
      entry_set_match_q  <= '0;
      slot_line_match_q  <= '0;
      slot_set_match_q   <= '0;
    end else begin
      for (int entry = 0; entry < RecallEntries; entry++) begin
        if (entry_alloc && free_index == entry_index_t'(entry)) begin
          entry_line_match_q[entry] <= alloc_line_match;
          entry_set_match_q[entry]  <= alloc_set_match;
        end else begin
          entry_line_match_q[entry] <= line_q[entry] == next_line_i;
          entry_set_match_q[entry]  <= line_q[entry][SetWidth-1:0] == next_set;
        end
      end
      for (int slot = 0; slot < ReplyEntries; slot++) begin
        if (reply_alloc_i && slot_tail_q == slot_t'(slot)) begin
          slot_line_match_q[slot] <= reply_line_i == next_line_i;
          slot_set_match_q[slot]  <= reply_line_i[SetWidth-1:0] == next_set;
        end else begin
          slot_line_match_q[slot] <= slot_line_q[slot] == next_line_i;
          slot_set_match_q[slot]  <= slot_line_q[slot][SetWidth-1:0] == next_set;
        end
      end
    end
  end

  // Reply slots
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      slot_valid_q <= '0;
      slot_inval_q <= '0;
      slot_park_q <= '0;
      slot_piggy_q <= '0;
      slot_sent_q <= '0;
      slot_ready_q <= '0;
      slot_head_q <= '0;
      slot_tail_q <= '0;
      slot_reserved_q <= '0;
      slot_counted_q <= '0;
      slot_epoch_q <= '0;
      slot_wait_q <= '0;
    end else begin
      if (send_load && send_is_slot) slot_sent_q[send_slot] <= 1'b1;
      if (answer_valid_i) begin
        for (int slot = 0; slot < ReplyEntries; slot++) begin
          if (answer_slot[slot]) slot_park_q[slot] <= 1'b0;
          if (answer_candidate[slot] && !answer_slot[slot]) slot_piggy_q[slot] <= 1'b0;
          slot_wait_q[slot] <= slot_wait_q[slot] & ~answer_slot;
        end
      end
      if (reply_fill_valid_i) slot_ready_q[reply_fill_slot_i] <= 1'b1;
      if (reply_out) begin
        slot_valid_q[slot_head_q] <= 1'b0;
        slot_ready_q[slot_head_q] <= 1'b0;
        slot_head_q <= (slot_head_q == slot_t'(ReplyEntries - 1)) ? '0 : slot_head_q + 1'b1;
      end
      // A sharer invalidation of a line whose reply waits is applied when the reply leaves
      if (slot_invalidate_i) begin
        for (int slot = 0; slot < ReplyEntries; slot++) begin
          if (line_slot[slot]) slot_inval_q[slot] <= 1'b1;
        end
      end
      if (reply_alloc_i) begin
        slot_inval_q[slot_tail_q] <= 1'b0;
        slot_valid_q[slot_tail_q] <= 1'b1;
        slot_park_q[slot_tail_q] <= reply_park_i;
        slot_sent_q[slot_tail_q] <= 1'b0;
        slot_piggy_q[slot_tail_q] <= adoptable != '0;
        slot_ready_q[slot_tail_q] <= 1'b0;
        slot_epoch_q[slot_tail_q] <= epoch_cur;
        slot_reserved_q[slot_tail_q] <= take_reserved;
        slot_counted_q[slot_tail_q] <= reply_park_i && adoptable == '0;
        slot_wait_q[slot_tail_q] <= reply_park_i ? line_slot : '0;
        slot_tail_q <= (slot_tail_q == slot_t'(ReplyEntries - 1)) ? '0 : slot_tail_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (reply_alloc_i) begin
      slot_line_q[slot_tail_q] <= reply_line_i;
      slot_way_q[slot_tail_q] <= reply_way_i;
      slot_dirty_park_q[slot_tail_q] <= reply_dirty_i;
      slot_kind_q[slot_tail_q] <= reply_kind_i;
    end
    if (reply_fill_valid_i) begin
      slot_data_q[reply_fill_slot_i]  <= reply_fill_data_i;
      slot_dirty_q[reply_fill_slot_i] <= reply_fill_dirty_i;
    end
  end

  // Epoch counts
  logic count_up;
  logic count_down;
  logic down_epoch;

  assign count_up = (mark_valid_i && (answer_entry & probe_q) == '0) ||
      (reply_alloc_i && reply_park_i && (adoptable & probe_q) == '0);
  always_comb begin
    count_down = 1'b0;
    down_epoch = unmark_epoch_i;
    if (unmark_valid_i) begin
      count_down = 1'b1;
      for (int entry = 0; entry < RecallEntries; entry++) begin
        if (answer_entry[entry] && !sent_q[entry] && probe_q[entry]) down_epoch = epoch_q[entry];
      end
    end else if (answer_valid_i) begin
      for (int entry = 0; entry < RecallEntries; entry++) begin
        if (answer_sent_entry[entry] && probe_q[entry] && !again[entry]) begin
          count_down = 1'b1;
          down_epoch = epoch_q[entry];
        end
      end
      for (int slot = 0; slot < ReplyEntries; slot++) begin
        if (answer_slot[slot] && slot_counted_q[slot]) begin
          count_down = 1'b1;
          down_epoch = slot_epoch_q[slot];
        end
      end
    end
  end

  // Fill barrier

  lnc_l2_barrier #(
      .Cfg(Cfg)
  ) u_barrier (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .up_valid_i  (count_up),
      .up_epoch_i  (up_epoch),
      .down_valid_i(count_down),
      .down_epoch_i(down_epoch),
      .probe_seen_i(probe_seen_i),
      .fill_check_i(fill_check_i),
      .fill_taken_i(fill_taken_i),
      .epoch_o     (epoch_cur),
      .fill_clear_o(fill_clear_o)
  );

  // Sets that hold a mark with no entry
  logic owed;

  lnc_l2_scan #(
      .Cfg(Cfg)
  ) u_scan (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .owe_valid_i (mark_valid_i && !line_has_entry && !free_any),
      .owe_set_i   (mark_line_i[SetWidth-1:0]),
      .room_i      (free_any),
      .scan_valid_o(scan_valid_o),
      .scan_set_o  (scan_set_o),
      .scan_take_i (scan_take_i),
      .done_valid_i(scan_done_valid_i),
      .done_set_i  (scan_done_set_i),
      .keep_i      (scan_keep_i),
      .owed_o      (owed)
  );

  assign idle_o = valid_q == '0 && slot_valid_q == '0 && !owed && !rcl_valid_q;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (RecallEntries >= 2 && (1 << EntryWidth) == RecallEntries)
    else $fatal(1, "lnc_l2_recall: recall entries must be a power of two, at least two");
    assert (ReplyEntries > ReservedEntries && (1 << SlotWidth) >= ReplyEntries)
    else $fatal(1, "lnc_l2_recall: reply entries must leave a normal place beside the reserved");
  end

  // The early matches stand for the compares of the compare stage
  for (genvar entry = 0; entry < RecallEntries; entry++) begin : g_entry_match_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     valid_q[entry] |-> entry_line_match_q[entry] == (line_q[entry] == query_line_i) &&
                     entry_set_match_q[entry] == (line_q[entry][SetWidth-1:0] == query_set_i))
    else $error("lnc_l2_recall: early match of entry %0d differs from its compare", entry);
  end

  for (genvar slot = 0; slot < ReplyEntries; slot++) begin : g_slot_match_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     slot_valid_q[slot] |-> slot_line_match_q[slot] == (slot_line_q[slot] == query_line_i) &&
                     slot_set_match_q[slot] == (slot_line_q[slot][SetWidth-1:0] == query_set_i))
    else $error("lnc_l2_recall: early match of reply slot %0d differs from its compare", slot);
  end

  // Handshakes held until taken
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rcl_valid_o && !rcl_ready_i |=> rcl_valid_o && $stable(
      rcl_o
  ))
  else $error("lnc_l2_recall: recall dropped or changed before it was taken");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   snoop_data_valid_o && !snoop_data_ready_i |=> snoop_data_valid_o &&
                   $stable(
      snoop_data_o
  ))
  else $error("lnc_l2_recall: snoop data dropped or changed before it was taken");

  // A mark joins the entries of its line, so none of them may leave with
  // the answer in the same cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mark_valid_i && answer_valid_i |-> answer_sent_entry == '0)
  else $error("lnc_l2_recall: mark of line %h joins an entry that its answer frees", mark_line_i);

  // One allocation per cycle, and only into room
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(
      {mark_valid_i, recall_valid_i, found_valid_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (recall_valid_i || found_valid_i) |-> free_any)
  else $error("lnc_l2_recall: recall entry allocated with none free");
  assert property (@(posedge clk_i) disable iff (!rst_ni) reply_alloc_i |-> slot_next)
  else $error("lnc_l2_recall: owner reply with no slot");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reply_fill_valid_i |-> slot_valid_q[reply_fill_slot_i] &&
                   !slot_ready_q[reply_fill_slot_i])
  else $error("lnc_l2_recall: data for reply slot %0d that does not wait", reply_fill_slot_i);

  // Answers only for recalls sent, and counts never wrap
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   answer_valid_i |-> answer_hit_o && answer_sent_o)
  else $error("lnc_l2_recall: recall answer for line %h that was not recalled", query_line_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni) answer_valid_i |-> $onehot0(answer_slot))
  else
    $error(
        "lnc_l2_recall: answer for line %h settles reply slots %b but carries data for one",
        query_line_i,
        answer_slot
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(slot_count) <= ReplyEntries);

  // Replies of one line in command order: none passes a parked one, and a
  // parked reply waits only behind older parked replies of its line
  function automatic logic parked_line(line_addr_t line);
    logic result;
    result = 1'b0;
    for (int slot = 0; slot < ReplyEntries; slot++) begin
      if (slot_valid_q[slot] && slot_park_q[slot] && slot_line_q[slot] == line) result = 1'b1;
    end
    return result;
  endfunction

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reply_alloc_i && !reply_park_i |-> !parked_line(
      reply_line_i
  ))
  else
    $error("lnc_l2_recall: owner reply of line %h passes a parked reply", $sampled(reply_line_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   reply_alloc_i && reply_park_i |-> query_line_i == reply_line_i);

  for (genvar slot = 0; slot < ReplyEntries; slot++) begin : g_wait_checks
    for (genvar older = 0; older < ReplyEntries; older++) begin : g_older
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       slot_valid_q[slot] && slot_wait_q[slot][older] |->
                       slot_valid_q[older] && slot_park_q[older] &&
                       slot_line_q[older] == slot_line_q[slot])
      else
        $error("lnc_l2_recall: reply slot %0d waits behind slot %0d of another line", slot, older);
    end
  end
`endif

endmodule
