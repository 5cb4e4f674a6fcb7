// Bridge testbench: real ring master and stops, scripted homes and nodes
module tb_lnc_io_bridge #(
    parameter int unsigned Inflight = 16
);

  import lnc_pkg::*;

  localparam cfg_t TbCfg = '{
      num_nodes: 3,
      num_homes: 2,
      io_present: 1'b1,
      num_frames: 5,
      mem_bytes_log2: 20,
      l2_sets: 4,
      l2_ways: 2,
      num_mshrs: 2,
      wb_entries: 2,
      filter_counters: 16,
      home_trackers: 8,
      state_cache_entries: 4,
      mem_outstanding: 4,
      bridge_inflight: Inflight,
      retry_limit_reset: 4,
      fill_timeout_reset: 4096,
      resv_window_reset: 8,
      reply_entries: 2,
      request_timer_width: 16,
      home_reply_buffers: 8,
      home_block_entries: 4,
      home_state_fills: 4
  };
  localparam int Stops = num_stops(TbCfg);
  localparam int Loop = 3 * TbCfg.num_frames;
  localparam int BridgePos = 0;
  localparam stop_id_t IoId = stop_id_t'(IoStopId);
  localparam longint unsigned PoolBase = 64'h1_0000;
  localparam int BeatBytes = 32;

  logic clk = 1'b0;
  logic rst_n = 1'b1;
  longint unsigned cycle = 0;
  int errors = 0;

  always #5 clk = !clk;

  // Ring
  slot_t          stop_in       [Stops];
  slot_t          stop_out      [Stops];
  slot_t          master_out;
  stop_view_t     view          [Stops];
  line_data_t     view_data     [Stops];
  stop_cmd_t      cmd           [Stops];
  line_data_t     insert_data   [Stops];
  logic           take          [Stops];
  stop_cmd_t      tb_cmd        [Stops];
  line_data_t     tb_data       [Stops];
  logic           tb_take       [Stops];
  logic           ring_ready;
  logic           grant_valid;
  stop_id_t       grant_stop;
  ring_events_t   ring_events;
  rt_cfg_t        rt_cfg;
  axi_req_t       dma_req;
  axi_rsp_t       dma_rsp;
  bridge_events_t bridge_events;

  assign stop_in[0] = master_out;
  for (genvar k = 1; k < Stops; k++) begin : g_link
    assign stop_in[k] = stop_out[k-1];
  end

  lnc_ring_master #(
      .Cfg(TbCfg)
  ) u_master (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .slot_i       (stop_out[Stops-1]),
      .slot_o       (master_out),
      .ring_ready_o (ring_ready),
      .grant_valid_o(grant_valid),
      .grant_stop_o (grant_stop),
      .events_o     (ring_events)
  );

  for (genvar k = 0; k < Stops; k++) begin : g_stop
    lnc_ring_stop #(
        .Cfg   (TbCfg),
        .StopId(stop_at_position(TbCfg, k))
    ) u_stop (
        .clk_i        (clk),
        .rst_ni       (rst_n),
        .slot_i       (stop_in[k]),
        .slot_o       (stop_out[k]),
        .bypass_i     (1'b0),
        .view_o       (view[k]),
        .view_data_o  (view_data[k]),
        .cmd_i        (cmd[k]),
        .insert_data_i(insert_data[k]),
        .take_i       (take[k])
    );
    if (k != BridgePos) begin : g_agent
      assign cmd[k] = tb_cmd[k];
      assign insert_data[k] = tb_data[k];
      assign take[k] = tb_take[k];
    end
  end

  lnc_io_bridge #(
      .Cfg(TbCfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .view_i       (view[BridgePos]),
      .view_data_i  (view_data[BridgePos]),
      .cmd_o        (cmd[BridgePos]),
      .insert_data_o(insert_data[BridgePos]),
      .take_o       (take[BridgePos]),
      .ready_i      (ring_ready),
      .rt_cfg_i     (rt_cfg),
      .dma_req_i    (dma_req),
      .dma_rsp_o    (dma_rsp),
      .events_o     (bridge_events)
  );

  // Settings
  int unsigned pool_lines = 48;
  int unsigned bursts = 400;
  int unsigned write_percent = 50;
  int unsigned partial_percent = 30;
  int unsigned home_nack = 0;
  int unsigned node_nack = 0;
  int unsigned owned_percent = 0;
  int unsigned leave_percent = 0;
  int unsigned node_read_percent = 0;
  int unsigned poison_percent = 0;
  int unsigned unknown_percent = 0;
  int unsigned stray_percent = 0;
  int unsigned resets = 0;
  int unsigned ids = 4;
  int unsigned max_len = 4;
  int unsigned retry_limit = 4;
  int unsigned valid_percent = 80;
  int unsigned ready_percent = 80;
  int unsigned escalated_nack = 0;
  bit expect_escalation = 0;
  bit expect_held_order = 0;
  bit expect_held_wait = 0;
  bit expect_window_nack = 0;
  bit expect_owner_nack = 0;
  longint unsigned watchdog = 400000;

  // Line data seeds
  function automatic line_data_t pattern(longint unsigned line, int unsigned salt);
    line_data_t data;
    for (int w = 0; w < LineWidth / 32; w++)
    data[w*32+:32] = 32'(line * 977 + w * 131 + salt * 7919);
    return data;
  endfunction

  function automatic longint unsigned pool_line(int unsigned index);
    return (PoolBase >> LineOffsetWidth) + index;
  endfunction

  // Scripted world: home memory, dirty bits, node owners and windows
  line_data_t home_mem[longint unsigned];
  bit dirty[longint unsigned];
  int owner[longint unsigned];
  line_data_t owner_data[longint unsigned];
  longint unsigned node_window[int][longint unsigned];
  bit poisoned[longint unsigned];
  bit unknown[longint unsigned];
  longint unsigned dma_on_ring[longint unsigned];
  longint unsigned home_window[longint unsigned];
  bit wb_on_ring[longint unsigned];

  // Reference memory from the AXI rules, with bytes made unknown by resets
  byte unsigned ref_mem[longint unsigned];
  bit ref_unknown[longint unsigned];

  function automatic byte unsigned initial_byte(longint unsigned address);
    line_data_t data;
    data = pattern(address >> LineOffsetWidth, 0);
    return data[(address%64)*8+:8];
  endfunction

  function automatic byte unsigned ref_byte(longint unsigned address);
    return ref_mem.exists(address) ? ref_mem[address] : initial_byte(address);
  endfunction

  task automatic world_init();
    home_mem.delete();
    dirty.delete();
    owner.delete();
    owner_data.delete();
    for (int unsigned i = 0; i < pool_lines; i++) begin
      longint unsigned line = pool_line(i);
      line_data_t value;
      for (int b = 0; b < 64; b++) value[b*8+:8] = ref_byte(line * 64 + b);
      home_mem[line] = value;
      dirty[line] = 0;
      owner[line] = -1;
      if (!poisoned.exists(line) && !unknown.exists(line) &&
          $urandom_range(99) < owned_percent) begin
        owner[line] = $urandom_range(TbCfg.num_nodes - 1);
        owner_data[line] = value;
        home_mem[line] = ~value;
        dirty[line] = 1;
      end
    end
  endtask

  function automatic line_data_t current_line(longint unsigned line);
    if (owner.exists(line) && owner[line] >= 0) return owner_data[line];
    return home_mem.exists(line) ? home_mem[line] : pattern(line, 0);
  endfunction

  // Per-stop block queues and pending probes
  typedef struct {
    slot_hdr_t  hdr;
    line_data_t data;
  } block_t;

  block_t block_queue[Stops][$];
  slot_hdr_t seen[Stops][3];
  bit seen_valid[Stops][3];

  // Node requester, one read probe at a time
  typedef enum int {
    NodeIdle,
    NodeInFlight,
    NodeResponse,
    NodeData
  } node_phase_e;
  node_phase_e node_phase[Stops];
  longint unsigned node_line[Stops];
  longint unsigned node_sent[Stops];

  // Counters
  int node_probes = 0;
  int node_nacked = 0;
  int bridge_escalated = 0;
  int escalated_resent = 0;
  int held_below = 0;
  int bridge_probes = 0;
  int window_nacks = 0;
  int owner_nacks = 0;
  int strays_sent = 0;
  int strays_counted = 0;
  int partial_owner_nacks = 0;
  int dma_left = 0;

  function automatic bit is_node(stop_id_t id);
    return id < stop_id_t'(TbCfg.num_nodes);
  endfunction

  function automatic bit may_insert(stop_view_t v, stop_id_t id);
    return v.valid && !v.hdr.valid && (!v.hdr.reserved || v.hdr.reserved_for == id);
  endfunction

  function automatic slot_hdr_t reply_hdr(stop_id_t from, slot_hdr_t probe, bit error);
    slot_hdr_t hdr;
    hdr = '0;
    hdr.valid = 1'b1;
    hdr.msg = MsgDataReply;
    hdr.line = probe.line;
    hdr.source = from;
    hdr.tag = probe.tag;
    hdr.dest = probe.source;
    hdr.error = error;
    return hdr;
  endfunction

  // Owner answer for a probe whose trailing slot is in front of stop k
  task automatic commit(int k, stop_id_t id, slot_hdr_t probe, output logic write,
                        output probe_resp_t resp);
    longint unsigned line = probe.line;
    bit is_read = probe.msg inside {MsgReadOnce, MsgReadShared};
    bit is_write = probe.msg inside {MsgWriteFull, MsgWritePartial};
    write = 1'b0;
    resp  = RespNone;
    if (!is_read && !is_write) return;
    if (id >= stop_id_t'(HomeStopBase) && id < IoId) begin
      if (line_home(TbCfg, line_addr_t'(line)) != int'(id - stop_id_t'(HomeStopBase))) return;
      // The home covers a transfer it acked, dirty or not, until one loop
      // and a cycle after the ack passed it
      if (home_window.exists(line) && cycle - 3 <= home_window[line]) begin
        write = 1'b1;
        resp.nack = 1'b1;
        return;
      end
      if (dirty.exists(line) && dirty[line]) return;
      write = 1'b1;
      if ($urandom_range(99) < (probe.escalated ? escalated_nack : home_nack)) begin
        resp.nack = 1'b1;
        return;
      end
      resp.ack = 1'b1;
      // A line whose state the home cannot read: every probe gets an error
      // reply and nothing changes
      if (unknown.exists(line)) begin
        block_t reply;
        resp.data_follows = 1'b1;
        reply.hdr = reply_hdr(id, probe, 1'b1);
        reply.data = '0;
        block_queue[k].push_back(reply);
        return;
      end
      if (is_read) begin
        block_t reply;
        reply.hdr  = reply_hdr(id, probe, probe.source == IoId && poisoned.exists(line));
        reply.data = reply.hdr.error ? '0 : current_line(line);
        block_queue[k].push_back(reply);
      end else begin
        dirty[line] = 1;
        home_window[line] = cycle + Loop + 1;
      end
    end else if (is_node(id)) begin
      if (owner.exists(line) && owner[line] == int'(id)) begin
        write = 1'b1;
        if (probe.msg == MsgWritePartial) begin
          block_t wb;
          resp.nack = 1'b1;
          partial_owner_nacks++;
          wb.hdr = '0;
          wb.hdr.valid = 1'b1;
          wb.hdr.msg = MsgWriteBack;
          wb.hdr.line = probe.line;
          wb.hdr.source = id;
          wb.hdr.dest = home_stop_id(line_home(TbCfg, line_addr_t'(line)));
          wb.data = owner_data[line];
          block_queue[k].push_back(wb);
          owner[line] = -1;
          node_window[int'(id)][line] = '1;
          return;
        end
        if ($urandom_range(99) < (probe.escalated ? escalated_nack : node_nack)) begin
          resp.nack = 1'b1;
          return;
        end
        resp.ack = 1'b1;
        if (is_read) begin
          block_t reply;
          reply.hdr  = reply_hdr(id, probe, 1'b0);
          reply.data = owner_data[line];
          block_queue[k].push_back(reply);
        end else begin
          owner[line] = -1;
          node_window[int'(id)][line] = cycle + 2 * Loop;
        end
      end else if (node_window.exists(
              int'(id)
          ) && node_window[int'(id)].exists(
              line
          ) && node_window[int'(id)][line] > cycle) begin
        write = 1'b1;
        resp.nack = 1'b1;
      end
    end
  endtask

  // Scripted agents act at the falling edge on the view the stop shows
  always @(negedge clk) begin
    if (!rst_n) begin
      for (int k = 0; k < Stops; k++) begin
        tb_cmd[k]  = StopCmdIdle;
        tb_data[k] = '0;
        tb_take[k] = 1'b0;
      end
    end else begin
      for (int k = 0; k < Stops; k++) begin
        automatic stop_id_t id = stop_at_position(TbCfg, k);
        automatic stop_view_t v = view[k];
        automatic int slot = int'(cycle % 3);
        automatic bit removed = 0;
        if (k == BridgePos) continue;
        tb_cmd[k]  = StopCmdIdle;
        tb_take[k] = 1'b0;
        if (!v.valid) continue;

        // Trailing slot of the probe seen three cycles ago
        if (seen_valid[k][slot] && is_probe_kind(v.hdr.kind)) begin
          if (v.hdr.resp == RespNone && seen[k][slot].source != id) begin
            logic write;
            probe_resp_t resp;
            commit(k, id, seen[k][slot], write, resp);
            if (write) begin
              tb_cmd[k].resp_write = 1'b1;
              tb_cmd[k].resp = resp;
            end
          end
        end
        seen_valid[k][slot] = v.hdr.valid && is_probe_kind(v.hdr.kind) &&
            v.hdr.msg != MsgEvictNotice;
        seen[k][slot] = v.hdr;

        // Probes coming back to their node
        if (is_node(id) && is_probe_kind(v.hdr.kind)) begin
          if (v.hdr.valid && v.hdr.source == id) begin
            if (node_phase[k] != NodeInFlight || cycle - node_sent[k] != Loop) begin
              $display("ERROR: node %0d probe came back at an unexpected time", id);
              errors++;
            end
            tb_cmd[k].remove = 1'b1;
            removed = 1;
            node_phase[k] = NodeResponse;
            node_sent[k] = cycle;
          end else if (node_phase[k] == NodeResponse && cycle - node_sent[k] == 3) begin
            if (v.hdr.resp.ack == v.hdr.resp.nack) begin
              $display("ERROR: node %0d probe for line %0h answered ack %0b nack %0b", id,
                       node_line[k], v.hdr.resp.ack, v.hdr.resp.nack);
              errors++;
            end
            tb_cmd[k].resp_write = 1'b1;
            tb_cmd[k].resp = RespNone;
            if (v.hdr.resp.ack && !v.hdr.resp.nack) begin
              node_phase[k] = NodeData;
            end else begin
              node_nacked++;
              node_phase[k] = NodeIdle;
            end
          end
        end

        // Blocks
        if (v.hdr.kind == SlotBlock && v.hdr.valid) begin
          automatic longint unsigned line = v.hdr.line;
          if (is_node(id) && v.hdr.msg == MsgDataReply && v.hdr.dest == id) begin
            if (node_phase[k] == NodeData && line == node_line[k]) begin
              tb_cmd[k].remove = 1'b1;
              removed = 1;
              node_phase[k] = NodeIdle;
            end
          end
          if (is_node(
                  id
              ) && v.hdr.source == id && v.hdr.msg == MsgDataReply && v.hdr.dest == IoId &&
                  v.hdr.line == line_addr_t'(0)) begin
            $display("ERROR: stray block came back to node %0d", id);
            errors++;
          end
          if (id >= stop_id_t'(HomeStopBase) && id < IoId && line_home(
                  TbCfg, line_addr_t'(line)
              ) == int'(id - stop_id_t'(HomeStopBase))) begin
            if (v.hdr.msg == MsgDmaWrite && unknown.exists(line)) begin
              $display("ERROR: DmaWrite to line %0h, whose state the home cannot read", line);
              errors++;
              tb_cmd[k].remove = 1'b1;
              removed = 1;
            end else if (v.hdr.msg == MsgDmaWrite) begin
              if ($urandom_range(99) < leave_percent) begin
                dma_left++;
              end else begin
                automatic
                line_data_t
                merged = home_mem.exists(
                    line
                ) ? home_mem[line] : pattern(
                    line, 0
                );
                for (int b = 0; b < 64; b++) begin
                  if (v.hdr.byte_mask[b]) merged[b*8+:8] = view_data[k][b*8+:8];
                end
                if (owner.exists(line) && owner[line] >= 0) begin
                  $display("ERROR: DmaWrite to line %0h while node %0d owns it", line, owner[line]);
                  errors++;
                end
                home_mem[line] = merged;
                dirty[line] = 0;
                dma_on_ring.delete(line);
                tb_cmd[k].remove = 1'b1;
                removed = 1;
              end
            end else if (v.hdr.msg == MsgWriteBack) begin
              wb_on_ring.delete(line);
              home_mem[line] = view_data[k];
              dirty[line] = 0;
              node_window[int'(v.hdr.source)][line] = cycle + 2 * Loop;
              tb_cmd[k].remove = 1'b1;
              removed = 1;
            end
          end
        end

        // Inserts: queued blocks, node read probes, stray blocks
        if (!removed && may_insert(v, id)) begin
          if (v.hdr.kind == SlotBlock && block_queue[k].size() > 0) begin
            automatic block_t b = block_queue[k].pop_front();
            if (b.hdr.msg == MsgWriteBack) wb_on_ring[b.hdr.line] = 1;
            tb_cmd[k].insert = 1'b1;
            tb_cmd[k].insert_hdr = b.hdr;
            tb_data[k] = b.data;
          end else if (v.hdr.kind == SlotBlock && is_node(
                  id
              ) && $urandom_range(
                  999
              ) < stray_percent) begin
            tb_cmd[k].insert = 1'b1;
            tb_cmd[k].insert_hdr = '0;
            tb_cmd[k].insert_hdr.valid = 1'b1;
            tb_cmd[k].insert_hdr.msg = MsgDataReply;
            tb_cmd[k].insert_hdr.source = id;
            tb_cmd[k].insert_hdr.dest = IoId;
            tb_cmd[k].insert_hdr.tag = tag_t'($urandom_range(15));
            tb_data[k] = '0;
            strays_sent++;
          end else if (is_probe_kind(
                  v.hdr.kind
              ) && is_node(
                  id
              ) && node_phase[k] == NodeIdle && $urandom_range(
                  99
              ) < node_read_percent) begin
            automatic longint unsigned line = pool_line($urandom_range(pool_lines - 1));
            if (line[0] == (v.hdr.kind == SlotProbeOdd) && !(owner.exists(
                    line
                ) && owner[line] == int'(id))) begin
              tb_cmd[k].insert = 1'b1;
              tb_cmd[k].insert_hdr = '0;
              tb_cmd[k].insert_hdr.valid = 1'b1;
              tb_cmd[k].insert_hdr.msg = MsgReadShared;
              tb_cmd[k].insert_hdr.line = line_addr_t'(line);
              tb_cmd[k].insert_hdr.source = id;
              node_phase[k] = NodeInFlight;
              node_line[k] = line;
              node_sent[k] = cycle;
              node_probes++;
            end
          end
        end
      end
    end
  end

  // Bridge traffic seen on the ring
  // Rules 4 and 5 decide every nack of the bridge. It owns a line from the
  // cycle after it reads the ack of its write until it inserts the DmaWrite,
  // and its window runs for one loop and a cycle after each pass of that
  // DmaWrite. A probe that passes in either nacks; one that passes up to three
  // cycles before the bridge owns the line may nack, since the commit finds
  // the bridge owner.
  typedef struct {
    bit              valid;
    longint unsigned line;
    bit              must;
    bit              may;
  } bridge_seen_t;

  bridge_seen_t    bridge_seen            [3];
  msg_e            bridge_msg             [longint unsigned];
  longint unsigned bridge_returned        [longint unsigned];
  longint unsigned bridge_owner_from      [longint unsigned];
  longint unsigned bridge_last_pass       [longint unsigned];

  // Escalated operation of each parity, by tag, from its first escalated
  // pass to the ack read three cycles after it returns
  bit              escalation_live        [2];
  tag_t            escalation_tag         [2];
  bit              escalation_returned    [2];
  longint unsigned escalation_return_cycle[2];

  // Held operations by tag, from the answers that the bridge reads. An
  // operation is held once its nacks reach the retry limit, and waits until
  // its first escalated pass. Held slots take turns, so while one waits no
  // other slot of its parity may start a second escalation.
  int unsigned     tag_nacks              [Inflight];
  bit              tag_parity             [Inflight];
  bit              tag_escalated          [Inflight];
  bit              tag_waiting            [Inflight];
  bit              tag_ahead              [Inflight][Inflight];
  int unsigned     tag_ahead_count        [Inflight];
  bit              tag_returned           [Inflight];
  longint unsigned tag_return_cycle       [Inflight];
  int              held_waits = 0;
  int              held_passed = 0;
  int unsigned     held_most_ahead = 0;

  function automatic void bridge_reset();
    foreach (escalation_live[p]) begin
      escalation_live[p] = 0;
      escalation_returned[p] = 0;
    end
    for (int t = 0; t < Inflight; t++) begin
      tag_nacks[t] = 0;
      tag_escalated[t] = 0;
      tag_waiting[t] = 0;
      tag_returned[t] = 0;
    end
    foreach (bridge_seen[i]) bridge_seen[i] = '{valid: 0, line: 0, must: 0, may: 0};
    bridge_msg.delete();
    bridge_returned.delete();
    bridge_owner_from.delete();
    bridge_last_pass.delete();
  endfunction

  always @(negedge clk) begin
    if (rst_n) begin
      automatic stop_view_t v = view[BridgePos];
      automatic stop_cmd_t c = cmd[BridgePos];
      automatic int slot = int'(cycle % 3);
      automatic bridge_seen_t now = '{valid: 0, line: 0, must: 0, may: 0};
      automatic bridge_seen_t due = bridge_seen[slot];
      automatic longint unsigned line = v.hdr.line;
      automatic bit window_open;
      automatic bit owner;

      // Answers to the bridge's probes, read three cycles after the return
      for (int t = 0; t < Inflight; t++) begin
        if (tag_returned[t] && cycle == tag_return_cycle[t] + 3) begin
          tag_returned[t] = 0;
          if (v.hdr.resp.ack && !v.hdr.resp.nack) begin
            tag_nacks[t] = 0;
            tag_escalated[t] = 0;
          end else begin
            tag_nacks[t]++;
            if (!tag_escalated[t] && !tag_waiting[t] && tag_nacks[t] >= retry_limit) begin
              tag_waiting[t] = 1;
              tag_ahead_count[t] = 0;
              for (int o = 0; o < Inflight; o++) tag_ahead[t][o] = 0;
              held_waits++;
            end
          end
        end
      end

      // Ownership and windows from the bridge's own messages
      if (c.insert && v.valid && !v.hdr.valid && is_probe_kind(v.hdr.kind)) begin
        automatic int tag = int'(c.insert_hdr.tag);
        bridge_probes++;
        tag_parity[tag] = c.insert_hdr.line[0];
        if (c.insert_hdr.escalated && !tag_escalated[tag] && !tag_waiting[tag]) begin
          $display("ERROR: escalated probe of slot %0d, which has not reached the retry limit", tag);
          errors++;
        end
        if (c.insert_hdr.escalated && !tag_escalated[tag]) begin
          for (int t = 0; t < Inflight; t++) begin
            if (t != tag && tag_waiting[t] && tag_parity[t] == tag_parity[tag]) begin
              if (tag_ahead[t][tag]) begin
                $display("ERROR: slot %0d escalated twice while held slot %0d of its parity waited",
                         tag, t);
                errors++;
              end
              tag_ahead[t][tag] = 1;
              tag_ahead_count[t]++;
            end
          end
          if (tag_waiting[tag]) begin
            if (tag_ahead_count[tag] > 0) held_passed++;
            if (tag_ahead_count[tag] > held_most_ahead) held_most_ahead = tag_ahead_count[tag];
          end
          tag_escalated[tag] = 1;
          tag_waiting[tag] = 0;
        end
        if (c.insert_hdr.escalated) begin
          automatic int parity = int'(c.insert_hdr.line[0]);
          bridge_escalated++;
          if (escalation_live[parity] && escalation_tag[parity] != c.insert_hdr.tag) begin
            $display("ERROR: escalated slot %0d of parity %0d replaced by slot %0d before its ack",
                     escalation_tag[parity], parity, c.insert_hdr.tag);
            errors++;
          end
          // A lower slot of the same parity that is held as well shows that
          // the two were held in the opposite order to their indices
          if (escalation_live[parity]) begin
            escalated_resent++;
            for (int i = 0; i < int'(c.insert_hdr.tag); i++) begin
              if (u_dut.held_ok[parity][i]) begin
                held_below++;
                break;
              end
            end
          end
          escalation_live[parity] = 1;
          escalation_tag[parity]  = c.insert_hdr.tag;
        end
        bridge_msg[c.insert_hdr.line] = c.insert_hdr.msg;
      end
      if (v.valid && v.hdr.valid && is_probe_kind(
              v.hdr.kind
          ) && v.hdr.source == IoId && c.remove) begin
        bridge_returned[v.hdr.line] = cycle;
        tag_returned[int'(v.hdr.tag)] = 1;
        tag_return_cycle[int'(v.hdr.tag)] = cycle;
        if (v.hdr.escalated && escalation_live[int'(v.hdr.line[0])] &&
            escalation_tag[int'(v.hdr.line[0])] == v.hdr.tag) begin
          escalation_returned[int'(v.hdr.line[0])] = 1;
          escalation_return_cycle[int'(v.hdr.line[0])] = cycle;
        end
      end
      foreach (escalation_returned[p]) begin
        if (escalation_returned[p] && cycle == escalation_return_cycle[p] + 3) begin
          escalation_returned[p] = 0;
          if (v.hdr.resp.ack && !v.hdr.resp.nack) escalation_live[p] = 0;
        end
      end
      foreach (bridge_returned[l]) begin
        if (cycle == bridge_returned[l] + 3) begin
          if (v.hdr.resp.ack && !v.hdr.resp.data_follows &&
              bridge_msg[l] inside {MsgWriteFull, MsgWritePartial}) begin
            bridge_owner_from[l] = cycle + 1;
          end
          bridge_returned.delete(l);
        end
      end

      // The probe passing now, judged by the state as it passes
      if (v.valid && v.hdr.valid && is_probe_kind(
              v.hdr.kind
          ) && v.hdr.source != IoId && v.hdr.msg != MsgEvictNotice) begin
        owner = bridge_owner_from.exists(line) && cycle >= bridge_owner_from[line];
        window_open = bridge_last_pass.exists(line) && cycle > bridge_last_pass[line] &&
            cycle <= bridge_last_pass[line] + Loop + 1;
        now = '{valid: 1, line: line, must: owner || window_open, may: 0};
        now.may = now.must || bridge_owner_from.exists(line) ||
            (bridge_returned.exists(line) &&
             bridge_msg[line] inside {MsgWriteFull, MsgWritePartial});
      end

      if (c.insert && v.valid && !v.hdr.valid && v.hdr.kind == SlotBlock &&
          c.insert_hdr.msg == MsgDmaWrite) begin
        dma_on_ring[c.insert_hdr.line] = c.insert_hdr.byte_mask;
        bridge_owner_from.delete(c.insert_hdr.line);
        bridge_last_pass[c.insert_hdr.line] = cycle;
      end else if (v.valid && v.hdr.valid && v.hdr.kind == SlotBlock &&
                   v.hdr.msg == MsgDmaWrite && v.hdr.source == IoId) begin
        bridge_last_pass[line] = cycle;
      end

      // The answer to the probe that passed three cycles ago
      if (due.valid && is_probe_kind(v.hdr.kind)) begin
        automatic bit nacked = c.resp_write && c.resp.nack;
        if (nacked && !due.may) begin
          $display("ERROR: bridge nacked a probe to line %0h that it neither owns nor covers",
                   due.line);
          errors++;
        end else if (nacked && bridge_owner_from.exists(due.line)) begin
          owner_nacks++;
        end else if (nacked) begin
          window_nacks++;
        end
        if (!nacked && due.must && v.hdr.resp == RespNone) begin
          $display("ERROR: bridge left a probe to line %0h unanswered while owner or in its window",
                   due.line);
          errors++;
        end
      end else if (c.resp_write && c.resp.nack) begin
        $display("ERROR: bridge nack with no probe three cycles earlier");
        errors++;
      end
      bridge_seen[slot] = now;
      if (bridge_events.unmatched_block) strays_counted++;
    end
  end

  // AXI master
  typedef struct {
    int unsigned id;
    bit write;
    longint unsigned addr;
    int unsigned len;
    byte unsigned data[];
    bit strobe[];
    bit [1:0] resp[];
    bit [1:0] write_resp;
    bit known[];
    int beats_done;
  } burst_t;

  burst_t aw_queue[$];
  burst_t w_queue[$];
  burst_t ar_queue[$];
  burst_t read_wait[int][$];
  burst_t write_wait[int][$];
  int line_reads[longint unsigned];
  int line_writes[longint unsigned];
  int line_write_id[longint unsigned];
  int w_beat = 0;
  int r_beat = 0;
  int issued = 0;
  int completed = 0;
  int read_beats = 0;
  int slverr_beats = 0;
  int slverr_writes = 0;

  function automatic bit burst_allowed(bit write, int unsigned id, longint unsigned first,
                                       longint unsigned last);
    for (longint unsigned l = first; l <= last; l++) begin
      if (line_writes.exists(l) && line_writes[l] > 0 && (!write || line_write_id[l] != int'(id)))
        return 0;
      if (write && line_reads.exists(l) && line_reads[l] > 0) return 0;
    end
    return 1;
  endfunction

  task automatic new_burst(bit first_after_ready);
    burst_t b;
    longint unsigned first_line, last_line;
    int unsigned beats_per_line = 64 / BeatBytes;
    b.write = first_after_ready ? (issued % 2 == 1) : ($urandom_range(99) < write_percent);
    b.id = $urandom_range(ids - 1);
    b.len = $urandom_range(max_len - 1);
    b.addr = PoolBase +
        longint'($urandom_range(pool_lines * beats_per_line - b.len - 1)) * BeatBytes;
    first_line = b.addr >> LineOffsetWidth;
    last_line = (b.addr + (b.len + 1) * BeatBytes - 1) >> LineOffsetWidth;
    if (!burst_allowed(b.write, b.id, first_line, last_line)) return;
    b.data   = new[(b.len + 1) * BeatBytes];
    b.strobe = new[(b.len + 1) * BeatBytes];
    b.resp   = new[b.len + 1];
    b.known  = new[(b.len + 1) * BeatBytes];
    b.write_resp = AxiRespOkay;
    for (longint unsigned l = first_line; l <= last_line; l++) begin
      if (b.write) begin
        line_writes[l]   = (line_writes.exists(l) ? line_writes[l] : 0) + 1;
        line_write_id[l] = b.id;
      end else begin
        line_reads[l] = (line_reads.exists(l) ? line_reads[l] : 0) + 1;
      end
    end
    for (int i = 0; i < (b.len + 1) * BeatBytes; i++) begin
      longint unsigned a = b.addr + i;
      if (b.write) begin
        b.data[i]   = 8'($urandom);
        b.strobe[i] = $urandom_range(99) >= partial_percent || $urandom_range(1) == 1;
        // A write to an unknown line ends in error and leaves memory alone
        if (b.strobe[i] && unknown.exists(a >> LineOffsetWidth)) begin
          b.write_resp = AxiRespSlverr;
        end else if (b.strobe[i]) begin
          ref_mem[a] = b.data[i];
          ref_unknown.delete(a);
        end
      end else begin
        b.data[i]  = ref_byte(a);
        b.known[i] = !ref_unknown.exists(a);
      end
    end
    for (int beat = 0; beat <= b.len; beat++) begin
      longint unsigned l = (b.addr + beat * BeatBytes) >> LineOffsetWidth;
      b.resp[beat] = (!b.write && (poisoned.exists(l) || unknown.exists(l))) ? AxiRespSlverr :
          AxiRespOkay;
    end
    if (b.write) aw_queue.push_back(b);
    else ar_queue.push_back(b);
    issued++;
  endtask

  task automatic release_lines(burst_t b);
    longint unsigned first_line = b.addr >> LineOffsetWidth;
    longint unsigned last_line = (b.addr + (b.len + 1) * BeatBytes - 1) >> LineOffsetWidth;
    for (longint unsigned l = first_line; l <= last_line; l++) begin
      if (b.write) line_writes[l]--;
      else line_reads[l]--;
    end
  endtask

  // Handshakes decided at one falling edge take place at the next rising edge
  bit aw_fire, w_fire, ar_fire, r_fire, b_fire;
  axi_r_t r_seen;
  axi_b_t b_seen;
  longint unsigned ready_cycle = 0;
  bit ready_seen = 0;
  bit first_checked = 0;
  longint unsigned first_fire_cycle = 0;

  task automatic master_step();
    if (aw_fire) begin
      burst_t b = aw_queue.pop_front();
      w_queue.push_back(b);
      write_wait[b.id].push_back(b);
      if (!first_checked) first_fire_cycle = cycle;
    end
    if (ar_fire) begin
      burst_t b = ar_queue.pop_front();
      read_wait[b.id].push_back(b);
      if (!first_checked) first_fire_cycle = cycle;
    end
    if ((aw_fire || ar_fire) && !first_checked) begin
      first_checked = 1;
      if (first_fire_cycle != ready_cycle + 2) begin
        $display("ERROR: first burst accepted at cycle %0d, ready at %0d", first_fire_cycle,
                 ready_cycle);
        errors++;
      end
    end
    if (w_fire) begin
      w_beat++;
      if (w_beat > w_queue[0].len) begin
        void'(w_queue.pop_front());
        w_beat = 0;
      end
    end
    if (r_fire) begin
      int id = int'(r_seen.id);
      if (!read_wait.exists(id) || read_wait[id].size() == 0) begin
        $display("ERROR: R beat for ID %0d with no read outstanding", id);
        errors++;
      end else begin
        burst_t b = read_wait[id][0];
        int beat = b.beats_done;
        read_beats++;
        if (r_seen.resp != b.resp[beat]) begin
          $display("ERROR: R ID %0d addr %0h beat %0d resp %0d, expected %0d", id, b.addr, beat,
                   r_seen.resp, b.resp[beat]);
          errors++;
        end
        if (r_seen.resp == AxiRespSlverr) slverr_beats++;
        if (r_seen.resp == AxiRespOkay) begin
          for (int i = 0; i < BeatBytes; i++) begin
            if (b.known[beat*BeatBytes+i] && r_seen.data[i*8+:8] != b.data[beat*BeatBytes+i]) begin
              $display("ERROR: R ID %0d byte %0h is %0h, expected %0h", id,
                       b.addr + beat * BeatBytes + i, r_seen.data[i*8+:8],
                       b.data[beat*BeatBytes+i]);
              errors++;
              break;
            end
          end
        end
        if (r_seen.last != (beat == b.len)) begin
          $display("ERROR: R ID %0d RLAST %0b at beat %0d of %0d", id, r_seen.last, beat, b.len);
          errors++;
        end
        read_wait[id][0].beats_done++;
        if (beat == b.len) begin
          release_lines(b);
          void'(read_wait[id].pop_front());
          completed++;
        end
      end
    end
    if (b_fire) begin
      int id = int'(b_seen.id);
      if (!write_wait.exists(id) || write_wait[id].size() == 0) begin
        $display("ERROR: B for ID %0d with no write outstanding", id);
        errors++;
      end else begin
        burst_t b = write_wait[id].pop_front();
        if (b_seen.resp != b.write_resp) begin
          $display("ERROR: B ID %0d addr %0h resp %0d, expected %0d", id, b.addr, b_seen.resp,
                   b.write_resp);
          errors++;
        end
        if (b_seen.resp == AxiRespSlverr) slverr_writes++;
        release_lines(b);
        completed++;
      end
    end
  endtask

  task automatic master_drive();
    // A raised valid stays up until its handshake
    dma_req.aw_valid = aw_queue.size() > 0 &&
        ((dma_req.aw_valid && !aw_fire) || $urandom_range(99) < valid_percent || !first_checked);
    dma_req.ar_valid = ar_queue.size() > 0 &&
        ((dma_req.ar_valid && !ar_fire) || $urandom_range(99) < valid_percent || !first_checked);
    dma_req.w_valid = w_queue.size() > 0 &&
        ((dma_req.w_valid && !w_fire) || $urandom_range(99) < valid_percent);
    dma_req.b_ready = $urandom_range(99) < ready_percent;
    dma_req.r_ready = $urandom_range(99) < ready_percent;
    dma_req.aw = '0;
    dma_req.ar = '0;
    dma_req.w = '0;
    if (aw_queue.size() > 0) begin
      dma_req.aw.id = axi_id_t'(aw_queue[0].id);
      dma_req.aw.addr = addr_t'(aw_queue[0].addr);
      dma_req.aw.len = 8'(aw_queue[0].len);
      dma_req.aw.size = 3'd5;
      dma_req.aw.burst = AxiBurstIncr;
    end
    if (ar_queue.size() > 0) begin
      dma_req.ar.id = axi_id_t'(ar_queue[0].id);
      dma_req.ar.addr = addr_t'(ar_queue[0].addr);
      dma_req.ar.len = 8'(ar_queue[0].len);
      dma_req.ar.size = 3'd5;
      dma_req.ar.burst = AxiBurstIncr;
    end
    if (w_queue.size() > 0) begin
      for (int i = 0; i < BeatBytes; i++) begin
        dma_req.w.data[i*8+:8] = w_queue[0].data[w_beat*BeatBytes+i];
        dma_req.w.strb[i] = w_queue[0].strobe[w_beat*BeatBytes+i];
      end
      dma_req.w.last = w_beat == w_queue[0].len;
    end
    aw_fire = dma_req.aw_valid && dma_rsp.aw_ready;
    ar_fire = dma_req.ar_valid && dma_rsp.ar_ready;
    w_fire  = dma_req.w_valid && dma_rsp.w_ready;
    r_fire  = dma_rsp.r_valid && dma_req.r_ready;
    b_fire  = dma_rsp.b_valid && dma_req.b_ready;
    r_seen  = dma_rsp.r;
    b_seen  = dma_rsp.b;
  endtask

  // Memory against the reference, unknown bytes skipped
  task automatic check_memory(string when);
    for (int unsigned i = 0; i < pool_lines; i++) begin
      automatic longint unsigned line = pool_line(i);
      automatic line_data_t value = current_line(line);
      for (int b = 0; b < 64; b++) begin
        automatic longint unsigned a = line * 64 + b;
        if (!ref_unknown.exists(a) && value[b*8+:8] != ref_byte(a)) begin
          $display("ERROR: %s, memory byte %0h is %0h, expected %0h", when, a, value[b*8+:8],
                   ref_byte(a));
          errors++;
          break;
        end
      end
    end
  endtask

  // Reset in mid-traffic
  // The reset empties the ring, so writes without B and the DmaWrites and
  // WriteBacks on the ring are lost and their bytes become unknown. The
  // behavioural nodes stay outside the reset and give back to memory both
  // the lines they own and the WriteBacks still in their queues.
  task automatic traffic_reset();
    foreach (write_wait[id]) begin
      foreach (write_wait[id][n]) begin
        burst_t b = write_wait[id][n];
        for (int i = 0; i < (b.len + 1) * BeatBytes; i++) begin
          if (b.strobe[i]) ref_unknown[b.addr+i] = 1;
        end
      end
    end
    foreach (aw_queue[n]) begin
      for (int i = 0; i < (aw_queue[n].len + 1) * BeatBytes; i++) begin
        if (aw_queue[n].strobe[i]) ref_unknown[aw_queue[n].addr+i] = 1;
      end
    end
    foreach (dma_on_ring[line]) begin
      for (int b = 0; b < 64; b++) begin
        if (dma_on_ring[line][b]) ref_unknown[line*64+b] = 1;
      end
    end
    foreach (wb_on_ring[line]) begin
      for (int b = 0; b < 64; b++) ref_unknown[line*64+b] = 1;
    end
    foreach (owner[line]) begin
      if (owner[line] >= 0) home_mem[line] = owner_data[line];
    end
    for (int k = 0; k < Stops; k++) begin
      foreach (block_queue[k][n]) begin
        if (block_queue[k][n].hdr.msg == MsgWriteBack) begin
          home_mem[block_queue[k][n].hdr.line] = block_queue[k][n].data;
        end
      end
    end
    check_memory("before reset");
    aw_queue.delete();
    w_queue.delete();
    ar_queue.delete();
    read_wait.delete();
    write_wait.delete();
    line_reads.delete();
    line_writes.delete();
    dma_on_ring.delete();
    for (int k = 0; k < Stops; k++) begin
      block_queue[k].delete();
      node_phase[k] = NodeIdle;
      for (int s = 0; s < 3; s++) seen_valid[k][s] = 0;
    end
    node_window.delete();
    home_window.delete();
    wb_on_ring.delete();
    bridge_reset();
    w_beat = 0;
    first_checked = 0;
    ready_seen = 0;
  endtask

  always @(posedge clk) cycle <= cycle + 1;

  initial begin
    int reset_at[$];
    void'($value$plusargs("pool_lines=%d", pool_lines));
    void'($value$plusargs("bursts=%d", bursts));
    void'($value$plusargs("write_percent=%d", write_percent));
    void'($value$plusargs("partial_percent=%d", partial_percent));
    void'($value$plusargs("home_nack=%d", home_nack));
    void'($value$plusargs("node_nack=%d", node_nack));
    void'($value$plusargs("owned_percent=%d", owned_percent));
    void'($value$plusargs("leave_percent=%d", leave_percent));
    void'($value$plusargs("node_read_percent=%d", node_read_percent));
    void'($value$plusargs("poison_percent=%d", poison_percent));
    void'($value$plusargs("unknown_percent=%d", unknown_percent));
    void'($value$plusargs("stray_permille=%d", stray_percent));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("ids=%d", ids));
    void'($value$plusargs("max_len=%d", max_len));
    void'($value$plusargs("retry_limit=%d", retry_limit));
    void'($value$plusargs("escalated_nack=%d", escalated_nack));
    void'($value$plusargs("valid_percent=%d", valid_percent));
    void'($value$plusargs("ready_percent=%d", ready_percent));
    expect_escalation  = $test$plusargs("expect_escalation");
    expect_held_order  = $test$plusargs("expect_held_order");
    expect_held_wait   = $test$plusargs("expect_held_wait");
    expect_window_nack = $test$plusargs("expect_window_nack");
    expect_owner_nack  = $test$plusargs("expect_owner_nack");

    // A falling edge, so the asynchronous resets take effect at time zero
    #1 rst_n = 1'b0;
    rt_cfg = '0;
    rt_cfg.retry_limit = RetryCountWidth'(retry_limit);
    rt_cfg.fill_timeout = 16'd2000;
    dma_req = '0;
    for (int unsigned i = 0; i < pool_lines; i++) begin
      if ($urandom_range(99) < poison_percent) poisoned[pool_line(i)] = 1;
      else if (unknown_percent > 0 && $urandom_range(99) < unknown_percent)
        unknown[pool_line(i)] = 1;
    end
    for (int r = 0; r < resets; r++) reset_at.push_back((r + 1) * bursts / (resets + 1));
    world_init();
    bridge_reset();

    repeat (3) @(negedge clk);
    rst_n = 1'b1;

    // Two bursts wait for ready, so the first transfer lands right after it
    new_burst(1);
    new_burst(1);
    while (completed < bursts || aw_queue.size() + ar_queue.size() + w_queue.size() > 0 ||
           read_wait.size() + write_wait.size() > 0) begin
      automatic int outstanding = 0;
      @(negedge clk);
      if (ring_ready && !ready_seen) begin
        ready_seen  = 1;
        ready_cycle = cycle;
      end
      master_step();
      foreach (read_wait[id]) outstanding += read_wait[id].size();
      foreach (write_wait[id]) outstanding += write_wait[id].size();
      if (issued < bursts + 2 && outstanding + aw_queue.size() + ar_queue.size() < 24 &&
          ring_ready) begin
        new_burst(0);
      end
      if (reset_at.size() > 0 && issued >= reset_at[0] && outstanding > 4) begin
        void'(reset_at.pop_front());
        rst_n   = 1'b0;
        dma_req = '0;
        aw_fire = 0;
        ar_fire = 0;
        w_fire  = 0;
        r_fire  = 0;
        b_fire  = 0;
        traffic_reset();
        repeat (2) @(negedge clk);
        world_init();
        rst_n = 1'b1;
        completed = issued;
        new_burst(1);
        new_burst(1);
        continue;
      end
      foreach (read_wait[id]) if (read_wait[id].size() == 0) read_wait.delete(id);
      foreach (write_wait[id]) if (write_wait[id].size() == 0) write_wait.delete(id);
      if (completed >= issued && issued >= bursts) break;
      master_drive();
      if (cycle > watchdog) begin
        $display("FATAL: watchdog at cycle %0d, %0d of %0d bursts done", cycle, completed, issued);
        $finish;
      end
    end
    dma_req = '0;

    // Drain: DmaWrites left on the ring and node reads must finish
    repeat (20 * Loop) @(negedge clk);
    leave_percent = 0;
    node_read_percent = 0;
    stray_percent = 0;
    repeat (20 * Loop) @(negedge clk);
    if (dma_on_ring.size() != 0) begin
      $display("ERROR: %0d DmaWrites never reached their home", dma_on_ring.size());
      errors++;
    end

    check_memory("at the end");

    if (strays_counted != strays_sent) begin
      $display("ERROR: %0d stray blocks sent, %0d counted", strays_sent, strays_counted);
      errors++;
    end
    if (expect_escalation && bridge_escalated == 0) begin
      $display("ERROR: no escalated bridge probe seen");
      errors++;
    end
    if (expect_held_order && held_below == 0) begin
      $display("ERROR: no escalated pass with a lower slot of its parity held");
      errors++;
    end
    if (expect_held_wait && held_passed == 0) begin
      $display("ERROR: no held operation waited behind another escalation");
      errors++;
    end
    if (expect_window_nack && window_nacks == 0) begin
      $display("ERROR: no nack from the bridge's transfer window");
      errors++;
    end
    if (expect_owner_nack && owner_nacks == 0) begin
      $display("ERROR: no nack from the bridge as owner");
      errors++;
    end
    if (poison_percent > 0 && slverr_beats == 0) begin
      $display("ERROR: no SLVERR beat for the poisoned lines");
      errors++;
    end
    if (unknown_percent > 0 && slverr_writes == 0) begin
      $display("ERROR: no write ended with SLVERR on the unknown lines");
      errors++;
    end
    $display("bursts %0d, read beats %0d, bridge probes %0d (escalated %0d), node probes %0d",
             issued, read_beats, bridge_probes, bridge_escalated, node_probes);
    $display("escalated passes repeated %0d, with a lower slot of the parity held %0d",
             escalated_resent, held_below);
    $display("held operations %0d, passed by another escalation %0d, most escalations ahead %0d",
             held_waits, held_passed, held_most_ahead);
    $display("nacks: node probes %0d, bridge owner %0d, bridge window %0d, partial owner %0d",
             node_nacked, owner_nacks, window_nacks, partial_owner_nacks);
    $display("DmaWrites left on the ring %0d, strays %0d, SLVERR beats %0d, SLVERR writes %0d",
             dma_left, strays_sent, slverr_beats, slverr_writes);
    if (errors == 0) $display("TEST PASSED");
    else $display("ERROR: %0d errors", errors);
    $finish;
  end

endmodule
