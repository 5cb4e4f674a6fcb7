// Concurrent forms of the cluster proof properties, for simulation only

  // Slots
  for (genvar j = Padding - 1; j < Loop; j++) begin : g_stamp_sequences
    position_t slot;

    assign slot = (head >= position_t'(j)) ? head - position_t'(j) : head + position_t'(Loop - j);

    sequence_slot_before_first :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     edges <= edge_count_t'(j) |->
                     stage[j].kind == SlotProbeEven && stage[j].frame == '0 && !stage[j].valid);

    sequence_slot_kind_frame :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     edges > edge_count_t'(j) |->
                     stage[j].kind == kind_of_slot(slot) && stage[j].frame == frame_of_slot(slot));

    sequence_slot_repeats :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     edges > edge_count_t'(j) |->
                     ##(Loop) stage[j].kind == $past(stage[j].kind, Loop) &&
                     stage[j].frame == $past(stage[j].frame, Loop));

    sequence_slot_ring_ready :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     stage[j].ring_ready == (edges > edge_count_t'(j + Loop)));
  end

  for (genvar p = 1; p < Stops; p++) begin : g_link_sequences
    sequence_slot_message_link :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     edges != '0 |-> same_message(view_hdr_i[p], $past(out_hdr_i[p-1])) &&
                     view_hdr_i[p].resp == $past(out_hdr_i[p-1].resp));
  end

  sequence_slot_message_master :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   edges >= edge_count_t'(2) |->
                   same_message(master_hdr_i, $past(out_hdr_i[Stops-1], 2)) &&
                   master_hdr_i.resp == $past(out_hdr_i[Stops-1].resp, 2));

  // Probes
  for (genvar p = 0; p < Stops; p++) begin : g_probe_sequences
    sequence_probe_answer_empty :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     answer[p] |-> view_hdr_i[p].resp == RespNone);

    sequence_probe_answer_for_probe :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     answer[p] |-> $past(seen_other[p], 3));

    sequence_probe_answer_single :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     answer[p] |-> one_answer(cmd_i[p].resp));

    sequence_probe_erase_by_sender :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     erase[p] |-> $past(seen_own[p], 3));

    sequence_probe_received :
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     seen_own[p] |-> ##3 view_valid_i[p] && one_answer(view_hdr_i[p].resp) &&
                     cmd_i[p].resp_write && cmd_i[p].resp == RespNone);
  end

  // Ownership-carrying messages
  sequence_block_in_slot :
  assert property (@(posedge clk_i) disable iff (!rst_ni) watch_live |-> watch_in_slot);

  sequence_block_taken_once :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   watch_live && watch_accept_now |-> watch_accepts == 2'd0);

  sequence_block_not_lost :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   watch_live && watch_remove_now |->
                   (watch_accepts + 2'(watch_accept_now)) == 2'd1);

  // Ownership
  for (genvar n = 0; n < Nodes; n++) begin : g_owner_sequences
    for (genvar b = 0; b < 2; b++) begin : g_line
      sequence_owner_one_way :
      assert property (@(posedge clk_i) disable iff (!rst_ni) dual_one_way[n][b]);

      for (genvar m = 0; m < Nodes; m++) begin : g_other
        if (m != n) begin : g_pair
          sequence_owner_alone :
          assert property (@(posedge clk_i) disable iff (!rst_ni)
                           dual[n][b] inside {LineE, LineM} |-> dual[m][b] == LineI);

          sequence_owner_l1_single_writer :
          assert property (@(posedge clk_i) disable iff (!rst_ni)
                           l1[n][b] == LineM |-> l1[m][b] != LineM);

          sequence_owner_l1_alone :
          assert property (@(posedge clk_i) disable iff (!rst_ni)
                           l1[n][b] == LineM |-> dual[m][b] == LineI);
        end
      end
    end
  end

  // Data
  for (genvar n = 0; n < Nodes; n++) begin : g_data_sequences
    for (genvar b = 0; b < 2; b++) begin : g_line
      sequence_data_fill_latest :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       fill_checked[n][b] |-> fill_current[n][b]);

      sequence_data_grant_current :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       grant_seen[n][b] |-> grant_current[n][b]);
    end
  end

  // Progress
  for (genvar n = 0; n < Nodes; n++) begin : g_progress_sequences
    for (genvar i = 0; i < Ids; i++) begin : g_id
      sequence_progress_response :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       id_busy[n][i] && id_age[n][i] <= response_limit |=>
                       !id_busy[n][i] || id_age[n][i] == '0 ||
                       id_age[n][i] <= response_limit);
    end
  end

  for (genvar n = 0; n < Nodes; n++) begin : g_reissue_sequences
    for (genvar b = 0; b < 2; b++) begin : g_line
      sequence_progress_reissues :
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       ReissueBound != 0 |-> reissues[n][b] <= reissue_t'(ReissueBound));
    end
  end
