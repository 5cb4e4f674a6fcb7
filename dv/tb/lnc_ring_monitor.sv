// Ring statistics and per-request reissue counts, taken from the stop links
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_ring_monitor_pkg;
  import lnc_pkg::*;

  localparam int unsigned Tags = 1 << TagWidth;

  // Every lnc_ring_stop carries a bound monitor that reports here. The
  // counts are kept per stop id, so one class holds the whole ring.
  class lnc_ring_stats;
    static bit present[NumStopIds];
    static int unsigned stops;
    static bit measuring;
    static bit quiet;
    static int unsigned reissue_bound;
    static int unsigned retry_limit;
    static int unsigned bound_violations;
    static string first_violation;

    // Occupancy of the link leaving each stop, while measuring
    static longint probe_slots[NumStopIds];
    static longint probe_busy[NumStopIds];
    static longint notice_busy[NumStopIds];
    static longint block_slots[NumStopIds];
    static longint block_busy[NumStopIds];

    // Probes sent by each stop, while measuring
    static longint first_issues[NumStopIds];
    static longint reissues[NumStopIds];
    static longint notices[NumStopIds];
    static longint escalated[NumStopIds];
    static longint acks[NumStopIds];
    static longint nacks[NumStopIds];
    static longint bad_responses[NumStopIds];

    // Request runs, always kept: nacks since the first issue of a tag
    static bit run_open[NumStopIds][Tags];
    static int unsigned run_nacks[NumStopIds][Tags];
    static line_addr_t run_line[NumStopIds][Tags];
    static msg_e run_msg[NumStopIds][Tags];
    static int unsigned most_reissues[NumStopIds];
    static int unsigned most_reissues_total;
    static longint requests_done[NumStopIds];

    // Cycles between two escalated sends of one request, counted at its stop
    static longint edges[NumStopIds];
    static longint run_escalated_edge[NumStopIds][Tags];
    static longint most_escalated_gap;
    static stop_id_t most_escalated_gap_stop;

    // Own probes that came back, for three cycles until their trailing slot
    static bit return_valid[NumStopIds][3];
    static tag_t return_tag[NumStopIds][3];

    static function void attach(stop_id_t stop);
      if (!present[stop]) stops++;
      present[stop] = 1'b1;
    endfunction

    static function void clear();
      for (int s = 0; s < NumStopIds; s++) begin
        probe_slots[s] = 0;
        probe_busy[s] = 0;
        notice_busy[s] = 0;
        block_slots[s] = 0;
        block_busy[s] = 0;
        first_issues[s] = 0;
        reissues[s] = 0;
        notices[s] = 0;
        escalated[s] = 0;
        acks[s] = 0;
        nacks[s] = 0;
        bad_responses[s] = 0;
        most_reissues[s] = 0;
        requests_done[s] = 0;
      end
      most_reissues_total = 0;
      most_escalated_gap = 0;
    endfunction

    // A stop in reset forgets its requests
    static function void reset(stop_id_t stop);
      for (int t = 0; t < int'(Tags); t++) begin
        run_open[stop][t] = 1'b0;
        run_nacks[stop][t] = 0;
      end
      for (int i = 0; i < 3; i++) return_valid[stop][i] = 1'b0;
      for (int t = 0; t < int'(Tags); t++) run_escalated_edge[stop][t] = -1;
    endfunction

    static function void violation(string text);
      bound_violations++;
      if (first_violation == "") first_violation = text;
      if (!quiet) $error("%s", text);
    endfunction

    static function void finish_run(stop_id_t stop, tag_t tag);
      int unsigned count;
      count = run_nacks[stop][tag];
      run_open[stop][tag] = 1'b0;
      run_nacks[stop][tag] = 0;
      if (count > most_reissues[stop]) most_reissues[stop] = count;
      if (count > most_reissues_total) most_reissues_total = count;
      if (measuring) requests_done[stop]++;
      if (reissue_bound != 0 && count > reissue_bound) begin
        violation($sformatf(
                  "ring monitor: stop %0d tag %0d line 0x%010h was reissued %0d times, over the bound of %0d",
                  stop, tag, {run_line[stop][tag], 6'h0}, count, reissue_bound));
      end
    endfunction

    // One clock edge at one stop: the link into the stop and the link
    // leaving it, after the agent's command
    static function void observe(stop_id_t stop, slot_hdr_t incoming, slot_hdr_t leaving,
                                 bit bypass);
      edges[stop]++;
      // Answer to an own probe, in the trailing slot three cycles behind it
      if (return_valid[stop][2]) begin
        tag_t tag;
        tag = return_tag[stop][2];
        if (incoming.resp.ack && !incoming.resp.nack) begin
          if (measuring) acks[stop]++;
          finish_run(stop, tag);
        end else begin
          if (measuring) begin
            nacks[stop]++;
            if (incoming.resp.ack == incoming.resp.nack) bad_responses[stop]++;
          end
          run_nacks[stop][tag]++;
        end
      end
      return_valid[stop][2] = return_valid[stop][1];
      return_tag[stop][2] = return_tag[stop][1];
      return_valid[stop][1] = return_valid[stop][0];
      return_tag[stop][1] = return_tag[stop][0];
      return_valid[stop][0] = !bypass && incoming.ring_ready && incoming.valid &&
                              is_probe_kind(incoming.kind) && incoming.source == stop &&
                              incoming.msg != MsgEvictNotice;
      return_tag[stop][0] = incoming.tag;

      // A stop removes its own probe when it returns and never refills that
      // slot, so an own probe on the leaving link has just been inserted
      if (!bypass && leaving.valid && is_probe_kind(leaving.kind) && leaving.source == stop) begin
        if (leaving.msg == MsgEvictNotice) begin
          if (measuring) notices[stop]++;
        end else begin
          if (measuring && leaving.escalated) escalated[stop]++;
          if (run_open[stop][leaving.tag]) begin
            if (measuring) reissues[stop]++;
            // Rule 6 and the escalation rule, checked on every reissue
            if (run_msg[stop][leaving.tag] == MsgUpgrade && leaving.msg == MsgUpgrade) begin
              violation($sformatf("ring monitor: stop %0d tag %0d reissued a nacked Upgrade of line 0x%010h as Upgrade",
                                  stop, leaving.tag, {leaving.line, 6'h0}));
            end
            if (retry_limit != 0 && run_nacks[stop][leaving.tag] > retry_limit && !leaving.escalated) begin
              violation($sformatf(
                        "ring monitor: stop %0d tag %0d reissued line 0x%010h unescalated after %0d nacks, past the retry limit of %0d",
                        stop, leaving.tag, {leaving.line, 6'h0}, run_nacks[stop][leaving.tag], retry_limit));
            end
          end else begin
            if (measuring) first_issues[stop]++;
            run_open[stop][leaving.tag] = 1'b1;
            run_nacks[stop][leaving.tag] = 0;
            run_escalated_edge[stop][leaving.tag] = -1;
          end
          if (leaving.escalated) begin
            if (measuring && run_escalated_edge[stop][leaving.tag] >= 0 &&
                edges[stop] - run_escalated_edge[stop][leaving.tag] > most_escalated_gap) begin
              most_escalated_gap = edges[stop] - run_escalated_edge[stop][leaving.tag];
              most_escalated_gap_stop = stop;
            end
            run_escalated_edge[stop][leaving.tag] = edges[stop];
          end
          run_line[stop][leaving.tag] = leaving.line;
          run_msg[stop][leaving.tag] = leaving.msg;
        end
      end

      if (!measuring || !leaving.ring_ready) return;
      if (is_probe_kind(leaving.kind)) begin
        probe_slots[stop]++;
        if (leaving.valid) begin
          if (leaving.msg == MsgEvictNotice) notice_busy[stop]++;
          else probe_busy[stop]++;
        end
      end else if (leaving.kind == SlotBlock) begin
        block_slots[stop]++;
        if (leaving.valid) block_busy[stop]++;
      end
    endfunction

    // Totals over every stop

    static function longint total_issued();
      longint sum;
      sum = 0;
      for (int s = 0; s < NumStopIds; s++) sum += first_issues[s] + reissues[s];
      return sum;
    endfunction

    static function longint total_nacks();
      longint sum;
      sum = 0;
      for (int s = 0; s < NumStopIds; s++) sum += nacks[s];
      return sum;
    endfunction

    static function longint total_reissues();
      longint sum;
      sum = 0;
      for (int s = 0; s < NumStopIds; s++) sum += reissues[s];
      return sum;
    endfunction

    // Mean over the stops of each stop's busy fraction, in parts per 10,000
    static function longint mean_probe_use(bit with_notices);
      longint sum;
      int unsigned count;
      sum = 0;
      count = 0;
      for (int s = 0; s < NumStopIds; s++) begin
        if (!present[s] || probe_slots[s] == 0) continue;
        sum += (probe_busy[s] + (with_notices ? notice_busy[s] : 0)) * 10000 / probe_slots[s];
        count++;
      end
      return count == 0 ? 0 : sum / count;
    endfunction

    static function longint block_use(stop_id_t stop);
      return block_slots[stop] == 0 ? 0 : block_busy[stop] * 10000 / block_slots[stop];
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
