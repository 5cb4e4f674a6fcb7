// Concurrent forms of the ring proof properties, for simulation only

  // Kind and frame as one slot number, 3 x frame + kind
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned slot_number(slot_hdr_t hdr);
    return 3 * int'(hdr.frame) + int'(hdr.kind);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Stamps
  sequence_stamp_master_first_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $rose(rst_ni) |-> ##(Padding) slot_number(master_out.hdr) == 0);

  sequence_stamp_master_next_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   edges >= edge_count_t'(Padding) |=>
                   slot_number(master_out.hdr) == ($past(slot_number(master_out.hdr)) + 1) % Loop);

  sequence_stamp_master_clears_starving :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |->
                   master_out.hdr.starving == '0 && master_out.hdr.block_starving == '0);

  // Reservations, stamped as the slot entered the master
  sequence_reserve_block_frame :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   edges >= edge_count_t'(Padding) && master_out.hdr.kind == SlotBlock &&
                   master_out.hdr.frame != '0 |->
                   master_out.hdr.reserved == $past(block_reserve, Padding));

  sequence_reserve_block_holder :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   edges >= edge_count_t'(Padding) && master_out.hdr.kind == SlotBlock &&
                   master_out.hdr.frame == '0 |->
                   master_out.hdr.reserved == $past(block_valid && !block_used, Padding) &&
                   (!master_out.hdr.reserved ||
                    master_out.hdr.reserved_for == $past(block_holder, Padding)));

  sequence_reserve_probe_grantee :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   edges >= edge_count_t'(Padding) && master_out.hdr.kind != SlotBlock &&
                   master_out.hdr.reserved |->
                   $past(grant_valid, Padding) &&
                   master_out.hdr.reserved_for == $past(grant_stop, Padding));

  // Block grant: kept while the holder asked in the window, else passed on
  sequence_block_grant_kept :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   master_decide && block_keep |=>
                   u_master.block_grant_valid_q && u_master.block_grant_stop_q == $past(block_holder));

  sequence_block_grant_passed :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   master_decide && !block_keep && block_seen != '0 |=>
                   u_master.block_grant_valid_q && u_master.block_grant_stop_q == $past(block_pick) &&
                   ($past(block_seen) & (stop_mask_t'(1) << u_master.block_grant_stop_q)) != '0);

  sequence_block_grant_ends :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   master_decide && !block_keep && block_seen == '0 |=> !u_master.block_grant_valid_q);

  sequence_block_grant_steady :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !master_decide |=>
                   u_master.block_grant_valid_q == $past(u_master.block_grant_valid_q) &&
                   u_master.block_grant_stop_q == $past(u_master.block_grant_stop_q));

  // Stamp properties of one ring position, taking the header by name. Each
  // reads only some header fields.
  // verilator lint_off UNUSEDSIGNAL
  property stamp_before_first(slot_hdr_t hdr, int unsigned position);
    edges <= edge_count_t'(position) |->
        hdr.kind == SlotProbeEven && hdr.frame == '0 && !hdr.valid;
  endproperty

  property stamp_repeats_each_loop(slot_hdr_t hdr, int unsigned position);
    slot_kind_e kind;
    frame_t     frame;
    (edges > edge_count_t'(position), kind = hdr.kind, frame = hdr.frame) |->
        ##(Loop) hdr.kind == kind && hdr.frame == frame;
  endproperty

  property stamp_ready_rises(slot_hdr_t hdr, int unsigned position);
    !hdr.ring_ready ##1 hdr.ring_ready |-> edges == edge_count_t'(position + Loop + 1);
  endproperty

  property stamp_ready_in_time(slot_hdr_t hdr, int unsigned position);
    hdr.ring_ready == (edges > edge_count_t'(position + Loop));
  endproperty

  property message_none_before_ready(slot_hdr_t hdr);
    !hdr.ring_ready |-> !hdr.valid && message_of(hdr) == '0 && hdr.resp == '0;
  endproperty
  // verilator lint_on UNUSEDSIGNAL

  sequence_stamp_before_first_master :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stamp_before_first(master_out.hdr, Padding - 1));

  sequence_stamp_repeats_master :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stamp_repeats_each_loop(master_out.hdr, Padding - 1));

  sequence_stamp_ready_rises_master :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stamp_ready_rises(master_out.hdr, Padding - 1));

  sequence_stamp_ready_master :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   stamp_ready_in_time(master_out.hdr, Padding - 1));

  sequence_message_none_before_ready_master :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   message_none_before_ready(master_out.hdr));

  for (genvar p = 0; p < Stops; p++) begin : g_stamp_sequences
    localparam int unsigned First = Padding + 2 * p;

    sequence_stamp_before_first_view :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     stamp_before_first(view[p].hdr, First));

    sequence_stamp_before_first_out :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     stamp_before_first(stop_out[p].hdr, First + 1));

    sequence_stamp_repeats_view :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     stamp_repeats_each_loop(view[p].hdr, First));

    sequence_stamp_repeats_out :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     stamp_repeats_each_loop(stop_out[p].hdr, First + 1));

    sequence_stamp_ready_rises_view :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     stamp_ready_rises(view[p].hdr, First));

    sequence_stamp_ready_rises_out :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     stamp_ready_rises(stop_out[p].hdr, First + 1));

    sequence_stamp_ready_view :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     stamp_ready_in_time(view[p].hdr, First));

    sequence_stamp_ready_out :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     stamp_ready_in_time(stop_out[p].hdr, First + 1));

    sequence_message_none_before_ready_view :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     message_none_before_ready(view[p].hdr));

    sequence_message_none_before_ready_out :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     message_none_before_ready(stop_out[p].hdr));
  end

  for (genvar p = 0; p < Stops; p++) begin : g_stop_sequences
    localparam stop_id_t Id = stop_at_position(Cfg, p);

    // Stamps: the slot moves on with its own fields
    sequence_stamp_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=>
                     view[p].hdr.kind == $past(stop_in[p].hdr.kind) &&
                     view[p].hdr.frame == $past(stop_in[p].hdr.frame) &&
                     view[p].hdr.ring_ready == $past(stop_in[p].hdr.ring_ready) &&
                     view[p].hdr.reserved == $past(stop_in[p].hdr.reserved) &&
                     view[p].hdr.reserved_for == $past(stop_in[p].hdr.reserved_for) &&
                     view[p].hdr.starving == $past(stop_in[p].hdr.starving) &&
                     view[p].hdr.block_starving == $past(stop_in[p].hdr.block_starving));

    sequence_stamp_stop_keeps :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=>
                     stop_out[p].hdr.kind == $past(view[p].hdr.kind) &&
                     stop_out[p].hdr.frame == $past(view[p].hdr.frame) &&
                     stop_out[p].hdr.ring_ready == $past(view[p].hdr.ring_ready) &&
                     stop_out[p].hdr.reserved == $past(view[p].hdr.reserved) &&
                     stop_out[p].hdr.reserved_for == $past(view[p].hdr.reserved_for));

    sequence_stamp_starving_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !in_bypass[p] && cmd_i[p].starving |=>
                     stop_out[p].hdr.starving == ($past(view[p].hdr.starving) | (1 << Id)));

    sequence_stamp_starving_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_bypass[p] || !cmd_i[p].starving |=>
                     stop_out[p].hdr.starving == $past(view[p].hdr.starving));

    sequence_stamp_block_starving_set :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !in_bypass[p] && cmd_i[p].block_starving && !resting[p] |=>
                     stop_out[p].hdr.block_starving ==
                     ($past(view[p].hdr.block_starving) | (1 << Id)));

    sequence_stamp_block_starving_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     in_bypass[p] || !cmd_i[p].block_starving || resting[p] |=>
                     stop_out[p].hdr.block_starving == $past(view[p].hdr.block_starving));

    // Two loops without the stop's own block-starvation bit after a block
    // insert into its reservation or while asking
    sequence_block_rest :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     resting_start[p] |=> ##1
                     (stop_out[p].hdr.block_starving[Id] ==
                      $past(view[p].hdr.block_starving[Id])) [* RestCycles]);

    // Messages
    sequence_message_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=>
                     view[p].hdr.valid == $past(stop_in[p].hdr.valid) &&
                     message_of(view[p].hdr) == $past(message_of(stop_in[p].hdr)));

    sequence_message_insert :
    assert property (@(posedge clk_i) disable iff (!rst_ni) insert_ok[p] |=>
                     stop_out[p].hdr.valid &&
                     message_of(stop_out[p].hdr) == $past(message_of(cmd_i[p].insert_hdr)));

    sequence_message_remove :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     remove_ok[p] && !insert_ok[p] |=>
                     !stop_out[p].hdr.valid &&
                     message_of(stop_out[p].hdr) == $past(message_of(view[p].hdr)));

    sequence_message_pass :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !insert_ok[p] && !remove_ok[p] && !take_ok[p] && !dropped[p] && !marked[p] |=>
                     stop_out[p].hdr.valid == $past(view[p].hdr.valid) &&
                     message_of(stop_out[p].hdr) == $past(message_of(view[p].hdr)));

    sequence_message_take :
    assert property (@(posedge clk_i) disable iff (!rst_ni) take_ok[p] |=>
                     stop_out[p].hdr.valid &&
                     message_core(stop_out[p].hdr) == $past(message_core(view[p].hdr)) &&
                     stop_out[p].hdr.home_taken == ($past(view[p].hdr.home_taken) || is_home(Id)) &&
                     stop_out[p].hdr.requester_taken ==
                     ($past(view[p].hdr.requester_taken) || !is_home(Id)));

    sequence_message_bypass_drop :
    assert property (@(posedge clk_i) disable iff (!rst_ni) dropped[p] |=>
                     !stop_out[p].hdr.valid &&
                     message_of(stop_out[p].hdr) == $past(message_of(view[p].hdr)));

    sequence_message_bypass_mark :
    assert property (@(posedge clk_i) disable iff (!rst_ni) marked[p] |=>
                     stop_out[p].hdr.valid && stop_out[p].hdr.requester_taken &&
                     message_core(stop_out[p].hdr) == $past(message_core(view[p].hdr)) &&
                     stop_out[p].hdr.home_taken == $past(view[p].hdr.home_taken));

    sequence_message_watched :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     watch_live && watch_position == position_t'(Padding + 2 * p) |->
                     view[p].hdr.valid && message_of(view[p].hdr) == watch_message);

    // Responses
    sequence_resp_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |=>
                     view[p].hdr.resp == $past(stop_in[p].hdr.resp));

    sequence_resp_write :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     active[p] && cmd_i[p].resp_write && is_probe_kind(view[p].hdr.kind) |=>
                     stop_out[p].hdr.resp == $past(cmd_i[p].resp));

    sequence_resp_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !(active[p] && cmd_i[p].resp_write && is_probe_kind(view[p].hdr.kind)) |=>
                     stop_out[p].hdr.resp == $past(view[p].hdr.resp));

    // Reservations
    sequence_reserved_empty_stays_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     reserved_other[p] && !view[p].hdr.valid |=> !stop_out[p].hdr.valid);

    sequence_reserved_removed_stays_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     reserved_other[p] && cmd_i[p].remove |=> !stop_out[p].hdr.valid);

    sequence_reserved_message_kept :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     reserved_other[p] && view[p].hdr.valid && !cmd_i[p].remove |=>
                     message_core(stop_out[p].hdr) == $past(message_core(view[p].hdr)));

    // Parity
    sequence_parity_stop_out :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |->
                     hdr_parity_ok(stop_out[p].hdr));

    sequence_parity_view :
    assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> view[p].parity_ok);

    // Ring ready
    sequence_ready_view_valid :
    assert property (@(posedge clk_i) disable iff (!rst_ni) view[p].valid |->
                     !in_bypass[p] && view[p].hdr.ring_ready && view[p].parity_ok);

    sequence_ready_view_actionable :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     !in_bypass[p] && view[p].hdr.ring_ready && view[p].parity_ok |->
                     view[p].valid);

    sequence_ready_first_view :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     edges <= edge_count_t'(Loop + Padding + 2 * p) |-> !view[p].valid);
  end

  // Master
  sequence_message_master :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> ##2
                   master_out.hdr.valid == $past(master_in.hdr.valid, 2) &&
                   message_of(master_out.hdr) == $past(message_of(master_in.hdr), 2));

  sequence_resp_master :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> ##2
                   master_out.hdr.resp == $past(master_in.hdr.resp, 2));

  sequence_parity_master_out :
  assert property (@(posedge clk_i) disable iff (!rst_ni) 1'b1 |-> hdr_parity_ok(master_out.hdr));

  sequence_ready_master_rises :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $rose(ring_ready) |-> edges == edge_count_t'(2 * Loop));

  sequence_ready_master_early :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   edges < edge_count_t'(2 * Loop) |-> !ring_ready);

  sequence_ready_master_stays :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   edges >= edge_count_t'(2 * Loop) |-> ring_ready);


`ifdef BLOCK_BOUND
  // Block grant bound: a block that starts to wait goes out within the bound
  for (genvar p = 0; p < Stops; p++) begin : g_bound_sequences
    sequence_block_bound :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     $rose(block_waiting[p]) |-> ##[0:BlockBound] block_insert[p]);
  end
`endif
