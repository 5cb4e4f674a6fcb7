// Compare-stage decision for every operation but a core request: snoop
// commands, L1 releases, fills, recall scans and the flush walk. It picks the
// tag write, the data access, the reply and recall bookkeeping and whether a
// fill installs, evicts or waits. For a core request its outputs hold the
// idle values that lnc_l2_decide starts that decision from.
module lnc_l2_decide_line #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Cfg.l2_sets),
    localparam int unsigned L2WayWidth = $clog2(Ways),
    localparam int unsigned LineTagWidth = lnc_pkg::LineAddrWidth - SetWidth,
    localparam int unsigned Mshrs = Cfg.num_mshrs
) (
    input logic clk_i,
    input logic rst_ni,
    // Operation in the stage
    input logic c_valid_i,
    input lnc_l2_pkg::op_e c_op_i,
    input lnc_pkg::line_addr_t c_line_i,
    // Only the action, the way and whether data is needed are read
    // verilator lint_off UNUSEDSIGNAL
    input lnc_node_pkg::snoop_cmd_t c_snoop_i,
    // verilator lint_on UNUSEDSIGNAL
    // Tags of its set
    input logic result_hit_i,
    input logic [L2WayWidth-1:0] result_hit_way_i,
    input logic [Ways-1:0] result_match_i,
    input logic [Ways-1:0][LineTagWidth-1:0] result_tags_i,
    input lnc_pkg::line_state_e [Ways-1:0] result_states_i,
    input logic [Ways-1:0] result_l1_i,
    input logic [Ways-1:0] result_l1_dirty_i,
    input logic [Ways-1:0] result_epoch_i,
    // Victim, hazards and the hand-over cycle
    input logic [Ways-1:0] zombies_i,
    input logic [Ways-1:0] victim_free_i,
    input logic victim_valid_i,
    input logic [L2WayWidth-1:0] victim_way_i,
    input lnc_pkg::line_addr_t victim_line_i,
    input logic snoop_hazard_i,
    input logic victim_hazard_i,
    input logic walk_hazard_i,
    input logic handover_ok_i,
    input logic [L2WayWidth-1:0] walk_way_i,
    // Recall entries and reply slots of the line and set
    input logic [Ways-1:0] busy_ways_i,
    input logic [Ways-1:0] entry_ways_i,
    input logic line_locked_i,
    input logic answer_hit_i,
    input logic answer_sent_i,
    input logic answer_reply_i,
    input logic [lnc_l2_pkg::ReplySlotWidth-1:0] answer_slot_i,
    input lnc_pkg::recall_kind_e answer_kind_i,
    input lnc_pkg::recall_kind_e answer_action_i,
    input logic answer_dirty_i,
    input logic answer_inval_i,
    input logic answer_epoch_i,
    input logic answer_entry_i,
    input logic answer_crossed_i,
    input logic slot_hit_i,
    input logic cancel_hit_i,
    input logic epoch_i,
    input logic recall_room_i,
    input logic [lnc_l2_pkg::ReplySlotWidth-1:0] reply_tail_i,
    // Room and waiting work elsewhere
    input logic victim_upgrade_i,
    input logic room_wb_i,
    input logic room_send_i,
    input logic fill_clear_i,
    input logic miss_valid_i,
    input lnc_pkg::line_addr_t miss_line_i,
    // Only the state, grant, error, index and line are read
    // verilator lint_off UNUSEDSIGNAL
    input lnc_node_pkg::fill_t fill_i,
    // verilator lint_on UNUSEDSIGNAL
    input logic [Mshrs-1:0] mshr_stale_i,
    input lnc_pkg::line_state_e fill_state_i,
    input lnc_pkg::release_kind_e release_kind_i,
    input logic release_dirty_i,
    input logic dir_update_ready_i,
    // Only the valid bit and the line are read
    // verilator lint_off UNUSEDSIGNAL
    input lnc_l2_pkg::amo_busy_t amo_busy_i,
    // verilator lint_on UNUSEDSIGNAL
    // Decisions
    output logic [L2WayWidth-1:0] hit_way_o,
    output lnc_pkg::line_state_e hit_state_o,
    output logic tag_write_o,
    output logic [L2WayWidth-1:0] tag_write_way_o,
    output lnc_pkg::line_state_e tag_write_state_o,
    output logic tag_write_l1_o,
    output logic tag_write_l1_dirty_o,
    output logic tag_write_epoch_o,
    output logic data_valid_o,
    output logic data_write_o,
    output logic [L2WayWidth-1:0] data_way_o,
    output lnc_l2_pkg::data_sel_e data_wsel_o,
    output logic dir_want_o,
    output lnc_l2_pkg::late_t c_late_o,
    output logic mark_valid_o,
    output logic mark_own_epoch_o,
    output logic mark_epoch_o,
    output logic slot_invalidate_o,
    output logic [L2WayWidth-1:0] mark_way_o,
    output logic unmark_valid_o,
    output logic unmark_epoch_o,
    output logic recall_valid_o,
    output lnc_pkg::line_addr_t recall_line_o,
    output logic [L2WayWidth-1:0] recall_way_o,
    output logic found_valid_o,
    output lnc_pkg::line_addr_t found_line_o,
    output logic [L2WayWidth-1:0] found_way_o,
    output logic found_epoch_o,
    output logic scan_done_o,
    output logic scan_keep_o,
    output logic answer_valid_o,
    output logic recall_cancel_o,
    output logic reply_alloc_o,
    output logic reply_park_o,
    output lnc_pkg::recall_kind_e reply_kind_o,
    output logic fill_check_o,
    output logic fill_take_o,
    output logic fill_sleep_o,
    output logic fill_mark_valid_o,
    output logic fill_mark_answer_o,
    output logic plru_touch_o,
    output logic [L2WayWidth-1:0] plru_touch_way_o,
    output logic resv_clear_o,
    output logic release_take_o,
    output logic walk_next_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;
  import lnc_l2_pkg::*;

  typedef logic [L2WayWidth-1:0] l2_way_t;
  typedef logic [SetWidth-1:0] set_t;

  // Compare-stage view of the set
  set_t c_set;
  logic hit_l1;
  logic hit_l1_dirty;
  logic zombie_match;
  l2_way_t match_way;

  assign c_set = c_line_i[SetWidth-1:0];
  assign hit_way_o = result_hit_way_i;
  assign hit_state_o = result_hit_i ? result_states_i[hit_way_o] : LineI;
  assign hit_l1 = result_l1_i[hit_way_o];
  assign hit_l1_dirty = result_l1_dirty_i[hit_way_o];

  assign zombie_match = (result_match_i & zombies_i) != '0;

  // A release matches exactly one way, so its way and that way's fields are
  // taken by the one-hot match rather than through an encoded index
  logic [1:0] match_state_bits;
  line_state_e match_state;
  logic match_l1;
  logic match_l1_dirty;
  logic match_epoch;

  always_comb begin
    match_way = '0;
    match_state_bits = '0;
    for (int way = 0; way < Ways; way++) begin
      if (result_match_i[way]) begin
        match_way = match_way | l2_way_t'(way);
        match_state_bits = match_state_bits | result_states_i[way];
      end
    end
    match_state = line_state_e'(match_state_bits);
  end

  assign match_l1 = (result_match_i & result_l1_i) != '0;
  assign match_l1_dirty = (result_match_i & result_l1_dirty_i) != '0;
  assign match_epoch = (result_match_i & result_epoch_i) != '0;

  // A CleanLine's or FlushLine's grant comes with state I and installs
  // nothing, even where a later miss has brought the line back
  logic no_install;
  logic error_drop;

  assign no_install = fill_i.error || fill_i.state == LineI ||
      (fill_i.state == LineS && mshr_stale_i[fill_i.mshr] && !fill_i.grant) ||
      (fill_i.grant && !result_hit_i);

  // An error fill drops the copy that the L2 still holds from before the
  // miss, an S line under a ReadUnique. The request engine returns the line
  // to the home only after this fill, and the home then clears cached, so
  // the copy must not outlive it.
  assign error_drop = fill_i.error && result_hit_i;

  // Decision of the operation in the stage
  logic walk_hold;

  always_comb begin
    tag_write_o = 1'b0;
    tag_write_way_o = hit_way_o;
    tag_write_state_o = hit_state_o;
    tag_write_l1_o = hit_l1;
    tag_write_l1_dirty_o = hit_l1_dirty;
    tag_write_epoch_o = result_epoch_i[hit_way_o];
    data_valid_o = 1'b0;
    data_write_o = 1'b0;
    data_way_o = hit_way_o;
    data_wsel_o = DataRelease;
    dir_want_o = 1'b0;
    c_late_o = '0;
    c_late_o.reply_slot = reply_tail_i;
    c_late_o.evict_line = c_line_i;
    mark_valid_o = 1'b0;
    mark_own_epoch_o = 1'b0;
    mark_epoch_o = 1'b0;
    slot_invalidate_o = 1'b0;
    mark_way_o = hit_way_o;
    unmark_valid_o = 1'b0;
    unmark_epoch_o = 1'b0;
    recall_valid_o = 1'b0;
    recall_line_o = c_line_i;
    recall_way_o = hit_way_o;
    found_valid_o = 1'b0;
    found_line_o = c_line_i;
    found_way_o = '0;
    found_epoch_o = 1'b0;
    scan_done_o = 1'b0;
    scan_keep_o = 1'b0;
    answer_valid_o = 1'b0;
    recall_cancel_o = 1'b0;
    reply_alloc_o = 1'b0;
    reply_park_o = 1'b0;
    reply_kind_o = RecallInvalidate;
    fill_check_o = 1'b0;
    fill_take_o = 1'b0;
    fill_sleep_o = 1'b0;
    fill_mark_valid_o = 1'b0;
    fill_mark_answer_o = 1'b0;
    plru_touch_o = 1'b0;
    plru_touch_way_o = hit_way_o;
    resv_clear_o = 1'b0;
    release_take_o = 1'b0;
    walk_next_o = 1'b0;
    walk_hold = 1'b0;

    if (c_valid_i) begin
      unique case (c_op_i)
        // Snoop commands finish here; only a reply that needs the L1's data waits
        OpSnoop: begin
          if (!c_snoop_i.need_data && slot_hit_i) begin
            // The line's owner reply still waits for the L1, so the
            // invalidation is applied when the reply leaves
            slot_invalidate_o = 1'b1;
            resv_clear_o = 1'b1;
          end else if (!c_snoop_i.need_data) begin
            tag_write_o = result_hit_i;
            tag_write_state_o = LineI;
            tag_write_l1_dirty_o = 1'b0;
            tag_write_epoch_o = epoch_i;
            mark_valid_o = result_hit_i && hit_l1;
            resv_clear_o = 1'b1;
          end else begin
            reply_alloc_o = 1'b1;
            unique case (c_snoop_i.action)
              SnoopShare: reply_kind_o = RecallShare;
              SnoopFetch: reply_kind_o = RecallFetch;
              default: reply_kind_o = RecallInvalidate;
            endcase
            // A reply waits behind a parked reply of its line, and for a recall
            // of the line still out even where a crossing write-back has cleared
            // l1_dirty, or it would drop the line the answer writes
            if (result_hit_i && ((hit_l1 && hit_l1_dirty) || answer_sent_i || slot_hit_i)) begin
              reply_park_o = 1'b1;
              resv_clear_o = c_snoop_i.action != SnoopFetch;
            end else begin
              data_valid_o = result_hit_i;
              c_late_o.reply = 1'b1;
              c_late_o.reply_dirty = hit_state_o == LineM;
              c_late_o.data_sel = result_hit_i ? DataArray : DataNone;
              unique case (c_snoop_i.action)
                SnoopShare: begin
                  tag_write_o = result_hit_i;
                  tag_write_state_o = LineS;
                  resv_clear_o = 1'b1;
                end
                SnoopFetch: ;
                default: begin
                  tag_write_o = result_hit_i;
                  tag_write_state_o = LineI;
                  tag_write_l1_dirty_o = 1'b0;
                  tag_write_epoch_o = epoch_i;
                  mark_valid_o = result_hit_i && hit_l1;
                  resv_clear_o = 1'b1;
                end
              endcase
            end
          end
        end

        // Releases write their line in their own pass
        OpRelease: begin
          release_take_o = 1'b1;
          tag_write_way_o = match_way;
          data_way_o = match_way;
          mark_way_o = match_way;
          tag_write_state_o = match_state;
          tag_write_l1_o = match_l1;
          tag_write_l1_dirty_o = match_l1_dirty;
          tag_write_epoch_o = match_epoch;
          if (release_kind_i inside {ReleaseAck, ReleaseData} ||
              (cancel_hit_i && !(match_state == LineI && match_l1))) begin
            // A recall answer, or an L1 eviction that makes a recall not yet
            // sent unnecessary, settles the recall and any reply waiting on it
            answer_valid_o = 1'b1;
            recall_cancel_o = !(release_kind_i inside {ReleaseAck, ReleaseData});
            tag_write_o = result_match_i != '0;
            if (release_dirty_i && match_state != LineI) begin
              tag_write_state_o = LineM;
            end
            unique case (answer_kind_i)
              RecallShare: tag_write_l1_dirty_o = 1'b0;
              RecallFetch: ;
              default: begin
                tag_write_l1_o = 1'b0;
                tag_write_l1_dirty_o = 1'b0;
              end
            endcase
            if (recall_cancel_o || answer_crossed_i) begin
              tag_write_l1_o = 1'b0;
              tag_write_l1_dirty_o = 1'b0;
            end
            if (answer_reply_i) begin
              // The owner reply that waited for this answer leaves now. A
              // sharer invalidation that came in meanwhile keeps the line invalid.
              c_late_o.reply = 1'b1;
              c_late_o.reply_slot = answer_slot_i;
              c_late_o.reply_dirty = answer_dirty_i || match_state == LineM || release_dirty_i;
              if (answer_action_i == RecallShare && match_state != LineI) begin
                tag_write_state_o = LineS;
              end
              if (answer_action_i == RecallInvalidate) begin
                tag_write_state_o = LineI;
                tag_write_l1_o = 1'b0;
                resv_clear_o = 1'b1;
              end
              // A copy the L1 keeps after the answer now owes a recall,
              // counted in the reply's epoch_i
              if (answer_inval_i) begin
                tag_write_state_o = LineI;
                tag_write_epoch_o = answer_epoch_i;
                mark_valid_o = tag_write_l1_o;
                mark_own_epoch_o = 1'b1;
                mark_epoch_o = answer_epoch_i;
                resv_clear_o = 1'b1;
              end
              if (release_dirty_i) begin
                data_valid_o = tag_write_state_o != LineI;
                data_write_o = 1'b1;
                c_late_o.data_sel = DataRelease;
                c_late_o.answer = 1'b1;
              end else begin
                data_valid_o = 1'b1;
                c_late_o.data_sel = DataArray;
              end
            end else if (release_dirty_i) begin
              data_valid_o = 1'b1;
              data_write_o = 1'b1;
            end
          end else if (match_state == LineI && match_l1) begin
            // An L1 eviction crossing the recall of an invalidated copy. Its
            // data still goes to the array, where an owner reply that waits
            // for a recall of the line will read it.
            data_valid_o = release_dirty_i;
            data_write_o = 1'b1;
            if (!(answer_hit_i && answer_sent_i)) begin
              tag_write_o = 1'b1;
              tag_write_l1_o = 1'b0;
              unmark_valid_o = 1'b1;
              unmark_epoch_o = match_epoch;
            end
          end else begin
            // An eviction that crosses a sent RecallInvalidate keeps the L1 bit
            // until the answer clears it. A snoop invalidation meanwhile then still
            // marks the way, and the ReleaseAck finds it. A recall entry of another
            // kind remembers the crossing and its answer clears the bit. A reply
            // slot's recall of another kind drops it here, because an invalidation
            // of its line waits in the slot.
            tag_write_o = result_match_i != '0;
            tag_write_l1_o = match_l1 && answer_hit_i && answer_sent_i &&
                (answer_kind_i == RecallInvalidate || answer_entry_i);
            tag_write_l1_dirty_o = 1'b0;
            data_valid_o = release_kind_i == ReleaseWriteBack && release_dirty_i;
            data_write_o = 1'b1;
          end
        end

        // Fills install in a hand-over cycle, after any eviction of their way
        OpFill: begin
          // The lines and ways follow from the tag result alone, ahead of
          // the decision, because the tag write and the recall entries take
          // them in this cycle
          fill_check_o = 1'b1;
          tag_write_way_o = result_hit_i ? hit_way_o : victim_way_i;
          data_way_o = tag_write_way_o;
          data_wsel_o = DataFill;
          plru_touch_way_o = tag_write_way_o;
          recall_line_o = victim_line_i;
          recall_way_o = victim_way_i;
          if (!fill_clear_i || (miss_valid_i && miss_line_i == fill_i.line)) begin
            fill_sleep_o = 1'b1;
          end else if (no_install && !error_drop) begin
            fill_mark_valid_o  = 1'b1;
            fill_mark_answer_o = 1'b1;
          end else if (!handover_ok_i || snoop_hazard_i || zombie_match) begin
            fill_sleep_o = 1'b1;
          end else if (error_drop) begin
            dir_want_o = 1'b1;
            if (dir_update_ready_i) begin
              tag_write_o = 1'b1;
              tag_write_state_o = LineI;
              tag_write_l1_dirty_o = 1'b0;
              tag_write_epoch_o = epoch_i;
              mark_valid_o = hit_l1;
              resv_clear_o = 1'b1;
              fill_mark_valid_o = 1'b1;
              fill_mark_answer_o = 1'b1;
            end
          end else if (amo_busy_i.valid && amo_busy_i.line == victim_line_i && !result_hit_i &&
                       victim_valid_i && !victim_free_i[victim_way_i]) begin
            fill_sleep_o = 1'b1;
          end else if (result_hit_i) begin
            dir_want_o = fill_state_i != hit_state_o;
            if (!dir_want_o || dir_update_ready_i) begin
              fill_take_o = 1'b1;
              tag_write_o = 1'b1;
              tag_write_state_o = fill_state_i;
              tag_write_l1_dirty_o = 1'b0;
              data_valid_o = !fill_i.grant;
              data_write_o = 1'b1;
              plru_touch_o = 1'b1;
            end
          end else if (!victim_valid_i) begin
            fill_sleep_o = 1'b1;
          end else if (victim_free_i[victim_way_i]) begin
            dir_want_o = 1'b1;
            if (dir_update_ready_i) begin
              fill_take_o = 1'b1;
              tag_write_o = 1'b1;
              tag_write_state_o = fill_state_i;
              tag_write_l1_o = 1'b0;
              tag_write_l1_dirty_o = 1'b0;
              data_valid_o = 1'b1;
              data_write_o = 1'b1;
              plru_touch_o = 1'b1;
            end
          end else if (victim_upgrade_i) begin
            plru_touch_o = 1'b1;
            fill_sleep_o = 1'b1;
          end else if (result_l1_i[victim_way_i]) begin
            recall_valid_o = recall_room_i;
            fill_sleep_o   = 1'b1;
          end else if (!victim_hazard_i && (result_states_i[victim_way_i] != LineM || room_wb_i) &&
                       (result_states_i[victim_way_i] == LineS || room_send_i)) begin
            dir_want_o = 1'b1;
            if (dir_update_ready_i) begin
              tag_write_o = 1'b1;
              tag_write_state_o = LineI;
              tag_write_l1_o = 1'b0;
              tag_write_l1_dirty_o = 1'b0;
              data_valid_o = result_states_i[victim_way_i] == LineM;
              c_late_o.evict = result_states_i[victim_way_i] != LineS;
              c_late_o.evict_line = victim_line_i;
              c_late_o.evict_notice = result_states_i[victim_way_i] == LineE;
              c_late_o.data_sel = DataArray;
              resv_clear_o = 1'b1;
            end
          end else begin
            fill_sleep_o = 1'b1;
          end
          // A probe may invalidate an S line before its waiting reads pass
          // the pipeline again. The fill is therefore held, and a read that
          // no longer finds the line is answered from the fill's data once.
          if (fill_take_o) begin
            fill_mark_valid_o  = 1'b1;
            fill_mark_answer_o = fill_state_i == LineS;
          end
        end

        // A scan fetches one mark that found no recall entry. The set stays
        // marked while a mark waits behind a reply or more marks remain.
        OpScan: begin
          scan_done_o = 1'b1;
          for (int way = Ways - 1; way >= 0; way--) begin
            if (zombies_i[way] && !busy_ways_i[way]) begin
              found_valid_o = recall_room_i;
              found_way_o   = l2_way_t'(way);
              found_line_o  = {result_tags_i[way], c_set};
              found_epoch_o = result_epoch_i[way];
            end
          end
          for (int way = 0; way < Ways; way++) begin
            if (zombies_i[way] && !entry_ways_i[way] && !(found_valid_o && found_way_o == l2_way_t'(way))) begin
              scan_keep_o = 1'b1;
            end
          end
        end

        // Flush walk: recall, then write back, notice or drop one way
        OpWalk: begin
          walk_hold = 1'b1;
          tag_write_way_o = walk_way_i;
          data_way_o = walk_way_i;
          recall_line_o = {result_tags_i[walk_way_i], c_set};
          recall_way_o = walk_way_i;
          if (result_states_i[walk_way_i] == LineI) begin
            walk_hold = zombies_i[walk_way_i];
          end else if (result_l1_i[walk_way_i]) begin
            recall_valid_o = recall_room_i && !busy_ways_i[walk_way_i];
          end else if (handover_ok_i && !walk_hazard_i &&
                       !(amo_busy_i.valid && amo_busy_i.line == {result_tags_i[walk_way_i], c_set}) &&
                       (result_states_i[walk_way_i] != LineM || room_wb_i) &&
                       (result_states_i[walk_way_i] == LineS || room_send_i)) begin
            dir_want_o = 1'b1;
            if (dir_update_ready_i) begin
              walk_hold = 1'b0;
              tag_write_o = 1'b1;
              tag_write_state_o = LineI;
              tag_write_l1_o = 1'b0;
              tag_write_l1_dirty_o = 1'b0;
              data_valid_o = result_states_i[walk_way_i] == LineM;
              c_late_o.evict = result_states_i[walk_way_i] != LineS;
              c_late_o.evict_line = {result_tags_i[walk_way_i], c_set};
              c_late_o.evict_notice = result_states_i[walk_way_i] == LineE;
              c_late_o.data_sel = DataArray;
              resv_clear_o = 1'b1;
            end
          end
          walk_next_o = !walk_hold;
        end

        // Core requests are decided in lnc_l2_decide
        default: ;
      endcase
    end
  end

`ifndef SYNTHESIS
  // Assertions
  // Snoop commands name lines the L2 holds, releases lines the L1 holds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c_valid_i && c_op_i == OpSnoop |-> result_hit_i &&
                   way_t'(hit_way_o) == c_snoop_i.way)
  else
    $error(
        "lnc_l2_decide_line: snoop command for line %h that the L2 does not hold",
        $sampled(
            c_line_i
        )
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c_valid_i && c_op_i == OpRelease |-> $onehot(
      result_match_i
  ))
  else
    $error(
        "lnc_l2_decide_line: L1 release of line %h that the L2 does not hold", $sampled(c_line_i)
    );
  // The only copy an error fill can meet is an S line, which leaves silently
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c_valid_i && c_op_i == OpFill && error_drop |-> hit_state_o == LineS)
  else
    $error(
        "lnc_l2_decide_line: error fill of line %h held %0d",
        $sampled(
            c_line_i
        ),
        $sampled(
            hit_state_o
        )
    );
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   c_valid_i && c_op_i == OpRelease && release_dirty_i |->
                   result_states_i[match_way] == LineM || answer_reply_i || line_locked_i)
  else
    $error(
        "lnc_l2_decide_line: dirty L1 data (release %0d) for line %h held %0d with L1 bit %b",
        $sampled(
            release_kind_i
        ),
        $sampled(
            c_line_i
        ),
        $sampled(
            result_states_i[match_way]
        ),
        $sampled(
            result_l1_i[match_way]
        )
    );
`endif

endmodule
