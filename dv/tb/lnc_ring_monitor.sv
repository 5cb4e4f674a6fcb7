// Ring statistics and per-request reissue counts, taken from the stop links
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_ring_monitor_pkg;
  import lnc_pkg::*;

  localparam int unsigned Tags = 1 << TagWidth;

  // Live escalation records of a home (EscalationRecords in the Home document)
  localparam int unsigned HomeRecords = 4;

  typedef struct {
    line_addr_t line;
    stop_id_t   source;
    longint     last;
    longint     previous;
    bit         checked;
  } record_t;

  // Every lnc_ring_stop carries a bound monitor that reports here. The
  // counts are kept per stop id, so one class holds the whole ring.
  class lnc_ring_stats;
    static bit present[NumStopIds];
    static int unsigned stops;
    static bit measuring;
    static bit quiet;
    // Bound in force now, and the largest in force over each open request
    static longint reissue_bound;
    static longint run_bound[NumStopIds][Tags];
    static bit run_over[NumStopIds][Tags];
    static longint most_run_bound;
    static longint unbounded_runs;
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
    static longint escalations_started[NumStopIds];
    // For each stop that asks for the probe grant, the most escalations that
    // every other stop started within one of its asking periods
    static bit asking[NumStopIds];
    static longint asked_from[NumStopIds][NumStopIds];
    static longint most_started_while_asked[NumStopIds][NumStopIds];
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

    // Nacks of escalated sends: per open request, and the most of one
    // finished request of each stop
    static int unsigned run_escalated_nacks[NumStopIds][Tags];
    static int unsigned most_escalated_nacks[NumStopIds];
    static longint requests_done[NumStopIds];

    // Requests that wait: from their first nack, or from the first send of
    // a request that was held before it went out, to the ack. A limit of
    // zero leaves a stop unchecked.
    static longint nacked_since[NumStopIds][Tags];
    static bit nacked_late[NumStopIds][Tags];
    static longint nacked_limit[NumStopIds];
    static longint longest_nacked[NumStopIds];
    static longint nacked_served[NumStopIds];

    // Escalations that a stop started, of the parity of one of its waiting
    // requests, while that request waited for its own
    static int unsigned passed_over[NumStopIds][Tags];
    static int unsigned passed_over_limit[NumStopIds];
    static int unsigned most_passed_over[NumStopIds];

    // Notices that a stop sent in a probe slot reserved for it
    static longint reserved_notices[NumStopIds];

    // DataReplies with error that a home inserted, while measuring, and
    // those of them with keep_shared, which marks the answer for a line
    // whose state entry the home gave up
    static longint error_replies[NumStopIds];
    static longint kept_error_replies[NumStopIds];

    // The rest at the end of a turn (Ring document, Probe grant): once the
    // last open escalation of a stop has been acked, the stop sets no
    // starvation bit for two loops. RestMargin cycles at each end of the
    // rest cover the stop's pipeline, so only the middle is checked.
    localparam int unsigned RestMargin = 8;
    static bit rest_check;
    static int unsigned open_escalations[NumStopIds];
    static longint rest_from[NumStopIds];
    static longint rests[NumStopIds];
    static longint rest_breaks[NumStopIds];
    static bit rest_broken[NumStopIds];

    // Cycles between two escalated sends of one request, counted at its stop
    static longint edges[NumStopIds];
    static longint run_escalated_edge[NumStopIds][Tags];
    static longint most_escalated_gap;
    static stop_id_t most_escalated_gap_stop;

    // Own probes that came back, for three cycles until their trailing slot
    static bit return_valid[NumStopIds][3];
    static tag_t return_tag[NumStopIds][3];
    static bit return_escalated[NumStopIds][3];

    // Ring geometry of the Ring document: the stops follow the master as
    // the I/O stop, home 0, the first half of the nodes, home 1 and the
    // second half. The loop is 3 x num_frames cycles.
    static cfg_t ring_cfg;
    static bit placed;
    static int position[NumStopIds];
    static int unsigned loop_length;
    static longint now;

    // Probes in flight, by source and tag: the cycle and line of the insert
    static bit sent_live[NumStopIds][Tags];
    static longint sent_cycle[NumStopIds][Tags];
    static line_addr_t sent_line[NumStopIds][Tags];
    static longint order_checks[NumStopIds];
    static longint order_first_delay[NumStopIds][NumStopIds];

    // Incoming headers of the last eight cycles, to tell what a stop wrote
    // into a response field
    static slot_hdr_t history[NumStopIds][8];
    static int unsigned history_count[NumStopIds];

    // Answers written by each stop, while measuring
    static longint acks_written[NumStopIds];
    static longint nacks_written[NumStopIds];

    // Escalation records, as the Protocol document gives them: three loops
    // from every escalated pass, nacking requests of other sources
    static record_t records[NumStopIds][$];
    static longint escalated_passes[NumStopIds];
    static longint record_checks[NumStopIds];
    static longint record_gap_passes[NumStopIds];

    // Transfer windows of the nodes: the last two passes of an ownership
    // message of the stop, per line
    static longint window_last[longint];
    static longint window_previous[longint];
    static longint window_checks[NumStopIds];
    static longint window_edge_probes[NumStopIds];
    static longint window_edge_returns[NumStopIds];

    // Owner replies of the nodes: lines acked with data_follows and not yet
    // sent, and the longest wait from the ack to the insert
    static line_addr_t reply_line[NumStopIds][$];
    static longint reply_acked[NumStopIds][$];
    static longint longest_reply_wait[NumStopIds];

    // Acks written for one line that a test watches: the cycle of the
    // commit, the stop that wrote it and the probe's source
    static bit watching;
    static line_addr_t watch_line;
    static longint watch_ack_cycle[$];
    static stop_id_t watch_ack_stop[$];
    static stop_id_t watch_ack_source[$];
    // Probes inserted for that line: the cycle, the source and the message
    static longint watch_insert_cycle[$];
    static stop_id_t watch_insert_stop[$];
    static msg_e watch_insert_msg[$];

    // Free block slots on the link leaving each stop: the longest stretch
    // without an empty block slot that any stop may fill, while measuring
    static longint last_free_block[NumStopIds];
    static longint longest_full_run[NumStopIds];

    static function void attach(stop_id_t stop, cfg_t cfg);
      if (!present[stop]) stops++;
      present[stop] = 1'b1;
      ring_cfg = cfg;
    endfunction

    static function void place(int unsigned stop, ref int unsigned next);
      if (!present[stop]) return;
      position[stop] = int'(next);
      next++;
    endfunction

    static function void place_stops();
      int unsigned next;
      int unsigned first_half;
      next = 0;
      for (int s = 0; s < NumStopIds; s++) position[s] = -1;
      first_half = ring_cfg.num_homes > 1 ? (ring_cfg.num_nodes + 1) / 2 : ring_cfg.num_nodes;
      place(IoStopId, next);
      place(HomeStopBase, next);
      for (int n = 0; n < int'(first_half); n++) place(n, next);
      place(HomeStopBase + 1, next);
      for (int n = first_half; n < int'(ring_cfg.num_nodes); n++) place(n, next);
      loop_length = 3 * ring_cfg.num_frames;
      placed = 1'b1;
      if (next != stops)
        violation($sformatf(
                  "ring monitor: %0d stops attached, but only %0d have a place in the ring order",
                  stops,
                  next
                  ));
    endfunction

    // Cycles from a probe on the link leaving its source to the same probe
    // on the link into a stop
    static function int unsigned pass_delay(stop_id_t source, stop_id_t stop);
      int distance;
      distance = 2 * (position[stop] - position[source]) - 2;
      return int'((distance % int'(loop_length) + int'(loop_length)) % int'(loop_length));
    endfunction

    static function bit is_home(stop_id_t stop);
      return stop >= HomeStopBase && stop < IoStopId;
    endfunction

    static function bit is_node(stop_id_t stop);
      return stop < HomeStopBase;
    endfunction

    static function longint window_key(stop_id_t stop, line_addr_t line);
      return (longint'(stop) << 48) | longint'(line);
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
        escalations_started[s] = 0;
        for (int t = 0; t < NumStopIds; t++) begin
          asked_from[s][t] = 0;
          most_started_while_asked[s][t] = 0;
        end
        acks[s] = 0;
        nacks[s] = 0;
        bad_responses[s] = 0;
        most_reissues[s] = 0;
        most_escalated_nacks[s] = 0;
        requests_done[s] = 0;
        order_checks[s] = 0;
        for (int t = 0; t < NumStopIds; t++) order_first_delay[s][t] = 0;
        acks_written[s] = 0;
        nacks_written[s] = 0;
        record_checks[s] = 0;
        record_gap_passes[s] = 0;
        window_checks[s] = 0;
        window_edge_probes[s] = 0;
        window_edge_returns[s] = 0;
        last_free_block[s] = now;
        longest_full_run[s] = 0;
        longest_reply_wait[s] = 0;
        longest_nacked[s] = 0;
        nacked_served[s] = 0;
        most_passed_over[s] = 0;
        reserved_notices[s] = 0;
        error_replies[s] = 0;
        kept_error_replies[s] = 0;
        rests[s] = 0;
        rest_breaks[s] = 0;
      end
      most_reissues_total = 0;
      most_escalated_gap = 0;
      most_run_bound = 0;
      unbounded_runs = 0;
    endfunction

    // A stop in reset forgets its requests
    static function void reset(stop_id_t stop);
      for (int t = 0; t < int'(Tags); t++) begin
        run_open[stop][t] = 1'b0;
        run_over[stop][t] = 1'b0;
        run_nacks[stop][t] = 0;
        run_escalated_nacks[stop][t] = 0;
        nacked_since[stop][t] = -1;
        nacked_late[stop][t] = 1'b0;
        passed_over[stop][t] = 0;
      end
      open_escalations[stop] = 0;
      rest_from[stop] = -1000000;
      for (int i = 0; i < 3; i++) return_valid[stop][i] = 1'b0;
      for (int t = 0; t < int'(Tags); t++) sent_live[stop][t] = 1'b0;
      history_count[stop] = 0;
      records[stop].delete();
      reply_line[stop].delete();
      reply_acked[stop].delete();
      foreach (window_last[key]) begin
        if (key >> 48 == longint'(stop)) begin
          window_last[key] = -1000000;
          window_previous[key] = -1000000;
        end
      end
      for (int t = 0; t < int'(Tags); t++) run_escalated_edge[stop][t] = -1;
      asking[stop] = 1'b0;
    endfunction

    static function void violation(string text);
      bound_violations++;
      if (first_violation == "") first_violation = text;
      if (!quiet) $error("%s", text);
    endfunction

    static function void finish_run(stop_id_t stop, tag_t tag);
      int unsigned count;
      count = run_nacks[stop][tag];
      if (run_escalated_edge[stop][tag] >= 0 && open_escalations[stop] != 0) begin
        open_escalations[stop]--;
        if (open_escalations[stop] == 0) begin
          rest_from[stop]   = now;
          rest_broken[stop] = 1'b0;
          if (measuring) rests[stop]++;
        end
      end
      if (run_escalated_nacks[stop][tag] > most_escalated_nacks[stop])
        most_escalated_nacks[stop] = run_escalated_nacks[stop][tag];
      run_open[stop][tag] = 1'b0;
      run_over[stop][tag] = 1'b0;
      run_nacks[stop][tag] = 0;
      run_escalated_nacks[stop][tag] = 0;
      if (count > most_reissues[stop]) most_reissues[stop] = count;
      if (count > most_reissues_total) most_reissues_total = count;
      if (measuring) requests_done[stop]++;
      if (nacked_since[stop][tag] >= 0) begin
        if (measuring) begin
          nacked_served[stop]++;
          if (now - nacked_since[stop][tag] > longest_nacked[stop])
            longest_nacked[stop] = now - nacked_since[stop][tag];
        end
        check_nacked(stop, tag);
        nacked_since[stop][tag] = -1;
        nacked_late[stop][tag]  = 1'b0;
        passed_over[stop][tag]  = 0;
      end
      if (run_bound[stop][tag] >= lnc_reissue_bound_pkg::Unlimited) begin
        unbounded_runs++;
      end else begin
        if (run_bound[stop][tag] > most_run_bound) most_run_bound = run_bound[stop][tag];
        if (count > run_bound[stop][tag] && !run_over[stop][tag]) begin
          violation($sformatf(
                    "ring monitor: stop %0d tag %0d line 0x%010h was reissued %0d times, over the bound of %0d",
                    stop,
                    tag,
                    {
                      run_line[stop][tag], 6'h0
                    },
                    count,
                    run_bound[stop][tag]
                    ));
        end
      end
    endfunction

    // A waiting request still open, or acked, past its stop's limit
    static function void check_nacked(stop_id_t stop, tag_t tag);
      if (nacked_limit[stop] == 0 || nacked_late[stop][tag] || now - nacked_since[stop][tag] <= nacked_limit[stop])
        return;
      nacked_late[stop][tag] = 1'b1;
      violation($sformatf(
                "ring monitor: stop %0d tag %0d line 0x%010h has waited %0d cycles since its first nack, over the limit of %0d",
                stop,
                tag,
                {
                  run_line[stop][tag], 6'h0
                },
                now - nacked_since[stop][tag],
                nacked_limit[stop]
                ));
    endfunction

    // A stop starts an escalation: every other waiting request of that
    // parity that has not been escalated yet has been passed over once more
    static function void note_escalation_start(stop_id_t stop, tag_t tag, line_addr_t line);
      if (nacked_since[stop][tag] < 0) nacked_since[stop][tag] = now;
      if (measuring && passed_over[stop][tag] > most_passed_over[stop])
        most_passed_over[stop] = passed_over[stop][tag];
      for (int t = 0; t < int'(Tags); t++) begin
        if (t == int'(tag) || !run_open[stop][t] || nacked_since[stop][t] < 0 ||
            run_escalated_edge[stop][t] >= 0 || run_line[stop][t][0] != line[0])
          continue;
        passed_over[stop][t]++;
        if (passed_over_limit[stop] != 0 && passed_over[stop][t] == passed_over_limit[stop] + 1)
          violation($sformatf(
                    "ring monitor: stop %0d started %0d escalations of parity %0d while its tag %0d (line 0x%010h) waited, over the limit of %0d",
                    stop,
                    passed_over[stop][t],
                    line[0],
                    t,
                    {
                      run_line[stop][t], 6'h0
                    },
                    passed_over_limit[stop]
                    ));
      end
    endfunction

    // Order of the stops, from the cycle a probe first passes each one
    static function void check_order(stop_id_t stop, slot_hdr_t incoming, longint cycle);
      stop_id_t source;
      longint   delay;
      source = incoming.source;
      if (!sent_live[source][incoming.tag] || sent_line[source][incoming.tag] != incoming.line)
        return;
      delay = cycle - sent_cycle[source][incoming.tag];
      order_checks[stop]++;
      order_first_delay[source][stop] = delay + 1;
      if (position[stop] < 0 || position[source] < 0 || delay != longint'(pass_delay(
              source, stop
          ))) begin
        violation($sformatf(
                  "ring monitor: a probe of stop %0d (line 0x%010h) reached stop %0d %0d cycles after it left, but the ring order puts them %0d cycles apart",
                  source,
                  {
                    incoming.line, 6'h0
                  },
                  stop,
                  delay,
                  pass_delay(
                      source, stop
                  )
                  ));
      end
      if (source == stop) sent_live[source][incoming.tag] = 1'b0;
    endfunction

    static function void note_escalated(stop_id_t stop, slot_hdr_t probe, longint cycle);
      int unsigned live;
      int found;
      found = -1;
      live  = 0;
      escalated_passes[stop]++;
      for (int i = records[stop].size() - 1; i >= 0; i--) begin
        if (cycle - records[stop][i].last > longint'(3 * loop_length + 12)) records[stop].delete(i);
      end
      for (int i = 0; i < records[stop].size(); i++) begin
        if (records[stop][i].line == probe.line && records[stop][i].source == probe.source)
          found = i;
        else if (cycle - records[stop][i].last <= longint'(3 * loop_length + 6)) live++;
      end
      // A home with every record in use records nothing, so a record is
      // checked only where the home had room for it whatever the exact expiry
      if (found < 0) begin
        record_t record;
        record.line = probe.line;
        record.source = probe.source;
        record.last = cycle;
        record.previous = -1000000;
        record.checked = !is_home(stop) || live < HomeRecords;
        records[stop].push_back(record);
      end else begin
        records[stop][found].previous = records[stop][found].last;
        records[stop][found].last = cycle;
        if (!records[stop][found].checked)
          records[stop][found].checked = !is_home(stop) || live < HomeRecords;
      end
    endfunction

    static function bit is_ownership_message(slot_hdr_t hdr);
      if (hdr.kind == SlotBlock)
        return hdr.msg == MsgWriteBack || hdr.msg == MsgDmaWrite || (hdr.msg == MsgDataReply && hdr.update_home);
      return is_probe_kind(hdr.kind) && hdr.msg == MsgEvictNotice;
    endfunction

    static function void note_window_pass(stop_id_t stop, line_addr_t line, longint cycle);
      longint key;
      key = window_key(stop, line);
      if (!window_last.exists(key)) begin
        window_last[key] = cycle;
        window_previous[key] = -1000000;
      end else if (cycle > window_last[key]) begin
        window_previous[key] = window_last[key];
        window_last[key] = cycle;
      end
    endfunction

    // What the stop wrote into the trailing slot of the probe that passed
    // five cycles ago, checked against the escalation records and, at a
    // node, against its transfer windows
    static function void check_answer(stop_id_t stop, slot_hdr_t leaving, longint cycle);
      slot_hdr_t arrived;
      slot_hdr_t probe;
      longint pass;
      bit wrote_ack;
      bit wrote_nack;
      arrived = history[stop][(cycle-2)%8];
      probe   = history[stop][(cycle-5)%8];
      if (!is_probe_kind(
              leaving.kind
          ) || !leaving.ring_ready || !probe.valid || !probe.ring_ready ||
              probe.kind != leaving.kind || probe.msg == MsgEvictNotice || probe.source == stop ||
              arrived.resp.ack || arrived.resp.nack)
        return;
      pass = cycle - 5;
      wrote_ack = leaving.resp.ack && !leaving.resp.nack;
      wrote_nack = leaving.resp.nack && !leaving.resp.ack;
      if (measuring) begin
        if (wrote_ack) acks_written[stop]++;
        if (wrote_nack) nacks_written[stop]++;
      end
      if (wrote_ack && watching && probe.line == watch_line) begin
        watch_ack_cycle.push_back(cycle - 1);
        watch_ack_stop.push_back(stop);
        watch_ack_source.push_back(probe.source);
      end
      if (wrote_ack && leaving.resp.data_follows && is_node(stop)) begin
        reply_line[stop].push_back(probe.line);
        reply_acked[stop].push_back(cycle - 1);
      end

      for (int i = 0; i < records[stop].size(); i++) begin
        longint since;
        if (!records[stop][i].checked || records[stop][i].line != probe.line || records[stop][i].source == probe.source)
          continue;
        since = pass - (records[stop][i].last <= pass ? records[stop][i].last : records[stop][i].previous);
        if (since < 6 || since > longint'(3 * loop_length - 6)) continue;
        record_checks[stop]++;
        if (wrote_ack) begin
          violation($sformatf(
                    "ring monitor: stop %0d acked a probe of stop %0d to line 0x%010h %0d cycles after an escalated probe of stop %0d passed it, while that record lives",
                    stop,
                    probe.source,
                    {
                      probe.line, 6'h0
                    },
                    since,
                    records[stop][i].source
                    ));
        end
      end

      if (is_node(stop) && window_last.exists(window_key(stop, probe.line))) begin
        longint key;
        longint opened;
        longint since;
        key = window_key(stop, probe.line);
        opened = window_last[key] < pass + 3 ? window_last[key] : window_previous[key];
        since = pass + 3 - opened;
        if (since >= 1 && since <= longint'(loop_length)) begin
          window_checks[stop]++;
          if (since == longint'(loop_length)) begin
            window_edge_probes[stop]++;
            if (window_last[key] == pass + 3) window_edge_returns[stop]++;
          end
          if (!wrote_nack) begin
            violation($sformatf(
                      "ring monitor: node %0d %s a probe of stop %0d to line 0x%010h whose answer came %0d cycles after its ownership message last passed, inside its transfer window",
                      stop,
                      wrote_ack ? "acked" : "left unanswered",
                      probe.source,
                      {
                        probe.line, 6'h0
                      },
                      since
                      ));
          end
        end
      end
    endfunction

    // Views of every stop at one clock edge, gathered before any is used.
    // A probe leaves one stop and reaches the next in the same cycle, so the
    // order of the per-stop calls must not decide what the next one sees.
    static bit sampled[NumStopIds];
    static int unsigned samples;
    static longint sample_cycle;
    static slot_hdr_t sample_in[NumStopIds];
    static slot_hdr_t sample_out[NumStopIds];
    static bit sample_bypass[NumStopIds];
    static bit sample_reset[NumStopIds];

    // One clock edge at one stop: the link into the stop, the link leaving
    // it after the agent's command, and the stop's reset
    static function void sample (stop_id_t stop, slot_hdr_t incoming, slot_hdr_t leaving,
                                 bit bypass, bit in_reset, longint cycle);
      if (samples != 0 && cycle != sample_cycle) evaluate();
      if (sampled[stop])
        violation($sformatf("ring monitor: stop %0d sampled twice at edge %0d", stop, cycle));
      sample_cycle  = cycle;
      sampled[stop] = 1'b1;
      samples++;
      sample_in[stop] = incoming;
      sample_out[stop] = leaving;
      sample_bypass[stop] = bypass;
      sample_reset[stop] = in_reset;
      if (samples == stops) evaluate();
    endfunction

    // Inserts at every stop first, then what arrived at every stop
    static function void evaluate();
      if (!placed) place_stops();
      now = sample_cycle;
      for (int s = 0; s < NumStopIds; s++) begin
        if (!sampled[s]) continue;
        if (sample_reset[s]) reset(stop_id_t'(s));
        else
          observe_inserts(stop_id_t'(s), sample_in[s], sample_out[s], sample_bypass[s],
                          sample_cycle);
      end
      for (int s = 0; s < NumStopIds; s++) begin
        if (!sampled[s] || sample_reset[s]) continue;
        observe_arrivals(stop_id_t'(s), sample_in[s], sample_out[s], sample_bypass[s],
                         sample_cycle);
      end
      for (int s = 0; s < NumStopIds; s++) begin
        if (!sampled[s] || sample_reset[s]) continue;
        observe_asking(stop_id_t'(s), sample_out[s].starving[s] && !sample_bypass[s]);
      end
      for (int s = 0; s < NumStopIds; s++) begin
        if (!sampled[s]) continue;
        for (int t = 0; t < int'(Tags); t++) begin
          if (run_open[s][t] && reissue_bound > run_bound[s][t]) run_bound[s][t] = reissue_bound;
          if (run_open[s][t] && nacked_since[s][t] >= 0) check_nacked(stop_id_t'(s), tag_t'(t));
        end
        sampled[s] = 1'b0;
      end
      samples = 0;
    endfunction

    // A stop asks for the probe grant while it sets its own starving bit in
    // the slots it sends on
    static function void observe_asking(stop_id_t stop, bit now_asking);
      if (now_asking && !asking[stop]) begin
        for (int t = 0; t < NumStopIds; t++) asked_from[stop][t] = escalations_started[t];
      end
      if (now_asking) begin
        for (int t = 0; t < NumStopIds; t++) begin
          if (escalations_started[t] - asked_from[stop][t] > most_started_while_asked[stop][t])
            most_started_while_asked[stop][t] = escalations_started[t] - asked_from[stop][t];
        end
      end
      asking[stop] = now_asking;
    endfunction

    // Answers to the stop's own probes and the probes it inserted
    static function void observe_inserts(stop_id_t stop, slot_hdr_t incoming, slot_hdr_t leaving,
                                         bit bypass, longint cycle);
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
          if (return_escalated[stop][2]) run_escalated_nacks[stop][tag]++;
          if (nacked_since[stop][tag] < 0) nacked_since[stop][tag] = cycle;
          // A request is over its bound as soon as its nacks are, even if
          // it never completes
          if (!run_over[stop][tag] && run_bound[stop][tag] < lnc_reissue_bound_pkg::Unlimited &&
              run_nacks[stop][tag] > run_bound[stop][tag]) begin
            run_over[stop][tag] = 1'b1;
            violation($sformatf(
                      "ring monitor: stop %0d tag %0d line 0x%010h was nacked %0d times, over the bound of %0d",
                      stop,
                      tag,
                      {
                        run_line[stop][tag], 6'h0
                      },
                      run_nacks[stop][tag],
                      run_bound[stop][tag]
                      ));
          end
        end
      end
      return_valid[stop][2] = return_valid[stop][1];
      return_tag[stop][2] = return_tag[stop][1];
      return_escalated[stop][2] = return_escalated[stop][1];
      return_valid[stop][1] = return_valid[stop][0];
      return_tag[stop][1] = return_tag[stop][0];
      return_escalated[stop][1] = return_escalated[stop][0];
      return_escalated[stop][0] = incoming.escalated;
      return_valid[stop][0] = !bypass && incoming.ring_ready && incoming.valid &&
          is_probe_kind(incoming.kind) && incoming.source == stop && incoming.msg != MsgEvictNotice;
      return_tag[stop][0] = incoming.tag;

      // A stop removes its own probe when it returns and never refills that
      // slot, so an own probe on the leaving link has just been inserted
      if (!bypass && leaving.valid && is_probe_kind(leaving.kind) && leaving.source == stop) begin
        if (leaving.msg == MsgEvictNotice) begin
          if (measuring) notices[stop]++;
          if (measuring && leaving.reserved && leaving.reserved_for == stop)
            reserved_notices[stop]++;
        end else begin
          if (measuring && leaving.escalated) escalated[stop]++;
          if (run_open[stop][leaving.tag]) begin
            if (measuring) reissues[stop]++;
            // Rule 6 and the escalation rule, checked on every reissue
            if (run_msg[stop][leaving.tag] == MsgUpgrade && leaving.msg == MsgUpgrade) begin
              violation($sformatf(
                        "ring monitor: stop %0d tag %0d reissued a nacked Upgrade of line 0x%010h as Upgrade",
                        stop,
                        leaving.tag,
                        {
                          leaving.line, 6'h0
                        }
                        ));
            end
            if (retry_limit != 0 && run_nacks[stop][leaving.tag] > retry_limit && !leaving.escalated) begin
              violation($sformatf(
                        "ring monitor: stop %0d tag %0d reissued line 0x%010h unescalated after %0d nacks, past the retry limit of %0d",
                        stop,
                        leaving.tag,
                        {
                          leaving.line, 6'h0
                        },
                        run_nacks[stop][leaving.tag],
                        retry_limit
                        ));
            end
          end else begin
            if (measuring) first_issues[stop]++;
            run_open[stop][leaving.tag] = 1'b1;
            run_nacks[stop][leaving.tag] = 0;
            run_escalated_nacks[stop][leaving.tag] = 0;
            run_over[stop][leaving.tag] = 1'b0;
            run_bound[stop][leaving.tag] = reissue_bound;
            run_escalated_edge[stop][leaving.tag] = -1;
            nacked_since[stop][leaving.tag] = -1;
            nacked_late[stop][leaving.tag] = 1'b0;
            passed_over[stop][leaving.tag] = 0;
          end
          if (leaving.escalated) begin
            if (run_escalated_edge[stop][leaving.tag] < 0) begin
              if (measuring) escalations_started[stop]++;
              open_escalations[stop]++;
              // The stop decided this send before it read the ack that
              // began the rest, so the turn goes on until this one ends
              if (now - rest_from[stop] < RestMargin) begin
                rest_from[stop] = -1000000;
                if (measuring) rests[stop]--;
              end else if (rest_check && now - rest_from[stop] <= longint'(2 * loop_length)) begin
                violation($sformatf(
                          "ring monitor: stop %0d started an escalation %0d cycles after its last escalation of a turn was acked",
                          stop,
                          now - rest_from[stop]
                          ));
              end
              note_escalation_start(stop, leaving.tag, leaving.line);
            end
            if (measuring && run_escalated_edge[stop][leaving.tag] >= 0 &&
                edges[stop] - run_escalated_edge[stop][leaving.tag] > most_escalated_gap) begin
              most_escalated_gap = edges[stop] - run_escalated_edge[stop][leaving.tag];
              most_escalated_gap_stop = stop;
            end
            run_escalated_edge[stop][leaving.tag] = edges[stop];
          end
          if (watching && leaving.line == watch_line) begin
            watch_insert_cycle.push_back(cycle);
            watch_insert_stop.push_back(stop);
            watch_insert_msg.push_back(leaving.msg);
          end
          run_line[stop][leaving.tag] = leaving.line;
          run_msg[stop][leaving.tag] = leaving.msg;
          sent_live[stop][leaving.tag] = 1'b1;
          sent_cycle[stop][leaving.tag] = cycle;
          sent_line[stop][leaving.tag] = leaving.line;
        end
      end
    endfunction

    // Ring order, records and windows, and the occupancy of the link
    static function void observe_arrivals(stop_id_t stop, slot_hdr_t incoming, slot_hdr_t leaving,
                                          bit bypass, longint cycle);
      bit incoming_probe;
      incoming_probe = incoming.valid && incoming.ring_ready && is_probe_kind(incoming.kind) &&
          incoming.msg != MsgEvictNotice;
      if (incoming_probe) check_order(stop, incoming, cycle);
      if (incoming_probe && !bypass && incoming.source != stop) begin
        for (int i = 0; i < records[stop].size(); i++) begin
          longint since;
          since = cycle - records[stop][i].last;
          if (records[stop][i].checked && records[stop][i].line == incoming.line &&
              records[stop][i].source != incoming.source && since >= longint'(2 * loop_length) &&
              since <= longint'(3 * loop_length - 6))
            record_gap_passes[stop]++;
        end
        if (incoming.escalated) note_escalated(stop, incoming, cycle);
      end
      if (is_node(stop)) begin
        if (incoming.valid && incoming.ring_ready && incoming.source == stop && is_ownership_message(
                incoming
            ))
          note_window_pass(stop, incoming.line, cycle);
        if (leaving.valid && leaving.source == stop && is_ownership_message(leaving))
          note_window_pass(stop, leaving.line, cycle - 2);
      end
      if (!bypass && history_count[stop] >= 6) check_answer(stop, leaving, cycle);
      if (leaving.valid && leaving.kind == SlotBlock && leaving.msg == MsgDataReply && leaving.source == stop) begin
        for (int i = 0; i < reply_line[stop].size(); i++) begin
          if (reply_line[stop][i] != leaving.line) continue;
          if (measuring && cycle - 1 - reply_acked[stop][i] > longest_reply_wait[stop])
            longest_reply_wait[stop] = cycle - 1 - reply_acked[stop][i];
          reply_line[stop].delete(i);
          reply_acked[stop].delete(i);
          break;
        end
      end
      if (measuring && is_home(stop) && leaving.valid && leaving.ring_ready &&
          leaving.kind == SlotBlock && leaving.msg == MsgDataReply && leaving.source == stop &&
          leaving.error && !(incoming.valid && incoming.kind == SlotBlock &&
                             incoming.source == stop && incoming.tag == leaving.tag &&
                             incoming.line == leaving.line)) begin
        error_replies[stop]++;
        if (leaving.keep_shared) kept_error_replies[stop]++;
      end
      history[stop][cycle%8] = incoming;
      if (history_count[stop] < 6) history_count[stop]++;

      if (measuring && leaving.ring_ready && leaving.kind == SlotBlock && !leaving.valid && !leaving.reserved) begin
        if (cycle - last_free_block[stop] > longest_full_run[stop])
          longest_full_run[stop] = cycle - last_free_block[stop];
        last_free_block[stop] = cycle;
      end

      if (!bypass && leaving.ring_ready && leaving.starving[stop] && cycle - rest_from[stop] >= RestMargin &&
          cycle - rest_from[stop] <= longint'(2 * loop_length - RestMargin)) begin
        if (measuring) rest_breaks[stop]++;
        if (rest_check && !rest_broken[stop]) begin
          rest_broken[stop] = 1'b1;
          violation($sformatf(
                    "ring monitor: stop %0d asked for the probe grant %0d cycles after its last escalation of a turn was acked, inside its rest of two loops",
                    stop,
                    cycle - rest_from[stop]
                    ));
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
      sum   = 0;
      count = 0;
      for (int s = 0; s < NumStopIds; s++) begin
        if (!present[s] || probe_slots[s] == 0) continue;
        sum += (probe_busy[s] + (with_notices ? notice_busy[s] : 0)) * 10000 / probe_slots[s];
        count++;
      end
      return count == 0 ? 0 : sum / count;
    endfunction

    static function void watch(line_addr_t line);
      watching   = 1'b1;
      watch_line = line;
      watch_ack_cycle.delete();
      watch_ack_stop.delete();
      watch_ack_source.delete();
      watch_insert_cycle.delete();
      watch_insert_stop.delete();
      watch_insert_msg.delete();
    endfunction

    // A probe of the stop to the line is on the ring
    static function bit probe_out(stop_id_t stop, line_addr_t line);
      for (int t = 0; t < int'(Tags); t++)
      if (sent_live[stop][t] && sent_line[stop][t] == line) return 1'b1;
      return 1'b0;
    endfunction

    // Longest stretch so far without a block slot leaving the stop free
    static function longint full_run(stop_id_t stop);
      return now - last_free_block[stop] > longest_full_run[stop] ? now - last_free_block[stop] : longest_full_run[stop];
    endfunction

    static function longint block_use(stop_id_t stop);
      return block_slots[stop] == 0 ? 0 : block_busy[stop] * 10000 / block_slots[stop];
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
