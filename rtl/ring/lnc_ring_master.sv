// Ring master. It owns the padding stages that bring the loop to three slots
// per frame, and every slot is rewritten as it enters the first of them. After
// reset the first loop stamps kind and frame into empty slots and the second
// sets ring_ready. From then on it frees slots that fail parity, collects and
// clears both starvation masks, and runs two round-robin grants. The probe
// grant reserves the two probe slots of frame 0 in every loop, and the block
// grant its block slot, except when that slot comes back with a block the
// holder sent. A reserved block slot that comes back with a block nobody
// took passes its reservation on to the next block slot.
module lnc_ring_master #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
) (
    input  logic                  clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  lnc_pkg::slot_t        slot_i,
    output lnc_pkg::slot_t        slot_o,
    output logic                  ring_ready_o,
    output logic                  grant_valid_o,
    output lnc_pkg::stop_id_t     grant_stop_o,
    output lnc_pkg::ring_events_t events_o
);

  import lnc_pkg::*;

  localparam int Padding = ring_padding(Cfg);
  localparam int unsigned Stages = (Padding < 1) ? 1 : Padding;
  localparam int unsigned NumFrames = Cfg.num_frames;
  localparam frame_t LastFrame = frame_t'(NumFrames - 1);
  localparam frame_t BlockFrame = frame_t'(0);
  // The probe reservation stays on one frame. A reserved slot that still
  // carries an older message then comes round empty on the next loop, since
  // nobody else may fill it, so the holder sends an escalated probe every two
  // loops and the escalation records last from one pass to the next.
  localparam frame_t ProbeFrame = frame_t'(0);

  if (Padding < 1) begin : g_bad_padding
    $fatal(1, "lnc_ring_master: %0d frames leave %0d padding stages", NumFrames, Padding);
  end

  if (NumFrames < 2 || NumFrames > MaxFrames) begin : g_bad_frames
    $fatal(1, "lnc_ring_master: %0d frames is outside 2 to %0d", NumFrames, MaxFrames);
  end

  // Stops that exist in this configuration
  function automatic stop_mask_t present_stops(int unsigned nodes, int unsigned homes, bit io);
    stop_mask_t mask;
    mask = '0;
    for (int unsigned i = 0; i < nodes; i++) begin
      mask[i] = 1'b1;
    end
    for (int unsigned i = 0; i < homes; i++) begin
      mask[HomeStopBase+i] = 1'b1;
    end
    if (io) begin
      mask[IoStopId] = 1'b1;
    end
    return mask;
  endfunction

  localparam stop_mask_t StopsPresent = present_stops(Cfg.num_nodes, Cfg.num_homes, Cfg.io_present);

  typedef enum logic [1:0] {
    PhaseStamp,
    PhaseReadyLoop,
    PhaseRun
  } phase_e;

  // Slot position
  phase_e     phase_q;
  slot_kind_e kind_q;
  frame_t     frame_q;
  logic       loop_end;
  logic       checking;

  assign loop_end = (kind_q == SlotBlock) && (frame_q == LastFrame);
  assign checking = phase_q != PhaseStamp;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      phase_q <= PhaseStamp;
      kind_q  <= SlotProbeEven;
      frame_q <= '0;
    end else begin
      unique case (kind_q)
        SlotProbeEven: kind_q <= SlotProbeOdd;
        SlotProbeOdd:  kind_q <= SlotBlock;
        default:       kind_q <= SlotProbeEven;
      endcase
      if (kind_q == SlotBlock) begin
        frame_q <= (frame_q == LastFrame) ? '0 : frame_q + 1'b1;
      end
      if (loop_end && phase_q != PhaseRun) begin
        phase_q <= (phase_q == PhaseStamp) ? PhaseReadyLoop : PhaseRun;
      end
    end
  end

  // Grant state
  logic             grant_valid_q;
  stop_id_t         grant_stop_q;
  stop_mask_t       seen_q;
  logic             block_grant_valid_q;
  stop_id_t         block_grant_stop_q;
  stop_mask_t       block_seen_q;

  // Parity check and the fresh header
  logic             parity_fail;
  logic             restamp;
  logic             reserve_here;
  stop_id_t         reserve_for;
  logic       [2:0] trail_q;
  logic             clear_resp;
  slot_hdr_t        hdr_in;
  slot_hdr_t        fresh;
  slot_hdr_t        kept;
  slot_hdr_t        hdr_d;

  assign hdr_in = slot_i.hdr;
  assign parity_fail = checking && !hdr_parity_ok(hdr_in);
  assign restamp = !checking || parity_fail;
  // A reserved block slot that comes back holding a block of the holder was
  // used by it a loop ago, and a stop rests for two loops after such an
  // insert. We leave that pass unreserved, so the stop that takes the block
  // can refill the slot.
  logic block_used;

  assign block_used = !restamp && hdr_in.valid && hdr_in.source == block_grant_stop_q;

  // A block of another stop that comes back still reserved for the holder
  // went all the way round untaken, because a home whose buffers are full
  // leaves a block on the ring. It can circulate for many loops, and the
  // reservation on its slot serves nobody meanwhile, so we also reserve the
  // next block slot. The slot keeps its own reservation too, and reaches the
  // holder empty once the home has taken the block.
  logic block_round;
  logic block_owed_q;

  assign block_round = !restamp && hdr_in.valid && hdr_in.reserved &&
      hdr_in.reserved_for == block_grant_stop_q && !block_used;

  always_comb begin
    reserve_here = 1'b0;
    reserve_for  = '0;
    if (kind_q == SlotBlock) begin
      reserve_here = block_grant_valid_q && (frame_q == BlockFrame || block_owed_q) && !block_used;
      reserve_for  = reserve_here ? block_grant_stop_q : '0;
    end else begin
      reserve_here = grant_valid_q && (frame_q == ProbeFrame);
      reserve_for  = reserve_here ? grant_stop_q : '0;
    end
  end

  // A freed probe may already have collected answers in the trailing slot of
  // its parity, three slots behind. Nobody would clear them, so we do.
  assign clear_resp = trail_q[2];

  always_comb begin
    fresh              = '0;
    fresh.kind         = kind_q;
    fresh.frame        = frame_q;
    fresh.ring_ready   = checking;
    fresh.reserved     = reserve_here;
    fresh.reserved_for = reserve_for;
    fresh.parity       = hdr_parity(fresh);
  end

  always_comb begin
    kept                = hdr_in;
    kept.ring_ready     = 1'b1;
    kept.starving       = '0;
    kept.block_starving = '0;
    kept.reserved       = reserve_here;
    kept.reserved_for   = reserve_for;
    if (clear_resp) begin
      kept.resp = RespNone;
    end
    kept.parity = hdr_in.parity
        ^ !hdr_in.ring_ready
        ^ (^hdr_in.starving)
        ^ (^hdr_in.block_starving)
        ^ (hdr_in.reserved ^ reserve_here)
        ^ (^(hdr_in.reserved_for ^ reserve_for))
        ^ (clear_resp && (^hdr_in.resp));
  end

  assign hdr_d = restamp ? fresh : kept;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_owed_q <= 1'b0;
    end else if (kind_q == SlotBlock) begin
      block_owed_q <= reserve_here && block_round;
    end
  end

  // Padding stages
  slot_hdr_t  hdr_q [Stages];
  line_data_t data_q[Stages];
  logic       load  [Stages];

  assign load[0] = !restamp && hdr_in.valid && (kind_q == SlotBlock);

  for (genvar i = 1; i < Stages; i++) begin : g_load
    assign load[i] = hdr_q[i-1].valid && (hdr_q[i-1].kind == SlotBlock);
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < Stages; i++) begin
        hdr_q[i] <= '0;
      end
      trail_q <= '0;
    end else begin
      hdr_q[0] <= hdr_d;
      for (int i = 1; i < Stages; i++) begin
        hdr_q[i] <= hdr_q[i-1];
      end
      trail_q <= {trail_q[1:0], parity_fail && is_probe_kind(kind_q)};
    end
  end

  for (genvar i = 0; i < Stages; i++) begin : g_data
    line_data_t data_in;

    if (i == 0) begin : g_first
      assign data_in = slot_i.data;
    end else begin : g_next
      assign data_in = data_q[i-1];
    end

    always_ff @(posedge clk_i) begin
      if (load[i]) begin
        data_q[i] <= data_in;
      end
    end
  end

  assign slot_o.hdr  = hdr_q[Stages-1];
  assign slot_o.data = data_q[Stages-1];

  // Starvation masks
  // A window is the loop of slots that ends just before the last slot of the
  // loop. The grant for the next loop is decided from the window when that
  // slot arrives, so the decision reads only registers.
  stop_mask_t collected;
  logic       decide;
  logic       grant_keep;
  logic       pick_valid;
  stop_mask_t pick_onehot;
  stop_id_t   pick_stop;
  logic       pick_accept;
  logic       grant_valid_d;
  stop_id_t   grant_stop_d;

  assign collected = (checking && !parity_fail) ? (hdr_in.starving & StopsPresent) : '0;
  assign decide = checking && loop_end;
  assign grant_keep = grant_valid_q && seen_q[grant_stop_q];
  assign pick_accept = decide && !grant_keep && pick_valid;

  lnc_rr_arbiter #(
      .NumRequesters(NumStopIds)
  ) u_grant_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (seen_q),
      .grant_o      (pick_onehot),
      .grant_index_o(pick_stop),
      .valid_o      (pick_valid),
      .ready_i      (pick_accept)
  );

  always_comb begin
    grant_valid_d = grant_valid_q;
    grant_stop_d  = grant_stop_q;
    if (decide && !grant_keep) begin
      grant_valid_d = pick_valid;
      if (pick_valid) begin
        grant_stop_d = pick_stop;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      seen_q        <= '0;
      grant_valid_q <= 1'b0;
      grant_stop_q  <= '0;
    end else begin
      seen_q        <= loop_end ? collected : (seen_q | collected);
      grant_valid_q <= grant_valid_d;
      grant_stop_q  <= grant_stop_d;
    end
  end

  // Block grant
  // Decided at the same point as the probe grant, from its own mask
  stop_mask_t block_collected;
  logic       block_keep;
  logic       block_pick_valid;
  stop_mask_t block_pick_onehot;
  stop_id_t   block_pick_stop;
  logic       block_pick_accept;
  logic       block_grant_valid_d;
  stop_id_t   block_grant_stop_d;

  assign block_collected = (checking && !parity_fail) ? (hdr_in.block_starving & StopsPresent) : '0;
  assign block_keep = block_grant_valid_q && block_seen_q[block_grant_stop_q];
  assign block_pick_accept = decide && !block_keep && block_pick_valid;

  lnc_rr_arbiter #(
      .NumRequesters(NumStopIds)
  ) u_block_arbiter (
      .clk_i        (clk_i),
      .rst_ni       (rst_ni),
      .request_i    (block_seen_q),
      .grant_o      (block_pick_onehot),
      .grant_index_o(block_pick_stop),
      .valid_o      (block_pick_valid),
      .ready_i      (block_pick_accept)
  );

  always_comb begin
    block_grant_valid_d = block_grant_valid_q;
    block_grant_stop_d  = block_grant_stop_q;
    if (decide && !block_keep) begin
      block_grant_valid_d = block_pick_valid;
      if (block_pick_valid) begin
        block_grant_stop_d = block_pick_stop;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_seen_q        <= '0;
      block_grant_valid_q <= 1'b0;
      block_grant_stop_q  <= '0;
    end else begin
      block_seen_q        <= loop_end ? block_collected : (block_seen_q | block_collected);
      block_grant_valid_q <= block_grant_valid_d;
      block_grant_stop_q  <= block_grant_stop_d;
    end
  end

  // Events
  ring_events_t events_d;

  always_comb begin
    events_d = '0;
    events_d.probe_slot = checking && is_probe_kind(kind_q);
    events_d.probe_busy   = events_d.probe_slot && !parity_fail && hdr_in.valid &&
                            (hdr_in.msg != MsgEvictNotice);
    events_d.notice_busy  = events_d.probe_slot && !parity_fail && hdr_in.valid &&
                            (hdr_in.msg == MsgEvictNotice);
    events_d.block_slot = checking && (kind_q == SlotBlock);
    events_d.block_busy = events_d.block_slot && !parity_fail && hdr_in.valid;
    events_d.parity_error = parity_fail;
    events_d.parity_frame = parity_fail ? frame_q : '0;
    events_d.grant_change = (grant_valid_d != grant_valid_q) ||
                            (grant_valid_d && (grant_stop_d != grant_stop_q));
    events_d.block_grant_change = (block_grant_valid_d != block_grant_valid_q) ||
        (block_grant_valid_d && (block_grant_stop_d != block_grant_stop_q));
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      events_o <= '0;
    end else begin
      events_o <= events_d;
    end
  end

  assign ring_ready_o  = phase_q == PhaseRun;
  assign grant_valid_o = grant_valid_q;
  assign grant_stop_o  = grant_stop_q;

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  logic message_same;

  assign message_same = {hdr_d.msg, hdr_d.line, hdr_d.source, hdr_d.tag, hdr_d.dest} ==
      {hdr_in.msg, hdr_in.line, hdr_in.source, hdr_in.tag, hdr_in.dest};

  // Every slot comes back with the stamps it was given one loop earlier
  mst_stamps_intact :
  assert property (checking && !parity_fail |-> hdr_in.kind == kind_q && hdr_in.frame == frame_q)
  else
    $error(
        "master: slot with kind %0d frame %0d arrived where kind %0d frame %0d belongs",
        hdr_in.kind,
        hdr_in.frame,
        kind_q,
        frame_q
    );

  // The first padding stage takes the rewritten header
  mst_stage_copy :
  assert property (##1 hdr_q[0] == $past(hdr_d));

  // Every header leaves the master with good parity and cleared masks
  mst_parity_out :
  assert property (hdr_parity_ok(hdr_d) && hdr_d.starving == '0 && hdr_d.block_starving == '0);

  mst_first_loop_empty :
  assert property (!checking |-> !hdr_d.valid && !hdr_d.ring_ready);

  mst_ring_ready_stamped :
  assert property (checking |-> hdr_d.ring_ready);

  mst_parity_freed :
  assert property (parity_fail |-> !hdr_d.valid && hdr_d.kind == kind_q &&
                   hdr_d.frame == frame_q && hdr_d.resp == RespNone);

  mst_message_kept :
  assert property (!restamp |-> hdr_d.valid == hdr_in.valid && message_same);

  mst_trailing_clear :
  assert property (clear_resp |-> hdr_d.resp == RespNone);

  // Both grants reserve slots of frame 0
  mst_reserved_stamp :
  assert property (hdr_d.reserved == reserve_here &&
                   (!reserve_here || hdr_d.reserved_for ==
                    ((kind_q == SlotBlock) ? block_grant_stop_q : grant_stop_q)));

  mst_reserve_probe :
  assert property (kind_q != SlotBlock |->
                   reserve_here == (grant_valid_q && frame_q == ProbeFrame));

  mst_reserve_block :
  assert property (kind_q == SlotBlock |->
                   reserve_here == (block_grant_valid_q && (frame_q == BlockFrame || block_owed_q) &&
                                    !block_used));

  // A reservation on a block that went round untaken is passed on, so the
  // holder of a lasting grant has a slot it can use in every loop
  mst_block_round_passed :
  assert property (kind_q == SlotBlock && reserve_here && block_round && !decide |->
                   ##3 (reserve_here || block_used));

  mst_block_grant_present :
  assert property (block_grant_valid_q |-> StopsPresent[block_grant_stop_q]);

  mst_block_grant_loop_aligned :
  assert property (!decide |-> block_grant_valid_d == block_grant_valid_q &&
                   block_grant_stop_d == block_grant_stop_q);

  mst_block_grant_ends :
  assert property (decide && block_grant_valid_q && !block_seen_q[block_grant_stop_q] |->
                   !block_grant_valid_d || block_grant_stop_d != block_grant_stop_q);

  mst_block_grant_held :
  assert property (decide && block_keep |->
                   block_grant_valid_d && block_grant_stop_d == block_grant_stop_q);

  mst_block_grant_requested :
  assert property (decide && !block_keep && block_pick_valid |-> block_seen_q[block_pick_stop] &&
                   block_pick_onehot == (stop_mask_t'(1) << block_pick_stop));

  mst_grant_present :
  assert property (grant_valid_q |-> StopsPresent[grant_stop_q]);

  mst_grant_loop_aligned :
  assert property (!decide |-> grant_valid_d == grant_valid_q && grant_stop_d == grant_stop_q);

  mst_grant_ends :
  assert property (decide && grant_valid_q && !seen_q[grant_stop_q] |->
                   !grant_valid_d || grant_stop_d != grant_stop_q);

  mst_grant_held :
  assert property (decide && grant_keep |-> grant_valid_d && grant_stop_d == grant_stop_q);

  mst_grant_requested :
  assert property (decide && !grant_keep && pick_valid |-> seen_q[pick_stop] &&
                   pick_onehot == (stop_mask_t'(1) << pick_stop));

  mst_ring_ready_output :
  assert property (ring_ready_o |=> ring_ready_o);

  // Data registers load only for a valid block slot
  // The previous value is kept in a shadow register because one simulator
  // returns wrong $past values for nets declared inside a generate loop.
  for (genvar i = 0; i < Stages; i++) begin : g_data_enable
    line_data_t previous_q;
    logic       enable_q;

    always_ff @(posedge clk_i) begin
      previous_q <= data_q[i];
      enable_q   <= load[i];
    end

    mst_data_enable :
    assert property (!enable_q |-> data_q[i] === previous_q);
  end

  mst_known :
  assert property (!$isunknown(
      {hdr_q[0], events_o, grant_valid_q, grant_stop_q, block_grant_valid_q, block_grant_stop_q,
       block_owed_q}
  ));
`endif

endmodule
