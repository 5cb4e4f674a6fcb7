// Ring stop. A slot spends one cycle in each of two registers, and the
// agent's command shapes the slot on its way from the first into the second.
// The agent may look at the first register and answer in the same cycle, or
// look at the incoming link and answer from a register of its own one cycle
// later, when the slot has reached the first register. The link view keeps
// the agent's decision off the stop's path. In bypass the same registers
// carry every slot and the agent is ignored, except that a DataReply for
// this stop is removed, or marked when the home still needs its copy. After
// the stop sends a block into a slot reserved for it, or while asking for
// the block grant, it keeps its block-starvation bit down for two loops, so
// the master sees a whole window without it and passes the block grant on.
module lnc_ring_stop #(
    parameter lnc_pkg::cfg_t     Cfg    = lnc_pkg::DefaultCfg,
    parameter lnc_pkg::stop_id_t StopId = lnc_pkg::stop_id_t'(0)
) (
    input  logic                  clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  lnc_pkg::slot_t        slot_i,
    output lnc_pkg::slot_t        slot_o,
    input  logic                  bypass_i,
    output lnc_pkg::stop_view_t   view_o,
    output lnc_pkg::line_data_t   view_data_o,
    output lnc_pkg::stop_view_t   link_view_o,
    output lnc_pkg::line_data_t   link_view_data_o,
    // The stop keeps the slot's own stamps, response field and mask, so those
    // fields of the insert header are not read.
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::stop_cmd_t    cmd_i,
    // verilator lint_on UNUSEDSIGNAL
    input  lnc_pkg::line_data_t   insert_data_i,
    input  logic                  take_i,
    output lnc_pkg::stop_events_t events_o
);

  import lnc_pkg::*;

  localparam int unsigned StopIndex = int'(StopId);
  localparam bit IsHome = (StopIndex >= HomeStopBase) && (StopIndex < HomeStopBase + Cfg.num_homes);
  localparam bit IsNode = StopIndex < Cfg.num_nodes;
  localparam bit IsIo = Cfg.io_present && (StopIndex == IoStopId);
  localparam int unsigned RestCycles = 2 * ring_stages(Cfg);
  localparam int unsigned RestWidth = $clog2(RestCycles + 1);

  if (!(IsHome || IsNode || IsIo)) begin : g_bad_stop_id
    $fatal(1, "lnc_ring_stop: stop id %0d is not part of the configuration", StopIndex);
  end

  // Fields that belong to the message rather than to the slot
  function automatic slot_hdr_t message_part(slot_hdr_t hdr);
    slot_hdr_t part;
    part = hdr;
    part.kind = SlotProbeEven;
    part.frame = '0;
    part.ring_ready = 1'b0;
    part.valid = 1'b0;
    part.resp = RespNone;
    part.reserved = 1'b0;
    part.reserved_for = '0;
    part.starving = '0;
    part.block_starving = '0;
    part.parity = 1'b0;
    return part;
  endfunction

  // Message fields of one header over the slot fields of another
  // Only the slot fields of the first header are read
  // verilator lint_off UNUSEDSIGNAL
  function automatic slot_hdr_t with_message(slot_hdr_t slot, slot_hdr_t message);
    slot_hdr_t merged;
    merged = message;
    merged.kind = slot.kind;
    merged.frame = slot.frame;
    merged.ring_ready = slot.ring_ready;
    merged.valid = slot.valid;
    merged.resp = slot.resp;
    merged.reserved = slot.reserved;
    merged.reserved_for = slot.reserved_for;
    merged.starving = slot.starving;
    merged.block_starving = slot.block_starving;
    merged.parity = slot.parity;
    return merged;
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Slot kind that a message must ride
  function automatic slot_kind_e kind_for(msg_e msg, logic odd_line);
    if (msg inside {MsgDataReply, MsgWriteBack, MsgDmaWrite}) begin
      return SlotBlock;
    end
    return odd_line ? SlotProbeOdd : SlotProbeEven;
  endfunction

  function automatic logic known_msg(msg_e msg);
    return msg inside {[MsgReadShared : MsgDmaWrite]};
  endfunction

  // First stage
  slot_hdr_t  hdr1_q;
  line_data_t data1_q;
  logic       parity_ok_q;
  logic       active_q;
  logic       load1;

  assign load1 = slot_i.hdr.valid && (slot_i.hdr.kind == SlotBlock);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr1_q      <= '0;
      parity_ok_q <= 1'b1;
      active_q    <= 1'b0;
    end else begin
      hdr1_q      <= slot_i.hdr;
      parity_ok_q <= hdr_parity_ok(slot_i.hdr);
      active_q    <= !bypass_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (load1) begin
      data1_q <= slot_i.data;
    end
  end

  // Agent view
  logic act;

  assign act              = active_q && hdr1_q.ring_ready && parity_ok_q;

  assign view_o.valid     = act;
  assign view_o.parity_ok = parity_ok_q;
  assign view_o.hdr       = hdr1_q;
  assign view_data_o      = data1_q;

  // Link view
  // Its valid bit is what act will be in the next cycle, when a command
  // registered by the agent arrives for the same slot.
  logic link_parity_ok;

  assign link_parity_ok = hdr_parity_ok(slot_i.hdr);

  assign link_view_o.valid = !bypass_i && slot_i.hdr.ring_ready && link_parity_ok;
  assign link_view_o.parity_ok = link_parity_ok;
  assign link_view_o.hdr = slot_i.hdr;
  assign link_view_data_o = slot_i.data;

  // Command qualification
  logic is_block;
  logic is_probe;
  logic reserved_other;
  slot_kind_e insert_kind;
  logic insert_fits;
  logic room;
  logic remove_go;
  logic insert_go;
  logic take_go;
  logic resp_go;
  logic starve_go;
  logic block_starve_go;
  logic reserved_mine;
  logic block_rest;
  logic valid_out;

  assign is_block = hdr1_q.kind == SlotBlock;
  assign is_probe = is_probe_kind(hdr1_q.kind);
  assign reserved_other = hdr1_q.reserved && (hdr1_q.reserved_for != StopId);
  assign insert_kind = kind_for(cmd_i.insert_hdr.msg, line_parity(cmd_i.insert_hdr.line));
  assign insert_fits = known_msg(cmd_i.insert_hdr.msg) && (insert_kind == hdr1_q.kind);

  // A block slot may be refilled in the pass that empties it, a probe slot never
  assign room = !hdr1_q.valid || (is_block && cmd_i.remove);
  assign reserved_mine = hdr1_q.reserved && (hdr1_q.reserved_for == StopId);

  // Late replies to a stop in bypass
  // The stop does the requester's part for an unmatched reply, as the node
  // would, because a reply that outlived its fill timeout can still arrive
  // after the node has been taken off the ring.
  logic bypass_reply;
  logic bypass_drop;
  logic bypass_mark;

  assign bypass_reply = !active_q && hdr1_q.ring_ready && parity_ok_q && hdr1_q.valid && is_block &&
      hdr1_q.msg == MsgDataReply && hdr1_q.dest == StopId;
  assign bypass_drop = bypass_reply && (!hdr1_q.update_home || hdr1_q.home_taken);
  assign bypass_mark = bypass_reply && !bypass_drop && !hdr1_q.requester_taken;

  assign remove_go = act && cmd_i.remove;
  assign insert_go = act && cmd_i.insert && insert_fits && !reserved_other && room;
  assign take_go = act && take_i && hdr1_q.valid && is_block && !cmd_i.remove;
  assign resp_go = act && cmd_i.resp_write && is_probe;
  assign starve_go = active_q && cmd_i.starving;
  assign block_starve_go = active_q && cmd_i.block_starving && !block_rest;
  assign valid_out = (hdr1_q.valid && !remove_go && !bypass_drop) || insert_go;

  // Outgoing parity
  // Parity is updated from the bits that change, so a header that arrived
  // with bad parity still fails at the master. The message parities come
  // straight from registers or from the agent's insert header, leaving only
  // the final selects on the path behind the agent's decision.
  logic old_message_parity;
  logic new_message_parity;
  logic taken_before;
  logic parity_out;

  assign old_message_parity = ^message_part(hdr1_q);
  assign new_message_parity = ^message_part(cmd_i.insert_hdr);
  assign taken_before = IsHome ? hdr1_q.home_taken : hdr1_q.requester_taken;

  assign parity_out = hdr1_q.parity
      ^ (valid_out ^ hdr1_q.valid)
      ^ (insert_go && (old_message_parity ^ new_message_parity))
      ^ (take_go && !taken_before)
      ^ bypass_mark
      ^ (resp_go && ((^hdr1_q.resp) ^ (^cmd_i.resp)))
      ^ (starve_go && !hdr1_q.starving[StopIndex])
      ^ (block_starve_go && !hdr1_q.block_starving[StopIndex]);

  // Outgoing header
  // The second register keeps the message of the first, and the insert
  // header is registered beside it and picked on the way out. The late
  // insert decision then drives one flop instead of the select of every
  // message field.
  slot_hdr_t kept_d;
  slot_hdr_t hdr2_d;

  always_comb begin
    kept_d = hdr1_q;
    kept_d.valid = valid_out;
    if (take_go) begin
      if (IsHome) begin
        kept_d.home_taken = 1'b1;
      end else begin
        kept_d.requester_taken = 1'b1;
      end
    end
    if (bypass_mark) begin
      kept_d.requester_taken = 1'b1;
    end
    if (resp_go) begin
      kept_d.resp = cmd_i.resp;
    end
    if (starve_go) begin
      kept_d.starving[StopIndex] = 1'b1;
    end
    if (block_starve_go) begin
      kept_d.block_starving[StopIndex] = 1'b1;
    end
    kept_d.parity = parity_out;
  end

  // A take never comes with an insert, so the message is either kept or inserted whole
  assign hdr2_d = insert_go ? with_message(kept_d, cmd_i.insert_hdr) : kept_d;

  // Block-starvation rest
  logic [RestWidth-1:0] rest_count_q;
  logic                 rest_start;

  assign rest_start = insert_go && is_block && (reserved_mine || cmd_i.block_starving);
  assign block_rest = rest_count_q != '0;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rest_count_q <= '0;
    end else if (rest_start) begin
      rest_count_q <= RestWidth'(RestCycles);
    end else if (block_rest) begin
      rest_count_q <= rest_count_q - 1'b1;
    end
  end

  // Second stage
  slot_hdr_t  hdr2_q;
  // Only the message fields of the insert header are sent on
  // verilator lint_off UNUSEDSIGNAL
  slot_hdr_t  insert_hdr_q;
  // verilator lint_on UNUSEDSIGNAL
  logic       inserted_q;
  logic       insert_load;
  slot_hdr_t  hdr_out;
  line_data_t data2_d;
  line_data_t data2_q;
  logic       load2;

  assign load2 = is_block && valid_out;

  // The insert header loads in every slot that could take an insert
  assign insert_load = act && (!hdr1_q.valid || is_block);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      hdr2_q     <= '0;
      inserted_q <= 1'b0;
    end else begin
      hdr2_q     <= kept_d;
      inserted_q <= insert_go;
    end
  end

  always_ff @(posedge clk_i) begin
    if (insert_load) begin
      insert_hdr_q <= cmd_i.insert_hdr;
    end
  end

  assign hdr_out = inserted_q ? with_message(hdr2_q, insert_hdr_q) : hdr2_q;

  assign data2_d = insert_go ? insert_data_i : data1_q;

  always_ff @(posedge clk_i) begin
    if (load2) begin
      data2_q <= data2_d;
    end
  end

  assign slot_o.hdr  = hdr_out;
  assign slot_o.data = data2_q;

  // Occupancy of the leaving slot
  // The events are decoded from the outgoing header register, so no path runs
  // from the agent's command to them. A header that arrived with bad parity
  // leaves with bad parity, so the delayed flag of the first stage stands for
  // the leaving header too.
  logic counted_q;
  logic bypass_reply_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counted_q      <= 1'b0;
      bypass_reply_q <= 1'b0;
    end else begin
      counted_q      <= hdr1_q.ring_ready && parity_ok_q;
      bypass_reply_q <= bypass_drop || bypass_mark;
    end
  end

  logic leaving_probe_slot;
  logic leaving_busy;

  assign leaving_probe_slot = is_probe_kind(hdr2_q.kind);
  assign leaving_busy = counted_q && hdr2_q.valid;

  always_comb begin
    events_o                 = '0;
    events_o.probe_slot      = hdr2_q.ring_ready && leaving_probe_slot;
    events_o.block_slot      = hdr2_q.ring_ready && hdr2_q.kind == SlotBlock;
    events_o.probe_busy      = leaving_busy && leaving_probe_slot && hdr_out.msg != MsgEvictNotice;
    events_o.notice_busy     = leaving_busy && leaving_probe_slot && hdr_out.msg == MsgEvictNotice;
    events_o.block_busy      = leaving_busy && hdr2_q.kind == SlotBlock;
    events_o.unmatched_block = bypass_reply_q;
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  stop_mask_t own_bit;
  slot_hdr_t  next_message;
  slot_hdr_t  held_message;
  slot_hdr_t  insert_message;

  assign own_bit        = stop_mask_t'(1) << StopIndex;
  assign next_message   = message_part(hdr2_d);
  assign held_message   = message_part(hdr1_q);
  assign insert_message = message_part(cmd_i.insert_hdr);

  // Agent commands
  // These hold for a correct agent. The stop refuses a command that breaks
  // them, so a testbench that drives illegal commands on purpose turns them off.
  cmd_insert_actionable :
  assert property (active_q && cmd_i.insert |-> act)
  else $error("stop %0d: insert into a slot that is not actionable", StopIndex);

  cmd_insert_empty :
  assert property (active_q && cmd_i.insert |-> room)
  else $error("stop %0d: insert into an occupied slot", StopIndex);

  cmd_insert_kind :
  assert property (active_q && cmd_i.insert |-> insert_fits)
  else
    $error(
        "stop %0d: insert of msg %0d into slot kind %0d",
        StopIndex,
        cmd_i.insert_hdr.msg,
        hdr1_q.kind
    );

  cmd_insert_reserved :
  assert property (active_q && cmd_i.insert |-> !reserved_other)
  else $error("stop %0d: insert into a slot reserved for stop %0d", StopIndex, hdr1_q.reserved_for);

  cmd_remove_valid :
  assert property (active_q && cmd_i.remove |-> act && hdr1_q.valid)
  else $error("stop %0d: remove without a message", StopIndex);

  cmd_refill :
  assert property (active_q && cmd_i.remove && cmd_i.insert |-> is_block)
  else $error("stop %0d: refill of a probe slot it empties", StopIndex);

  cmd_resp_probe :
  assert property (active_q && cmd_i.resp_write |-> act && is_probe)
  else $error("stop %0d: response write outside an actionable probe slot", StopIndex);

  cmd_take_block :
  assert property (active_q && take_i |-> act && hdr1_q.valid && is_block && !cmd_i.remove)
  else $error("stop %0d: take outside a passing block", StopIndex);

  // Both stages copy what they are given
  stop_stage1_copy :
  assert property (##1 hdr1_q == $past(slot_i.hdr));

  stop_stage2_copy :
  assert property (##1 hdr_out == $past(hdr2_d));

  stop_insert_alone :
  assert property (insert_go |-> !take_go && insert_load);

  stop_parity_flag :
  assert property (parity_ok_q == hdr_parity_ok(hdr1_q));

  stop_view :
  assert property (view_o.valid == (active_q && hdr1_q.ring_ready && hdr_parity_ok(hdr1_q)));

  stop_link_view :
  assert property (##1 view_o.valid == $past(
      link_view_o.valid
  ) && hdr1_q == $past(
      link_view_o.hdr
  ));

  // Stamps and reservations pass every stop untouched
  stop_stamps_kept :
  assert property (hdr2_d.kind == hdr1_q.kind && hdr2_d.frame == hdr1_q.frame &&
                   hdr2_d.ring_ready == hdr1_q.ring_ready && hdr2_d.reserved == hdr1_q.reserved &&
                   hdr2_d.reserved_for == hdr1_q.reserved_for);

  // Bypass and a silent agent leave the header as it came, but for a reply to the stop
  stop_bypass :
  assert property (!active_q && !bypass_drop && !bypass_mark |-> hdr2_d == hdr1_q && !insert_go);

  stop_bypass_reply :
  assert property (bypass_drop || bypass_mark |->
                   !insert_go && hdr2_d.valid == !bypass_drop &&
                   (bypass_drop || hdr2_d.requester_taken) && hdr2_d.resp == hdr1_q.resp);

  stop_silent_agent :
  assert property (!cmd_i.remove && !cmd_i.insert && !cmd_i.resp_write && !cmd_i.starving &&
                   !cmd_i.block_starving && !take_i && !bypass_drop && !bypass_mark |->
                   hdr2_d == hdr1_q);

  // A removed message leaves the stop in an empty slot unless a block is refilled
  stop_remove_empties :
  assert property (remove_go && !insert_go |-> !hdr2_d.valid);

  stop_refill_block :
  assert property (remove_go && insert_go |-> is_block);

  // Insertion only into an empty slot of the right kind that is free for this stop
  stop_insert_rules :
  assert property (insert_go |-> act && (!hdr1_q.valid || remove_go) && !reserved_other &&
                   insert_fits);

  stop_insert_message :
  assert property (insert_go |-> hdr2_d.valid && next_message == insert_message);

  // A message that is neither removed nor replaced moves on unchanged, apart
  // from the stop's own delivery bit
  stop_message_kept :
  assert property (hdr1_q.valid && !remove_go && !insert_go && !take_go && !bypass_drop &&
                   !bypass_mark |->
                   hdr2_d.valid && next_message == held_message);

  stop_empty_kept :
  assert property (!hdr1_q.valid && !insert_go |-> !hdr2_d.valid);

  stop_take :
  assert property (take_go |->
                   hdr2_d.valid && (IsHome ? hdr2_d.home_taken : hdr2_d.requester_taken));

  // Response field
  stop_resp_write :
  assert property (resp_go |-> hdr2_d.resp == cmd_i.resp);

  stop_resp_kept :
  assert property (!resp_go |-> hdr2_d.resp == hdr1_q.resp);

  // Starvation mask
  stop_starving :
  assert property (hdr2_d.starving == (hdr1_q.starving | (starve_go ? own_bit : '0)));

  stop_block_starving :
  assert property (hdr2_d.block_starving ==
                   (hdr1_q.block_starving | (block_starve_go ? own_bit : '0)));

  // Two loops without the block-starvation bit after a reserved block insert
  stop_block_rest :
  assert property (rest_start |=> !block_starve_go [* RestCycles]);

  stop_rest_count :
  assert property (rest_count_q <= RestWidth'(RestCycles));

  // Events follow the leaving slot
  logic leaving_probe;
  logic leaving_block;

  assign leaving_probe = slot_o.hdr.ring_ready && is_probe_kind(slot_o.hdr.kind);
  assign leaving_block = slot_o.hdr.ring_ready && slot_o.hdr.kind == SlotBlock;

  stop_events_slot :
  assert property (events_o.probe_slot == leaving_probe && events_o.block_slot == leaving_block);

  stop_events_busy :
  assert property ((events_o.probe_busy || events_o.notice_busy || events_o.block_busy) |->
                   slot_o.hdr.valid && hdr_parity_ok(
      slot_o.hdr
  ));

  // Parity is regenerated on a good header and a bad one stays bad
  stop_parity_good :
  assert property (hdr_parity_ok(hdr1_q) |-> hdr_parity_ok(hdr2_d));

  stop_parity_bad :
  assert property (!hdr_parity_ok(hdr1_q) |-> !hdr_parity_ok(hdr2_d));

  // Data registers load only for a valid block slot
  stop_data1_enable :
  assert property (!load1 |=> data1_q === $past(data1_q));

  stop_data2_enable :
  assert property (!load2 |=> data2_q === $past(data2_q));

  stop_data2_value :
  assert property (load2 |=> data2_q === $past(data2_d));

  stop_data_block_only :
  assert property (load2 |-> is_block && valid_out);

  stop_bypass_data :
  assert property (!active_q |-> data2_d === data1_q);

  // No unknowns leave the stop
  stop_known :
  assert property (!$isunknown({hdr_out, view_o.valid, events_o}));
`endif

endmodule
