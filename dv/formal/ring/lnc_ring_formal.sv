// Ring proof harness: the master and every stop of one configuration in a loop
module lnc_ring_formal #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::FormalCfg
) (
`ifdef BLOCK_BOUND
    // A block arrives at a stop's agent
    input logic                [        lnc_pkg::num_stops(Cfg)-1:0] block_arrive_i,
`endif
    input logic                                                      clk_i,
    input logic                                                      rst_ni,
    input lnc_pkg::stop_cmd_t  [        lnc_pkg::num_stops(Cfg)-1:0] cmd_i,
    input lnc_pkg::line_data_t [        lnc_pkg::num_stops(Cfg)-1:0] insert_data_i,
    input logic                [        lnc_pkg::num_stops(Cfg)-1:0] take_i,
    input logic                [        lnc_pkg::num_stops(Cfg)-1:0] bypass_i,
    // Picks the insert that the message scoreboard follows
    input logic                                                      watch_i,
    input logic                [$clog2(lnc_pkg::num_stops(Cfg))-1:0] watch_stop_i
);

  import lnc_pkg::*;

  localparam int unsigned Stops = num_stops(Cfg);
  localparam int unsigned Loop = ring_stages(Cfg);
  localparam int unsigned Padding = Loop - 2 * Stops;
  localparam int unsigned PositionWidth = $clog2(Loop);
  localparam int unsigned EdgeLimit = 2 * Loop + 1;
  localparam int unsigned EdgeWidth = $clog2(EdgeLimit + 1);
  localparam int unsigned RestCycles = 2 * Loop;
  localparam int unsigned RestWidth = $clog2(RestCycles + 1);

  typedef logic [PositionWidth-1:0] position_t;
  typedef logic [EdgeWidth-1:0] edge_count_t;

  // Each helper reads only some header fields
  // verilator lint_off UNUSEDSIGNAL

  // Ring position of a stop's first stage, after the master's stages
  function automatic position_t first_stage(int unsigned position);
    return position_t'(Padding + 2 * position);
  endfunction

  function automatic logic is_home(stop_id_t id);
    return id >= stop_id_t'(HomeStopBase) && id < stop_id_t'(IoStopId);
  endfunction

  function automatic logic is_block_msg(msg_e msg);
    return msg inside {MsgDataReply, MsgWriteBack, MsgDmaWrite};
  endfunction

  // Slot a message rides, by opcode and line parity
  function automatic logic fits_slot(slot_hdr_t message, slot_kind_e kind);
    if (message.msg > MsgDmaWrite) return 1'b0;
    if (is_block_msg(message.msg)) return kind == SlotBlock;
    return kind == (line_parity(message.line) ? SlotProbeOdd : SlotProbeEven);
  endfunction

  function automatic slot_hdr_t message_of(slot_hdr_t hdr);
    slot_hdr_t message;
    message                 = '0;
    message.msg             = hdr.msg;
    message.line            = hdr.line;
    message.source          = hdr.source;
    message.tag             = hdr.tag;
    message.escalated       = hdr.escalated;
    message.dest            = hdr.dest;
    message.update_home     = hdr.update_home;
    message.dirty           = hdr.dirty;
    message.keep_shared     = hdr.keep_shared;
    message.exclusive       = hdr.exclusive;
    message.requester_taken = hdr.requester_taken;
    message.home_taken      = hdr.home_taken;
    message.error           = hdr.error;
    message.byte_mask       = hdr.byte_mask;
    return message;
  endfunction

  // Message fields less the two delivery bits that a take sets
  function automatic slot_hdr_t message_core(slot_hdr_t hdr);
    slot_hdr_t message;
    message                 = message_of(hdr);
    message.requester_taken = 1'b0;
    message.home_taken      = 1'b0;
    return message;
  endfunction

  // Fields that belong to the slot rather than to its message
  function automatic slot_hdr_t stamps_of(slot_hdr_t hdr);
    slot_hdr_t stamps;
    stamps                = '0;
    stamps.kind           = hdr.kind;
    stamps.frame          = hdr.frame;
    stamps.ring_ready     = hdr.ring_ready;
    stamps.reserved       = hdr.reserved;
    stamps.reserved_for   = hdr.reserved_for;
    stamps.starving       = hdr.starving;
    stamps.block_starving = hdr.block_starving;
    return stamps;
  endfunction

  function automatic stop_mask_t present_stops();
    stop_mask_t mask;
    mask = '0;
    for (int unsigned p = 0; p < Stops; p++) mask[stop_at_position(Cfg, p)] = 1'b1;
    return mask;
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

  // Agent command as the stop must apply it
  function automatic logic insert_allowed(slot_hdr_t hdr, stop_cmd_t cmd, stop_id_t id);
    return cmd.insert && (!hdr.valid || (hdr.kind == SlotBlock && cmd.remove)) &&
        fits_slot(cmd.insert_hdr, hdr.kind) && !(hdr.reserved && hdr.reserved_for != id);
  endfunction

  function automatic logic take_allowed(slot_hdr_t hdr, stop_cmd_t cmd, logic take);
    return take && hdr.kind == SlotBlock && hdr.valid && !cmd.remove;
  endfunction

  // A stop rests its block-starvation bit for two loops after a block insert
  // into its own reservation or while asking
  function automatic logic rest_start(slot_hdr_t hdr, stop_cmd_t cmd, logic active, stop_id_t id);
    return active && insert_allowed(hdr, cmd, id) && hdr.kind == SlotBlock &&
        ((hdr.reserved && hdr.reserved_for == id) || cmd.block_starving);
  endfunction

  // A stop in bypass removes a DataReply for itself, or marks it when the
  // home has yet to take its copy
  function automatic logic bypass_reply(slot_hdr_t hdr, logic bypassed, stop_id_t id);
    return bypassed && hdr.ring_ready && hdr_parity_ok(hdr) && hdr.valid && hdr.kind == SlotBlock &&
        hdr.msg == MsgDataReply && hdr.dest == id;
  endfunction

  function automatic logic bypass_drop(slot_hdr_t hdr, logic bypassed, stop_id_t id);
    return bypass_reply(hdr, bypassed, id) && (!hdr.update_home || hdr.home_taken);
  endfunction

  function automatic slot_hdr_t stop_next(slot_hdr_t hdr, stop_cmd_t cmd, logic take,
                                          logic bypassed, logic active, logic resting,
                                          stop_id_t id);
    slot_hdr_t next;
    next = hdr;
    if (bypass_reply(hdr, bypassed, id)) begin
      if (bypass_drop(hdr, bypassed, id)) next.valid = 1'b0;
      else next.requester_taken = 1'b1;
    end
    if (!bypassed && cmd.starving) next.starving[id] = 1'b1;
    if (!bypassed && cmd.block_starving && !resting) next.block_starving[id] = 1'b1;
    if (active) begin
      if (take_allowed(hdr, cmd, take)) begin
        if (is_home(id)) next.home_taken = 1'b1;
        else next.requester_taken = 1'b1;
      end
      if (cmd.resp_write && is_probe_kind(hdr.kind)) next.resp = cmd.resp;
      if (cmd.remove) next.valid = 1'b0;
      if (insert_allowed(hdr, cmd, id)) begin
        next.msg             = cmd.insert_hdr.msg;
        next.line            = cmd.insert_hdr.line;
        next.source          = cmd.insert_hdr.source;
        next.tag             = cmd.insert_hdr.tag;
        next.escalated       = cmd.insert_hdr.escalated;
        next.dest            = cmd.insert_hdr.dest;
        next.update_home     = cmd.insert_hdr.update_home;
        next.dirty           = cmd.insert_hdr.dirty;
        next.keep_shared     = cmd.insert_hdr.keep_shared;
        next.exclusive       = cmd.insert_hdr.exclusive;
        next.requester_taken = cmd.insert_hdr.requester_taken;
        next.home_taken      = cmd.insert_hdr.home_taken;
        next.error           = cmd.insert_hdr.error;
        next.byte_mask       = cmd.insert_hdr.byte_mask;
        next.valid           = 1'b1;
      end
    end
    next.parity = 1'b0;
    return next;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Ring
  slot_t                    master_in;
  slot_t                    master_out;
  slot_t        [Stops-1:0] stop_in;
  slot_t        [Stops-1:0] stop_out;
  stop_view_t   [Stops-1:0] view;
  logic                     ring_ready;
  logic                     grant_valid;
  stop_id_t                 grant_stop;
  // The payload and the events are outside these properties
  // verilator lint_off UNUSEDSIGNAL
  line_data_t   [Stops-1:0] view_data;
  ring_events_t             events;
  stop_events_t [Stops-1:0] stop_events;
  // verilator lint_on UNUSEDSIGNAL

  assign master_in = stop_out[Stops-1];

  lnc_ring_master #(
      .Cfg(Cfg)
  ) u_master (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .slot_i       (master_in),
      .slot_o       (master_out),
      .ring_ready_o (ring_ready),
      .grant_valid_o(grant_valid),
      .grant_stop_o (grant_stop),
      .events_o     (events)
  );

  for (genvar p = 0; p < Stops; p++) begin : g_stop
    if (p == 0) begin : g_first
      assign stop_in[p] = master_out;
    end else begin : g_next
      assign stop_in[p] = stop_out[p-1];
    end

    lnc_ring_stop #(
        .Cfg   (Cfg),
        .StopId(stop_at_position(Cfg, p))
    ) u_stop (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .slot_i       (stop_in[p]),
        .slot_o       (stop_out[p]),
        .bypass_i     (bypass_i[p]),
        .view_o       (view[p]),
        .view_data_o  (view_data[p]),
        .cmd_i        (cmd_i[p]),
`ifdef BLOCK_BOUND
        .insert_data_i('0),
`else
        .insert_data_i(insert_data_i[p]),
`endif
        .take_i       (take_i[p]),
        .events_o     (stop_events[p])
    );
  end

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

  // Every header in ring order. The master's first stage has no port, so
  // position 0 stays zero and is left out of the checks.
  slot_hdr_t [Loop-1:0] stage;

  assign stage[0] = '0;
  for (genvar j = 1; j < Padding; j++) begin : g_padding
    if (j == Padding - 1) begin : g_out
      assign stage[j] = master_out.hdr;
    end else begin : g_hidden
      assign stage[j] = '0;
    end
  end
  for (genvar p = 0; p < Stops; p++) begin : g_stage
    assign stage[Padding+2*p]   = view[p].hdr;
    assign stage[Padding+2*p+1] = stop_out[p].hdr;
  end

  // Agent's side of each stop
  logic      [Stops-1:0] in_bypass;
  logic      [Stops-1:0] active;
  logic      [Stops-1:0] insert_ok;
  logic      [Stops-1:0] remove_ok;
  logic      [Stops-1:0] take_ok;
  logic      [Stops-1:0] dropped;
  logic      [Stops-1:0] marked;
  logic      [Stops-1:0] reserved_other;
  logic      [Stops-1:0] resting;
  logic      [Stops-1:0] resting_start;
  slot_hdr_t [Stops-1:0] expected_out;

  // The stop registers its bypass input and leaves reset in bypass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) in_bypass <= '1;
    else in_bypass <= bypass_i;
  end

  for (genvar p = 0; p < Stops; p++) begin : g_agent
    localparam stop_id_t Id = stop_at_position(Cfg, p);

    assign active[p] = !in_bypass[p] && view[p].valid;
    assign insert_ok[p] = active[p] && insert_allowed(view[p].hdr, cmd_i[p], Id);
    assign remove_ok[p] = active[p] && cmd_i[p].remove;
    assign take_ok[p] = active[p] && take_allowed(view[p].hdr, cmd_i[p], take_i[p]);
    assign dropped[p] = bypass_drop(view[p].hdr, in_bypass[p], Id);
    assign marked[p] = bypass_reply(view[p].hdr, in_bypass[p], Id) && !dropped[p];
    assign reserved_other[p] = active[p] && view[p].hdr.reserved && view[p].hdr.reserved_for != Id;
    assign resting_start[p] = rest_start(view[p].hdr, cmd_i[p], active[p], Id);
    assign expected_out[p] = stop_next(
        view[p].hdr, cmd_i[p], take_i[p], in_bypass[p], active[p], resting[p], Id
    );
  end

  // Rest of each stop after a block insert
  logic [Stops-1:0][RestWidth-1:0] rest_count;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_count <= '0;
    end else begin
      for (int unsigned p = 0; p < Stops; p++) begin
        if (resting_start[p]) rest_count[p] <= RestWidth'(RestCycles);
        else if (resting[p]) rest_count[p] <= rest_count[p] - 1'b1;
      end
    end
  end

  for (genvar p = 0; p < Stops; p++) begin : g_resting
    assign resting[p] = rest_count[p] != '0;
  end

  // Block grant as the Ring document gives it: a window of block-starvation
  // masks per loop, kept while the holder's bit is in it, otherwise passed
  // round robin by stop id
  localparam stop_mask_t StopsPresent = present_stops();

  position_t  entering;
  logic       master_checking;
  logic       master_decide;
  stop_mask_t block_collected;
  stop_mask_t block_seen;
  logic       block_valid;
  stop_id_t   block_holder;
  stop_mask_t block_priority;
  stop_mask_t block_candidates;
  stop_id_t   block_pick;
  logic       block_keep;

  assign entering = (head == position_t'(Loop - 1)) ? '0 : head + 1'b1;
  assign master_checking = edges >= edge_count_t'(Loop);
  assign master_decide = master_checking && entering == position_t'(Loop - 1);
  assign block_collected = master_checking ? (master_in.hdr.block_starving & StopsPresent) : '0;
  assign block_keep = block_valid && block_seen[block_holder];

  // A block slot that enters holding a block of the holder is not reserved
  logic block_used;

  assign block_used = master_checking && master_in.hdr.valid && hdr_parity_ok(
      master_in.hdr
  ) && master_in.hdr.source == block_holder;

  // A block slot that enters still reserved for the holder with another
  // stop's block came round untaken, and the next block slot is reserved too
  logic block_round;
  logic block_reserve;
  logic block_owed;

  assign block_round = master_checking && master_in.hdr.valid && hdr_parity_ok(
      master_in.hdr
  ) && master_in.hdr.reserved && master_in.hdr.reserved_for == block_holder && !block_used;
  assign block_reserve = block_valid && entering % 3 == 2 &&
      (entering == position_t'(2) || block_owed) && !block_used;
  assign block_candidates = ((block_seen & block_priority) != '0) ?
      (block_seen & block_priority) : block_seen;

  always_comb begin
    block_pick = '0;
    for (int i = NumStopIds - 1; i >= 0; i--) begin
      if (block_candidates[i]) block_pick = stop_id_t'(i);
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_seen     <= '0;
      block_valid    <= 1'b0;
      block_holder   <= '0;
      block_priority <= '1;
      block_owed     <= 1'b0;
    end else begin
      if (entering % 3 == 2) block_owed <= block_reserve && block_round;
      block_seen <= (entering == position_t'(Loop - 1)) ? block_collected :
          (block_seen | block_collected);
      if (master_decide && !block_keep) begin
        block_valid <= block_seen != '0;
        if (block_seen != '0) begin
          block_holder   <= block_pick;
          block_priority <= ~((stop_mask_t'(1) << block_pick << 1) - 1'b1);
        end
      end
    end
  end

  // Reservation each slot should get as it enters the master, delayed to the
  // master's output
  logic     [Padding-1:0] expect_block_reserved;
  stop_id_t [Padding-1:0] expect_block_holder;
  logic     [Padding-1:0] expect_probe_grant;
  stop_id_t [Padding-1:0] expect_probe_holder;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      expect_block_reserved <= '0;
      expect_block_holder   <= '0;
      expect_probe_grant    <= '0;
      expect_probe_holder   <= '0;
    end else begin
      expect_block_reserved[0] <= block_reserve;
      expect_block_holder[0]   <= block_holder;
      expect_probe_grant[0]    <= grant_valid;
      expect_probe_holder[0]   <= grant_stop;
      for (int unsigned i = 1; i < Padding; i++) begin
        expect_block_reserved[i] <= expect_block_reserved[i-1];
        expect_block_holder[i]   <= expect_block_holder[i-1];
        expect_probe_grant[i]    <= expect_probe_grant[i-1];
        expect_probe_holder[i]   <= expect_probe_holder[i-1];
      end
    end
  end

  // Message scoreboard: one watched insert followed around the ring
  logic      watch_live;
  position_t watch_origin;
  position_t watch_position;
  slot_hdr_t watch_message;
  logic      watch_start;
  position_t watch_next;

  assign watch_start = !watch_live && watch_i && int'(watch_stop_i) < Stops &&
      insert_ok[watch_stop_i];
  assign watch_next = (watch_position == position_t'(Loop - 1)) ? '0 : watch_position + 1'b1;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      watch_live     <= 1'b0;
      watch_origin   <= '0;
      watch_position <= '0;
      watch_message  <= '0;
    end else if (watch_start) begin
      watch_live     <= 1'b1;
      watch_origin   <= first_stage(int'(watch_stop_i));
      watch_position <= first_stage(int'(watch_stop_i)) + 1'b1;
      watch_message  <= message_of(cmd_i[watch_stop_i].insert_hdr);
    end else if (watch_live) begin
      watch_position <= watch_next;
      for (int unsigned p = 0; p < Stops; p++) begin
        if (watch_position == first_stage(p)) begin
          if (remove_ok[p] || dropped[p]) watch_live <= 1'b0;
          if (take_ok[p]) begin
            if (is_home(stop_at_position(Cfg, p))) watch_message.home_taken <= 1'b1;
            else watch_message.requester_taken <= 1'b1;
          end
          if (marked[p]) watch_message.requester_taken <= 1'b1;
        end
      end
    end
  end

  slot_hdr_t watch_stage;
  assign watch_stage = stage[watch_position];

  // Values one and two cycles back, for the transfer checks
  slot_hdr_t [Stops-1:0] stop_in_last;
  slot_hdr_t [Stops-1:0] view_last;
  slot_hdr_t [Stops-1:0] expected_last;
  logic      [Stops-1:0] reserved_last;
  logic      [Stops-1:0] kept_last;
  slot_hdr_t [      1:0] master_in_last;

  always_ff @(posedge clk_i) begin
    for (int unsigned p = 0; p < Stops; p++) begin
      stop_in_last[p]  <= stop_in[p].hdr;
      view_last[p]     <= view[p].hdr;
      expected_last[p] <= expected_out[p];
      reserved_last[p] <= reserved_other[p];
      kept_last[p]     <= view[p].hdr.valid && !remove_ok[p];
    end
    master_in_last <= {master_in_last[0], master_in.hdr};
  end

  // Proof set-up: one reset in the first cycle
`ifdef FORMAL
  logic formal_started = 1'b0;

  always_ff @(posedge clk_i) formal_started <= 1'b1;

  always_comb assume (rst_ni == formal_started);
`endif

  // verilog_format: off
  // Hand-wrapped, the formatter breaks these expressions at every call

  // Inserted headers name one of two lines and a defined opcode
  for (genvar p = 0; p < Stops; p++) begin : g_lines
    contract_two_lines :
    assume property (@(posedge clk_i) !rst_ni || !active[p] || !cmd_i[p].insert ||
                     cmd_i[p].insert_hdr.line <= line_addr_t'(1));

    contract_opcode :
    assume property (@(posedge clk_i) !rst_ni || !active[p] || !cmd_i[p].insert ||
                     cmd_i[p].insert_hdr.msg <= MsgDmaWrite);
  end

  // The slot rules that a correct agent keeps. The reservation rule is left
  // out on purpose, so that the stop's own refusal is what the proof checks.
  // FREE_COMMANDS drops the rest as well and checks every refusal.
`ifndef FREE_COMMANDS
  for (genvar p = 0; p < Stops; p++) begin : g_contract
    localparam stop_id_t Id = stop_at_position(Cfg, p);

    contract_valid_view :
    assume property (@(posedge clk_i) !rst_ni || in_bypass[p] || view[p].valid ||
                     !(cmd_i[p].insert || cmd_i[p].remove || cmd_i[p].resp_write || take_i[p]));

    contract_empty_slot :
    assume property (@(posedge clk_i) !rst_ni || !active[p] || !cmd_i[p].insert ||
                     !view[p].hdr.valid || (view[p].hdr.kind == SlotBlock && cmd_i[p].remove));

    contract_slot_kind :
    assume property (@(posedge clk_i) !rst_ni || !active[p] || !cmd_i[p].insert ||
                     fits_slot(cmd_i[p].insert_hdr, view[p].hdr.kind));

    contract_resp_probe :
    assume property (@(posedge clk_i) !rst_ni || !active[p] || !cmd_i[p].resp_write ||
                     is_probe_kind(view[p].hdr.kind));

    contract_take_block :
    assume property (@(posedge clk_i) !rst_ni || !active[p] || !take_i[p] ||
                     take_allowed(view[p].hdr, cmd_i[p], take_i[p]));
  end
`endif

`ifdef BLOCK_BOUND
  // Block grant bound. Every agent keeps its side of the bound in the Ring
  // document: it asks once its block has waited a loop, keeps asking until
  // the block is inserted and never asks without a block, sends the block as
  // its own into the first block slot it may use, and removes every block
  // sent to it. Only nodes go into bypass, and only once drained, and a block
  // for a node is a reply that the stop removes in bypass. The data is left out.
  localparam int unsigned BlockBound = (6 + 5 * (Stops - 1)) * Loop;
  localparam int unsigned AgeWidth = $clog2(BlockBound + 2);

  logic [Stops-1:0]               block_waiting;
  logic [Stops-1:0]               block_asked;
  logic [Stops-1:0][AgeWidth-1:0] block_age;
  logic [Stops-1:0]               block_usable;
  logic [Stops-1:0]               block_insert;

  for (genvar p = 0; p < Stops; p++) begin : g_block_agent
    localparam stop_id_t Id = stop_at_position(Cfg, p);

    assign block_usable[p] = active[p] && view[p].hdr.kind == SlotBlock &&
        (!view[p].hdr.valid || cmd_i[p].remove) &&
        !(view[p].hdr.reserved && view[p].hdr.reserved_for != Id);
    assign block_insert[p] = insert_ok[p] && is_block_msg(cmd_i[p].insert_hdr.msg);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_waiting <= '0;
      block_asked   <= '0;
      block_age     <= '0;
    end else begin
      for (int unsigned p = 0; p < Stops; p++) begin
        if (block_insert[p]) begin
          block_waiting[p] <= 1'b0;
          block_asked[p]   <= 1'b0;
          block_age[p]     <= '0;
        end else if (block_waiting[p]) begin
          if (cmd_i[p].block_starving) block_asked[p] <= 1'b1;
          if (block_age[p] != '1) block_age[p] <= block_age[p] + 1'b1;
        end else if (block_arrive_i[p]) begin
          block_waiting[p] <= 1'b1;
        end
      end
    end
  end

  for (genvar p = 0; p < Stops; p++) begin : g_block_contract
    localparam stop_id_t Id = stop_at_position(Cfg, p);

    bound_bypass_node :
    assume property (@(posedge clk_i) !rst_ni || Id < stop_id_t'(Cfg.num_nodes) || !bypass_i[p]);

    bound_bypass_drained :
    assume property (@(posedge clk_i) !rst_ni || !bypass_i[p] ||
                     (!block_waiting[p] && !block_arrive_i[p]));

    bound_node_reply :
    assume property (@(posedge clk_i) !rst_ni || !active[p] || !cmd_i[p].insert ||
                     !is_block_msg(cmd_i[p].insert_hdr.msg) ||
                     cmd_i[p].insert_hdr.dest >= stop_id_t'(Cfg.num_nodes) ||
                     (cmd_i[p].insert_hdr.msg == MsgDataReply &&
                      (!cmd_i[p].insert_hdr.update_home || cmd_i[p].insert_hdr.home_taken)));

    bound_ask :
    assume property (@(posedge clk_i) !rst_ni ||
                     (cmd_i[p].block_starving ? block_waiting[p] :
                        !(block_waiting[p] &&
                          (block_asked[p] || block_age[p] >= AgeWidth'(Loop)))));

    bound_insert_own :
    assume property (@(posedge clk_i) !rst_ni || !active[p] || !cmd_i[p].insert ||
                     !is_block_msg(cmd_i[p].insert_hdr.msg) ||
                     (block_waiting[p] && cmd_i[p].insert_hdr.source == Id &&
                      StopsPresent[cmd_i[p].insert_hdr.dest]));

    bound_insert_first :
    assume property (@(posedge clk_i) !rst_ni || !block_waiting[p] || !block_usable[p] ||
                     (cmd_i[p].insert && is_block_msg(cmd_i[p].insert_hdr.msg)));

    bound_remove :
    assume property (@(posedge clk_i) !rst_ni || !active[p] ||
                     !(view[p].hdr.kind == SlotBlock && view[p].hdr.valid &&
                       view[p].hdr.dest == Id) || cmd_i[p].remove);

    block_bound :
    assert property (@(posedge clk_i) !rst_ni || !block_waiting[p] ||
                     block_age[p] <= AgeWidth'(BlockBound));
  end

  // The block_reach task expects this to fail. A waiting block of the last
  // stop that goes into a block slot reserved for that stop has been through
  // the grant, so the contract leaves the bound something to check. The
  // simulation counts such inserts itself.
`ifdef FORMAL
  block_granted_reach :
  assert property (@(posedge clk_i) !rst_ni ||
                   !(block_insert[Stops-1] && view[Stops-1].hdr.reserved));
`endif

  // Helper state of the bound proof. The tenure counts the cycles since the
  // block grant last changed. Each stop counts the cycles since its last rest
  // began, and keeps a release clock that a new rest does not restart while
  // the stop holds the grant without a block that asked from before the grant
  // began, because the first rest of such a holding passes the grant on.
  localparam int unsigned ClockWidth = 6;
  localparam int unsigned ClockLimit = (1 << ClockWidth) - 1;
  localparam int unsigned TenureMax = 50;
  localparam int unsigned OthersMax = Stops - 1;
  localparam int unsigned AskedAge = (Loop > RestCycles - 1) ? Loop : RestCycles - 1;
  localparam int unsigned BlockFrameSlot = 2;

  typedef logic [ClockWidth-1:0] clock_t;

  clock_t               tenure;
  clock_t [Stops-1:0]   since_rest;
  clock_t [Stops-1:0]   release_clock;
  logic   [Stops-1:0]   holding;
  logic   [Stops-1:0]   served_phase;
  logic   [Stops-1:0]   asked_phase;
  logic                 grant_change;
  logic   [Stops-1:0]   becomes_holder;
  int unsigned          window_fill;
  position_t            slot_stage;
  slot_hdr_t            slot_hdr;
  slot_hdr_t [Loop-1:0] ring;

  // Headers in ring order with the master's first stage
  assign ring[0] = u_master.hdr_q[0];
  for (genvar j = 1; j < Loop; j++) begin : g_ring
    assign ring[j] = stage[j];
  end

  function automatic int unsigned position_of(stop_id_t id);
    position_of = Stops;
    for (int unsigned p = 0; p < Stops; p++) begin
      if (stop_at_position(Cfg, p) == id) position_of = p;
    end
  endfunction

  // Stages from a to b along the ring, a whole loop when they are equal
  function automatic int unsigned ahead(int unsigned from, int unsigned to);
    return (to > from) ? to - from : to + Loop - from;
  endfunction

  // Stops that the arbiter would pick before stop id
  function automatic int unsigned ranked_before(stop_mask_t priority_mask, stop_id_t id);
    ranked_before = 0;
    for (int unsigned q = 0; q < Stops; q++) begin
      stop_id_t other;
      other = stop_at_position(Cfg, q);
      if (other != id && ((priority_mask[other] && !priority_mask[id]) ||
                          (priority_mask[other] == priority_mask[id] && other < id)))
        ranked_before++;
    end
  endfunction

  assign grant_change = master_decide && !block_keep;
  assign window_fill = int'((head == position_t'(Loop - 1)) ? '0 : head + 1'b1) + 1;
  assign slot_stage = (head >= position_t'(BlockFrameSlot)) ? head - position_t'(BlockFrameSlot) :
      head + position_t'(Loop - BlockFrameSlot);
  assign slot_hdr = ring[slot_stage];

  for (genvar p = 0; p < Stops; p++) begin : g_holding
    localparam stop_id_t Id = stop_at_position(Cfg, p);
    localparam int unsigned View = Padding + 2 * p;

    assign holding[p] = block_valid && block_holder == Id;
    assign becomes_holder[p] = grant_change && block_seen != '0 && block_pick == Id;
    // The block waited from before the frame-0 block slot was last stamped.
    // A block of the holder that reaches the master in that slot left the
    // holder at most 11 - View cycles before, and the waiting block came
    // after it, so a longer wait rules it out and the slot is reserved.
    assign served_phase[p] = holding[p] && block_waiting[p] &&
        int'(block_age[p]) + View > int'(tenure) + 7;
    assign asked_phase[p] = served_phase[p] && block_asked[p];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tenure        <= '0;
      since_rest    <= '1;
      release_clock <= '1;
    end else begin
      if (grant_change) tenure <= '0;
      else if (tenure != '1) tenure <= tenure + 1'b1;
      for (int unsigned p = 0; p < Stops; p++) begin
        if (resting_start[p]) since_rest[p] <= '0;
        else if (since_rest[p] != '1) since_rest[p] <= since_rest[p] + 1'b1;
        if (resting_start[p] && !(holding[p] && !asked_phase[p] && !becomes_holder[p]))
          release_clock[p] <= '0;
        else if (becomes_holder[p] && !holding[p])
          release_clock[p] <= (since_rest[p] != '1) ? since_rest[p] + 1'b1 : since_rest[p];
        else if (release_clock[p] != '1) release_clock[p] <= release_clock[p] + 1'b1;
      end
    end
  end

  // Grant state
  bound_tenure_phase :
  assert property (@(posedge clk_i) !rst_ni || tenure == clock_t'(ClockLimit) ||
                   int'(head) == (Loop - 1 + int'(tenure)) % Loop);

  bound_tenure_start :
  assert property (@(posedge clk_i) !rst_ni || edges >= edge_count_t'(2 * Loop) ||
                   (int'(tenure) == int'(edges) && !block_valid));

  bound_priority_shape :
  assert property (@(posedge clk_i) !rst_ni || !block_valid ||
                   block_priority == ~((stop_mask_t'(1) << block_holder << 1) - 1'b1));

  bound_seen_present :
  assert property (@(posedge clk_i) !rst_ni || (block_seen & ~StopsPresent) == '0);

  bound_holder_present :
  assert property (@(posedge clk_i) !rst_ni || !block_valid || StopsPresent[block_holder]);

  // Blocks in flight lie between their sender and their destination
  for (genvar j = 1; j < Loop; j++) begin : g_block_path
    bound_block_path :
    assert property (@(posedge clk_i) !rst_ni || !(ring[j].valid && ring[j].kind == SlotBlock) ||
                     (position_of(ring[j].source) < Stops && position_of(ring[j].dest) < Stops &&
                      ahead(first_stage(position_of(ring[j].source)), j) <=
                      ahead(first_stage(position_of(ring[j].source)),
                            first_stage(position_of(ring[j].dest)))));
  end

  for (genvar p = 0; p < Stops; p++) begin : g_bound_helpers
    localparam stop_id_t Id = stop_at_position(Cfg, p);
    localparam int unsigned View = Padding + 2 * p;
    localparam int unsigned SeenAge = AskedAge + Loop - View;
    localparam int unsigned BaseAge = SeenAge + Loop + (TenureMax + 1) * (OthersMax - 1);

    // Waiting, asking and resting
    bound_bypass_idle :
    assert property (@(posedge clk_i) !rst_ni || !in_bypass[p] || !block_waiting[p]);

    bound_idle :
    assert property (@(posedge clk_i) !rst_ni || block_waiting[p] ||
                     (block_age[p] == '0 && !block_asked[p]));

    bound_asked :
    assert property (@(posedge clk_i) !rst_ni || !block_asked[p] ||
                     (block_waiting[p] && block_age[p] != '0));

    bound_age_after_reset :
    assert property (@(posedge clk_i) !rst_ni || !block_waiting[p] ||
                     edges == edge_count_t'(EdgeLimit) || int'(block_age[p]) < int'(edges));

    bound_rest_start :
    assert property (@(posedge clk_i) !rst_ni || edges == edge_count_t'(EdgeLimit) ||
                     (since_rest[p] == '1 || int'(since_rest[p]) < int'(edges)) &&
                     (release_clock[p] == '1 || int'(release_clock[p]) < int'(edges)));

    bound_rest_clock :
    assert property (@(posedge clk_i) !rst_ni ||
                     int'(rest_count[p]) == ((since_rest[p] < clock_t'(RestCycles)) ?
                                             RestCycles - int'(since_rest[p]) : 0));

    bound_rest_release :
    assert property (@(posedge clk_i) !rst_ni || release_clock[p] >= clock_t'(RestCycles) ||
                     int'(rest_count[p]) >= RestCycles - int'(release_clock[p]));

    bound_rest_age :
    assert property (@(posedge clk_i) !rst_ni || !block_waiting[p] || rest_count[p] == '0 ||
                     int'(block_age[p]) + int'(rest_count[p]) < RestCycles);

    // A sender's waiting block arrived after each of its blocks in flight
    for (genvar j = 1; j < Loop; j++) begin : g_sent
      bound_sent_before :
      assert property (@(posedge clk_i) !rst_ni ||
                       !(ring[j].valid && ring[j].kind == SlotBlock && ring[j].source == Id) ||
                       !block_waiting[p] || int'(block_age[p]) + 2 <= int'(ahead(View, j)));
    end

    // Its bit on the way to the master: absent ahead of the stop, set once it
    // asks, and silent through a rest
    for (genvar j = 1; j <= View; j++) begin : g_bits_ahead
      bound_bits_ahead :
      assert property (@(posedge clk_i) !rst_ni || !stage[j].block_starving[Id]);
    end

    for (genvar d = 1; d < Loop - View; d++) begin : g_bits
      bound_bits_set :
      assert property (@(posedge clk_i) !rst_ni || !block_waiting[p] ||
                       int'(block_age[p]) < AskedAge + d || stage[View+d].block_starving[Id]);

      bound_bits_origin :
      assert property (@(posedge clk_i) !rst_ni || !stage[View+d].block_starving[Id] ||
                       (block_waiting[p] && block_asked[p] && int'(block_age[p]) >= d) ||
                       int'(since_rest[p]) <= d - 1);

      bound_bits_rest :
      assert property (@(posedge clk_i) !rst_ni || int'(since_rest[p]) < d ||
                       int'(since_rest[p]) > d + RestCycles - 1 ||
                       !stage[View+d].block_starving[Id]);

      bound_bits_release :
      assert property (@(posedge clk_i) !rst_ni || int'(release_clock[p]) < d ||
                       int'(release_clock[p]) > d + RestCycles - 1 ||
                       !stage[View+d].block_starving[Id]);
    end

    // Its bit in the window
    bound_seen_set :
    assert property (@(posedge clk_i) !rst_ni || !block_waiting[p] ||
                     int'(block_age[p]) < SeenAge || block_seen[Id]);

    bound_seen_origin :
    assert property (@(posedge clk_i) !rst_ni || !block_seen[Id] ||
                     (block_waiting[p] && block_asked[p] && int'(block_age[p]) >= Loop - View) ||
                     int'(since_rest[p]) <= Loop - 2 - View + window_fill);

    bound_seen_rest :
    assert property (@(posedge clk_i) !rst_ni ||
                     int'(since_rest[p]) < window_fill + Loop - 1 - View ||
                     int'(since_rest[p]) > RestCycles + Loop - 1 - View || !block_seen[Id]);

    bound_seen_release :
    assert property (@(posedge clk_i) !rst_ni ||
                     int'(release_clock[p]) < window_fill + Loop - 1 - View ||
                     int'(release_clock[p]) > RestCycles + Loop - 1 - View || !block_seen[Id]);

    // The holder's frame-0 block slot: reserved for it, emptied in the first
    // pass and empty in the second until it reaches the holder
    bound_slot_reserved :
    assert property (@(posedge clk_i) !rst_ni || !served_phase[p] || tenure < clock_t'(4) ||
                     slot_stage == '0 ||
                     (slot_hdr.reserved && slot_hdr.reserved_for == Id));

    bound_slot_first_pass :
    assert property (@(posedge clk_i) !rst_ni || !served_phase[p] || tenure < clock_t'(4) ||
                     tenure > clock_t'(Loop + 2) || !slot_hdr.valid ||
                     int'(first_stage(position_of(slot_hdr.source))) >= int'(slot_stage));

    bound_slot_second_pass :
    assert property (@(posedge clk_i) !rst_ni || !served_phase[p] ||
                     tenure < clock_t'(Loop + 4) || tenure > clock_t'(Loop + 3 + View) ||
                     !slot_hdr.valid);

    bound_served :
    assert property (@(posedge clk_i) !rst_ni || !served_phase[p] ||
                     int'(tenure) <= View + Loop + 3);

    // A holder without such a block passes the grant on after a rest
    bound_release :
    assert property (@(posedge clk_i) !rst_ni || !holding[p] || asked_phase[p] ||
                     int'(release_clock[p]) < RestCycles - 1 - View + window_fill);

    bound_release_tenure :
    assert property (@(posedge clk_i) !rst_ni || !holding[p] || asked_phase[p] ||
                     int'(tenure) <= int'(release_clock[p]) + View + Loop + 4);

    bound_tenure :
    assert property (@(posedge clk_i) !rst_ni || !holding[p] || tenure <= clock_t'(TenureMax));

    // The waiting stop's turn comes round
    bound_grant_lives :
    assert property (@(posedge clk_i) !rst_ni || !block_waiting[p] ||
                     int'(block_age[p]) < SeenAge + window_fill || block_valid);

    bound_turn :
    assert property (@(posedge clk_i) !rst_ni ||
                     !(block_waiting[p] && int'(block_age[p]) >= SeenAge && block_valid &&
                       !holding[p]) ||
                     int'(block_age[p]) + (TenureMax + 1) * int'(ranked_before(block_priority, Id))
                     <= BaseAge + int'(tenure));

    bound_own_turn :
    assert property (@(posedge clk_i) !rst_ni ||
                     !(holding[p] && block_waiting[p] && block_age[p] > AgeWidth'(tenure)) ||
                     int'(block_age[p]) <= BaseAge + TenureMax + 1 + int'(tenure));
  end

  // Every block here is removed on its first pass of its destination, so a
  // block that the master stamped for another stop never comes round to it
  // again, and no reservation is passed on
  for (genvar j = 0; j < Loop; j++) begin : g_block_round
    // A block for a node is one that the node's stop removes in bypass
    bound_block_node_reply :
    assert property (@(posedge clk_i) !rst_ni || !ring[j].valid || ring[j].kind != SlotBlock ||
                     ring[j].dest >= stop_id_t'(Cfg.num_nodes) ||
                     (ring[j].msg == MsgDataReply && (!ring[j].update_home || ring[j].home_taken)));

    bound_block_dest :
    assert property (@(posedge clk_i) !rst_ni || !ring[j].valid || ring[j].kind != SlotBlock ||
                     StopsPresent[ring[j].dest]);

    bound_block_stamped_ahead :
    assert property (@(posedge clk_i) !rst_ni || !ring[j].valid || ring[j].kind != SlotBlock ||
                     !ring[j].reserved || ring[j].source == ring[j].reserved_for ||
                     j <= int'(first_stage(position_of(ring[j].dest))));
  end

  bound_no_round :
  assert property (@(posedge clk_i) !rst_ni || !block_owed);
`endif

  // Stamps: every position holds the slot the master stamped for it
  for (genvar j = Padding - 1; j < Loop; j++) begin : g_stamp
    position_t slot;

    assign slot = (head >= position_t'(j)) ? head - position_t'(j) : head + position_t'(Loop - j);

    stamp_kind_frame :
    assert property (@(posedge clk_i) !rst_ni ||
                     (edges > edge_count_t'(j) ?
                        stage[j].kind == kind_of_slot(slot) &&
                        stage[j].frame == frame_of_slot(slot) :
                        stage[j].kind == SlotProbeEven && stage[j].frame == '0 && !stage[j].valid));

    stamp_ring_ready :
    assert property (@(posedge clk_i) !rst_ni ||
                     stage[j].ring_ready == (edges > edge_count_t'(j + Loop)));

    // Nothing can be written into a slot before it carries ring_ready
    message_none_before_ready :
    assert property (@(posedge clk_i) !rst_ni || stage[j].ring_ready ||
                     (!stage[j].valid && message_of(stage[j]) == '0 && stage[j].resp == '0));
  end

  stamp_master_clears_starving :
  assert property (@(posedge clk_i) !rst_ni ||
                   (master_out.hdr.starving == '0 && master_out.hdr.block_starving == '0));

  // Reservations: the block grant takes the block slot of frame 0 and any
  // block slot behind one that came round untaken, the probe grant only
  // probe slots
  reserve_block_slot :
  assert property (@(posedge clk_i) !rst_ni || master_out.hdr.kind != SlotBlock ||
                   (master_out.hdr.reserved == expect_block_reserved[Padding-1] &&
                    (!master_out.hdr.reserved ||
                     master_out.hdr.reserved_for == expect_block_holder[Padding-1])));

  reserve_probe_slot :
  assert property (@(posedge clk_i) !rst_ni || master_out.hdr.kind == SlotBlock ||
                   !master_out.hdr.reserved ||
                   (expect_probe_grant[Padding-1] &&
                    master_out.hdr.reserved_for == expect_probe_holder[Padding-1]));

  // The master's block grant follows the window rule
  block_grant_rule :
  assert property (@(posedge clk_i) !rst_ni ||
                   (u_master.block_grant_valid_q == block_valid &&
                    u_master.block_grant_stop_q == block_holder &&
                    u_master.block_seen_q == block_seen &&
                    u_master.u_block_arbiter.priority_mask_q == block_priority));

  for (genvar p = 0; p < Stops; p++) begin : g_stop_checks
    // Stamps kept by the stop
    stamp_stop_keeps :
    assert property (@(posedge clk_i) !rst_ni || edges == '0 ||
                     stamps_of(stop_out[p].hdr) == stamps_of(expected_last[p]));

    // Messages: link, stop and removal
    message_link :
    assert property (@(posedge clk_i) !rst_ni || edges == '0 ||
                     (view[p].hdr.valid == stop_in_last[p].valid &&
                      message_of(view[p].hdr) == message_of(stop_in_last[p])));

    message_stop :
    assert property (@(posedge clk_i) !rst_ni || edges == '0 ||
                     (stop_out[p].hdr.valid == expected_last[p].valid &&
                      message_of(stop_out[p].hdr) == message_of(expected_last[p])));

    // Responses
    resp_link :
    assert property (@(posedge clk_i) !rst_ni || edges == '0 ||
                     view[p].hdr.resp == stop_in_last[p].resp);

    resp_stop :
    assert property (@(posedge clk_i) !rst_ni || edges == '0 ||
                     stop_out[p].hdr.resp == expected_last[p].resp);

    // Reservations: a slot reserved for another stop leaves with what it held
    reserved_not_filled :
    assert property (@(posedge clk_i) !rst_ni || edges == '0 || !reserved_last[p] ||
                     !stop_out[p].hdr.valid ||
                     (kept_last[p] && message_core(stop_out[p].hdr) == message_core(view_last[p])));

    // Parity
    parity_stop_out :
    assert property (@(posedge clk_i) !rst_ni || hdr_parity_ok(stop_out[p].hdr));

    parity_view :
    assert property (@(posedge clk_i) !rst_ni || view[p].parity_ok);

    // Ring ready
    ready_view_valid :
    assert property (@(posedge clk_i) !rst_ni ||
                     view[p].valid == (!in_bypass[p] && view[p].hdr.ring_ready &&
                                       view[p].parity_ok));

    ready_first_view :
    assert property (@(posedge clk_i) !rst_ni || !view[p].valid ||
                     (view[p].hdr.ring_ready &&
                      edges > edge_count_t'(Loop + int'(first_stage(p)))));
  end

  // Master: messages and responses pass, parity is good, ring_ready on time
  message_master :
  assert property (@(posedge clk_i) !rst_ni || edges < edge_count_t'(2) ||
                   (master_out.hdr.valid == master_in_last[1].valid &&
                    message_of(master_out.hdr) == message_of(master_in_last[1])));

  resp_master :
  assert property (@(posedge clk_i) !rst_ni || edges < edge_count_t'(2) ||
                   master_out.hdr.resp == master_in_last[1].resp);

  parity_master_out :
  assert property (@(posedge clk_i) !rst_ni || hdr_parity_ok(master_out.hdr));

  ready_master :
  assert property (@(posedge clk_i) !rst_ni || ring_ready == (edges >= edge_count_t'(2 * Loop)));

  // Message scoreboard: the watched message is in its slot, whole, until removed
  message_watched :
  assert property (@(posedge clk_i) !rst_ni || !watch_live ||
                   watch_position < position_t'(Padding - 1) ||
                   (watch_stage.valid && message_of(watch_stage) == watch_message));

  // Harness counters stay in range, which induction cannot see by itself
  helper_edges_range :
  assert property (@(posedge clk_i) !rst_ni || edges <= edge_count_t'(EdgeLimit));

  helper_head_range :
  assert property (@(posedge clk_i) !rst_ni || head < position_t'(Loop));

  helper_watch_range :
  assert property (@(posedge clk_i) !rst_ni || watch_position < position_t'(Loop));

  helper_master_slot :
  assert property (@(posedge clk_i) !rst_ni ||
                   (u_master.kind_q == kind_of_slot(entering) &&
                    u_master.frame_q == frame_of_slot(entering)));

  helper_master_phase :
  assert property (@(posedge clk_i) !rst_ni ||
                   ((u_master.phase_q != 2'd0) == master_checking &&
                    (u_master.phase_q == 2'd2) == (edges >= edge_count_t'(2 * Loop))));

  for (genvar p = 0; p < Stops; p++) begin : g_rest_helper
    helper_rest :
    assert property (@(posedge clk_i) !rst_ni ||
                     g_stop[p].u_stop.rest_count_q == rest_count[p]);
  end

  // Concurrent forms for simulation
`ifndef SYNTHESIS
  `include "lnc_ring_formal_sva.svh"
`endif

  // Reachability of the behaviour under test
  cover_watched_returns :
  cover property (@(posedge clk_i) watch_live && watch_position == watch_origin);

  cover_grant :
  cover property (@(posedge clk_i) grant_valid);

  cover_block_grant :
  cover property (@(posedge clk_i) block_valid);

  cover_both_grants :
  cover property (@(posedge clk_i) grant_valid && block_valid && grant_stop != block_holder);

  for (genvar p = 0; p < Stops; p++) begin : g_cover
    localparam stop_id_t Id = stop_at_position(Cfg, p);

`ifdef FORMAL
    // Proofs only. The stop asserts that its agent never inserts into a slot
    // reserved for another stop, so a simulation that reached this would fail.
    cover_reserved_refused :
    cover property (@(posedge clk_i) reserved_other[p] && !view[p].hdr.valid &&
                    cmd_i[p].insert && fits_slot(cmd_i[p].insert_hdr, view[p].hdr.kind));
`endif

    cover_resp_write :
    cover property (@(posedge clk_i) active[p] && cmd_i[p].resp_write);

    cover_take :
    cover property (@(posedge clk_i) take_ok[p]);

    cover_block_refill :
    cover property (@(posedge clk_i) insert_ok[p] && remove_ok[p]);

    cover_block_reserved_insert :
    cover property (@(posedge clk_i) insert_ok[p] && view[p].hdr.kind == SlotBlock &&
                    view[p].hdr.reserved && view[p].hdr.reserved_for == Id);
  end

  // verilog_format: on

endmodule
