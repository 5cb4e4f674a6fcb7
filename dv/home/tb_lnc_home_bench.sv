// Home 0 on its stop in a behavioural ring of node agents, the bridge and a memory model
module tb_lnc_home_bench #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
);

  import lnc_pkg::*;

  localparam int Loop = 3 * Cfg.num_frames;
  localparam int Stages = Loop - 2;
  localparam int Window = Loop + 1;
  localparam int Agents = 9;
  localparam int Bridge = 8;
  localparam int MasterStage = 18;
  localparam stop_id_t HomeId = home_stop_id(0);
  localparam int InitWrites = 1 << (Cfg.mem_bytes_log2 - 14);
  localparam int MaxLines = 64;

  typedef enum int {
    Idle,
    Queued,
    Inserted,
    WaitData
  } phase_e;

  typedef struct {
    bit         active;
    phase_e     phase;
    msg_e       msg;
    int         index;
    int         inserted_at;
    int         retries;
    bit         stale;
    bit         escalate;
    line_mask_t mask;
    line_data_t data;
    bit         filled;
    bit         fill_exclusive;
    bit         fill_error;
    bit         fill_keep_shared;
    line_data_t fill_data;
  } request_t;

  typedef struct {
    slot_hdr_t  hdr;
    line_data_t data;
    bit         ownership;
  } outgoing_t;

  typedef struct {
    bit valid;
    msg_e msg;
    int index;
    stop_id_t source;
    tag_t tag;
  } seen_t;

  typedef struct {
    bit        valid;
    bit        ours;
    slot_hdr_t hdr;
    bit        dirty;
    bit        cached;
    int        index;
    int        passed;
  } home_seen_t;

  typedef struct {
    stop_id_t   dest;
    tag_t       tag;
    line_addr_t line;
    line_data_t data;
    bit         exclusive;
    bit         error;
    bit         unknown;
  } expected_t;

  // Clock and reset
  logic clk;
  logic rst_n = 1'b1;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Design under test
  slot_t ring_q[Stages];
  slot_t stop_out;
  stop_view_t view;
  line_data_t view_data;
  stop_cmd_t cmd;
  line_data_t insert_data;
  logic take;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic init_done;
  home_events_t events;

  lnc_ring_stop #(
      .Cfg   (Cfg),
      .StopId(HomeId)
  ) u_stop (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slot_i       (ring_q[Stages-1]),
      .slot_o       (stop_out),
      .bypass_i     (1'b0),
      .view_o       (view),
      .view_data_o  (view_data),
      .cmd_i        (cmd),
      .insert_data_i(insert_data),
      .take_i       (take)
  );

  lnc_home #(
      .Cfg(Cfg)
  ) u_home (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .view_i       (view),
      .view_data_i  (view_data),
      .cmd_o        (cmd),
      .insert_data_o(insert_data),
      .take_o       (take),
      .axi_req_o    (axi_req),
      .axi_rsp_i    (axi_rsp),
      .init_done_o  (init_done),
      .events_o     (events)
  );

  tb_lnc_home_mem #(
      .Cfg(Cfg)
  ) u_mem (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  // Settings
  int cycles;
  int op_percent;
  int num_lines;
  int num_resets;
  int escalate_after;
  int read_errors;
  int dead_count;
  int state_errors;
  int write_errors;
  int watchdog;
  int trace_line = -1;

  // Line pool, all lines of home 0
  line_addr_t lines[MaxLines];
  int index_of[line_addr_t];

  // Agents
  line_state_e state[Agents][MaxLines];
  line_data_t held[Agents][MaxLines];
  int window[Agents][MaxLines];
  request_t request[Agents];
  stop_id_t record_source[Agents][MaxLines];
  int record_timer[Agents][MaxLines];
  outgoing_t outgoing[Agents][$];
  seen_t seen[Agents][3];
  bit grant_valid;
  stop_id_t grant_stop;
  bit home_starving;
  bit home_block_starving;
  bit block_grant_valid;
  int max_retries;
  int count_grant_home, count_error_notice;
  int count_granted_nothing;

  // Filler stream from the bridge to agent 3, which passes the home and fills
  // every block slot reaching it, so a reply can only leave in the block slot
  // the block grant reserves. It runs for filler_loops of every 16 loops.
  localparam line_addr_t FillerLine = '1;
  localparam int FillerDest = 3;
  int filler_loops;
  bit filler_on;
  int fillers_sent, fillers_removed;
  int reply_wait, reply_wait_max;

  // Write channel holds. The Home document gives four block buffers and four
  // block write tags, and a taken block that writes memory holds one of the
  // two until the memory has answered its write.
  localparam int IntakeBuffers = 4;
  localparam int IntakeWriteTags = 4;
  int hold_loops;
  int hold_count;
  int holds_done;
  int writes_taken;
  int writes_held_max;
  int hold_left;

  // Home events against what the stop port shows
  int event_count[string];
  int port_count[string];
  int port_pending[string];
  bit lookup_pending[3];
  bit generate_ops;
  int cycle;
  int stamp;

  // Reference of the home's bits and memory
  bit ref_dirty[MaxLines];
  bit ref_cached[MaxLines];
  line_data_t ref_memory[MaxLines];
  expected_t expected[$];
  home_seen_t home_seen[4];
  int expected_write_errors;
  int seen_write_errors;
  int seen_read_errors;
  int model_init_done;

  // Coverage of the listed situations
  int count_ack, count_nack, count_silent, count_left, count_refill, count_escalated;
  int count_crossing_writeback, count_crossing_notice, count_reply_home_last;
  int count_reply_home_first, count_first_after_init, count_completed;

  // Lines whose state entry fails every read, and how requests ended
  localparam int DeadLimit = 4000;
  bit dead_line[MaxLines];
  // Lines the home shows as unknown: those of a failing entry until a block
  // or notice for the line is taken. Lines past num_lines belong to the
  // revive case and take no random traffic.
  bit unknown_line[MaxLines];
  int pool_lines;
  bit revive;
  bit revive_done;
  int count_revived;
  bit done_error[Agents];
  int count_dead_acks, count_dead_nacks;
  int count_dma_write_errors;
  int dead_acks_by_msg[string];

  // Home transfer windows (Ring protocol, rule 11). An ack of an invalidating
  // probe at cycle A makes the home nack every probe of the line passing it
  // from A to A + Loop. The error answer for an unknown line opens the window
  // as well. We keep the latest such ack per line and the probe it answered.
  int window_from[MaxLines];
  msg_e window_opener[MaxLines];
  int ack_cycle[MaxLines];
  int window_inside[string];
  int window_edge[string];
  int window_after[string];

  // Window case: lines of the failing entry and of other entries of its set.
  // A line is unsure once its entry reads well again but the home may still
  // hold the given-up copy, and the first ack that can only come from one of
  // the two settles every line of the entry.
  bit window_case;
  bit window_case_done;
  bit window_refill;
  int window_line;
  int refill_line;
  int set_lines[4];
  bit unsure_line[MaxLines];
  bit hold_reissue[Agents];
  int watch_line = -1;
  int upgrades_met_known;
  int count_model_case;

  // Every failed check is counted, so the verdict cannot miss one
  int error_count;

  function automatic void report(string message);
    error_count++;
    $error("%s", message);
  endfunction

  function automatic int stage_of(int agent);
    if (agent < 4) return 2 * agent + 1;
    if (agent < 8) return 2 * agent + 3;
    return 19;
  endfunction

  function automatic stop_id_t id_of(int agent);
    return (agent == Bridge) ? stop_id_t'(IoStopId) : stop_id_t'(agent);
  endfunction

  function automatic int agent_of(stop_id_t id);
    return (int'(id) == IoStopId) ? Bridge : int'(id);
  endfunction

  function automatic slot_t seal(slot_t slot);
    slot.hdr.parity = hdr_parity(slot.hdr);
    return slot;
  endfunction

  function automatic bit carries_line(int agent, int index);
    foreach (outgoing[agent][k]) begin
      if (outgoing[agent][k].ownership && outgoing[agent][k].hdr.line == lines[index]) return 1;
    end
    return 0;
  endfunction

  // State entry of a line of home 0 of two, from the State cache document's mapping
  function automatic addr_t state_entry_of(line_addr_t line);
    longint unsigned local_line;
    longint unsigned entry;
    longint unsigned base;
    local_line = ((longint'(line) >> 2) << 1) | (longint'(line) & 1);
    entry = local_line >> 7;
    base = (64'(1) << Cfg.mem_bytes_log2) - (64'(1) << (Cfg.mem_bytes_log2 - 8));
    return addr_t'(base + ((entry >> 2) << 8) + ((entry & 3) << 5));
  endfunction

  function automatic void start_read(int agent, int index);
    request[agent] = '{
        active: 1,
        phase: Queued,
        msg: MsgReadShared,
        index: index,
        inserted_at: 0,
        retries: 0,
        stale: 0,
        escalate: 0,
        mask: '0,
        data: '0,
        filled: 0,
        fill_exclusive: 0,
        fill_error: 0,
        fill_keep_shared: 0,
        fill_data: '0
    };
  endfunction

  function automatic void start_dma_write(int index, msg_e msg);
    request[Bridge] = '{
        active: 1,
        phase: Queued,
        msg: msg,
        index: index,
        inserted_at: 0,
        retries: 0,
        stale: 0,
        escalate: 0,
        mask: msg == MsgWriteFull ? '1 : line_mask_t'({$urandom, $urandom} | 1),
        data: random_line(),
        filled: 0,
        fill_exclusive: 0,
        fill_error: 0,
        fill_keep_shared: 0,
        fill_data: '0
    };
  endfunction

  function automatic line_data_t random_line();
    line_data_t data;
    for (int k = 0; k < 16; k++) data[32*k+:32] = $urandom;
    return data;
  endfunction

  function automatic void queue_block(int agent, msg_e msg, int index, stop_id_t dest, tag_t tag,
                                      bit update_home, bit dirty, bit keep_shared, line_data_t data,
                                      line_mask_t mask, bit ownership);
    outgoing_t item;
    item.hdr = '0;
    item.hdr.valid = 1'b1;
    item.hdr.msg = msg;
    item.hdr.line = lines[index];
    item.hdr.source = id_of(agent);
    item.hdr.tag = tag;
    item.hdr.dest = dest;
    item.hdr.update_home = update_home;
    item.hdr.dirty = dirty;
    item.hdr.keep_shared = keep_shared;
    item.hdr.byte_mask = mask;
    item.data = data;
    item.ownership = ownership;
    outgoing[agent].push_back(item);
  endfunction

  // Owner's answer to another agent's probe, rules 1 to 6 and the owner table
  function automatic probe_resp_t snoop_commit(int agent, seen_t probe, probe_resp_t field);
    int index;
    bit empty;
    probe_resp_t resp;
    bit owner;
    index = probe.index;
    empty = !field.ack && !field.nack;
    owner = state[agent][index] inside {LineE, LineM};
    resp  = RespNone;
    if (empty) begin
      if (window[agent][index] > 0 || carries_line(agent, index)) begin
        resp.nack = 1'b1;
      end else if (owner && record_timer[agent][index] > 0 &&
                   record_source[agent][index] != probe.source) begin
        resp.nack = 1'b1;
      end else if (request[agent].active && request[agent].index == index &&
                   request[agent].phase == WaitData) begin
        resp.nack = 1'b1;
      end else if (request[agent].active && request[agent].index == index &&
                   request[agent].phase == Inserted && request[agent].msg == MsgUpgrade &&
                   is_invalidating(
              probe.msg
          )) begin
        resp.nack = 1'b1;
      end else if (owner) begin
        resp.ack = 1'b1;
        case (probe.msg)
          MsgReadShared: begin
            resp.data_follows = 1'b1;
            queue_block(agent, MsgDataReply, index, probe.source, probe.tag, 1'b1,
                        state[agent][index] == LineM, 1'b0, held[agent][index], '1, 1'b1);
            state[agent][index] = LineS;
          end
          MsgReadUnique, MsgUpgrade: begin
            resp.data_follows = 1'b1;
            queue_block(agent, MsgDataReply, index, probe.source, probe.tag, 1'b0, 1'b0, 1'b0,
                        held[agent][index], '1, 1'b0);
            state[agent][index] = LineI;
          end
          MsgReadOnce: begin
            resp.data_follows = 1'b1;
            queue_block(agent, MsgDataReply, index, probe.source, probe.tag, 1'b0, 1'b0, 1'b0,
                        held[agent][index], '1, 1'b0);
          end
          MsgWriteFull: state[agent][index] = LineI;
          MsgWritePartial: begin
            if (state[agent][index] == LineM) begin
              resp = RespNone;
              resp.nack = 1'b1;
              queue_block(agent, MsgWriteBack, index, HomeId, '0, 1'b0, 1'b1, 1'b0,
                          held[agent][index], '1, 1'b1);
            end
            state[agent][index] = LineI;
          end
          MsgCleanLine: begin
            if (state[agent][index] == LineM) begin
              queue_block(agent, MsgWriteBack, index, HomeId, '0, 1'b0, 1'b1, 1'b1,
                          held[agent][index], '1, 1'b1);
              state[agent][index] = LineS;
            end
          end
          MsgFlushLine: begin
            if (state[agent][index] == LineM) begin
              queue_block(agent, MsgWriteBack, index, HomeId, '0, 1'b0, 1'b1, 1'b0,
                          held[agent][index], '1, 1'b1);
            end else begin
              queue_block(agent, MsgEvictNotice, index, HomeId, '0, 1'b0, 1'b0, 1'b0, '0, '0, 1'b1);
            end
            state[agent][index] = LineI;
          end
          default: ;
        endcase
        if (state[agent][index] != LineE && state[agent][index] != LineM) begin
          window[agent][index] = Window;
        end
      end
      if (resp != RespNone) begin
        field = resp;
      end
    end
    // Sharers invalidate unless nacked
    if (is_invalidating(probe.msg) && !field.nack && state[agent][index] == LineS) begin
      state[agent][index] = LineI;
    end
    if (is_invalidating(
            probe.msg
        ) && !field.nack && request[agent].active && request[agent].index == index && request[
            agent].msg == MsgReadShared && request[agent].phase inside {Inserted, WaitData}) begin
      request[agent].stale = 1'b1;
    end
    return field;
  endfunction

  // One agent acting on the slot at its stage
  function automatic slot_t agent_step(int agent, slot_t slot);
    seen_t probe;
    int index;
    bit mine;
    probe = seen[agent][2];
    for (int k = 2; k > 0; k--) seen[agent][k] = seen[agent][k-1];
    seen[agent][0] = '{valid: 1'b0, msg: MsgReadShared, index: 0, source: '0, tag: '0};
    if (!slot.hdr.ring_ready) return slot;

    // Answer for the probe one frame ahead
    if (probe.valid && is_probe_kind(slot.hdr.kind))
      slot.hdr.resp = snoop_commit(agent, probe, slot.hdr.resp);

    // Own probe back after one loop, its answer one frame later
    if (request[agent].active && request[agent].phase == Inserted) begin
      if (cycle == request[agent].inserted_at + Loop) begin
        if (!(slot.hdr.valid && slot.hdr.source == id_of(agent))) begin
          report($sformatf("agent %0d: own probe did not come back", agent));
        end
        slot.hdr.valid = 1'b0;
        return slot;
      end else if (cycle == request[agent].inserted_at + Loop + 3) begin
        probe_resp_t resp;
        resp = slot.hdr.resp;
        slot.hdr.resp = RespNone;
        if (resp.ack == resp.nack) begin
          report($sformatf(
                 "agent %0d: probe %s for line %h came back with response %b",
                 agent,
                 request[agent].msg.name(),
                 lines[request[agent].index],
                 resp
                 ));
          for (int a = 0; a < Agents; a++) begin
            $display("  agent %0d state %s window %0d request %b/%s/%s queued %0d", a,
                     state[a][request[agent].index].name(), window[a][request[agent].index],
                     request[a].active, request[a].phase.name(), request[a].msg.name(),
                     outgoing[a].size());
          end
          $display("  reference dirty %b cached %b", ref_dirty[request[agent].index],
                   ref_cached[request[agent].index]);
        end
        complete_response(agent, resp);
      end
    end

    if (!slot.hdr.valid) begin
      // Insert a queued block, notice or probe
      if (slot.hdr.reserved && slot.hdr.reserved_for != id_of(agent)) return slot;
      if (filler_on && agent == Bridge && slot.hdr.kind == SlotBlock &&
          outgoing[agent].size() == 0) begin
        slot.hdr.valid = 1'b1;
        slot.hdr.msg = MsgDataReply;
        slot.hdr.line = FillerLine;
        slot.hdr.source = id_of(agent);
        slot.hdr.tag = '0;
        slot.hdr.escalated = 1'b0;
        slot.hdr.dest = id_of(FillerDest);
        slot.hdr.update_home = 1'b0;
        slot.hdr.dirty = 1'b0;
        slot.hdr.keep_shared = 1'b0;
        slot.hdr.exclusive = 1'b0;
        slot.hdr.requester_taken = 1'b0;
        slot.hdr.home_taken = 1'b0;
        slot.hdr.error = 1'b0;
        slot.hdr.byte_mask = '0;
        fillers_sent++;
        return slot;
      end
      if (outgoing[agent].size() > 0) begin
        outgoing_t item;
        item = outgoing[agent][0];
        if (slot.hdr.kind == (item.hdr.msg == MsgEvictNotice ?
                              (item.hdr.line[0] ? SlotProbeOdd : SlotProbeEven) : SlotBlock)) begin
          slot.hdr.valid = 1'b1;
          slot.hdr.msg = item.hdr.msg;
          slot.hdr.line = item.hdr.line;
          slot.hdr.source = item.hdr.source;
          slot.hdr.tag = item.hdr.tag;
          slot.hdr.escalated = 1'b0;
          slot.hdr.dest = item.hdr.dest;
          slot.hdr.update_home = item.hdr.update_home;
          slot.hdr.dirty = item.hdr.dirty;
          slot.hdr.keep_shared = item.hdr.keep_shared;
          slot.hdr.exclusive = 1'b0;
          slot.hdr.requester_taken = 1'b0;
          slot.hdr.home_taken = 1'b0;
          slot.hdr.error = item.hdr.error;
          slot.hdr.byte_mask = item.hdr.byte_mask;
          slot.data = item.data;
          void'(outgoing[agent].pop_front());
          index = index_of[item.hdr.line];
          if (item.ownership) window[agent][index] = Window;
          return slot;
        end
      end
      if (request[agent].active && request[agent].phase == Queued &&
          window[agent][request[agent].index] == 0 &&
          (!request[agent].escalate || slot.hdr.reserved) &&
          slot.hdr.kind == (lines[request[agent].index][0] ? SlotProbeOdd : SlotProbeEven)) begin
        if (request[agent].msg == MsgUpgrade && state[agent][request[agent].index] != LineS) begin
          request[agent].msg = MsgReadUnique;
        end
        slot.hdr.valid = 1'b1;
        slot.hdr.msg = request[agent].msg;
        slot.hdr.line = lines[request[agent].index];
        slot.hdr.source = id_of(agent);
        slot.hdr.tag = tag_t'(agent);
        slot.hdr.escalated = request[agent].escalate;
        slot.hdr.error = 1'b0;
        request[agent].phase = Inserted;
        request[agent].inserted_at = cycle;
        request[agent].stale = 1'b0;
        request[agent].filled = 1'b0;
        if (request[agent].escalate) count_escalated++;
      end
      return slot;
    end

    if (slot.hdr.kind == SlotBlock && slot.hdr.line == FillerLine) begin
      if (slot.hdr.dest == id_of(agent)) begin
        slot.hdr.valid = 1'b0;
        fillers_removed++;
      end
      return slot;
    end

    index = index_of.exists(slot.hdr.line) ? index_of[slot.hdr.line] : -1;
    mine  = slot.hdr.source == id_of(agent);
    if (index < 0) return slot;

    // Probes of others
    if (is_probe_kind(slot.hdr.kind) && slot.hdr.msg != MsgEvictNotice && !mine) begin
      seen[agent][0] = '{
          valid: 1'b1,
          msg: slot.hdr.msg,
          index: index,
          source: slot.hdr.source,
          tag: slot.hdr.tag
      };
      if (slot.hdr.escalated) begin
        record_source[agent][index] = slot.hdr.source;
        record_timer[agent][index]  = 3 * Loop;
      end
    end

    // Own ownership messages restart the window as they pass
    if (mine && (slot.hdr.msg inside {MsgWriteBack, MsgEvictNotice, MsgDmaWrite} ||
                 (slot.hdr.msg == MsgDataReply && slot.hdr.update_home))) begin
      window[agent][index] = Window;
    end

    // Fills
    if (slot.hdr.kind == SlotBlock && slot.hdr.msg == MsgDataReply && slot.hdr.dest == id_of(
            agent
        ) && !slot.hdr.requester_taken) begin
      if (!(request[agent].active && request[agent].phase inside {Inserted, WaitData} &&
            request[agent].index == index && !request[agent].filled)) begin
        report($sformatf(
               "agent %0d: fill for line %h without a waiting request", agent, slot.hdr.line));
      end else if (request[agent].phase == WaitData) begin
        request[agent].fill_keep_shared = slot.hdr.keep_shared;
        complete_fill(agent, slot.hdr.exclusive, slot.hdr.error, slot.data);
      end else begin
        request[agent].filled = 1'b1;
        request[agent].fill_exclusive = slot.hdr.exclusive;
        request[agent].fill_error = slot.hdr.error;
        request[agent].fill_keep_shared = slot.hdr.keep_shared;
        request[agent].fill_data = slot.data;
      end
      if (slot.hdr.update_home && !slot.hdr.home_taken) begin
        slot.hdr.requester_taken = 1'b1;
        count_reply_home_last++;
      end else begin
        if (slot.hdr.update_home) count_reply_home_first++;
        slot.hdr.valid = 1'b0;
      end
    end
    return slot;
  endfunction

  function automatic void complete_response(int agent, probe_resp_t resp);
    int index;
    index = request[agent].index;
    if (resp.nack || !resp.ack) begin
      request[agent].retries++;
      if (request[agent].retries > 300)
        report($sformatf("agent %0d: more than 300 reissues", agent));
      // Reissue bound under escalation: the retry limit, one per other agent, and three
      if (escalate_after > 0 && request[agent].retries > escalate_after + Agents + 2) begin
        report($sformatf(
               "agent %0d: %0d reissues, past the escalation bound", agent, request[agent].retries
               ));
      end
      if (escalate_after > 0 && request[agent].retries >= escalate_after) begin
        request[agent].escalate = 1'b1;
      end
      if (request[agent].filled) report($sformatf("agent %0d: fill for a nacked probe", agent));
      if (request[agent].msg == MsgUpgrade) request[agent].msg = MsgReadUnique;
      request[agent].phase = hold_reissue[agent] ? Idle : Queued;
      return;
    end
    case (request[agent].msg)
      MsgUpgrade: begin
        if (resp.data_follows) begin
          request[agent].phase = WaitData;
          if (request[agent].filled) begin
            complete_fill(agent, request[agent].fill_exclusive, request[agent].fill_error,
                          request[agent].fill_data);
          end
        end else begin
          if (state[agent][index] != LineS) begin
            report($sformatf(
                   "agent %0d: Upgrade of line %h granted without data to a copy in %s",
                   agent,
                   lines[index],
                   state[agent][index].name()
                   ));
          end
          state[agent][index]   = LineM;
          request[agent].active = 1'b0;
          count_completed++;
        end
      end
      MsgReadShared, MsgReadUnique, MsgReadOnce: begin
        if (!resp.data_follows)
          report($sformatf("agent %0d: read acked without data_follows", agent));
        request[agent].phase = WaitData;
        if (request[agent].filled) begin
          complete_fill(agent, request[agent].fill_exclusive, request[agent].fill_error,
                        request[agent].fill_data);
        end
      end
      MsgCleanLine, MsgFlushLine: begin
        if (resp.data_follows) begin
          request[agent].phase = WaitData;
          if (request[agent].filled) begin
            complete_fill(agent, request[agent].fill_exclusive, request[agent].fill_error,
                          request[agent].fill_data);
          end
        end else begin
          if (request[agent].retries > max_retries) max_retries = request[agent].retries;
          request[agent].active = 1'b0;
          count_completed++;
        end
      end
      MsgWriteFull, MsgWritePartial: begin
        if (resp.data_follows) begin
          request[agent].phase = WaitData;
          if (request[agent].filled) begin
            complete_fill(agent, request[agent].fill_exclusive, request[agent].fill_error,
                          request[agent].fill_data);
          end
        end else begin
          queue_block(agent, MsgDmaWrite, index, HomeId, '0, 1'b0, 1'b1, 1'b0,
                      request[agent].data, request[agent].mask, 1'b1);
          if (request[agent].retries > max_retries) max_retries = request[agent].retries;
          request[agent].active = 1'b0;
          done_error[agent] = 1'b0;
          count_completed++;
        end
      end
      default: begin
        if (request[agent].retries > max_retries) max_retries = request[agent].retries;
        request[agent].active = 1'b0;
        count_completed++;
      end
    endcase
  endfunction

  function automatic void complete_fill(int agent, bit exclusive, bit error, line_data_t data);
    int index;
    index = request[agent].index;
    request[agent].active = 1'b0;
    count_completed++;
    done_error[agent] = error;
    if (request[agent].retries > max_retries) max_retries = request[agent].retries;
    if (agent == Bridge) begin
      if (request[agent].msg inside {MsgWriteFull, MsgWritePartial}) begin
        count_dma_write_errors++;
        if (!error) report($sformatf("DMA write of line %h got a reply without error",
                                     lines[index]));
      end
      return;
    end

    // An error reply drops the copy. An E or M grant whose data failed is
    // handed back to the home, but a reply with error and keep_shared, the
    // answer for a line the home cannot know, granted nothing.
    if (error) begin
      state[agent][index] = LineI;
      if (request[agent].fill_keep_shared) begin
        count_granted_nothing++;
      end else if (exclusive || request[agent].msg inside {MsgReadUnique, MsgUpgrade}) begin
        queue_block(agent, MsgEvictNotice, index, HomeId, '0, 1'b0, 1'b0, 1'b0, '0, '0, 1'b1);
        outgoing[agent][$].hdr.error = 1'b1;
        count_error_notice++;
      end
      return;
    end
    held[agent][index] = data;
    case (request[agent].msg)
      MsgReadShared:
      state[agent][index] = exclusive ? LineE : (request[agent].stale ? LineI : LineS);
      default: state[agent][index] = LineM;
    endcase
  endfunction

  // New work for idle agents
  function automatic void start_op(int agent);
    int index;
    int pick;
    index = $urandom_range(num_lines - 1);
    if (request[agent].active || window[agent][index] > 0 || carries_line(agent, index)) return;
    pick = $urandom_range(99);
    request[agent].index = index;
    request[agent].filled = 1'b0;
    request[agent].retries = 0;
    request[agent].escalate = 1'b0;
    if (agent == Bridge) begin
      request[agent].msg = pick < 40 ? MsgReadOnce : (pick < 70 ? MsgWriteFull : MsgWritePartial);
      request[agent].data = random_line();
      request[agent].mask = request[agent].msg == MsgWriteFull ? '1 :
          line_mask_t'({$urandom, $urandom});
      request[agent].active = 1'b1;
      request[agent].phase = Queued;
      return;
    end
    case (state[agent][index])
      LineI: begin
        request[agent].msg = pick < 50 ? MsgReadShared : (pick < 85 ? MsgReadUnique :
                             (pick < 93 ? MsgCleanLine : MsgFlushLine));
        request[agent].active = 1'b1;
      end
      LineS: begin
        if (pick < 50) begin
          request[agent].msg = MsgUpgrade;
          request[agent].active = 1'b1;
        end else if (pick < 60) begin
          state[agent][index] = LineI;
          request[agent].msg = MsgFlushLine;
          request[agent].active = 1'b1;
        end else begin
          state[agent][index] = LineI;
        end
      end
      LineE: begin
        if (pick < 50) begin
          state[agent][index] = LineM;
          held[agent][index]  = random_line();
        end else begin
          state[agent][index] = LineI;
          queue_block(agent, MsgEvictNotice, index, HomeId, '0, 1'b0, 1'b0, 1'b0, '0, '0, 1'b1);
        end
      end
      LineM: begin
        if (pick < 40) begin
          held[agent][index] = random_line();
        end else begin
          queue_block(agent, MsgWriteBack, index, HomeId, '0, 1'b0, 1'b1, pick < 60,
                      held[agent][index], '1, 1'b1);
          state[agent][index] = pick < 60 ? LineS : LineI;
        end
      end
      default: ;
    endcase
    if (request[agent].active) request[agent].phase = Queued;
  endfunction

  // Reference: the home's answers and takes seen at its stop
  function automatic void check_home();
    home_seen_t probe;
    slot_hdr_t hdr;
    int index;
    hdr = view.hdr;
    for (int k = 3; k > 0; k--) home_seen[k] = home_seen[k-1];
    home_seen[0] = '{valid: 1'b0, ours: 1'b0, hdr: '0, dirty: 1'b0, cached: 1'b0, index: 0,
                     passed: 0};
    if (!view.valid) begin
      if (cmd.resp_write || cmd.remove || cmd.insert || take) begin
        report($sformatf("home acted on a slot that is not valid"));
      end
      return;
    end
    index = index_of.exists(hdr.line) ? index_of[hdr.line] : -1;

    // Probe passing now
    if (hdr.valid && is_probe_kind(hdr.kind) && hdr.msg != MsgEvictNotice) begin
      home_seen[0].valid = 1'b1;
      home_seen[0].ours  = line_home(Cfg, hdr.line) == 0;
      home_seen[0].hdr   = hdr;
      home_seen[0].index = index;
      home_seen[0].passed = cycle;
      if (index >= 0) begin
        home_seen[0].dirty  = ref_dirty[index];
        home_seen[0].cached = ref_cached[index];
        if (ref_dirty[index]) begin
          foreach (outgoing[a]) begin
            foreach (outgoing[a][k]) begin
              if (outgoing[a][k].hdr.line == hdr.line && outgoing[a][k].hdr.msg == MsgWriteBack)
                count_crossing_writeback++;
              if (outgoing[a][k].hdr.line == hdr.line && outgoing[a][k].hdr.msg == MsgEvictNotice)
                count_crossing_notice++;
            end
          end
        end
      end
    end

    // Answer for the probe one frame ahead
    probe = home_seen[3];
    if (probe.valid) begin
      if (!probe.ours || probe.index < 0) begin
        if (cmd.resp_write) report($sformatf("home answered a probe for another home's line"));
      end else if (hdr.resp.ack || hdr.resp.nack) begin
        if (cmd.resp_write)
          report($sformatf("home overwrote an answer for line %h", probe.hdr.line));
      end else if (!cmd.resp_write) begin
        count_silent++;
        if (in_window(probe)) begin
          report($sformatf("home silent on %s of line %h inside its window", probe.hdr.msg.name(),
                           probe.hdr.line));
        end
        if (unknown_line[probe.index]) begin
          report($sformatf("home silent on line %h, whose state entry it cannot read",
                           probe.hdr.line));
        end
        // A block taken after the probe passed makes the home owner as well
        if (!ref_dirty[probe.index]) begin
          report($sformatf("home silent on line %h whose dirty bit is clear", probe.hdr.line));
        end
      end else if (cmd.resp.ack == cmd.resp.nack) begin
        report($sformatf("home wrote response %b", cmd.resp));
      end else if (cmd.resp.nack) begin
        count_nack++;
        if (unknown_line[probe.index]) count_dead_nacks++;
        if (in_window(probe)) begin
          string key;
          key = {window_opener[probe.index].name(), "/", probe.hdr.msg.name()};
          window_inside[key]++;
          if (probe.passed == window_from[probe.index] + Loop) window_edge[key]++;
        end
      end else begin
        count_ack++;
        if (in_window(probe)) begin
          report($sformatf("home acked %s of line %h %0d cycles after acking %s, inside its window",
                           probe.hdr.msg.name(), probe.hdr.line,
                           probe.passed - window_from[probe.index],
                           window_opener[probe.index].name()));
        end else if (probe.passed > window_from[probe.index] + Loop &&
                     probe.passed <= window_from[probe.index] + Loop + 3) begin
          window_after[{window_opener[probe.index].name(), "/", probe.hdr.msg.name()}]++;
        end
        if (unsure_line[probe.index] && settles_known(probe)) settle_entry(probe.index);
        if (unknown_line[probe.index]) apply_unknown_ack(probe);
        else apply_ack(probe);
        ack_cycle[probe.index] = cycle;
        if (is_invalidating(probe.hdr.msg)) begin
          window_from[probe.index] = cycle;
          window_opener[probe.index] = probe.hdr.msg;
        end
      end
    end else if (cmd.resp_write) begin
      report($sformatf("home wrote a response with no probe one frame ahead"));
    end

    if (trace_line >= 0 && hdr.valid && index == trace_line) begin
      $display("%0d home view %s src %0d resp %b cmd rm %b take %b dirty %b", cycle,
               hdr.msg.name(), hdr.source, hdr.resp, cmd.remove, take, ref_dirty[index]);
    end
    if (trace_line >= 0 && probe.valid && probe.index == trace_line) begin
      $display("%0d home answer %b write %b for %s src %0d", cycle, cmd.resp, cmd.resp_write,
               probe.hdr.msg.name(), probe.hdr.source);
    end

    // Blocks and notices for the home
    if (hdr.valid && index >= 0 && line_home(Cfg, hdr.line) == 0) begin
      if (hdr.msg == MsgEvictNotice && is_probe_kind(hdr.kind)) begin
        if (cmd.remove) begin
          ref_dirty[index]  = 1'b0;
          ref_cached[index] = 1'b0;
          if (unknown_line[index]) count_revived++;
          unknown_line[index] = 1'b0;
        end else begin
          count_left++;
        end
      end else if (hdr.kind == SlotBlock && (hdr.msg inside {MsgWriteBack, MsgDmaWrite} ||
                   (hdr.msg == MsgDataReply && hdr.update_home && !hdr.home_taken))) begin
        if (cmd.remove && hdr.msg == MsgDataReply && !hdr.requester_taken) begin
          report($sformatf("home removed a dirty reply before its requester took it"));
        end
        if (cmd.remove || take) begin
          take_block(index, hdr, view_data);
          if (hdr.msg != MsgDataReply || hdr.dirty) writes_taken++;
        end else begin
          count_left++;
          if (u_mem.hold_writes && hdr.msg != MsgDataReply) hold_left++;
        end
      end else if (cmd.remove && hdr.kind == SlotBlock) begin
        report($sformatf("home removed a block that is not its own"));
      end
    end else if (cmd.remove && !(hdr.kind == SlotBlock && hdr.msg == MsgDataReply &&
                                 hdr.dest == HomeId)) begin
      report($sformatf("home removed a message that is not its own"));
    end

    // Replies
    if (cmd.insert) begin
      if (cmd.remove) count_refill++;
      check_reply(cmd.insert_hdr, insert_data);
    end
  endfunction

  function automatic bit in_window(home_seen_t probe);
    return probe.passed >= window_from[probe.index] &&
        probe.passed <= window_from[probe.index] + Loop;
  endfunction

  // The ack of an unsure line shows whether the home read its entry again: a
  // known line with both bits clear gets E for a ReadShared and no data for
  // an Upgrade, the error answer never does. The window case sends no other
  // probe to an unsure line.
  function automatic bit settles_known(home_seen_t probe);
    case (probe.hdr.msg)
      MsgReadShared: return cmd.resp.exclusive;
      MsgUpgrade: return !cmd.resp.data_follows;
      default: begin
        report($sformatf("%s of unsure line %h cannot be judged", probe.hdr.msg.name(),
                         probe.hdr.line));
        return 0;
      end
    endcase
  endfunction

  function automatic void settle_entry(int index);
    for (int l = 0; l < pool_lines; l++) begin
      if (state_entry_of(lines[l]) == state_entry_of(lines[index])) begin
        if (ref_dirty[l] || ref_cached[l]) begin
          report($sformatf("line %h of a given-up entry has bits in the reference", lines[l]));
        end
        unsure_line[l]  = 1'b0;
        unknown_line[l] = 1'b0;
      end
    end
  endfunction

  function automatic void apply_ack(home_seen_t probe);
    int index;
    index = probe.index;
    if (!model_init_done) report($sformatf("home acked before its state region was zeroed"));
    if (probe.dirty) report($sformatf("home acked line %h whose dirty bit is set", probe.hdr.line));
    if (cmd.resp.exclusive != (probe.hdr.msg == MsgReadShared && !probe.cached)) begin
      report($sformatf(
             "home exclusive bit %b wrong for %s", cmd.resp.exclusive, probe.hdr.msg.name()));
    end
    if (cmd.resp.data_follows != (probe.hdr.msg inside {MsgReadShared, MsgReadUnique,
                                                        MsgReadOnce})) begin
      report($sformatf(
             "home data_follows bit %b wrong for %s", cmd.resp.data_follows, probe.hdr.msg.name()));
    end
    if (cmd.resp.data_follows) begin
      expected.push_back('{dest: probe.hdr.source, tag: probe.hdr.tag, line: probe.hdr.line,
                         data: ref_memory[index], exclusive: cmd.resp.exclusive,
                         error: u_mem.read_poison.exists(probe.hdr.line), unknown: 1'b0});
    end
    case (probe.hdr.msg)
      MsgReadShared: if (!probe.cached) ref_dirty[index] = 1'b1;
      MsgReadUnique, MsgUpgrade, MsgWriteFull, MsgWritePartial: begin
        ref_dirty[index]  = 1'b1;
        ref_cached[index] = 1'b0;
      end
      MsgFlushLine: ref_cached[index] = 1'b0;
      default: ;
    endcase
  endfunction

  // An ack for a line that the home cannot know hands out nothing: it must
  // bring a DataReply with error and zero data, grant no E and change no bits.
  // A DMA write acked this way ends in error and sends no DmaWrite.
  function automatic void apply_unknown_ack(home_seen_t probe);
    count_dead_acks++;
    dead_acks_by_msg[probe.hdr.msg.name()]++;
    if (cmd.resp.exclusive || !cmd.resp.data_follows) begin
      report($sformatf(
             "home answered %s of unreadable line %h with exclusive %b data_follows %b",
             probe.hdr.msg.name(),
             probe.hdr.line,
             cmd.resp.exclusive,
             cmd.resp.data_follows
             ));
    end
    if (cmd.resp.data_follows) begin
      expected.push_back('{dest: probe.hdr.source, tag: probe.hdr.tag, line: probe.hdr.line,
                         data: '0, exclusive: 1'b0, error: 1'b1, unknown: 1'b1});
    end
  endfunction

  // A taken block sets both bits of its line, which makes an unknown line known
  function automatic void take_block(int index, slot_hdr_t hdr, line_data_t data);
    if (!ref_dirty[index])
      report($sformatf("home took %s for line %h with dirty clear", hdr.msg.name(), hdr.line));
    if (unknown_line[index]) count_revived++;
    unknown_line[index] = 1'b0;
    ref_dirty[index] = 1'b0;
    case (hdr.msg)
      MsgWriteBack: begin
        ref_cached[index] = hdr.keep_shared;
        ref_memory[index] = data;
      end
      MsgDmaWrite: begin
        ref_cached[index] = 1'b0;
        for (int b = 0; b < LineBytes; b++) begin
          if (hdr.byte_mask[b]) ref_memory[index][8*b+:8] = data[8*b+:8];
        end
      end
      default: begin
        ref_cached[index] = 1'b1;
        if (hdr.dirty) ref_memory[index] = data;
      end
    endcase
    if (u_mem.write_poison.exists(hdr.line) && !(hdr.msg == MsgDataReply && !hdr.dirty)) begin
      expected_write_errors++;
    end
  endfunction

  function automatic void check_reply(slot_hdr_t hdr, line_data_t data);
    foreach (expected[k]) begin
      if (expected[k].dest == hdr.dest && expected[k].tag == hdr.tag &&
          expected[k].line == hdr.line) begin
        if (hdr.msg != MsgDataReply || hdr.update_home || hdr.source != HomeId) begin
          report($sformatf("home reply header wrong: %p", hdr));
        end
        if (hdr.exclusive != expected[k].exclusive || hdr.error != expected[k].error ||
            hdr.keep_shared != expected[k].unknown) begin
          report($sformatf(
              "home reply for line %h: exclusive %b error %b keep_shared %b, expected %b %b %b",
              hdr.line, hdr.exclusive, hdr.error, hdr.keep_shared, expected[k].exclusive,
              expected[k].error, expected[k].unknown));
        end
        if (!hdr.error && data != expected[k].data) begin
          report($sformatf("home reply for line %h carries wrong data", hdr.line));
        end
        if (expected[k].unknown && data != '0) begin
          report($sformatf("error reply for unreadable line %h carries data", hdr.line));
        end
        expected.delete(k);
        return;
      end
    end
    report($sformatf("home sent a reply for line %h to %0d that nobody expects", hdr.line, hdr.dest
           ));
  endfunction

  function automatic bit stop_starving(int id);
    if (id == int'(HomeId)) return home_starving;
    // Only the home asks for the block grant in this bench
    if (id == IoStopId) return request[Bridge].active && request[Bridge].escalate;
    if (id < Bridge) return request[id].active && request[id].escalate;
    return 0;
  endfunction

  // Master's grant decision, made as frame 0 enters
  function automatic void update_grant();
    if (!(grant_valid && stop_starving(int'(grant_stop)))) begin
      grant_valid = 1'b0;
      for (int k = 1; k <= NumStopIds; k++) begin
        int id;
        id = (int'(grant_stop) + k) % NumStopIds;
        if (!grant_valid && stop_starving(id)) begin
          grant_valid = 1'b1;
          grant_stop  = stop_id_t'(id);
        end
      end
    end
    if (home_block_starving && !block_grant_valid) count_grant_home++;
    block_grant_valid = home_block_starving;
    home_starving = 1'b0;
    home_block_starving = 1'b0;
  endfunction

  // Ring step
  always @(posedge clk) begin
    slot_t stage[Stages];
    if (rst_n) begin
      cycle++;
      model_init_done = u_mem.state_writes_done >= InitWrites;
      check_home();
      if (view.valid && cmd.starving) home_starving = 1'b1;
      if (view.valid && cmd.block_starving) home_block_starving = 1'b1;
      filler_on = filler_loops > 0 && (cycle / Loop) % 16 < filler_loops && generate_ops;
      // A staged reply waits for a block slot at most (6 + 5R) loops, with no
      // other stop asking for the block grant here (R = 0)
      if (u_home.staged && !u_home.insert) begin
        reply_wait++;
        if (reply_wait > reply_wait_max) reply_wait_max = reply_wait;
      end else begin
        reply_wait = 0;
      end
      if (events.write_error) begin
        seen_write_errors++;
        if (!u_mem.write_poison.exists(line_addr_t'(events.error_addr >> 6))) begin
          report($sformatf("write error reported at %h, which was not poisoned", events.error_addr
                 ));
        end
      end
      if (events.read_error) seen_read_errors++;
      if (writes_taken - u_mem.line_writes_done > writes_held_max) begin
        writes_held_max = writes_taken - u_mem.line_writes_done;
      end
      if (writes_taken - u_mem.line_writes_done > IntakeBuffers + IntakeWriteTags) begin
        report($sformatf(
               "home holds %0d writes, more than %0d buffers and %0d write tags",
               writes_taken - u_mem.line_writes_done,
               IntakeBuffers,
               IntakeWriteTags
               ));
      end
      count_home_events();
      for (int k = 0; k < Stages; k++) stage[k] = ring_q[k];
      for (int a = 0; a < Agents; a++) begin
        for (int l = 0; l < pool_lines; l++) begin
          if (window[a][l] > 0) window[a][l]--;
          if (record_timer[a][l] > 0) record_timer[a][l]--;
        end
        stage[stage_of(a)] = seal(agent_step(a, stage[stage_of(a)]));
        if (generate_ops && $urandom_range(999) < op_percent) start_op(a);
      end

      // Master stamps
      if (stamp == 0) update_grant();
      stage[MasterStage].hdr.kind = slot_kind_e'(stamp % 3);
      stage[MasterStage].hdr.frame = frame_t'(stamp / 3);
      stage[MasterStage].hdr.ring_ready = 1'b1;
      stage[MasterStage].hdr.starving = '0;
      stage[MasterStage].hdr.block_starving = '0;
      // Probe grant on the probe slots of frame 0, block grant on its block slot
      if (stamp % 3 == 2) begin
        stage[MasterStage].hdr.reserved = block_grant_valid && stamp / 3 == 0;
        stage[MasterStage].hdr.reserved_for = block_grant_valid ? HomeId : '0;
      end else begin
        stage[MasterStage].hdr.reserved = grant_valid && stamp / 3 == 0;
        stage[MasterStage].hdr.reserved_for = grant_valid ? grant_stop : '0;
      end
      stage[MasterStage] = seal(stage[MasterStage]);
      stamp = (stamp + 1) % Loop;

      ring_q[0] <= stop_out;
      for (int k = 1; k < Stages; k++) ring_q[k] <= stage[k-1];
    end
  end

  // Each event must pulse once for every matching action seen at the stop port.
  // Lookups are probes of our lines that passed the stop after initialization.
  function automatic void count_home_events();
    bit ours;
    bit probe;
    ours  = line_home(Cfg, view.hdr.line) == 0;
    probe = view.valid && view.hdr.valid && ours && is_probe_kind(view.hdr.kind);
    // Events are registered, so an action is matched one cycle later, and one
    // that a reset cuts off is dropped with its event
    foreach (port_pending[name]) port_count[name] += port_pending[name];
    port_pending.delete();
    // A probe's lookup result comes two cycles after it passed, once
    // initialized, and its event a cycle later
    port_count["lookup"] += lookup_pending[2];
    lookup_pending[2] = lookup_pending[1] && u_home.init_done;
    lookup_pending[1] = lookup_pending[0];
    lookup_pending[0] = probe && view.hdr.msg != MsgEvictNotice;
    event_count["read_line"] += events.read_line;
    event_count["write_back"] += events.write_back;
    event_count["notice"] += events.notice;
    event_count["dma_write"] += events.dma_write;
    event_count["lookup"] += events.state_hit + events.state_miss;
    event_count["state_miss"] += events.state_miss;
    event_count["nack"] += events.nack_state_miss + events.nack_busy + events.nack_full +
        events.nack_init;
    event_count["nack_state_miss"] += events.nack_state_miss;
    event_count["nack_sent"] += events.nack_sent;
    if (events.state_hit && events.state_miss) report("state hit and miss in one cycle");
    if (view.valid && cmd.resp_write && cmd.resp.ack && cmd.resp.data_follows)
      port_pending["read_line"]++;
    if (view.valid && cmd.resp_write && cmd.resp.nack) port_pending["nack"]++;
    if (view.valid && view.hdr.valid && view.hdr.kind == SlotBlock && ours) begin
      if (view.hdr.msg == MsgWriteBack && cmd.remove) port_pending["write_back"]++;
      if (view.hdr.msg == MsgDmaWrite && cmd.remove) port_pending["dma_write"]++;
    end
    if (probe && view.hdr.msg == MsgEvictNotice && cmd.remove) port_pending["notice"]++;
  endfunction

  function automatic void check_home_events();
    string names[$] = '{"read_line", "write_back", "notice", "dma_write", "lookup", "nack"};
    foreach (names[i]) begin
      if (event_count[names[i]] != port_count[names[i]]) begin
        report($sformatf(
               "%0d %s events, %0d seen at the stop port",
               event_count[names[i]],
               names[i],
               port_count[names[i]]
               ));
      end
    end
    if (event_count["nack_sent"] != event_count["nack"]) report("nack causes do not add up");
    if (event_count["nack_state_miss"] > event_count["state_miss"]) begin
      report("more state-miss nacks than state misses");
    end
    $display(
        "home events: reads %0d write-backs %0d notices %0d DMA writes %0d lookups %0d misses %0d nacks %0d",
        event_count["read_line"], event_count["write_back"], event_count["notice"],
        event_count["dma_write"], event_count["lookup"], event_count["state_miss"],
        event_count["nack"]);
  endfunction

  // Reset of every agent, the reference and the ring
  task automatic reset_all();
    rst_n = 1'b0;
    port_pending.delete();
    lookup_pending = '{0, 0, 0};
    // Fillers on the ring are lost with it
    fillers_sent = fillers_removed;
    reply_wait = 0;
    for (int k = 0; k < Stages; k++) ring_q[k] = '0;
    for (int a = 0; a < Agents; a++) begin
      request[a] = '{
          active: 0,
          phase: Idle,
          msg: MsgReadShared,
          index: 0,
          inserted_at: 0,
          retries: 0,
          stale: 0,
          escalate: 0,
          mask: '0,
          data: '0,
          filled: 0,
          fill_exclusive: 0,
          fill_error: 0,
          fill_keep_shared: 0,
          fill_data: '0
      };
      outgoing[a].delete();
      for (int k = 0; k < 3; k++)
      seen[a][k] = '{valid: 0, msg: MsgReadShared, index: 0, source: '0, tag: '0};
      for (int l = 0; l < MaxLines; l++) begin
        state[a][l] = LineI;
        window[a][l] = 0;
        record_timer[a][l] = 0;
      end
    end
    for (int k = 0; k < 4; k++)
      home_seen[k] = '{valid: 0, ours: 0, hdr: '0, dirty: 0, cached: 0, index: 0, passed: 0};
    expected.delete();
    grant_valid = 1'b0;
    grant_stop = '0;
    home_starving = 1'b0;
    home_block_starving = 1'b0;
    block_grant_valid = 1'b0;
    repeat (3) @(negedge clk);
    // In-flight writes are dropped by the reset, so the reference starts from memory
    for (int l = 0; l < pool_lines; l++) begin
      ref_dirty[l]  = 1'b0;
      ref_cached[l] = 1'b0;
      ref_memory[l] = u_mem.read_line(lines[l]);
      unknown_line[l] = dead_line[l];
      unsure_line[l] = 1'b0;
      window_from[l] = -(1 << 20);
      ack_cycle[l] = 0;
    end
    stamp = Stages - MasterStage - 1;
    model_init_done = 0;
    writes_taken = 0;
    u_mem.hold_writes = 0;
    rst_n = 1'b1;
  endtask

  task automatic wait_quiet(int limit);
    int waited;
    waited = 0;
    forever begin
      bit busy;
      @(negedge clk);
      busy = expected.size() > 0;
      for (int a = 0; a < Agents; a++) begin
        if (request[a].active || outgoing[a].size() > 0) busy = 1;
      end
      for (int k = 0; k < Stages; k++) if (ring_q[k].hdr.valid) busy = 1;
      if (!busy) break;
      waited++;
      if (waited > limit) begin
        report($sformatf("traffic did not drain within %0d cycles", limit));
        break;
      end
    end
    repeat (Loop * 4) @(negedge clk);
  endtask

  // Write channel holds, spread over the traffic phase of a run without resets
  initial begin
    wait (generate_ops);
    if (hold_loops > 0) begin
      for (int h = 0; h < hold_count; h++) begin
        repeat (cycles / (hold_count + 1)) @(negedge clk);
        if (!generate_ops) break;
        u_mem.hold_writes = 1;
        repeat (hold_loops * Loop) @(negedge clk);
        u_mem.hold_writes = 0;
        holds_done++;
      end
    end
  end

  // Watchdog
  initial begin
    if (!$value$plusargs("watchdog=%d", watchdog)) watchdog = 400000;
    repeat (watchdog) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", watchdog);
  end

  // A new pool line in the state entry of line 1, which fails every read
  function automatic int add_dead_entry_line();
    line_addr_t line;
    do begin
      line = (lines[1] & ~line_addr_t'(8'hff)) | line_addr_t'($urandom_range(255) & 8'hfd);
    end while (index_of.exists(line));
    lines[pool_lines] = line;
    index_of[line] = pool_lines;
    pool_lines++;
    return pool_lines - 1;
  endfunction

  // Four more lines in the state entry of line 1
  function automatic void add_revive_lines();
    if (dead_count < 1) begin
      report("the revive case needs a failing state entry");
      return;
    end
    for (int k = 0; k < 4; k++) void'(add_dead_entry_line());
  endfunction

  // One request of an agent, to its end
  task automatic run_request(int agent, int index, msg_e msg, string what);
    int start;
    start_read(agent, index);
    request[agent].msg = msg;
    start = cycle;
    while (request[agent].active && cycle - start < DeadLimit) @(negedge clk);
    if (request[agent].active) begin
      report($sformatf("%s: %s of line %h by agent %0d open after %0d reissues", what,
                       msg.name(), lines[index], agent, request[agent].retries));
    end
    wait_quiet(5000);
  endtask

  // An agent that owned a line before its state entry was lost
  function automatic void make_owner(int agent, int index, line_state_e owned);
    state[agent][index] = owned;
    held[agent][index]  = random_line();
    ref_dirty[index]    = 1'b1;
    ref_cached[index]   = 1'b0;
  endfunction

  function automatic void expect_grant(int agent, int index, line_state_e granted, string what);
    if (done_error[agent] || state[agent][index] != granted) begin
      report($sformatf("%s: agent %0d ended with error %b in %s, expected %s without error", what,
                       agent, done_error[agent], state[agent][index].name(), granted.name()));
    end else if (held[agent][index] != ref_memory[index]) begin
      report($sformatf("%s: agent %0d holds other data than the line's", what, agent));
    end
  endfunction

  // Blocks and notices for lines of the failing entry, which the home shows
  // as unknown. Each must set the line's bits, so the next request for it is
  // answered as for a known line. Agent 3 sits between agent 2 and the home,
  // so it answers agent 2's probes before the home sees them.
  task automatic revive_case();
    int e0, e1, e2, e3;
    e0 = num_lines;
    e1 = num_lines + 1;
    e2 = num_lines + 2;
    e3 = num_lines + 3;
    if (pool_lines < num_lines + 4) return;

    // Error reply with keep_shared, and no notice after a ReadUnique
    run_request(2, e0, MsgReadUnique, "revive");
    if (!done_error[2] || state[2][e0] != LineI)
      report("revive: ReadUnique of an unknown line did not end in error with no copy");
    if (!unknown_line[e0]) report("revive: a reply that granted nothing made the line known");

    // WriteBack without keep_shared, then a ReadShared gets E
    make_owner(3, e0, LineM);
    queue_block(3, MsgWriteBack, e0, HomeId, '0, 1'b0, 1'b1, 1'b0, held[3][e0], '1, 1'b1);
    state[3][e0] = LineI;
    wait_quiet(5000);
    run_request(2, e0, MsgReadShared, "revive after a WriteBack");
    expect_grant(2, e0, LineE, "revive after a WriteBack");

    // WriteBack with keep_shared, then a ReadShared gets S
    make_owner(3, e1, LineM);
    queue_block(3, MsgWriteBack, e1, HomeId, '0, 1'b0, 1'b1, 1'b1, held[3][e1], '1, 1'b1);
    state[3][e1] = LineS;
    wait_quiet(5000);
    run_request(2, e1, MsgReadShared, "revive after a WriteBack with keep_shared");
    expect_grant(2, e1, LineS, "revive after a WriteBack with keep_shared");

    // EvictNotice from an E owner, then a ReadShared gets E
    make_owner(3, e2, LineE);
    held[3][e2] = ref_memory[e2];
    queue_block(3, MsgEvictNotice, e2, HomeId, '0, 1'b0, 1'b0, 1'b0, '0, '0, 1'b1);
    state[3][e2] = LineI;
    wait_quiet(5000);
    run_request(2, e2, MsgReadShared, "revive after an EvictNotice");
    expect_grant(2, e2, LineE, "revive after an EvictNotice");

    // The M owner answers a ReadShared with a DataReply for the home too,
    // then the home itself grants a ReadUnique with that data
    make_owner(3, e3, LineM);
    run_request(2, e3, MsgReadShared, "revive by a DataReply");
    expect_grant(2, e3, LineS, "revive by a DataReply");
    run_request(4, e3, MsgReadUnique, "revive after a DataReply");
    expect_grant(4, e3, LineM, "revive after a DataReply");

    for (int l = num_lines; l < pool_lines; l++) begin
      if (unknown_line[l]) report($sformatf("revive: line %h is still unknown", lines[l]));
    end
    revive_done = 1;
  endtask

  // Two more lines in the state entry of line 1, which fails every read, and
  // four lines of other entries of its state-cache set
  function automatic void add_window_lines();
    int sets;
    int entry;
    if (dead_count < 1) begin
      report("the window case needs a failing state entry");
      return;
    end
    window_line = add_dead_entry_line();
    refill_line = add_dead_entry_line();

    // Entry e holds lines 256e to 256e + 255 of home 0, and sits in set e mod sets
    sets = Cfg.state_cache_entries / 2;
    entry = int'(lines[1] >> 8);
    if (!model_case_fits()) return;
    for (int k = 0; k < 4; k++) begin
      line_addr_t line;
      int other;
      do begin
        other = (entry % sets) + sets * $urandom_range((((1 << (Cfg.mem_bytes_log2 - 14)) - 1) /
                                                        sets) - 1);
        line = line_addr_t'(other << 8) | line_addr_t'($urandom_range(255) & 8'hfd);
      end while (other == entry || index_of.exists(line) ||
                 u_mem.dead_entry.exists(state_entry_of(line)));
      lines[pool_lines] = line;
      index_of[line] = pool_lines;
      set_lines[k] = pool_lines;
      pool_lines++;
    end
  endfunction

  // The model case needs four entries in the set of the failing one
  function automatic bit model_case_fits();
    return (1 << (Cfg.mem_bytes_log2 - 14)) / (Cfg.state_cache_entries / 2) >= 4;
  endfunction

  task automatic wait_done(int agent, string what);
    int start;
    start = cycle;
    while (request[agent].active && cycle - start < DeadLimit) @(negedge clk);
    if (request[agent].active) begin
      report($sformatf("%s: %s of line %h by agent %0d open after %0d reissues", what,
                       request[agent].msg.name(), lines[request[agent].index], agent,
                       request[agent].retries));
    end
  endtask

  task automatic wait_ack(int index, int previous, string what);
    int start;
    start = cycle;
    while (ack_cycle[index] == previous && cycle - start < DeadLimit) @(negedge clk);
    if (ack_cycle[index] == previous) begin
      report($sformatf("%s: line %h never acked", what, lines[index]));
    end
  endtask

  function automatic void issue(int agent, int index, msg_e msg);
    if (agent == Bridge && msg inside {MsgWriteFull, MsgWritePartial}) begin
      start_dma_write(index, msg);
    end else begin
      start_read(agent, index);
      request[agent].msg = msg;
    end
  endfunction

  // Owned lines of the set go back to the home, so they can be read again
  task automatic release_set_lines();
    for (int a = 0; a < Bridge; a++) begin
      foreach (set_lines[k]) begin
        if (state[a][set_lines[k]] inside {LineE, LineM}) begin
          queue_block(a, MsgEvictNotice, set_lines[k], HomeId, '0, 1'b0, 1'b0, 1'b0, '0, '0, 1'b1);
        end
        state[a][set_lines[k]] = LineI;
      end
      if (state[a][refill_line] inside {LineE, LineM}) begin
        queue_block(a, MsgEvictNotice, refill_line, HomeId, '0, 1'b0, 1'b0, 1'b0, '0, '0, 1'b1);
      end
      state[a][refill_line] = LineI;
    end
    wait_quiet(5000);
  endtask

  // An invalidating probe to an unknown line gets the error answer, and a
  // second probe follows it after a delay of 0 to Loop + 9 cycles. The
  // reference decides from the cycle it passes the home whether it falls in
  // the window. The second agent sits close to the home, so its probe
  // arrives soon after its start.
  task automatic window_sweep(int first, msg_e first_msg, msg_e second_msg);
    int second;
    string key;
    second = 7;
    key = {first_msg.name(), "/", second_msg.name()};
    for (int delay = 0; delay <= Loop + 9; delay++) begin
      int previous;
      previous = ack_cycle[window_line];
      issue(first, window_line, first_msg);
      wait_ack(window_line, previous, key);
      repeat (delay) @(negedge clk);
      if (second_msg == MsgUpgrade) state[second][window_line] = LineS;
      issue(second, window_line, second_msg);
      wait_done(first, key);
      wait_done(second, key);
      if (!done_error[first] || !done_error[second] || state[second][window_line] != LineI) begin
        report($sformatf("%s: a request to unknown line %h ended without error", key,
                         lines[window_line]));
      end
      wait_quiet(5000);
    end
    // The bridge nacks every probe of the line until its own error reply
    // arrives, which is after the window closes, so behind a DMA write only
    // the nacks inside the window are seen at the home
    if (first == Bridge ? window_inside[key] == 0 : window_edge[key] == 0 ||
        window_after[key] == 0) begin
      report($sformatf("%s: %0d nacks in the window, %0d in its last cycle, %0d answers just after",
                       key, window_inside[key], window_edge[key], window_after[key]));
    end
  endtask

  // The counterexample of rule 7. Agent 0 holds the line S and has its
  // Upgrade on the ring when agent 7's ReadUnique gets the error answer and
  // passes agent 0, which drops its copy. The entry then reads well, and is
  // read again before the Upgrade arrives: a miss of another entry of the set
  // fills the other way just before the ReadUnique passes, so the next miss
  // must evict the entry, and a ReadShared of another of its lines fills it
  // again from a fast memory. The timing is swept until the Upgrade meets
  // the known line.
  task automatic model_case(int lead, int gap, int lag);
    int previous;
    int meetings;
    int start;
    int latency;
    int ready;

    // Given-up entry in the set, next to one of the set's lines
    u_mem.dead_entry[state_entry_of(lines[1])] = 1'b1;
    for (int l = 0; l < pool_lines; l++) begin
      if (state_entry_of(lines[l]) == state_entry_of(lines[1])) begin
        unknown_line[l] = 1'b1;
        unsure_line[l]  = 1'b0;
      end
    end
    run_request(Bridge, set_lines[0], MsgReadOnce, "model case");
    run_request(Bridge, set_lines[1], MsgReadOnce, "model case");
    run_request(Bridge, window_line, MsgReadOnce, "model case");
    if (!done_error[Bridge]) report("model case: the given-up entry answered without error");

    latency = u_mem.latency;
    ready = u_mem.ready_percent;
    u_mem.latency = 1;
    u_mem.ready_percent = 100;
    watch_line = window_line;
    meetings = upgrades_met_known;

    // ReadUnique close to the home, then the Upgrade just before the
    // ReadUnique passes agent 0, so the Upgrade arrives late in the window
    if (lead > 0) begin
      issue(4, set_lines[2], MsgReadShared);
      repeat (lead) @(negedge clk);
    end
    previous = ack_cycle[window_line];
    issue(7, window_line, MsgReadUnique);
    if (lead == 0) issue(4, set_lines[2], MsgReadShared);
    start = cycle;
    while (request[7].phase != Inserted && cycle - start < 100) @(negedge clk);

    // The entry reads well from now on. The misses that evict and refill it
    // are inserted behind the ReadUnique, so they pass the home after it.
    u_mem.dead_entry.delete(state_entry_of(lines[1]));
    issue(6, set_lines[3], MsgReadShared);
    for (int k = 0; k <= (gap > lag ? gap : lag); k++) begin
      if (k == lag) issue(5, refill_line, MsgReadShared);
      if (k == gap) begin
        state[0][window_line] = LineS;
        hold_reissue[0] = 1'b1;
        issue(0, window_line, MsgUpgrade);
      end
      @(negedge clk);
    end
    wait_ack(window_line, previous, "model case");
    for (int l = 0; l < pool_lines; l++) begin
      if (state_entry_of(lines[l]) == state_entry_of(lines[1])) unsure_line[l] = 1'b1;
    end

    // A nacked Upgrade comes back as a ReadUnique, which the reference cannot
    // judge on an unsure line, so its reissue waits until the entry is
    // settled. Misses of the set evict the given-up copy if it is still held.
    start = cycle;
    while (request[0].active && request[0].phase == Inserted && cycle - start < 200) begin
      @(negedge clk);
    end
    for (int k = 0; k < 4; k++) begin
      wait_done(5, "model case");
      if (!unsure_line[window_line]) break;
      issue(Bridge, set_lines[k % 2], MsgReadOnce);
      wait_done(Bridge, "model case");
      issue(5, refill_line, MsgReadShared);
    end
    wait_done(5, "model case");
    if (unsure_line[window_line]) report("model case: the entry never read well again");
    hold_reissue[0] = 1'b0;
    if (request[0].active && request[0].phase == Idle) request[0].phase = Queued;
    foreach (request[a]) wait_done(a, "model case");
    wait_quiet(5000);
    u_mem.latency = latency;
    u_mem.ready_percent = ready;
    watch_line = -1;
    if (upgrades_met_known > meetings) count_model_case++;
    if (state[0][window_line] == LineM && (done_error[0] || held[0][window_line] !=
                                           ref_memory[window_line])) begin
      report("model case: agent 0 owns a line whose data it does not hold");
    end
    release_set_lines();
    for (int a = 0; a < Bridge; a++) begin
      if (state[a][window_line] inside {LineE, LineM}) begin
        queue_block(a, MsgWriteBack, window_line, HomeId, '0, 1'b0, 1'b1, 1'b0,
                    held[a][window_line], '1, 1'b1);
      end
      state[a][window_line] = LineI;
    end
    wait_quiet(5000);
  endtask

  task automatic window_case_run();
    if (window_refill) begin
      if (!model_case_fits()) report("model case: the set of the failing entry has no room");
      for (int lead = 6; lead <= 14 && count_model_case == 0; lead += 2) begin
        for (int gap = 0; gap <= 6 && count_model_case == 0; gap++) begin
          for (int lag = 0; lag <= 12 && count_model_case == 0; lag += 3) begin
            model_case(lead, gap, lag);
          end
        end
      end
      if (count_model_case == 0) report("model case: the Upgrade never met the line known again");
    end else begin
      window_sweep(4, MsgReadUnique, MsgReadShared);
      window_sweep(4, MsgReadUnique, MsgUpgrade);
      window_sweep(4, MsgFlushLine, MsgReadShared);
      window_sweep(4, MsgFlushLine, MsgUpgrade);
      window_sweep(Bridge, MsgWriteFull, MsgReadShared);
      window_sweep(Bridge, MsgWriteFull, MsgUpgrade);
    end
    window_case_done = 1;
  endtask

  // Reached-state probe only: the Upgrade of the model case decided on a hit
  // of a known line
  always @(posedge clk) begin
    if (rst_n && watch_line >= 0 && u_home.probe2_q.valid &&
        u_home.probe2_q.line == lines[watch_line] && u_home.probe2_q.msg == MsgUpgrade &&
        u_home.result_hit && !u_home.unknown) begin
      upgrades_met_known++;
    end
  end

  // Test sequence
  initial begin
    int first_access_agent;
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    if (!$value$plusargs("filler=%d", filler_loops)) filler_loops = 0;
    if (!$value$plusargs("trace=%d", trace_line)) trace_line = -1;
    if (!$value$plusargs("ops=%d", op_percent)) op_percent = 20;
    if (!$value$plusargs("lines=%d", num_lines)) num_lines = 8;
    if (!$value$plusargs("resets=%d", num_resets)) num_resets = 0;
    if (!$value$plusargs("escalate=%d", escalate_after)) escalate_after = 0;
    if (!$value$plusargs("read_errors=%d", read_errors)) read_errors = 0;
    if (!$value$plusargs("state_errors=%d", state_errors)) state_errors = 0;
    if (!$value$plusargs("dead=%d", dead_count)) dead_count = 0;
    if (!$value$plusargs("write_errors=%d", write_errors)) write_errors = 0;
    if (!$value$plusargs("ready=%d", u_mem.ready_percent)) u_mem.ready_percent = 80;
    if (!$value$plusargs("latency=%d", u_mem.latency)) u_mem.latency = 10;
    if (!$value$plusargs("write_hold=%d", hold_loops)) hold_loops = 0;
    if (!$value$plusargs("holds=%d", hold_count)) hold_count = 1;
    revive = $test$plusargs("revive");
    window_refill = $test$plusargs("window_refill");
    window_case = $test$plusargs("window") || window_refill;
    revive_done = 0;
    if (num_lines > MaxLines - (revive ? 4 : 0) - (window_case ? 6 : 0)) begin
      num_lines = MaxLines - (revive ? 4 : 0) - (window_case ? 6 : 0);
    end

    // Lines of home 0 below the state region, spread over many state-cache entries
    for (int l = 0; l < num_lines; l++) begin
      line_addr_t line;
      bit shared;
      do begin
        line = line_addr_t'($urandom_range((1 << (Cfg.mem_bytes_log2 - 6)) - 1 - 64));
        line[1] = 1'b0;
        // Lines 0 to dead + 1 each get a state entry of their own
        shared = 0;
        if (l <= dead_count + 1 && dead_count > 0) begin
          for (int k = 0; k < l; k++) begin
            if (state_entry_of(lines[k]) == state_entry_of(line)) shared = 1;
          end
        end
      end while (index_of.exists(
          line
      ) || shared);
      lines[l] = line;
      index_of[line] = l;
      if (trace_line >= 0) $display("line %0d = %h", l, line);
      if (l >= 1 && l <= read_errors) u_mem.read_poison[line] = 1'b1;
      if (l >= num_lines - write_errors) u_mem.write_poison[line] = 1'b1;
    end

    // The entries of lines 1 to dead fail every read, and so do all lines sharing them
    for (int k = 1; k <= dead_count; k++) u_mem.dead_entry[state_entry_of(lines[k])] = 1'b1;
    pool_lines = num_lines;
    if (revive) add_revive_lines();
    if (window_case) add_window_lines();
    for (int l = 0; l < pool_lines; l++) begin
      dead_line[l] = u_mem.dead_entry.exists(state_entry_of(lines[l]));
    end

    generate_ops = 0;
    cycle = 0;
    #1;
    reset_all();
    u_mem.state_read_errors = state_errors;

    // First access: a probe that reaches the home in the first cycle after init
    first_access_agent = 0;
    request[first_access_agent] = '{
        active: 1,
        phase: Idle,
        msg: MsgReadShared,
        index: 0,
        inserted_at: 0,
        retries: 0,
        stale: 0,
        escalate: 0,
        mask: '0,
        data: '0,
        filled: 0,
        fill_exclusive: 0,
        fill_error: 0,
        fill_keep_shared: 0,
        fill_data: '0
    };
    wait (init_done);
    if (!model_init_done) report($sformatf("init_done rose before every zeroing write completed"));
    request[first_access_agent].phase = Queued;
    wait_quiet(5000);
    if (state[first_access_agent][0] != LineE) begin
      report($sformatf("first access after initialization was not granted E"));
    end else begin
      count_first_after_init++;
    end

    // A read of a line of each entry that fails every read, and 300 cycles
    // later a read of a line of one more entry, which is not in the state cache.
    // Each must end within the time limit, the first ones in Error.
    if (dead_count > 0) begin
      int start;
      bit busy;
      msg_e dma_msgs[2] = '{MsgWriteFull, MsgWritePartial};
      for (int k = 1; k <= dead_count; k++) start_read(k, k);
      repeat (300) @(negedge clk);
      start_read(dead_count + 1, dead_count + 1);
      start = cycle;
      do begin
        @(negedge clk);
        busy = 0;
        for (int k = 1; k <= dead_count + 1; k++) if (request[k].active) busy = 1;
      end while (busy && cycle - start < DeadLimit);
      for (int k = 1; k <= dead_count; k++) begin
        if (request[k].active) begin
          report($sformatf("agent %0d: read of unreadable line %h open after %0d reissues", k,
                           lines[k], request[k].retries));
        end else if (!done_error[k]) begin
          report($sformatf("agent %0d: read of unreadable line %h ended without error", k,
                           lines[k]));
        end
      end
      if (request[dead_count+1].active) begin
        report($sformatf("agent %0d: read of line %h of a readable entry open after %0d cycles",
                         dead_count + 1, lines[dead_count+1], DeadLimit));
      end else if (done_error[dead_count+1] || state[dead_count+1][dead_count+1] != LineE) begin
        report($sformatf("agent %0d: read of line %h of a readable entry was not granted E",
                         dead_count + 1, lines[dead_count+1]));
      end
      $display("directed reads done in %0d cycles, %0d reads of failing entries", cycle - start,
               u_mem.dead_reads);

      // A whole and a partial DMA write to an unreadable line must end in
      // error within the limit and leave its memory as it was
      foreach (dma_msgs[m]) begin
        line_data_t memory_before;
        memory_before = u_mem.read_line(lines[1]);
        start_dma_write(1, dma_msgs[m]);
        start = cycle;
        while (request[Bridge].active && cycle - start < DeadLimit) @(negedge clk);
        if (request[Bridge].active) begin
          report($sformatf("%s of unreadable line %h open after %0d reissues",
                           dma_msgs[m].name(), lines[1], request[Bridge].retries));
          break;
        end else if (!done_error[Bridge]) begin
          report($sformatf("%s of unreadable line %h ended without error", dma_msgs[m].name(),
                           lines[1]));
        end
        wait_quiet(2000);
        if (u_mem.read_line(lines[1]) != memory_before || ref_memory[1] != memory_before) begin
          report($sformatf("%s of unreadable line %h changed its memory", dma_msgs[m].name(),
                           lines[1]));
        end
        $display("directed %s ended in %0d cycles", dma_msgs[m].name(), cycle - start);
      end
      wait_quiet(5000);
    end

    for (int r = 0; r <= num_resets; r++) begin
      generate_ops = 1;
      repeat (cycles / (num_resets + 1)) @(negedge clk);
      if (r < num_resets) begin
        reset_all();
        request[0] = '{
            active: 1,
            phase: Queued,
            msg: MsgReadUnique,
            index: 1,
            inserted_at: 0,
            retries: 0,
            stale: 0,
            escalate: 0,
            mask: '0,
            data: '0,
            filled: 0,
            fill_exclusive: 0,
            fill_error: 0,
            fill_keep_shared: 0,
            fill_data: '0
        };
        wait (init_done);
      end
    end
    generate_ops = 0;
    wait_quiet(40000);
    if (revive) revive_case();
    if (window_case) window_case_run();
    if (hold_loops > 0) begin
      if (holds_done < hold_count)
        report($sformatf("%0d of %0d write holds ran", holds_done, hold_count));
      if (hold_left == 0) report("no write-back or DMA write came round during a write hold");
      if (writes_held_max < IntakeBuffers + IntakeWriteTags) begin
        report($sformatf(
               "the holds filled %0d of %0d buffers and write tags",
               writes_held_max,
               IntakeBuffers + IntakeWriteTags
               ));
      end
    end

    // Memory against the reference; lines still held M are newer than memory by design
    for (int l = 0; l < pool_lines; l++) begin
      if (u_mem.read_line(lines[l]) != ref_memory[l]) begin
        report($sformatf("memory of line %h differs from the reference", lines[l]));
      end
    end
    if (seen_write_errors != expected_write_errors) begin
      report($sformatf(
             "%0d write errors reported, %0d expected", seen_write_errors, expected_write_errors));
    end
    if (read_errors > 0 && seen_read_errors == 0) report($sformatf("no read error was reported"));
    if (state_errors > 0 && u_mem.state_errors_done < state_errors)
      report($sformatf("%0d of %0d state-entry reads failed", u_mem.state_errors_done, state_errors
             ));
    if (seen_read_errors < u_mem.state_errors_done) begin
      report($sformatf(
             "%0d read errors reported, %0d state-entry reads failed",
             seen_read_errors,
             u_mem.state_errors_done
             ));
    end
    if (count_ack == 0 || count_completed < 10) report($sformatf("too little traffic completed"));
    if (dead_count > 0 && count_dead_acks == 0) report("no request to an unreadable line was acked");
    if (revive && !revive_done) report("the revive case did not run");
    if (window_case && !window_case_done) report("the window case did not run");
    check_home_events();
    if (filler_loops > 0) begin
      if (count_grant_home == 0)
        report("the filler stream never made the home ask for the block grant");
      if (fillers_removed != fillers_sent) begin
        report($sformatf("%0d fillers sent, %0d removed", fillers_sent, fillers_removed));
      end
    end
    if (reply_wait_max > 6 * Loop) begin
      report($sformatf(
             "a reply waited %0d cycles for a block slot, bound %0d", reply_wait_max, 6 * Loop));
    end
    $display("fillers %0d, longest reply wait %0d cycles", fillers_sent, reply_wait_max);
    $display("write holds %0d of %0d loops, writes held at most %0d, blocks left in holds %0d",
             holds_done, hold_loops, writes_held_max, hold_left);

    $display("acks %0d nacks %0d silent %0d completed %0d", count_ack, count_nack, count_silent,
             count_completed);
    $display("left on ring %0d refills %0d escalated %0d", count_left, count_refill,
             count_escalated);
    $display("write-back crossing %0d notice crossing %0d reply home first %0d home last %0d",
             count_crossing_writeback, count_crossing_notice, count_reply_home_first,
             count_reply_home_last);
    $display("read errors %0d write errors %0d first access %0d", seen_read_errors,
             seen_write_errors, count_first_after_init);
    $display("most reissues %0d home grants %0d error notices %0d", max_retries, count_grant_home,
             count_error_notice);
    $display("unreadable lines: acks %0d nacks %0d, failed state reads %0d", count_dead_acks,
             count_dead_nacks, u_mem.dead_reads);
    $display("DMA writes ended in error %0d", count_dma_write_errors);
    $display("replies that granted nothing %0d, unknown lines made known by a block %0d",
             count_granted_nothing, count_revived);
    foreach (window_inside[key]) begin
      $display("  window %s: nacked %0d, in its last cycle %0d, answered just after %0d", key,
               window_inside[key], window_edge[key], window_after[key]);
    end
    if (window_case) $display("model case reached %0d times", count_model_case);
    foreach (dead_acks_by_msg[name]) begin
      $display("  %s acked with error: %0d", name, dead_acks_by_msg[name]);
    end
    if (error_count == 0) begin
      $display("TEST PASSED");
    end else begin
      $display("TEST FAILED: %0d errors", error_count);
    end
    $finish;
  end

endmodule
