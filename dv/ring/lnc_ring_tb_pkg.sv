// Reference model, scoreboard and agent model for the ring testbench
package lnc_ring_tb_pkg;

  import lnc_pkg::*;

  // Message helpers
  function automatic bit is_block_msg(msg_e msg);
    return msg inside {MsgDataReply, MsgWriteBack, MsgDmaWrite};
  endfunction

  function automatic bit is_probe_slot(slot_kind_e kind);
    return kind == SlotProbeEven || kind == SlotProbeOdd;
  endfunction

  function automatic slot_kind_e slot_for(slot_hdr_t hdr);
    if (is_block_msg(hdr.msg)) return SlotBlock;
    return hdr.line[0] ? SlotProbeOdd : SlotProbeEven;
  endfunction

  // The message fields of a header, everything else zero
  function automatic slot_hdr_t message_of(slot_hdr_t hdr);
    slot_hdr_t m;
    m                 = '0;
    m.msg             = hdr.msg;
    m.line            = hdr.line;
    m.source          = hdr.source;
    m.tag             = hdr.tag;
    m.escalated       = hdr.escalated;
    m.dest            = hdr.dest;
    m.update_home     = hdr.update_home;
    m.dirty           = hdr.dirty;
    m.keep_shared     = hdr.keep_shared;
    m.exclusive       = hdr.exclusive;
    m.requester_taken = hdr.requester_taken;
    m.home_taken      = hdr.home_taken;
    m.error           = hdr.error;
    m.byte_mask       = hdr.byte_mask;
    return m;
  endfunction

  // Message identity rides in the line address above the parity and home bits
  function automatic int serial_of(line_addr_t line);
    return int'(line[33:2]);
  endfunction

  function automatic line_addr_t line_for(int serial, bit home_bit, bit odd);
    return {serial[31:0], home_bit, odd};
  endfunction

  function automatic line_data_t random_line_data();
    line_data_t d;
    for (int i = 0; i < LineWidth / 32; i++) begin
      d[i*32+:32] = $urandom;
    end
    return d;
  endfunction

  function automatic slot_hdr_t random_hdr();
    slot_hdr_t h;
    h = '0;
    for (int i = 0; i < $bits(slot_hdr_t); i += 32) begin
      h = (h << 32) | slot_hdr_t'($urandom);
    end
    return h;
  endfunction

  // Ring geometry
  class ring_geometry;
    cfg_t     cfg;
    int       stops;
    int       frames;
    int       loop_len;
    int       padding;
    stop_id_t id_at    [];
    int       pos_of   [NumStopIds];

    function new(cfg_t cfg);
      this.cfg = cfg;
      stops    = num_stops(cfg);
      frames   = cfg.num_frames;
      loop_len = 3 * frames;
      padding  = loop_len - 2 * stops;
      id_at    = new[stops];
      foreach (pos_of[i]) pos_of[i] = -1;
      for (int p = 0; p < stops; p++) begin
        id_at[p] = stop_at_position(cfg, p);
        pos_of[id_at[p]] = p;
      end
    endfunction

    function int stage1(int pos);
      return padding + 2 * pos;
    endfunction

    // Cycles from one stop's first stage to another's, in (0, loop]
    function int distance(int from_pos, int to_pos);
      int d;
      d = (2 * (to_pos - from_pos)) % loop_len;
      if (d <= 0) d += loop_len;
      return d;
    endfunction

    function bit is_home(int pos);
      return id_at[pos] >= HomeStopBase && id_at[pos] < HomeStopBase + cfg.num_homes;
    endfunction

    function int home_pos(line_addr_t line);
      return pos_of[HomeStopBase+line_home(cfg, line)];
    endfunction

    function int slot_of(slot_kind_e kind, frame_t frame);
      return 3 * int'(frame) + int'(kind);
    endfunction

    function int slot_index(slot_hdr_t hdr);
      return 3 * int'(hdr.frame) + int'(hdr.kind);
    endfunction
  endclass

  // One message and its life on the ring
  class ring_msg;
    int          serial;
    int          sender;
    slot_hdr_t   hdr;
    line_data_t  data;
    bit          reserved_only;
    longint      ready_cycle;
    longint      queued_cycle;
    bit          inserted;
    longint      insert_cycle;
    slot_kind_e  kind;
    frame_t      frame;
    bit          in_reserved_slot;
    longint      seen[int];
    bit          removed;
    int          remover;
    longint      remove_cycle;
    bit          lost;
    bit          resp_written;
    int          resp_writer;
    probe_resp_t resp;
    bit          resp_unchecked;
    bit          resp_read;
    probe_resp_t resp_got;
    bit          requester_took;
    bit          home_took;
    bit          bypass_taken;
    int          passes;
  endclass

  // Scoreboard
  class ring_board;
    ring_geometry geometry;
    ring_msg      msgs[int];
    int           next_serial;
    bit           view_valid         [];
    longint       corrupt_cycle[int];
    int           errors;
    int           probes_done;
    int           notices_done;
    int           blocks_done;
    int           bypass_replies;
    int           responses;
    int           refills;
    int           takes;
    int           reserved_inserts;
    int           lost_count;

    function new(ring_geometry geometry);
      this.geometry = geometry;
      next_serial = 1;
      view_valid = new[geometry.stops * 2 * geometry.loop_len];
    endfunction

    function void fail(string text);
      errors++;
      $error("board: %s", text);
    endfunction

    function ring_msg make(int sender, msg_e msg, bit odd, bit home_bit);
      ring_msg m;
      m = new();
      m.serial = next_serial++;
      m.sender = sender;
      m.hdr = '0;
      m.hdr.msg = msg;
      m.hdr.line = line_for(m.serial, home_bit, odd);
      m.hdr.source = geometry.id_at[sender];
      m.hdr.tag = tag_t'($urandom);
      m.data = random_line_data();
      m.resp_writer = -1;
      m.remover = -1;
      msgs[m.serial] = m;
      return m;
    endfunction

    function ring_msg make_probe(int sender, msg_e msg, bit odd);
      return make(sender, msg, odd, 1'($urandom));
    endfunction

    function ring_msg make_notice(int sender, int home);
      return make(sender, MsgEvictNotice, 1'($urandom), 1'(home));
    endfunction

    // Blocks for a home carry its line bit; replies may also update a home
    function ring_msg make_block(int sender, msg_e msg, int dest_pos, bit update_home, int home);
      ring_msg m;
      m = make(sender, msg, 1'($urandom), 1'(home));
      m.hdr.dest = geometry.id_at[dest_pos];
      m.hdr.update_home = update_home;
      m.hdr.dirty = update_home;
      m.hdr.byte_mask = (msg == MsgDmaWrite) ? line_mask_t'({$urandom, $urandom}) : '1;
      return m;
    endfunction

    function void forget(ring_msg m);
      msgs.delete(m.serial);
    endfunction

    function ring_msg lookup(slot_hdr_t hdr);
      int serial;
      serial = serial_of(hdr.line);
      if (!msgs.exists(serial)) begin
        fail($sformatf("unknown message serial %0d on the ring", serial));
        return null;
      end
      return msgs[serial];
    endfunction

    // Views of the last two loops, by position and cycle
    function int history_index(int pos, longint cycle);
      longint span;
      span = longint'(2 * geometry.loop_len);
      return pos * 2 * geometry.loop_len + int'(cycle % span);
    endfunction

    function void note_view(int pos, longint cycle, bit valid);
      view_valid[history_index(pos, cycle)] = valid;
    endfunction

    function bit was_valid(int pos, longint cycle);
      return view_valid[history_index(pos, cycle)];
    endfunction

    // A valid message in a stop's first stage
    function void sighting(int pos, longint cycle, slot_hdr_t hdr, line_data_t data);
      ring_msg   m;
      slot_hdr_t expected;
      int        residue;
      m = lookup(hdr);
      if (m == null) return;
      if (!m.inserted || m.lost || m.removed) begin
        fail($sformatf("message %0d seen at position %0d after its life ended", m.serial, pos));
        return;
      end
      expected = message_of(m.hdr);
      expected.requester_taken = hdr.requester_taken;
      expected.home_taken = hdr.home_taken;
      if (message_of(hdr) != expected) begin
        fail($sformatf("message %0d changed on the ring at position %0d", m.serial, pos));
      end
      if (hdr.kind != m.kind || hdr.frame != m.frame) begin
        fail($sformatf(
             "message %0d moved from slot %0d/%0d to %0d/%0d",
             m.serial,
             m.kind,
             m.frame,
             hdr.kind,
             hdr.frame
             ));
      end
      residue = (2 * (pos - m.sender) % geometry.loop_len + geometry.loop_len) % geometry.loop_len;
      if ((cycle - m.insert_cycle) % geometry.loop_len != residue) begin
        fail($sformatf(
             "message %0d from position %0d reached position %0d at cycle %0d, inserted %0d",
             m.serial,
             m.sender,
             pos,
             cycle,
             m.insert_cycle
             ));
      end
      if (is_block_msg(m.hdr.msg)) begin
        if (data !== m.data)
          fail($sformatf("block %0d data changed at position %0d", m.serial, pos));
      end else if (m.seen.exists(pos)) begin
        fail($sformatf("probe slot message %0d seen twice at position %0d", m.serial, pos));
      end
      if (!m.seen.exists(pos)) m.seen[pos] = cycle;
      if (pos == m.sender) m.passes++;
    endfunction

    function void inserted(ring_msg m, int pos, longint cycle, slot_hdr_t hdr);
      if (pos != m.sender) fail($sformatf("message %0d inserted by the wrong stop", m.serial));
      if (hdr.reserved && hdr.reserved_for != geometry.id_at[pos]) begin
        fail($sformatf("position %0d inserted into a slot reserved for %0d", pos, hdr.reserved_for
             ));
      end
      if (m.reserved_only && !(hdr.reserved && hdr.reserved_for == geometry.id_at[pos])) begin
        fail($sformatf("escalated message %0d outside its reserved slot", m.serial));
      end
      m.inserted = 1;
      m.insert_cycle = cycle;
      m.kind = hdr.kind;
      m.frame = hdr.frame;
      m.in_reserved_slot = hdr.reserved;
      if (hdr.reserved) reserved_inserts++;
      if (hdr.valid) refills++;
    endfunction

    // Every stop that could see the message on its first pass did, at the expected cycle
    function void check_pass(ring_msg m, int upto_pos);
      int q;
      longint c;
      q = (m.sender + 1) % geometry.stops;
      while (q != upto_pos) begin
        c = m.insert_cycle + geometry.distance(m.sender, q);
        if (was_valid(q, c)) begin
          if (!m.seen.exists(q)) begin
            fail($sformatf("message %0d from %0d never reached position %0d", m.serial, m.sender, q
                 ));
          end else if (m.seen[q] != c) begin
            fail($sformatf(
                 "message %0d reached position %0d at %0d, expected %0d", m.serial, q, m.seen[q], c
                 ));
          end
        end
        q = (q + 1) % geometry.stops;
      end
    endfunction

    function void probe_returned(ring_msg m, int pos, longint cycle);
      if (pos != m.sender) fail($sformatf("probe %0d removed by %0d", m.serial, pos));
      if (cycle != m.insert_cycle + geometry.loop_len) begin
        fail($sformatf("probe %0d came back at %0d, inserted %0d", m.serial, cycle, m.insert_cycle
             ));
      end
      check_pass(m, m.sender);
      m.removed = 1;
      m.remover = pos;
      m.remove_cycle = cycle;
    endfunction

    function void removed(ring_msg m, int pos, longint cycle);
      if (m.hdr.msg == MsgEvictNotice) begin
        if (pos != geometry.home_pos(m.hdr.line))
          fail($sformatf("notice %0d removed by %0d", m.serial, pos));
        if (cycle != m.insert_cycle + geometry.distance(m.sender, pos)) begin
          fail($sformatf("notice %0d reached its home at %0d", m.serial, cycle));
        end
        notices_done++;
      end else begin
        if (m.hdr.msg == MsgDataReply && m.hdr.update_home) begin
          if (!(m.requester_took || m.bypass_taken || m.home_took)) begin
            fail($sformatf("dirty reply %0d removed before the first taker", m.serial));
          end
        end
        blocks_done++;
      end
      if (m.passes == 0) check_pass(m, pos);
      m.removed = 1;
      m.remover = pos;
      m.remove_cycle = cycle;
    endfunction

    // A reply that reached its requester's stop in bypass, which removes it
    // or marks it for the home
    function void bypass_reply(ring_msg m, int pos, longint cycle, bit drop);
      if (geometry.id_at[pos] != m.hdr.dest)
        fail($sformatf("reply %0d dropped in bypass by %0d", m.serial, pos));
      if (m.bypass_taken) fail($sformatf("reply %0d met its stop in bypass twice", m.serial));
      m.bypass_taken = 1;
      bypass_replies++;
      if (drop) removed(m, pos, cycle);
    endfunction

    // A block taken by its requester or its home
    function void delivered(ring_msg m, int pos, line_data_t data, bit as_home);
      if (data !== m.data) fail($sformatf("block %0d delivered with wrong data", m.serial));
      if (as_home) begin
        if (m.home_took) fail($sformatf("block %0d taken twice by its home", m.serial));
        if (m.hdr.msg == MsgDataReply && pos != geometry.home_pos(m.hdr.line)) begin
          fail($sformatf("reply %0d taken by a home that does not own its line", m.serial));
        end
        m.home_took = 1;
      end else begin
        if (m.requester_took) fail($sformatf("block %0d taken twice by its requester", m.serial));
        if (geometry.id_at[pos] != m.hdr.dest)
          fail($sformatf("block %0d taken by %0d", m.serial, pos));
        m.requester_took = 1;
      end
    endfunction

    function void took();
      takes++;
    endfunction

    function bit unchecked(ring_msg m);
      int trail;
      trail = (3 * int'(m.frame) + int'(m.kind) + 3) % geometry.loop_len;
      if (m.resp_unchecked) return 1;
      if (!corrupt_cycle.exists(trail)) return 0;
      return corrupt_cycle[trail] + geometry.loop_len >= m.insert_cycle;
    endfunction

    function void check_trailing(ring_msg m, slot_hdr_t hdr, string what);
      if (hdr.kind != m.kind || int'(hdr.frame) != (int'(m.frame) + 1) % geometry.frames) begin
        fail($sformatf(
             "%s for probe %0d in slot %0d/%0d, probe rode %0d/%0d",
             what,
             m.serial,
             hdr.kind,
             hdr.frame,
             m.kind,
             m.frame
             ));
      end
    endfunction

    function void resp_written(int serial, int pos, slot_hdr_t hdr, probe_resp_t resp);
      ring_msg m;
      m = msgs[serial];
      check_trailing(m, hdr, "response");
      if (!unchecked(m) && m.resp_written) begin
        fail($sformatf(
             "response to probe %0d by %0d found an empty field after %0d answered",
             serial,
             pos,
             m.resp_writer
             ));
      end
      if (!m.resp_written) begin
        m.resp_written = 1;
        m.resp_writer = pos;
        m.resp = resp;
      end
      responses++;
    endfunction

    function void resp_seen(int serial, int pos, slot_hdr_t hdr);
      ring_msg m;
      m = msgs[serial];
      check_trailing(m, hdr, "answered field");
      if (!unchecked(m) && (!m.resp_written || hdr.resp != m.resp)) begin
        fail($sformatf(
             "position %0d found response %b for probe %0d, expected %b",
             pos,
             hdr.resp,
             serial,
             m.resp
             ));
      end
    endfunction

    function void resp_read(int serial, slot_hdr_t hdr);
      ring_msg     m;
      probe_resp_t expected;
      m = msgs[serial];
      check_trailing(m, hdr, "returned response");
      expected = m.resp_written ? m.resp : RespNone;
      if (!unchecked(m) && hdr.resp != expected) begin
        fail($sformatf(
             "probe %0d came back with response %b, expected %b", serial, hdr.resp, expected));
      end
      m.resp_read = 1;
      m.resp_got  = hdr.resp;
      probes_done++;
    endfunction

    function void trail_missed(int serial);
      msgs[serial].resp_unchecked = 1;
    endfunction

    // A header bit flipped on a link: the message in that slot is gone
    function void corrupted(slot_hdr_t hdr, int slot_index, longint cycle);
      corrupt_cycle[slot_index] = cycle;
      if (hdr.valid && msgs.exists(serial_of(hdr.line))) begin
        ring_msg m;
        bit      live;
        m = msgs[serial_of(hdr.line)];
        live = m.inserted && !m.removed && !m.lost;
        if (live && geometry.slot_of(m.kind, m.frame) == slot_index) begin
          m.lost = 1;
          lost_count++;
        end
      end
    endfunction

    // Reset empties the ring
    function void reset_flush();
      foreach (msgs[s]) begin
        if (msgs[s].inserted && !complete(msgs[s])) begin
          msgs[s].lost = 1;
          lost_count++;
        end
        if (!msgs[s].inserted) msgs[s].lost = 1;
      end
      corrupt_cycle.delete();
    endfunction

    function bit complete(ring_msg m);
      if (m.lost || !m.inserted) return m.lost;
      if (!m.removed) return 0;
      if (is_block_msg(m.hdr.msg) || m.hdr.msg == MsgEvictNotice) return 1;
      return m.resp_read || m.resp_unchecked;
    endfunction

    function int in_flight_from(int pos);
      int n;
      n = 0;
      foreach (msgs[s]) if (msgs[s].sender == pos && msgs[s].inserted && !complete(msgs[s])) n++;
      return n;
    endfunction

    function int in_flight();
      int n;
      n = 0;
      foreach (msgs[s]) if (msgs[s].inserted && !complete(msgs[s])) n++;
      return n;
    endfunction

    function void final_check();
      foreach (msgs[s]) begin
        ring_msg m;
        m = msgs[s];
        if (m.lost) continue;
        if (!m.inserted) begin
          fail($sformatf("message %0d from %0d was never inserted", s, m.sender));
        end else if (!complete(m)) begin
          fail($sformatf(
               "message %0d (msg %0d) from %0d, inserted at %0d in %0d/%0d, unfinished (%0b)",
               s,
               m.hdr.msg,
               m.sender,
               m.insert_cycle,
               m.kind,
               m.frame,
               m.removed
               ));
        end else if (m.hdr.msg == MsgDataReply && m.hdr.update_home &&
                     !((m.requester_took || m.bypass_taken) && m.home_took)) begin
          fail($sformatf("dirty reply %0d removed before both takers had it", s));
        end
      end
    endfunction
  endclass

  // Reference ring: every stage of the loop, cycle by cycle
  class ring_model;
    ring_geometry geometry;
    slot_hdr_t    hdr               [];
    line_data_t   data              [];
    bit           load              [];
    bit           active            [];
    stop_mask_t   present;
    int           phase;
    int           index;
    stop_mask_t   seen;
    bit           grant_valid;
    int           grant_stop;
    int           rr_next;
    stop_mask_t   block_seen;
    bit           block_grant_valid;
    int           block_grant_stop;
    int           block_rr_next;
    bit           block_owed;
    int           rest              [];
    stop_events_t stop_events       [];
    stop_events_t stop_events_d     [];
    longint       steps;
    longint       trail_due         [$ ];
    ring_events_t events;
    bit           ring_ready;

    // Inputs for the next step
    stop_cmd_t    cmd               [];
    line_data_t   insert_data       [];
    bit           take              [];
    bit           bypass            [];
    slot_hdr_t    inject            [];

    function new(ring_geometry geometry);
      this.geometry = geometry;
      hdr = new[geometry.loop_len];
      data = new[geometry.loop_len];
      load = new[geometry.loop_len];
      active = new[geometry.stops];
      rest = new[geometry.stops];
      stop_events = new[geometry.stops];
      stop_events_d = new[geometry.stops];
      cmd = new[geometry.stops];
      insert_data = new[geometry.stops];
      take = new[geometry.stops];
      bypass = new[geometry.stops];
      inject = new[geometry.stops + 1];
      present = '0;
      for (int p = 0; p < geometry.stops; p++) present[geometry.id_at[p]] = 1'b1;
      reset();
    endfunction

    function void reset();
      foreach (hdr[j]) begin
        hdr[j]  = '0;
        load[j] = 0;
      end
      foreach (active[p]) begin
        active[p] = 0;
        rest[p] = 0;
        stop_events[p] = '0;
      end
      phase = 0;
      index = 0;
      seen = '0;
      grant_valid = 0;
      grant_stop = 0;
      rr_next = 0;
      block_seen = '0;
      block_grant_valid = 0;
      block_grant_stop = 0;
      block_rr_next = 0;
      block_owed = 0;
      steps = 0;
      trail_due.delete();
      events = '0;
      ring_ready = 0;
    endfunction

    function bit view_valid(int pos);
      slot_hdr_t h;
      h = hdr[geometry.stage1(pos)];
      return active[pos] && h.ring_ready && hdr_parity_ok(h);
    endfunction

    function void step();
      slot_hdr_t  nh[];
      line_data_t nd[];
      bit         nl[];
      nh = new[geometry.loop_len];
      nd = new[geometry.loop_len];
      nl = new[geometry.loop_len];
      for (int j = 0; j < geometry.loop_len; j++) begin
        int src;
        src = (j + geometry.loop_len - 1) % geometry.loop_len;
        if (j == 0) begin
          master_step(hdr[src] ^ inject[geometry.stops], data[src], nh[0], nd[0], nl[0]);
        end else if (j < geometry.padding || (j - geometry.padding) % 2 == 0) begin
          slot_hdr_t link;
          link = hdr[src];
          if (j >= geometry.padding) link = link ^ inject[(j-geometry.padding)/2];
          nh[j] = link;
          nl[j] = link.valid && link.kind == SlotBlock;
          nd[j] = nl[j] ? data[src] : data[j];
        end else begin
          stop_step((j - geometry.padding) / 2, nh[j], nd[j], nl[j]);
        end
      end
      foreach (active[p]) active[p] = !bypass[p];
      stop_events = stop_events_d;
      hdr = nh;
      data = nd;
      load = nl;
      steps++;
    endfunction

    function void stop_step(int pos, output slot_hdr_t out, output line_data_t out_data,
                            output bit out_load);
      slot_hdr_t h;
      stop_cmd_t c;
      stop_id_t  id;
      bit        home;
      bit        ok;
      bit        act;
      bit        inserting;
      bit        resting;
      bit        dropped;
      int        s1;
      s1 = geometry.stage1(pos);
      h = hdr[s1];
      c = cmd[pos];
      id = geometry.id_at[pos];
      home = geometry.is_home(pos);
      ok = hdr_parity_ok(h);
      act = active[pos] && h.ring_ready && ok;
      out = h;
      inserting = 0;
      resting = rest[pos] > 0;
      if (resting) rest[pos]--;
      if (act) begin
        bit fits;
        bit room;
        fits = int'(c.insert_hdr.msg) <= int'(MsgDmaWrite) && slot_for(c.insert_hdr) == h.kind;
        room = !h.valid || (h.kind == SlotBlock && c.remove);
        inserting = c.insert && fits && room && !(h.reserved && h.reserved_for != id);
        if (c.remove && h.valid) out.valid = 0;
        if (inserting) begin
          out.valid           = 1;
          out.msg             = c.insert_hdr.msg;
          out.line            = c.insert_hdr.line;
          out.source          = c.insert_hdr.source;
          out.tag             = c.insert_hdr.tag;
          out.escalated       = c.insert_hdr.escalated;
          out.dest            = c.insert_hdr.dest;
          out.update_home     = c.insert_hdr.update_home;
          out.dirty           = c.insert_hdr.dirty;
          out.keep_shared     = c.insert_hdr.keep_shared;
          out.exclusive       = c.insert_hdr.exclusive;
          out.requester_taken = c.insert_hdr.requester_taken;
          out.home_taken      = c.insert_hdr.home_taken;
          out.error           = c.insert_hdr.error;
          out.byte_mask       = c.insert_hdr.byte_mask;
        end
        if (take[pos] && h.valid && h.kind == SlotBlock && !c.remove) begin
          if (home) out.home_taken = 1;
          else out.requester_taken = 1;
        end
        if (c.resp_write && is_probe_slot(h.kind)) out.resp = c.resp;
      end
      // A stop in bypass removes a DataReply for itself, or marks it when the
      // home has not taken its copy yet
      dropped = 0;
      if (!active[pos] && h.ring_ready && ok && h.valid && h.kind == SlotBlock &&
          h.msg == MsgDataReply && h.dest == id) begin
        if (!h.update_home || h.home_taken) begin
          out.valid = 0;
          dropped   = 1;
        end else if (!h.requester_taken) begin
          out.requester_taken = 1;
          dropped = 1;
        end
      end
      if (active[pos] && c.starving) out.starving[id] = 1'b1;
      if (active[pos] && c.block_starving && !resting) out.block_starving[id] = 1'b1;
      // Two loops of rest after a block insert into a reserved slot or while asking
      if (inserting && h.kind == SlotBlock && ((h.reserved && h.reserved_for == id) ||
                                               c.block_starving)) begin
        rest[pos] = 2 * geometry.loop_len;
      end
      stop_events_d[pos] = '0;
      stop_events_d[pos].probe_slot = h.ring_ready && is_probe_slot(h.kind);
      stop_events_d[pos].block_slot = h.ring_ready && h.kind == SlotBlock;
      stop_events_d[pos].unmatched_block = dropped;
      if (h.ring_ready && ok && out.valid) begin
        stop_events_d[pos].probe_busy  = is_probe_slot(h.kind) && out.msg != MsgEvictNotice;
        stop_events_d[pos].notice_busy = is_probe_slot(h.kind) && out.msg == MsgEvictNotice;
        stop_events_d[pos].block_busy  = h.kind == SlotBlock;
      end
      out.parity = hdr_parity(out) ^ !ok;
      out_load   = out.valid && h.kind == SlotBlock;
      out_data   = out_load ? (inserting ? insert_data[pos] : data[s1]) : data[s1+1];
    endfunction

    function void master_step(slot_hdr_t link, line_data_t link_data, output slot_hdr_t out,
                              output line_data_t out_data, output bit out_load);
      slot_kind_e kind;
      int         frame;
      bit         checking;
      bit         fail;
      bit         reserve;
      int         reserve_for;
      bit         old_valid;
      int         old_stop;
      bit         old_block_valid;
      int         old_block_stop;
      stop_mask_t collected;
      stop_mask_t block_collected;
      kind = slot_kind_e'(index % 3);
      frame = index / 3;
      checking = phase != 0;
      fail = checking && !hdr_parity_ok(link);
      // Both grants reserve frame 0. A block slot coming back with a block
      // of the block grant's holder stays unreserved on that pass. One that
      // comes back still reserved for the holder with another stop's block
      // keeps its reservation and passes one on to the next block slot.
      if (kind == SlotBlock) begin
        bit used;
        bit round;
        used = checking && !fail && link.valid && int'(link.source) == block_grant_stop;
        round = checking && !fail && link.valid && link.reserved &&
            int'(link.reserved_for) == block_grant_stop && !used;
        reserve = block_grant_valid && (frame == 0 || block_owed) && !used;
        reserve_for = block_grant_stop;
        block_owed = reserve && round;
      end else begin
        reserve = grant_valid && frame == 0;
        reserve_for = grant_stop;
      end
      if (!checking || fail) begin
        out = '0;
        out.kind = kind;
        out.frame = frame_t'(frame);
        out.ring_ready = checking;
      end else begin
        out = link;
        out.ring_ready = 1;
        out.starving = '0;
        out.block_starving = '0;
        if (trail_due.size() > 0 && trail_due[0] == steps) out.resp = RespNone;
      end
      if (trail_due.size() > 0 && trail_due[0] == steps) void'(trail_due.pop_front());
      out.reserved = reserve;
      out.reserved_for = reserve ? stop_id_t'(reserve_for) : '0;
      out.parity = hdr_parity(out);
      out_load = checking && !fail && link.valid && kind == SlotBlock;
      out_data = out_load ? link_data : data[0];
      if (fail && is_probe_slot(kind)) trail_due.push_back(steps + 3);

      events = '0;
      if (checking) begin
        events.probe_slot = is_probe_slot(kind);
        events.block_slot = kind == SlotBlock;
        events.probe_busy = events.probe_slot && !fail && link.valid && link.msg != MsgEvictNotice;
        events.notice_busy = events.probe_slot && !fail && link.valid && link.msg == MsgEvictNotice;
        events.block_busy = events.block_slot && !fail && link.valid;
        events.parity_error = fail;
        events.parity_frame = fail ? frame_t'(frame) : '0;
      end

      collected = (checking && !fail) ? (link.starving & present) : '0;
      block_collected = (checking && !fail) ? (link.block_starving & present) : '0;
      old_valid = grant_valid;
      old_stop = grant_stop;
      old_block_valid = block_grant_valid;
      old_block_stop = block_grant_stop;
      if (index == geometry.loop_len - 1) begin
        if (checking) begin
          if (!(grant_valid && seen[grant_stop])) begin
            grant_valid = 0;
            for (int k = 0; k < NumStopIds; k++) begin
              int candidate;
              candidate = (rr_next + k) % NumStopIds;
              if (!grant_valid && seen[candidate]) begin
                grant_valid = 1;
                grant_stop = candidate;
                rr_next = (candidate + 1) % NumStopIds;
              end
            end
          end
          if (!(block_grant_valid && block_seen[block_grant_stop])) begin
            block_grant_valid = 0;
            for (int k = 0; k < NumStopIds; k++) begin
              int candidate;
              candidate = (block_rr_next + k) % NumStopIds;
              if (!block_grant_valid && block_seen[candidate]) begin
                block_grant_valid = 1;
                block_grant_stop = candidate;
                block_rr_next = (candidate + 1) % NumStopIds;
              end
            end
          end
        end
        seen = collected;
        block_seen = block_collected;
        if (phase < 2) phase++;
      end else begin
        seen |= collected;
        block_seen |= block_collected;
      end
      events.grant_change = (grant_valid != old_valid) || (grant_valid && grant_stop != old_stop);
      events.block_grant_change = (block_grant_valid != old_block_valid) ||
          (block_grant_valid && block_grant_stop != old_block_stop);
      ring_ready = phase == 2;
      index = (index + 1) % geometry.loop_len;
    endfunction
  endclass

  // Agent model: what a correct agent does with the slot it is shown
  class ring_agent;
    typedef struct {
      longint      due;
      int          serial;
      bit          read;
      probe_resp_t resp;
    } trail_t;

    ring_geometry geometry;
    ring_board    board;
    int           pos;
    stop_id_t     id;
    bit           home;
    ring_msg      send_q               [ $];
    trail_t       trail_q              [ $];
    int           respond_percent;
    bit           fixed_respond;
    probe_resp_t  fixed_resp;
    int           accept_percent;
    int           starve_after;
    int           block_after;
    bit           force_starving;
    bit           force_block_starving;
    bit           bypassed;
    longint       bypass_since;
    bit           illegal;
    int           illegal_counts       [10];
    int           junk_commands;
    longint       first_valid;
    int           inserts;

    function new(ring_geometry geometry, ring_board board, int pos);
      this.geometry = geometry;
      this.board = board;
      this.pos = pos;
      id = geometry.id_at[pos];
      home = geometry.is_home(pos);
      accept_percent = 100;
      block_after = geometry.loop_len;
      first_valid = -1;
    endfunction

    function void reset();
      send_q.delete();
      trail_q.delete();
      force_starving = 0;
      force_block_starving = 0;
      bypassed = 0;
      first_valid = -1;
    endfunction

    function void queue(ring_msg m, longint cycle, longint ready = 0);
      m.queued_cycle = cycle;
      m.ready_cycle  = ready;
      send_q.push_back(m);
    endfunction

    function bit idle();
      return send_q.size() == 0 && trail_q.size() == 0;
    endfunction

    function bit starving();
      if (force_starving) return 1;
      foreach (send_q[i]) begin
        if (send_q[i].reserved_only && !is_block_msg(send_q[i].hdr.msg)) return 1;
      end
      return 0;
    endfunction

    // A block that has waited one loop asks for the block grant
    function bit block_starving(longint cycle);
      if (force_block_starving) return 1;
      foreach (send_q[i]) begin
        longint since;
        if (!is_block_msg(send_q[i].hdr.msg)) continue;
        if (send_q[i].reserved_only) return 1;
        since = send_q[i].ready_cycle > send_q[i].queued_cycle ? send_q[i].ready_cycle :
            send_q[i].queued_cycle;
        if (block_after > 0 && cycle - since >= block_after) return 1;
      end
      return 0;
    endfunction

    function probe_resp_t pick_resp();
      probe_resp_t r;
      int          choice;
      if (fixed_respond) return fixed_resp;
      r = RespNone;
      choice = $urandom_range(3);
      case (choice)
        0: r.ack = 1;
        1: r.nack = 1;
        2: begin
          r.ack = 1;
          r.exclusive = 1;
        end
        default: begin
          r.ack = 1;
          r.data_follows = 1;
        end
      endcase
      return r;
    endfunction

    function bit fits(ring_msg m, slot_hdr_t h, longint cycle);
      if (slot_for(m.hdr) != h.kind || m.ready_cycle > cycle) return 0;
      if (m.reserved_only) return h.reserved && h.reserved_for == id;
      return 1;
    endfunction

    function void decide(longint cycle, stop_view_t view, line_data_t view_data,
                         output stop_cmd_t cmd, output line_data_t insert_data, output logic take);
      slot_hdr_t h;
      bit        removing;
      trail_t    due      [$];
      h = view.hdr;
      cmd = '0;
      insert_data = '0;
      take = 0;
      removing = 0;

      // Escalation of messages that waited too long
      if (starve_after > 0) begin
        foreach (send_q[i]) begin
          if (!send_q[i].reserved_only && !is_block_msg(
                  send_q[i].hdr.msg
              ) && cycle - send_q[i].queued_cycle > starve_after) begin
            send_q[i].reserved_only = 1;
            if (!is_block_msg(send_q[i].hdr.msg)) send_q[i].hdr.escalated = 1;
          end
        end
      end

      // Trailing-slot work due now
      for (int i = trail_q.size() - 1; i >= 0; i--) begin
        if (trail_q[i].due <= cycle) begin
          if (trail_q[i].due == cycle) due.push_back(trail_q[i]);
          else board.trail_missed(trail_q[i].serial);
          trail_q.delete(i);
        end
      end
      if (due.size() > 1) board.fail($sformatf("position %0d has two trailing slots at once", pos));

      if (!view.valid) begin
        foreach (due[i]) board.trail_missed(due[i].serial);
        if (bypassed && cycle > bypass_since) begin
          cmd.remove = 1'($urandom);
          cmd.insert = 1'($urandom);
          cmd.insert_hdr = random_hdr();
          cmd.resp_write = 1'($urandom);
          cmd.resp = probe_resp_t'($urandom);
          cmd.starving = 1'($urandom);
          cmd.block_starving = 1'($urandom);
          insert_data = random_line_data();
          take = 1'($urandom);
          junk_commands++;
        end else if (illegal && $urandom_range(3) == 0) begin
          // Commands on a slot that is not actionable
          cmd.insert = 1;
          cmd.remove = 1'($urandom);
          cmd.resp_write = 1'($urandom);
          cmd.insert_hdr = random_hdr();
          cmd.insert_hdr.msg = MsgReadShared;
          cmd.insert_hdr.line[0] = h.kind == SlotProbeOdd;
          take = 1'($urandom);
          illegal_counts[0]++;
        end
        if (!(bypassed && cycle > bypass_since)) begin
          cmd.starving = starving();
          cmd.block_starving = block_starving(cycle);
        end
        return;
      end
      if (first_valid < 0) first_valid = cycle;

      foreach (due[i]) begin
        if (due[i].read) begin
          board.resp_read(due[i].serial, h);
          cmd.resp_write = 1;
          cmd.resp = RespNone;
        end else if (h.resp == RespNone) begin
          board.resp_written(due[i].serial, pos, h, due[i].resp);
          cmd.resp_write = 1;
          cmd.resp = due[i].resp;
        end else begin
          board.resp_seen(due[i].serial, pos, h);
        end
      end

      // The message in the slot
      if (h.valid) begin
        ring_msg m;
        m = board.lookup(h);
        if (m != null && is_probe_slot(h.kind)) begin
          if (h.msg == MsgEvictNotice) begin
            if (home && geometry.home_pos(h.line) == pos) begin
              cmd.remove = 1;
              removing   = 1;
              board.removed(m, pos, cycle);
            end
          end else if (h.source == id) begin
            cmd.remove = 1;
            removing   = 1;
            board.probe_returned(m, pos, cycle);
            trail_q.push_back('{due: cycle + 3, serial: m.serial, read: 1, resp: RespNone});
          end else if (fixed_respond || $urandom_range(99) < respond_percent) begin
            trail_q.push_back('{due: cycle + 3, serial: m.serial, read: 0, resp: pick_resp()});
          end
        end else if (m != null && !home) begin
          if (h.dest == id && !h.requester_taken) begin
            board.delivered(m, pos, view_data, 0);
            if (h.update_home && !h.home_taken) begin
              take = 1;
              board.took();
            end else begin
              cmd.remove = 1;
              removing   = 1;
              board.removed(m, pos, cycle);
            end
          end
        end else if (m != null) begin
          bit mine;
          bit home_copy;
          home_copy = h.msg == MsgDataReply && h.update_home && !h.home_taken;
          mine = h.dest == id || (home_copy && geometry.home_pos(h.line) == pos);
          if (mine && $urandom_range(99) < accept_percent) begin
            board.delivered(m, pos, view_data, 1);
            if (h.msg == MsgDataReply && h.update_home && !h.requester_taken) begin
              take = 1;
              board.took();
            end else begin
              cmd.remove = 1;
              removing   = 1;
              board.removed(m, pos, cycle);
            end
          end
        end
      end

      // Insertion into an empty slot, or the refill of a block slot
      cmd.block_starving = block_starving(cycle);
      if ((!h.valid || (removing && h.kind == SlotBlock)) &&
          !(h.reserved && h.reserved_for != id)) begin
        foreach (send_q[i]) begin
          if (fits(send_q[i], h, cycle)) begin
            ring_msg m;
            m = send_q[i];
            cmd.insert = 1;
            cmd.insert_hdr = random_hdr();
            cmd.insert_hdr.msg = m.hdr.msg;
            cmd.insert_hdr.line = m.hdr.line;
            cmd.insert_hdr.source = m.hdr.source;
            cmd.insert_hdr.tag = m.hdr.tag;
            cmd.insert_hdr.escalated = m.hdr.escalated;
            cmd.insert_hdr.dest = m.hdr.dest;
            cmd.insert_hdr.update_home = m.hdr.update_home;
            cmd.insert_hdr.dirty = m.hdr.dirty;
            cmd.insert_hdr.keep_shared = m.hdr.keep_shared;
            cmd.insert_hdr.exclusive = m.hdr.exclusive;
            cmd.insert_hdr.requester_taken = m.hdr.requester_taken;
            cmd.insert_hdr.home_taken = m.hdr.home_taken;
            cmd.insert_hdr.error = m.hdr.error;
            cmd.insert_hdr.byte_mask = m.hdr.byte_mask;
            insert_data = m.data;
            board.inserted(m, pos, cycle, h);
            send_q.delete(i);
            inserts++;
            break;
          end
        end
      end
      cmd.starving = starving();

      if (illegal) make_illegal(cmd, take, h, removing);
    endfunction

    // Illegal commands the stop must refuse
    function void make_illegal(inout stop_cmd_t cmd, inout logic take, input slot_hdr_t h,
                               input bit removing);
      int choice;
      if (cmd.insert || take || $urandom_range(4) != 0) return;
      choice = $urandom_range(8);
      case (choice)
        1:
        if (h.valid && !removing) begin
          // Occupied slot
          cmd.insert = 1;
          cmd.insert_hdr = random_hdr();
          cmd.insert_hdr.msg = h.kind == SlotBlock ? MsgWriteBack : MsgReadUnique;
          cmd.insert_hdr.line[0] = h.kind == SlotProbeOdd;
          illegal_counts[1]++;
        end
        2:
        if (!h.valid && !(h.reserved && h.reserved_for != id)) begin
          // Wrong kind
          cmd.insert = 1;
          cmd.insert_hdr = random_hdr();
          cmd.insert_hdr.msg = h.kind == SlotBlock ? MsgReadShared : MsgDataReply;
          cmd.insert_hdr.line[0] = h.kind != SlotProbeOdd;
          illegal_counts[2]++;
        end
        3:
        if (!h.valid && h.reserved && h.reserved_for != id) begin
          // Reserved for another stop
          cmd.insert = 1;
          cmd.insert_hdr = random_hdr();
          cmd.insert_hdr.msg = h.kind == SlotBlock ? MsgDataReply : MsgReadShared;
          cmd.insert_hdr.line[0] = h.kind == SlotProbeOdd;
          illegal_counts[3]++;
        end
        4:
        if (removing && h.kind != SlotBlock) begin
          // Refill of a probe slot this stop empties
          cmd.insert = 1;
          cmd.insert_hdr = random_hdr();
          cmd.insert_hdr.msg = h.kind == SlotBlock ? MsgDataReply : MsgReadShared;
          cmd.insert_hdr.line[0] = h.kind == SlotProbeOdd;
          illegal_counts[4]++;
        end
        5:
        if (!h.valid) begin
          // Remove from an empty slot
          cmd.remove = 1;
          illegal_counts[5]++;
        end
        6:
        if (h.kind == SlotBlock && !cmd.resp_write) begin
          // Response field of a block slot
          cmd.resp_write = 1;
          cmd.resp = probe_resp_t'($urandom_range(1, 15));
          illegal_counts[6]++;
        end
        7:
        if (!(h.valid && h.kind == SlotBlock) || cmd.remove) begin
          // Take outside a passing block
          take = 1;
          illegal_counts[7]++;
        end
        default:
        if (!h.valid && !(h.reserved && h.reserved_for != id)) begin
          // Unknown message code
          cmd.insert = 1;
          cmd.insert_hdr = random_hdr();
          cmd.insert_hdr.msg = msg_e'($urandom_range(12, 15));
          illegal_counts[8]++;
        end
      endcase
    endfunction
  endclass

endpackage
