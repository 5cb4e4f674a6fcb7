// Ring testbench: the master and every stop of one configuration
module lnc_ring_bench #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
);

  import lnc_pkg::*;
  import lnc_ring_tb_pkg::*;

  localparam int Stops = num_stops(Cfg);
  localparam int Frames = Cfg.num_frames;
  localparam int Loop = 3 * Frames;
  localparam int Padding = Loop - 2 * Stops;
  localparam longint WatchdogCycles = 400000;

  logic clk = 1'b0;
  logic rst_n = 1'b0;

  always #5 clk = !clk;

  // Ring links, with a header mask of the testbench's own on each link
  slot_t        master_in;
  slot_t        master_out;
  slot_t        stop_in     [  Stops];
  slot_t        stop_out    [  Stops];
  slot_hdr_t    inject      [Stops+1];
  logic         bypass      [  Stops];
  stop_view_t   view        [  Stops];
  line_data_t   view_data   [  Stops];
  stop_cmd_t    cmd         [  Stops];
  line_data_t   insert_data [  Stops];
  logic         take        [  Stops];
  logic         ring_ready;
  logic         grant_valid;
  stop_id_t     grant_stop;
  ring_events_t events;
  stop_events_t stop_events [  Stops];

  for (genvar k = 0; k < Stops; k++) begin : g_link
    if (k == 0) begin : g_first
      assign stop_in[k].hdr  = master_out.hdr ^ inject[k];
      assign stop_in[k].data = master_out.data;
    end else begin : g_next
      assign stop_in[k].hdr  = stop_out[k-1].hdr ^ inject[k];
      assign stop_in[k].data = stop_out[k-1].data;
    end
  end

  assign master_in.hdr  = stop_out[Stops-1].hdr ^ inject[Stops];
  assign master_in.data = stop_out[Stops-1].data;

  lnc_ring_master #(
      .Cfg(Cfg)
  ) u_master (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slot_i       (master_in),
      .slot_o       (master_out),
      .ring_ready_o (ring_ready),
      .grant_valid_o(grant_valid),
      .grant_stop_o (grant_stop),
      .events_o     (events)
  );

  for (genvar k = 0; k < Stops; k++) begin : g_stop
    lnc_ring_stop #(
        .Cfg   (Cfg),
        .StopId(stop_at_position(Cfg, k))
    ) u_stop (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .slot_i       (stop_in[k]),
        .slot_o       (stop_out[k]),
        .bypass_i     (bypass[k]),
        .view_o       (view[k]),
        .view_data_o  (view_data[k]),
        .cmd_i        (cmd[k]),
        .insert_data_i(insert_data[k]),
        .take_i       (take[k]),
        .events_o     (stop_events[k])
    );

    // The illegal-command test drives what these rules forbid on purpose
    initial begin
      if ($test$plusargs("test=illegal")) begin
        $assertoff(0, u_stop.cmd_insert_actionable, u_stop.cmd_insert_empty,
                   u_stop.cmd_insert_kind, u_stop.cmd_insert_reserved, u_stop.cmd_remove_valid,
                   u_stop.cmd_refill, u_stop.cmd_resp_probe, u_stop.cmd_take_block);
      end
    end
  end

  // Every stage of the loop as the design holds it
  slot_hdr_t  dut_hdr [Loop];
  line_data_t dut_data[Loop];

  for (genvar i = 0; i < Padding - 1; i++) begin : g_master_stage
    assign dut_hdr[i]  = u_master.hdr_q[i];
    assign dut_data[i] = u_master.data_q[i];
  end

  assign dut_hdr[Padding-1]  = master_out.hdr;
  assign dut_data[Padding-1] = master_out.data;

  for (genvar k = 0; k < Stops; k++) begin : g_stop_stage
    assign dut_hdr[Padding+2*k]    = view[k].hdr;
    assign dut_data[Padding+2*k]   = view_data[k];
    assign dut_hdr[Padding+2*k+1]  = stop_out[k].hdr;
    assign dut_data[Padding+2*k+1] = stop_out[k].data;
  end

  // Models
  ring_geometry geometry;
  ring_board    board;
  ring_model    model;
  ring_agent    agents                   [Stops];

  longint       cycle;
  bit           in_reset;
  line_data_t   data_before              [ Loop];
  slot_hdr_t    stage1_before            [Stops];
  stop_cmd_t    cmd_before               [Stops];
  logic         active_before            [Stops];
  logic         bypass_before            [Stops];

  // Monitor results
  longint       ring_ready_rise;
  longint       first_view               [Stops];
  int           bypass_sightings         [Stops];
  int           bypass_reply_events      [Stops];
  int           count_probe_slot;
  int           count_block_slot;
  int           count_probe_busy;
  int           count_notice_busy;
  int           count_block_busy;
  int           count_parity;
  int           count_grant_change;
  frame_t       parity_frames            [    $];
  longint       grant_cycle              [    $];
  int           grant_who                [    $];
  int           reserved_loops;
  int           block_reserved_loops;
  int           count_block_grant_change;
  longint       block_grant_cycle        [    $];
  int           block_grant_who          [    $];
  int           loop_reserved;
  int           loop_reserved_frame;
  int           loop_block_reserved;
  int           loop_block_skipped;
  int           block_skipped_loops;
  int           block_passed_slots;
  bit           loop_grant_valid;
  int           loop_grant_stop;
  bit           loop_block_grant_valid;
  int           loop_block_grant_stop;

  initial begin
    geometry = new(Cfg);
    board = new(geometry);
    model = new(geometry);
    for (int p = 0; p < Stops; p++) agents[p] = new(geometry, board, p);
    for (int p = 0; p <= Stops; p++) inject[p] = '0;
    for (int p = 0; p < Stops; p++) begin
      bypass[p] = 1'b0;
      cmd[p] = '0;
      insert_data[p] = '0;
      take[p] = 1'b0;
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) cycle <= 0;
    else cycle <= cycle + 1;
  end

  int errors;

  function automatic void fail(string text);
    errors++;
    $error("cycle %0d: %s", cycle, text);
  endfunction

  // Design against the reference, stage by stage
  function automatic void compare();
    bit block;
    bit view_valid;
    bit view_parity;
    for (int j = 0; j < Loop; j++) begin
      if (dut_hdr[j] !== model.hdr[j]) begin
        fail($sformatf("stage %0d header %h, reference %h", j, dut_hdr[j], model.hdr[j]));
      end
      block = model.hdr[j].valid && model.hdr[j].kind == SlotBlock;
      if (block && hdr_parity_ok(model.hdr[j]) && dut_data[j] !== model.data[j]) begin
        fail($sformatf("stage %0d block data differs from the reference", j));
      end
      if (!model.load[j] && dut_data[j] !== data_before[j]) begin
        fail($sformatf("stage %0d data register changed without a valid block", j));
      end
    end
    for (int p = 0; p < Stops; p++) begin
      view_valid  = model.view_valid(p);
      view_parity = hdr_parity_ok(model.hdr[geometry.stage1(p)]);
      if (view[p].valid !== view_valid || view[p].parity_ok !== view_parity) begin
        fail($sformatf(
             "position %0d view valid %b parity_ok %b", p, view[p].valid, view[p].parity_ok));
      end
    end
    if (ring_ready !== model.ring_ready) fail("ring_ready differs from the reference");
    if (grant_valid !== model.grant_valid ||
        (grant_valid && int'(grant_stop) != model.grant_stop)) begin
      fail($sformatf(
           "grant %b/%0d, reference %b/%0d",
           grant_valid,
           grant_stop,
           model.grant_valid,
           model.grant_stop
           ));
    end
    if (events !== model.events) begin
      fail($sformatf("events %p, reference %p", events, model.events));
    end
    if (u_master.block_grant_valid_q !== model.block_grant_valid ||
        (model.block_grant_valid && int'(u_master.block_grant_stop_q) != model.block_grant_stop))
    begin
      fail($sformatf(
           "block grant %b/%0d, reference %b/%0d",
           u_master.block_grant_valid_q,
           u_master.block_grant_stop_q,
           model.block_grant_valid,
           model.block_grant_stop
           ));
    end
    for (int p = 0; p < Stops; p++) begin
      if (stop_events[p] !== model.stop_events[p]) begin
        fail($sformatf(
             "position %0d events %p, reference %p", p, stop_events[p], model.stop_events[p]));
      end
    end
  endfunction

  // Stamps follow from the cycle count alone
  function automatic void check_stamps();
    for (int j = 0; j < Loop; j++) begin
      if (cycle < j + 1) begin
        // A starving stop may already mark these slots
        slot_hdr_t h;
        h = dut_hdr[j];
        if ({h.kind, h.frame, h.ring_ready, h.valid} !== '0) begin
          fail($sformatf("stage %0d not empty before the first stamp", j));
        end
      end else if (hdr_parity_ok(dut_hdr[j])) begin
        int index;
        index = int'((cycle - j - 1) % Loop);
        if (int'(dut_hdr[j].kind) != index % 3 || int'(dut_hdr[j].frame) != index / 3) begin
          fail($sformatf(
               "stage %0d holds kind %0d frame %0d, slot %0d expected",
               j,
               dut_hdr[j].kind,
               dut_hdr[j].frame,
               index
               ));
        end
      end
    end
    if (ring_ready !== (cycle >= 2 * Loop)) fail("ring_ready_o out of step with the second loop");
  endfunction

  // A DataReply for a stop in bypass, which the stop removes or marks
  function automatic bit reply_for_bypass(int p, slot_hdr_t hdr);
    return hdr.valid && hdr.ring_ready && hdr_parity_ok(hdr) && hdr.kind == SlotBlock &&
        hdr.msg == MsgDataReply && hdr.dest == geometry.id_at[p] &&
        !(hdr.update_home && !hdr.home_taken && hdr.requester_taken);
  endfunction

  // Rules seen at each stop's own ports
  function automatic void check_stop_ports();
    for (int p = 0; p < Stops; p++) begin
      slot_hdr_t entering;
      slot_hdr_t leaving;
      bit        acted;
      bit        refill;
      bit        foreign;
      entering = stage1_before[p];
      leaving  = stop_out[p].hdr;
      if (!active_before[p] && leaving != entering && !reply_for_bypass(p, entering))
        fail($sformatf("position %0d changed a slot in bypass", p));
      foreign = entering.reserved && entering.reserved_for != geometry.id_at[p];
      acted   = active_before[p] && entering.ring_ready && hdr_parity_ok(entering);
      refill  = entering.kind == SlotBlock && cmd_before[p].remove && acted;
      if ((!entering.valid || refill) && leaving.valid && foreign && message_of(
              leaving
          ) != message_of(
              entering
          )) begin
        fail($sformatf("position %0d filled a slot reserved for %0d", p, entering.reserved_for));
      end
      if (entering.valid && leaving.valid && !refill) begin
        slot_hdr_t old_message;
        slot_hdr_t new_message;
        old_message = message_of(entering);
        new_message = message_of(leaving);
        {old_message.requester_taken, old_message.home_taken} = '0;
        {new_message.requester_taken, new_message.home_taken} = '0;
        if (old_message != new_message) begin
          fail($sformatf("position %0d replaced a message without emptying the slot", p));
        end
      end
      if (entering.valid && leaving.valid && cmd_before[p].remove && acted && !refill) begin
        fail($sformatf("position %0d removed a message and the slot left full", p));
      end
      if (leaving.kind != entering.kind || leaving.frame != entering.frame) begin
        fail($sformatf("position %0d changed a slot stamp", p));
      end
    end
  endfunction

  // Events, grants and reservations at the master
  function automatic void monitor_master();
    int index;
    if (ring_ready === 1'b1 && ring_ready_rise < 0) ring_ready_rise = cycle;
    count_probe_slot += events.probe_slot;
    count_block_slot += events.block_slot;
    count_probe_busy += events.probe_busy;
    count_notice_busy += events.notice_busy;
    count_block_busy += events.block_busy;
    count_parity += events.parity_error;
    count_grant_change += events.grant_change;
    if (events.parity_error) parity_frames.push_back(events.parity_frame);
    if (events.grant_change) begin
      grant_cycle.push_back(cycle);
      grant_who.push_back(grant_valid ? int'(grant_stop) : -1);
    end
    count_block_grant_change += events.block_grant_change;
    if (events.block_grant_change) begin
      block_grant_cycle.push_back(cycle);
      block_grant_who.push_back(
          u_master.block_grant_valid_q ? int'(u_master.block_grant_stop_q) : -1);
    end

    // The slot that entered the master at this edge
    if (cycle < 1) return;
    index = int'((cycle - 1) % Loop);
    if (index == 0) begin
      loop_reserved = 0;
      loop_block_reserved = 0;
      loop_block_skipped = 0;
      loop_grant_valid = grant_valid;
      loop_grant_stop = grant_stop;
      loop_block_grant_valid = u_master.block_grant_valid_q;
      loop_block_grant_stop = u_master.block_grant_stop_q;
    end
    // Both grants reserve frame 0: its two probe slots and its block slot,
    // unless that block slot comes back holding a block of the holder
    if (!dut_hdr[0].reserved && dut_hdr[0].kind == SlotBlock && dut_hdr[0].frame == 0 &&
        dut_hdr[0].valid && loop_block_grant_valid &&
        int'(dut_hdr[0].source) == loop_block_grant_stop) begin
      loop_block_skipped++;
      block_skipped_loops++;
    end
    // A block slot of another frame is reserved only behind one that came
    // back holding a block nobody took, and the reference model checks which
    if (dut_hdr[0].reserved && dut_hdr[0].kind == SlotBlock) begin
      if (int'(dut_hdr[0].reserved_for) != loop_block_grant_stop) begin
        fail($sformatf(
             "block slot of frame %0d reserved for %0d", dut_hdr[0].frame, dut_hdr[0].reserved_for
             ));
      end
      if (dut_hdr[0].frame == 0) loop_block_reserved++;
      else block_passed_slots++;
    end else if (dut_hdr[0].reserved) begin
      if (loop_reserved == 0) loop_reserved_frame = dut_hdr[0].frame;
      if (dut_hdr[0].frame != frame_t'(loop_reserved_frame) ||
          int'(dut_hdr[0].reserved_for) != loop_grant_stop) begin
        fail("probe reservation outside the loop's frame or for another stop");
      end
      loop_reserved++;
    end
    if (index == Loop - 1) begin
      longint loop_number;
      loop_number = (cycle - 1) / Loop + 1;
      if (loop_grant_valid && loop_number >= 2) begin
        if (loop_reserved != 2)
          fail($sformatf("%0d probe slots reserved in a granted loop", loop_reserved));
        if (loop_reserved_frame != 0) begin
          fail($sformatf("loop %0d reserved frame %0d", loop_number, loop_reserved_frame));
        end
        reserved_loops++;
      end else if (loop_reserved != 0) begin
        fail("probe slots reserved in a loop without a grant");
      end
      if (loop_block_grant_valid && loop_number >= 2) begin
        if (loop_block_reserved + loop_block_skipped != 1)
          fail($sformatf("%0d block slots reserved in a block-granted loop", loop_block_reserved));
        block_reserved_loops++;
      end else if (loop_block_reserved != 0) begin
        fail("block slot reserved in a loop without a block grant");
      end
    end
  endfunction

  task automatic clear_monitor();
    ring_ready_rise = -1;
    for (int p = 0; p < Stops; p++) first_view[p] = -1;
    count_probe_slot = 0;
    count_block_slot = 0;
    count_probe_busy = 0;
    count_notice_busy = 0;
    count_block_busy = 0;
    count_parity = 0;
    count_grant_change = 0;
    count_block_grant_change = 0;
    block_grant_cycle.delete();
    block_grant_who.delete();
    parity_frames.delete();
    grant_cycle.delete();
    grant_who.delete();
  endtask

  // One step of everything, between two rising edges
  always @(negedge clk) begin
    if (!rst_n) begin
      if (!in_reset) begin
        board.reset_flush();
        for (int p = 0; p < Stops; p++) agents[p].reset();
        in_reset = 1;
      end
      model.reset();
      for (int j = 0; j < Loop; j++) begin
        if (dut_hdr[j] !== '0) fail($sformatf("stage %0d not cleared by reset", j));
      end
      if (ring_ready !== 1'b0 || grant_valid !== 1'b0 || events !== '0 ||
          u_master.block_grant_valid_q !== 1'b0) begin
        fail("master outputs not cleared by reset");
      end
      for (int p = 0; p < Stops; p++) begin
        if (view[p].valid !== 1'b0) fail("view valid in reset");
        cmd[p] = '0;
        take[p] = 1'b0;
        stage1_before[p] = '0;
        active_before[p] = 1'b0;
        bypass_before[p] = bypass[p];
      end
    end else begin
      in_reset = 0;
      compare();
      check_stamps();
      check_stop_ports();
      monitor_master();
      for (int p = 0; p < Stops; p++) begin
        board.note_view(p, cycle, view[p].valid);
        if (view[p].valid && first_view[p] < 0) first_view[p] = cycle;
        if (view[p].valid && view[p].hdr.valid) begin
          board.sighting(p, cycle, view[p].hdr, view_data[p]);
        end
        if (bypass_before[p] && view[p].valid) bypass_sightings[p]++;
        bypass_before[p] = bypass[p];
        if (!model.active[p] && reply_for_bypass(p, view[p].hdr)) begin
          ring_msg m;
          m = board.lookup(view[p].hdr);
          if (m != null) begin
            board.bypass_reply(m, p, cycle, !view[p].hdr.update_home || view[p].hdr.home_taken);
          end
        end
        if (stop_events[p].unmatched_block) bypass_reply_events[p]++;
      end
      for (int p = 0; p < Stops; p++) begin
        stop_cmd_t  c;
        line_data_t d;
        logic       t;
        agents[p].decide(cycle, view[p], view_data[p], c, d, t);
        cmd[p] = c;
        insert_data[p] = d;
        take[p] = t;
        model.cmd[p] = c;
        model.insert_data[p] = d;
        model.take[p] = t;
        model.bypass[p] = bypass[p];
        stage1_before[p] = view[p].hdr;
        cmd_before[p] = c;
        active_before[p] = model.active[p];
      end
      for (int p = 0; p <= Stops; p++) model.inject[p] = inject[p];
      model.step();
    end
    for (int j = 0; j < Loop; j++) data_before[j] = dut_data[j];
  end

  // Scenario helpers, run just after a rising edge
  task automatic next_cycle(int n = 1);
    repeat (n) begin
      @(posedge clk);
      #1;
    end
  endtask

  task automatic apply_reset(int cycles);
    @(posedge clk);
    #2;
    rst_n = 1'b0;
    repeat (cycles) @(posedge clk);
    #1;
    rst_n = 1'b1;
    clear_monitor();
  endtask

  task automatic wait_ready();
    while (ring_ready !== 1'b1) next_cycle();
  endtask

  task automatic wait_inserted(ring_msg m, int limit);
    longint start;
    start = cycle;
    while (!m.inserted) begin
      if (cycle - start > limit) begin
        fail($sformatf(
             "message %0d from %0d not inserted after %0d cycles", m.serial, m.sender, limit));
        return;
      end
      next_cycle();
    end
  endtask

  task automatic drain(int loops);
    longint start;
    bit     busy;
    start = cycle;
    for (int p = 0; p < Stops; p++) agents[p].accept_percent = 100;
    forever begin
      busy = board.in_flight() > 0;
      for (int p = 0; p < Stops; p++) if (!agents[p].idle()) busy = 1;
      if (!busy) break;
      if (cycle - start > loops * Loop) begin
        fail($sformatf(
             "traffic not drained after %0d loops, %0d messages in flight", loops, board.in_flight()
             ));
        break;
      end
      next_cycle();
    end
    next_cycle(Loop);
  endtask

  // The block a node or the I/O stop sends to a home
  function automatic msg_e write_msg(int pos);
    return geometry.id_at[pos] == IoStopId ? MsgDmaWrite : MsgWriteBack;
  endfunction

  function automatic int first_node(int not_pos);
    for (int p = 0; p < Stops; p++) begin
      if (p != not_pos && !geometry.is_home(p) && geometry.id_at[p] != IoStopId) return p;
    end
    return -1;
  endfunction

  function automatic int random_other(int pos, bit no_home);
    int p;
    do p = $urandom_range(Stops - 1); while (p == pos || (no_home && geometry.is_home(p)));
    return p;
  endfunction

  // Random traffic of every kind a stop sends
  function automatic ring_msg random_message(int pos);
    int choice;
    int home;
    home = $urandom_range(Cfg.num_homes - 1);
    if (geometry.is_home(pos)) begin
      return board.make_block(pos, MsgDataReply, random_other(pos, 1), 0, home);
    end
    choice = $urandom_range(99);
    if (choice < 55) begin
      return board.make_probe(pos, msg_e'($urandom_range(int'(MsgReadShared), int'(MsgFlushLine))),
                              1'($urandom));
    end else if (choice < 70) begin
      return board.make_notice(pos, home);
    end else if (choice < 85) begin
      return board.make_block(
          pos,
          geometry.id_at[pos] == IoStopId ? MsgDmaWrite : MsgWriteBack,
          geometry.pos_of[HomeStopBase+home],
          0,
          home
      );
    end
    return board.make_block(pos, MsgDataReply, random_other(pos, 1), $urandom_range(99) < 40, home);
  endfunction

  function automatic ring_msg message_avoiding(int pos, int avoid);
    ring_msg m;
    forever begin
      m = random_message(pos);
      if (!(is_block_msg(m.hdr.msg) && m.hdr.dest == geometry.id_at[avoid])) return m;
      board.forget(m);
    end
  endfunction

  bit traffic_on;
  int traffic_percent;

  always @(posedge clk) begin
    #1;
    if (traffic_on && rst_n) begin
      for (int p = 0; p < Stops; p++) begin
        int draw;
        draw = $urandom_range(99);
        if (!agents[p].bypassed && agents[p].send_q.size() < 3 && draw < traffic_percent) begin
          agents[p].queue(random_message(p), cycle);
        end
      end
    end
  end

  // Inject a flipped header bit into the slot on a link when it holds the given
  // message, an empty slot for serial 0 or any slot for a negative serial
  task automatic corrupt_link(int link, int serial, int limit, output frame_t frame,
                              input slot_hdr_t flip = '0);
    int     src;
    longint start;
    src   = (link < Stops) ? geometry.stage1(link) - 1 : Loop - 1;
    start = cycle;
    frame = '0;
    forever begin
      slot_hdr_t h;
      bit        match;
      h = model.hdr[src];
      // Parity finds one flipped bit per slot, so a slot is corrupted only once
      if (!hdr_parity_ok(h)) match = 0;
      else if (serial < 0) match = h.ring_ready;
      else if (serial == 0) match = !h.valid && h.ring_ready;
      else match = h.valid && serial_of(h.line) == serial;
      if (match) begin
        slot_hdr_t mask;
        mask = flip;
        if (mask == '0) mask[$urandom_range($bits(slot_hdr_t)-1)] = 1'b1;
        inject[link] = mask;
        frame = h.frame;
        board.corrupted(h, geometry.slot_index(h), cycle);
        next_cycle();
        inject[link] = '0;
        return;
      end
      if (cycle - start > limit) begin
        fail($sformatf("no slot to corrupt on link %0d", link));
        return;
      end
      next_cycle();
    end
  endtask

  // Tests

  task automatic test_stamp();
    apply_reset(3);
    next_cycle(5 * Loop);
    @(negedge clk);
    #1;
    if (ring_ready_rise != 2 * Loop) fail($sformatf("ring_ready_o rose at %0d", ring_ready_rise));
    for (int p = 0; p < Stops; p++) begin
      if (first_view[p] != Loop + 1 + Padding + 2 * p) begin
        fail($sformatf("position %0d first valid view at %0d", p, first_view[p]));
      end
    end
    if (count_probe_slot != 8 * Frames || count_block_slot != 4 * Frames) begin
      fail($sformatf(
           "four loops gave %0d probe and %0d block slots", count_probe_slot, count_block_slot));
    end
    if (count_probe_busy != 0 || count_block_busy != 0) fail("busy slots on an idle ring");
  endtask

  task automatic test_first_insert();
    for (int p = 0; p < Stops; p++) begin
      ring_msg probe;
      ring_msg block;
      int      first;
      apply_reset(2);
      probe = board.make_probe(p, MsgReadShared, 0);
      if (geometry.is_home(p)) begin
        block = board.make_block(p, MsgDataReply, first_node(p), 0, 0);
      end else begin
        block = board.make_block(
            p,
            geometry.id_at[p] == IoStopId ? MsgDmaWrite : MsgWriteBack,
            geometry.pos_of[HomeStopBase],
            0,
            0
        );
      end
      agents[p].queue(probe, cycle);
      agents[p].queue(block, cycle);
      first = Loop + 1 + Padding + 2 * p;
      wait_inserted(block, 4 * Loop);
      if (probe.insert_cycle != first || block.insert_cycle != first + 2) begin
        fail($sformatf(
             "position %0d inserted at %0d and %0d, first valid view %0d",
             p,
             probe.insert_cycle,
             block.insert_cycle,
             first
             ));
      end
      drain(4);
    end

    // Every stop sends in the cycle ring_ready_o is first seen
    apply_reset(2);
    wait_ready();
    for (int p = 0; p < Stops; p++) begin
      agents[p].queue(board.make_probe(p, MsgReadUnique, 1'(p)), cycle);
      agents[p].queue(random_message(p), cycle);
    end
    drain(8);
  endtask

  task automatic test_probe_loop();
    apply_reset(2);
    wait_ready();

    // No responders: every probe comes back with an empty field
    for (int p = 0; p < Stops; p++) begin
      agents[p].queue(board.make_probe(p, MsgReadShared, 0), cycle);
      agents[p].queue(board.make_probe(p, MsgUpgrade, 1), cycle);
    end
    drain(8);
    foreach (board.msgs[s]) begin
      if (board.msgs[s].resp_got != RespNone) fail($sformatf("probe %0d got an answer", s));
    end

    // Every stop answers: the next stop downstream of the sender wins
    for (int p = 0; p < Stops; p++) begin
      agents[p].fixed_respond = 1;
      agents[p].fixed_resp = RespNone;
      case (p % 3)
        0: agents[p].fixed_resp.ack = 1;
        1: agents[p].fixed_resp.nack = 1;
        default: begin
          agents[p].fixed_resp.ack = 1;
          agents[p].fixed_resp.exclusive = 1;
        end
      endcase
    end
    for (int p = 0; p < Stops; p++) begin
      ring_msg even;
      ring_msg odd;
      int      next;
      even = board.make_probe(p, MsgReadUnique, 0);
      odd  = board.make_probe(p, MsgFlushLine, 1);
      agents[p].queue(even, cycle);
      agents[p].queue(odd, cycle);
      drain(4);
      next = (p + 1) % Stops;
      if (even.resp_got != agents[next].fixed_resp || odd.resp_got != agents[next].fixed_resp ||
          even.resp_writer != next || odd.resp_writer != next) begin
        fail($sformatf(
             "probes of %0d answered by %0d/%0d with %b/%b",
             p,
             even.resp_writer,
             odd.resp_writer,
             even.resp_got,
             odd.resp_got
             ));
      end
    end
    for (int p = 0; p < Stops; p++) agents[p].fixed_respond = 0;

    // Notices from every node to every home
    for (int p = 0; p < Stops; p++) begin
      if (geometry.is_home(p)) continue;
      for (int h = 0; h < Cfg.num_homes; h++) agents[p].queue(board.make_notice(p, h), cycle);
    end
    drain(8);
    if (board.notices_done == 0) fail("no notice reached its home");
  endtask

  task automatic test_refill();
    int      node;
    int      next;
    int      home;
    ring_msg first;
    ring_msg second;
    ring_msg downstream;
    ring_msg back;
    ring_msg reply;
    longint  back_at;
    longint  arrive;

    apply_reset(2);
    wait_ready();

    // A node empties its returning probe's slot and may not refill it
    node  = first_node(-1);
    next  = (node + 1) % Stops;
    first = board.make_probe(node, MsgReadShared, 0);
    agents[node].queue(first, cycle);
    wait_inserted(first, 2 * Loop);
    back_at = first.insert_cycle + Loop;
    second = board.make_probe(node, MsgReadShared, 0);
    downstream = board.make_probe(next, MsgReadShared, 0);
    agents[node].queue(second, cycle, back_at);
    agents[next].queue(downstream, cycle, back_at + 2);
    while (cycle < back_at + 1) next_cycle();
    if (stop_out[node].hdr.valid || stop_out[node].hdr.frame != first.frame ||
        stop_out[node].hdr.kind != first.kind) begin
      fail("the removed probe's slot did not leave the node empty");
    end
    drain(4);
    if (second.insert_cycle == back_at) fail("node refilled the probe slot it emptied");
    if (downstream.insert_cycle != back_at + 2 || downstream.frame != first.frame) begin
      fail($sformatf("the emptied slot was not free at the next stop (%0d)", downstream.insert_cycle
           ));
    end

    // A home takes a write-back and refills the block slot in the same pass
    for (int h = 0; h < Cfg.num_homes; h++) begin
      home = geometry.pos_of[HomeStopBase+h];
      back = board.make_block(node, MsgWriteBack, home, 0, h);
      agents[node].queue(back, cycle);
      wait_inserted(back, 2 * Loop);
      arrive = back.insert_cycle + geometry.distance(node, home);
      reply  = board.make_block(home, MsgDataReply, next, 0, h);
      agents[home].queue(reply, cycle, arrive);
      while (cycle < arrive + 1) next_cycle();
      if (!stop_out[home].hdr.valid || serial_of(stop_out[home].hdr.line) != reply.serial) begin
        fail("home did not refill the block slot it emptied");
      end
      drain(4);
      if (back.remover != home || back.remove_cycle != arrive || reply.insert_cycle != arrive ||
          reply.frame != back.frame) begin
        fail($sformatf(
             "home refill: write-back removed at %0d, reply inserted at %0d",
             back.remove_cycle,
             reply.insert_cycle
             ));
      end
    end
    if (board.refills < Cfg.num_homes) fail("no home refill seen");

    // A node takes its reply and sends a write-back in the same block slot
    home  = geometry.pos_of[HomeStopBase];
    reply = board.make_block(home, MsgDataReply, node, 0, 0);
    agents[home].queue(reply, cycle);
    wait_inserted(reply, 2 * Loop);
    arrive = reply.insert_cycle + geometry.distance(home, node);
    back   = board.make_block(node, MsgWriteBack, geometry.pos_of[HomeStopBase], 0, 0);
    agents[node].queue(back, cycle, arrive);
    while (cycle < arrive + 1) next_cycle();
    drain(4);
    if (reply.remover != node || reply.remove_cycle != arrive || back.insert_cycle != arrive ||
        back.frame != reply.frame) begin
      fail($sformatf(
           "node refill: reply removed at %0d, write-back inserted at %0d",
           reply.remove_cycle,
           back.insert_cycle
           ));
    end
  endtask

  // Block grant
  // The bound on a waiting block's insertion with r other requesters in the
  // rotation, in loops: one or two loops before it asks, two for its bit to
  // reach a closed window, five per holder ahead of it, two for the reserved
  // slot to reach it empty.
  function automatic int block_bound(int others);
    return (6 + 5 * others) * Loop;
  endfunction

  task automatic test_block_grant();
    int      home;
    int      victim;
    int      dest;
    int      probe_stop;
    int      requesters [$];
    ring_msg stuck;
    ring_msg probe;
    ring_msg block;
    ring_msg waiting    [int];
    longint  start;
    int      both_loops;
    int      holders    [$];

    apply_reset(2);
    wait_ready();

    // A home stream fills every block slot leaving home 0. The node right after
    // it sends a write-back that only the block grant lets out.
    home   = geometry.pos_of[HomeStopBase];
    victim = home + 1;
    dest   = victim + 1;
    while (dest + 1 < Stops && !geometry.is_home(dest + 1)) dest++;
    stuck = board.make_block(victim, MsgWriteBack, geometry.pos_of[HomeStopBase], 0, 0);
    start = cycle + 2 * Loop;
    while (!stuck.inserted && cycle - start <= 2 * block_bound(
        0
    )) begin
      while (agents[home].send_q.size() < 3) begin
        agents[home].queue(board.make_block(home, MsgDataReply, dest, 0, 0), cycle);
      end
      if (cycle == start) agents[victim].queue(stuck, cycle);
      next_cycle();
    end
    if (!stuck.inserted) begin
      fail("the write-back behind the home stream never left");
    end else begin
      $display("block_grant: write-back inserted %0d cycles after queueing, bound %0d",
               stuck.insert_cycle - start, block_bound(0));
      if (stuck.insert_cycle - start > block_bound(0)) fail("write-back waited past the bound");
      if (stuck.insert_cycle - start < Loop) fail("the home stream did not hold the write-back");
      if (!stuck.in_reserved_slot || stuck.frame != 0 || stuck.kind != SlotBlock) begin
        fail("write-back did not leave in the reserved block slot of frame 0");
      end
    end
    if (block_grant_who.size() == 0 || block_grant_who[0] != int'(geometry.id_at[victim])) begin
      fail("the block grant did not go to the waiting node");
    end
    drain(20);
    next_cycle(4 * Loop);
    if (u_master.block_grant_valid_q) fail("block grant still held after the stream");

    // Probe and block grants held by different stops at once
    probe_stop = first_node(-1);
    probe = board.make_probe(probe_stop, MsgReadUnique, 1);
    probe.reserved_only = 1;
    probe.hdr.escalated = 1;
    agents[probe_stop].force_starving = 1;
    agents[probe_stop].queue(probe, cycle);
    block = board.make_block(home, MsgDataReply, probe_stop, 0, 0);
    block.reserved_only = 1;
    agents[home].queue(block, cycle);
    both_loops = 0;
    start = cycle;
    while (!(probe.inserted && block.inserted) && cycle - start < 20 * Loop) begin
      if (int'((cycle - 1) % Loop) == 0 && grant_valid && u_master.block_grant_valid_q) begin
        if (int'(grant_stop) != int'(geometry.id_at[probe_stop]) ||
            int'(u_master.block_grant_stop_q) != int'(geometry.id_at[home])) begin
          fail("grants held by the wrong stops");
        end
        both_loops++;
      end
      next_cycle();
    end
    agents[probe_stop].force_starving = 0;
    if (!probe.inserted || !block.inserted) fail("escalated probe or reserved block not sent");
    if (both_loops == 0) fail("the two grants were never held at once");
    if (!probe.in_reserved_slot || !block.in_reserved_slot) fail("sent outside reserved slots");
    drain(20);
    next_cycle(4 * Loop);

    // Rotation: every stop but home 0 holds a block that only a reserved slot takes
    for (int p = 0; p < Stops; p++) begin
      ring_msg m;
      if (p == home) continue;
      if (geometry.is_home(p)) m = board.make_block(p, MsgDataReply, first_node(p), 0, 0);
      else m = board.make_block(p, write_msg(p), home, 0, 0);
      m.reserved_only = 1;
      agents[p].queue(m, cycle);
      waiting[p] = m;
      requesters.push_back(p);
    end
    start = cycle;
    while (cycle - start <= block_bound(
        requesters.size() - 1
    ) + Loop) begin
      bit all;
      all = 1;
      foreach (waiting[p]) if (!waiting[p].inserted) all = 0;
      if (all) break;
      next_cycle();
    end
    foreach (waiting[p]) begin
      if (!waiting[p].inserted) begin
        fail($sformatf("block of position %0d not sent", p));
      end else if (waiting[p].insert_cycle - start > block_bound(requesters.size() - 1)) begin
        fail($sformatf(
             "block of position %0d took %0d cycles, bound %0d",
             p,
             waiting[p].insert_cycle - start,
             block_bound(
                 requesters.size() - 1
             )
             ));
      end
    end
    drain(20);
    next_cycle(4 * Loop);

    // Each requester held the grant once, in stop-id order from the pointer
    foreach (block_grant_who[i]) if (block_grant_who[i] >= 0) holders.push_back(block_grant_who[i]);
    if (holders.size() < requesters.size() + 2) begin
      fail($sformatf("%0d block grants for %0d requesters", holders.size(), requesters.size()));
    end else begin
      int wraps;
      wraps = 0;
      for (int i = 3; i < holders.size(); i++) if (holders[i] <= holders[i-1]) wraps++;
      if (wraps > 1 || holders.size() != requesters.size() + 2) begin
        fail("block grants out of round-robin order");
      end
    end
    if (u_master.block_grant_valid_q) fail("block grant still held at the end");
    $display(
        "block_grant: %0d block grant changes, %0d reserved block loops, %0d left unreserved after the holder's block",
        count_block_grant_change, block_reserved_loops, block_skipped_loops);
  endtask

  // Dirty replies: the nearer taker marks the block, the farther removes it
  task automatic test_delivery();
    int cases;
    apply_reset(2);
    wait_ready();
    cases = 0;
    for (int owner = 0; owner < Stops; owner++) begin
      for (int requester = 0; requester < Stops; requester++) begin
        for (int h = 0; h < Cfg.num_homes; h++) begin
          ring_msg reply;
          int      home;
          bit      requester_first;
          home = geometry.pos_of[HomeStopBase+h];
          if (geometry.is_home(owner) || geometry.is_home(requester) || owner == requester)
            continue;
          if (Stops > 6 && $urandom_range(2) != 0) continue;
          requester_first = geometry.distance(owner, requester) < geometry.distance(owner, home);
          reply = board.make_block(owner, MsgDataReply, requester, 1, h);
          agents[home].accept_percent = (cases % 3 == 2) ? 0 : 100;
          agents[owner].queue(reply, cycle);
          wait_inserted(reply, 4 * Loop);
          if (agents[home].accept_percent == 0) begin
            while (!reply.seen.exists(home)) next_cycle();
            next_cycle();
            agents[home].accept_percent = 100;
          end
          drain(6);
          if (!(reply.requester_took && reply.home_took)) fail("dirty reply missed a taker");
          if (reply.remover != ((requester_first || reply.passes > 0) ? home : requester)) begin
            fail($sformatf(
                 "dirty reply from %0d to %0d via home %0d removed by %0d",
                 owner,
                 requester,
                 home,
                 reply.remover
                 ));
          end
          cases++;
        end
      end
    end
    if (cases < 3) fail("too few delivery cases");
  endtask

  task automatic test_bypass();
    int off;
    int sender;
    apply_reset(2);
    wait_ready();
    for (int p = 0; p < Stops; p++) begin
      agents[p].fixed_respond = 1;
      agents[p].fixed_resp = probe_resp_t'(4'(1 + p % 4));
    end
    off = first_node(0);
    for (int p = 0; p < Stops; p++) if (!geometry.is_home(p) && p > off && p < Stops - 1) off = p;
    sender = (off + Stops - 1) % Stops;

    bypass[off] = 1'b1;
    agents[off].bypassed = 1;
    agents[off].bypass_since = cycle;
    for (int round = 0; round < 3; round++) begin
      ring_msg probe;
      probe = board.make_probe(sender, MsgReadShared, 1'(round));
      agents[sender].queue(probe, cycle);
      for (int p = 0; p < Stops; p++) begin
        if (p != off && p != sender) agents[p].queue(message_avoiding(p, off), cycle);
      end
      drain(6);
      if (probe.resp_writer != (off + 1) % Stops) begin
        fail($sformatf("probe past the bypassed stop answered by %0d", probe.resp_writer));
      end
    end
    if (bypass_sightings[off] != 0) fail("bypassed stop showed a valid view");
    if (agents[off].junk_commands < Loop) fail("bypassed agent drove too few commands");

    // Back on the ring
    bypass[off] = 1'b0;
    agents[off].bypassed = 0;
    next_cycle(2);
    begin
      ring_msg probe;
      ring_msg own;
      probe = board.make_probe(sender, MsgReadShared, 0);
      own   = board.make_probe(off, MsgReadUnique, 1);
      agents[sender].queue(probe, cycle);
      agents[off].queue(own, cycle);
      drain(6);
      if (probe.resp_writer != off) fail("stop back from bypass did not answer");
      if (!own.resp_read) fail("stop back from bypass could not send");
    end
    for (int p = 0; p < Stops; p++) agents[p].fixed_respond = 0;
  endtask

  // Replies that reach their requester's stop in bypass. A plain reply is
  // removed there, and one that the home still needs is marked and removed by
  // the home, so neither comes round again and the other stops' blocks keep
  // finding slots.
  task automatic test_bypass_reply();
    int      off;
    int      home;
    int      other;
    ring_msg plain [2];
    ring_msg dirty;
    ring_msg after;
    apply_reset(2);
    wait_ready();
    home = geometry.pos_of[HomeStopBase];
    off = first_node(0);
    other = first_node(off);
    bypass[off] = 1'b1;
    agents[off].bypassed = 1;
    agents[off].bypass_since = cycle;
    next_cycle(2);

    foreach (plain[i]) begin
      plain[i] = board.make_block(home, MsgDataReply, off, 0, 0);
      agents[home].queue(plain[i], cycle);
    end
    dirty = board.make_block(other, MsgDataReply, off, 1, 0);
    agents[other].queue(dirty, cycle);
    drain(6);

    foreach (plain[i]) begin
      if (!plain[i].removed || plain[i].remover != off) begin
        fail($sformatf(
             "reply %0d for the stop in bypass removed by %0d (removed %0b)",
             plain[i].serial,
             plain[i].remover,
             plain[i].removed
             ));
      end else if (plain[i].remove_cycle != plain[i].insert_cycle + geometry.distance(
              home, off
          )) begin
        fail($sformatf(
             "reply %0d removed at %0d, not on its first pass",
             plain[i].serial,
             plain[i].remove_cycle
             ));
      end
    end
    if (!dirty.removed || !dirty.home_took || !dirty.bypass_taken)
      fail("reply with a home copy not left to its home by the stop in bypass");
    if (bypass_reply_events[off] != 3)
      fail($sformatf("stop in bypass counted %0d replies, sent 3", bypass_reply_events[off]));

    // Back on the ring, the stop takes its replies again
    bypass[off] = 1'b0;
    agents[off].bypassed = 0;
    next_cycle(2);
    after = board.make_block(home, MsgDataReply, off, 0, 0);
    agents[home].queue(after, cycle);
    drain(4);
    if (!after.requester_took || after.remover != off || after.bypass_taken)
      fail("stop back from bypass did not take its reply");
    if (bypass_reply_events[off] != 3) fail("reply counted as dropped after the stop came back");
  endtask

  task automatic test_parity();
    frame_t  expect_frames[$];
    frame_t  frame;
    ring_msg probe;
    ring_msg block;
    int      dest;
    int      sender;
    apply_reset(2);
    wait_ready();
    for (int p = 0; p < Stops; p++) begin
      agents[p].fixed_respond = 1;
      agents[p].fixed_resp = RespNone;
      agents[p].fixed_resp.ack = 1;
    end

    // An empty slot
    corrupt_link(0, 0, 4 * Loop, frame);
    expect_frames.push_back(frame);
    next_cycle(Loop);

    // A probe two stops after its sender
    sender = 0;
    probe  = board.make_probe(sender, MsgReadShared, 0);
    agents[sender].queue(probe, cycle);
    wait_inserted(probe, 2 * Loop);
    corrupt_link(2, probe.serial, Loop, frame);
    expect_frames.push_back(frame);
    drain(4);
    if (!probe.lost || probe.removed) fail("corrupted probe was not lost");

    // A block before its destination
    dest = Stops - 1;
    while (geometry.is_home(dest)) dest--;
    block = board.make_block(0, geometry.is_home(0) ? MsgDataReply : MsgWriteBack, dest, 0, 0);
    agents[0].queue(block, cycle);
    wait_inserted(block, 2 * Loop);
    corrupt_link(dest, block.serial, Loop, frame);
    expect_frames.push_back(frame);
    drain(4);
    if (!block.lost || block.removed) fail("corrupted block was not lost");

    // A probe freed at the master whose trailing slot already holds an answer
    probe = board.make_probe(sender, MsgReadShared, 1);
    agents[sender].queue(probe, cycle);
    wait_inserted(probe, 2 * Loop);
    corrupt_link(Stops, probe.serial, Loop, frame);
    expect_frames.push_back(frame);
    next_cycle(2);
    if (stop_out[Stops-1].hdr.resp == RespNone) fail("trailing slot carried no answer to clear");
    next_cycle();
    if (dut_hdr[0].resp != RespNone || dut_hdr[0].kind != probe.kind) begin
      fail("master did not clear the freed probe's trailing answer");
    end
    drain(4);

    // A failing slot's starvation mask is not collected, so a flipped mask bit
    // of a stop that never asked grants nothing
    begin
      slot_hdr_t flip;
      flip = '0;
      flip.starving[geometry.id_at[Stops-1]] = 1'b1;
      corrupt_link(Stops, 0, 4 * Loop, frame, flip);
      expect_frames.push_back(frame);
      next_cycle(3 * Loop);
      if (count_grant_change != 0) fail("a failing slot's mask produced a grant");
    end

    // A new probe after the freed one gets only its own answer
    probe = board.make_probe(sender, MsgReadShared, 1);
    agents[sender].queue(probe, cycle);
    drain(4);
    if (probe.resp_writer != 1) fail("probe after a freed slot answered wrongly");

    if (count_parity != expect_frames.size()) begin
      fail($sformatf("%0d parity errors counted for %0d flips", count_parity, expect_frames.size()
           ));
    end
    foreach (expect_frames[i]) begin
      if (i < parity_frames.size() && parity_frames[i] != expect_frames[i]) begin
        fail($sformatf(
             "parity error %0d recorded frame %0d, flipped in frame %0d",
             i,
             parity_frames[i],
             expect_frames[i]
             ));
      end
    end
    for (int p = 0; p < Stops; p++) agents[p].fixed_respond = 0;
  endtask

  // Starving stops take the grant in turn, each for as long as it asks
  task automatic test_grant();
    int      requesters[$];
    int      order     [$];
    longint  released  [int];
    ring_msg waiting   [int] [$];
    int      changes;

    apply_reset(2);
    wait_ready();
    traffic_percent = 15;
    traffic_on = 1;
    next_cycle(2 * Loop);

    requesters.push_back(first_node(-1));
    requesters.push_back(geometry.pos_of[HomeStopBase]);
    requesters.push_back(geometry.pos_of[Cfg.num_nodes-1]);
    if (Cfg.io_present) requesters.push_back(geometry.pos_of[IoStopId]);
    foreach (requesters[i]) begin
      int      p;
      ring_msg m;
      p = requesters[i];
      agents[p].force_starving = 1;
      if (!geometry.is_home(p)) begin
        m = board.make_probe(p, MsgReadUnique, 1'(i));
        m.reserved_only = 1;
        m.hdr.escalated = 1;
        agents[p].queue(m, cycle);
        waiting[p].push_back(m);
      end
      // A home in random traffic rests after each of its blocks and so may
      // never ask for the block grant, which the block_grant test covers
      if (!geometry.is_home(p)) begin
        m = board.make_block(p, write_msg(p), geometry.pos_of[HomeStopBase], 0, 0);
        m.reserved_only = 1;
        agents[p].queue(m, cycle);
        waiting[p].push_back(m);
      end
    end

    // Expected order: stop ids upward from zero
    for (int id = 0; id < NumStopIds; id++) begin
      foreach (requesters[i]) if (geometry.id_at[requesters[i]] == id) order.push_back(id);
    end

    // Release each stop once its reserved messages are in and it holds the
    // probe grant. A home has nothing to send, so it holds its bit until
    // the grant reaches it.
    changes = grant_who.size();
    while (released.size() < requesters.size()) begin
      foreach (requesters[i]) begin
        int p;
        bit done;
        p = requesters[i];
        done = 1;
        if (waiting.exists(p)) begin
          ring_msg list[$];
          list = waiting[p];
          foreach (list[k]) if (!list[k].inserted) done = 0;
        end
        if (done && !released.exists(
                p
            ) && grant_valid && int'(grant_stop) == geometry.id_at[p]) begin
          agents[p].force_starving = 0;
          released[p] = cycle;
        end
      end
      if (cycle > 200 * Loop) begin
        fail("starving stops were not all served");
        break;
      end
      next_cycle();
    end
    traffic_on = 0;
    drain(20);
    next_cycle(3 * Loop);

    // Grant history: each requester in order, then none
    if (grant_who.size() - changes != order.size() + 1) begin
      fail($sformatf(
           "%0d grant changes for %0d requesters", grant_who.size() - changes, order.size()));
    end else begin
      foreach (order[i]) begin
        int     p;
        longint start;
        longint stop;
        p = geometry.pos_of[order[i]];
        start = grant_cycle[changes+i];
        stop = grant_cycle[changes+i+1];
        if (grant_who[changes+i] != order[i]) begin
          fail($sformatf(
               "grant %0d went to stop %0d, expected %0d", i, grant_who[changes+i], order[i]));
        end
        if (stop <= released[p] || stop > released[p] + 3 * Loop + 1) begin
          fail($sformatf(
               "grant of stop %0d ended at %0d, released at %0d", order[i], stop, released[p]));
        end
        if (start > released[p]) fail("grant started after the stop was served");
      end
      if (grant_who[grant_who.size()-1] != -1) fail("grant still held at the end");
    end
    foreach (waiting[p]) begin
      ring_msg list[$];
      list = waiting[p];
      foreach (list[k]) begin
        if (!list[k].in_reserved_slot) fail("escalated message outside a reserved slot");
      end
    end
    if (reserved_loops < order.size()) fail("too few reserved loops");
  endtask

  task automatic test_reset_mid();
    for (int round = 0; round < 3; round++) begin
      ring_msg probe;
      int      p;
      apply_reset(2 + round);
      p = (round * 2) % Stops;
      probe = board.make_probe(p, MsgReadShared, 0);
      agents[p].queue(probe, cycle);
      wait_ready();
      if (probe.insert_cycle != Loop + 1 + Padding + 2 * p) begin
        fail($sformatf("first probe after reset inserted at %0d", probe.insert_cycle));
      end
      traffic_percent = 30;
      traffic_on = 1;
      next_cycle(3 * Loop + $urandom_range(Loop));
      traffic_on = 0;
    end
    // A reset during the stamping loop
    apply_reset(2);
    next_cycle(Loop / 2);
    apply_reset(1);
    wait_ready();
    traffic_on = 1;
    next_cycle(4 * Loop);
    traffic_on = 0;
    drain(20);
  endtask

  task automatic test_illegal();
    int total[9];
    apply_reset(2);
    for (int p = 0; p < Stops; p++) agents[p].illegal = 1;
    agents[0].force_starving = 1;
    next_cycle(2 * Loop);
    traffic_percent = 25;
    traffic_on = 1;
    next_cycle(40 * Loop);
    traffic_on = 0;
    agents[0].force_starving = 0;
    drain(20);
    for (int p = 0; p < Stops; p++) begin
      agents[p].illegal = 0;
      for (int c = 0; c < 9; c++) total[c] += agents[p].illegal_counts[c];
    end
    for (int c = 0; c < 9; c++) begin
      if (total[c] == 0) fail($sformatf("illegal command kind %0d never tried", c));
    end
  endtask

  task automatic test_random();
    int     cycles;
    int     off;
    longint off_until;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 300 * Loop;
    apply_reset(2);
    wait_ready();
    for (int p = 0; p < Stops; p++) begin
      agents[p].respond_percent = 30;
      agents[p].accept_percent = geometry.is_home(p) ? 80 : 100;
      agents[p].starve_after = 4 * Loop;
    end
    traffic_percent = 20;
    traffic_on = 1;
    off = -1;
    off_until = 0;
    repeat (cycles) begin
      next_cycle();
      if ($urandom_range(999) == 0) begin
        frame_t frame;
        corrupt_link($urandom_range(Stops), -1, Loop, frame);
      end
      if (off < 0 && $urandom_range(299) == 0) begin
        int p;
        bit quiet;
        p = $urandom_range(Stops - 1);
        quiet = agents[p].idle() && !agents[p].starving() && board.in_flight_from(p) == 0;
        if (!geometry.is_home(p) && geometry.id_at[p] != IoStopId && quiet) begin
          off = p;
          off_until = cycle + $urandom_range(50, 300);
          bypass[p] = 1'b1;
          agents[p].bypassed = 1;
          agents[p].bypass_since = cycle;
        end
      end else if (off >= 0 && cycle >= off_until) begin
        bypass[off] = 1'b0;
        agents[off].bypassed = 0;
        off = -1;
      end
    end
    traffic_on = 0;
    if (off >= 0) begin
      bypass[off] = 1'b0;
      agents[off].bypassed = 0;
    end
    drain(60);
    $display("random: %0d probes, %0d notices, %0d blocks, %0d answers, %0d refills, %0d takes",
             board.probes_done, board.notices_done, board.blocks_done, board.responses,
             board.refills, board.takes);
    $display("random: %0d reserved inserts, %0d lost, %0d parity errors, %0d grant changes",
             board.reserved_inserts, board.lost_count, count_parity, count_grant_change);
    $display("random: %0d block slots reserved after one that came back untaken",
             block_passed_slots);
    if (board.probes_done < cycles / 20 || board.blocks_done < cycles / 40 ||
        board.responses == 0 || board.refills == 0 || board.takes == 0) begin
      fail("random traffic too thin");
    end
  endtask

  initial begin
    string test;
    traffic_on = 0;
    traffic_percent = 20;
    clear_monitor();
    for (int p = 0; p < Stops; p++) begin
      bypass_sightings[p] = 0;
      bypass_reply_events[p] = 0;
    end
    reserved_loops = 0;
    if (!$value$plusargs("test=%s", test)) test = "random";
    $display("ring test %s: %0d stops, %0d frames, %0d padding stages", test, Stops, Frames,
             Padding);
    #1;
    case (test)
      "stamp": test_stamp();
      "first_insert": test_first_insert();
      "probe_loop": test_probe_loop();
      "refill": test_refill();
      "delivery": test_delivery();
      "bypass": test_bypass();
      "bypass_reply": test_bypass_reply();
      "parity": test_parity();
      "grant": test_grant();
      "block_grant": test_block_grant();
      "reset_mid": test_reset_mid();
      "illegal": test_illegal();
      "random": test_random();
      default: $fatal(1, "unknown test %s", test);
    endcase
    board.final_check();
    if (board.errors != 0 || errors != 0) begin
      $fatal(1, "%0d scoreboard and %0d testbench errors", board.errors, errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
  end

endmodule
