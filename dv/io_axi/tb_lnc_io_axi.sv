// DMA front-end test: random AXI4 master, ring-side model, AXI4-rule scoreboard
module tb_lnc_io_axi #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
);

  import lnc_pkg::*;
  import tb_io_axi_pkg::*;

  localparam int unsigned NumSlots = Cfg.bridge_inflight;
  localparam int unsigned StallLimit = 20000;
  localparam int unsigned HotLines = 8;
  // Traffic window: at 1 MiB, or a quarter of the way into a small memory
  localparam address_t MemoryBytes = 64'd1 << Cfg.mem_bytes_log2;
  localparam address_t WindowBase = (MemoryBytes >= 64'h40_0000) ? 64'h10_0000 : MemoryBytes / 4;
  localparam address_t HotBase = WindowBase / 2;

  typedef logic [AxiIdWidth+LineAddrWidth-1:0] id_line_t;

  logic clk = 1'b0;
  logic rst_n;
  logic init_done;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;
  logic op_valid;
  logic op_ready;
  lnc_io_pkg::line_op_t op;
  logic done_valid;
  lnc_io_pkg::line_done_t done;
  logic buffer_read;
  lnc_io_pkg::slot_index_t buffer_slot;
  lnc_io_pkg::line_write_t buffer;
  bridge_events_t events;

  always #5 clk = !clk;

  lnc_io_axi #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .init_done_i  (init_done),
      .axi_req_i    (axi_req),
      .axi_rsp_o    (axi_rsp),
      .op_valid_o   (op_valid),
      .op_ready_i   (op_ready),
      .op_o         (op),
      .done_valid_i (done_valid),
      .done_i       (done),
      .buffer_read_i(buffer_read),
      .buffer_slot_i(buffer_slot),
      .buffer_o     (buffer),
      .events_o     (events)
  );

  tb_io_ring_model #(
      .Cfg(Cfg)
  ) u_ring (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .op_valid_i   (op_valid),
      .op_ready_o   (op_ready),
      .op_i         (op),
      .done_valid_o (done_valid),
      .done_o       (done),
      .buffer_read_o(buffer_read),
      .buffer_slot_o(buffer_slot),
      .buffer_i     (buffer)
  );

  // Settings from plusargs
  int unsigned bursts;
  int unsigned write_percent;
  int unsigned ids;
  int unsigned wrap_percent;
  int unsigned fixed_percent;
  int unsigned illegal_percent;
  int unsigned narrow_percent;
  int unsigned unaligned_percent;
  int unsigned long_percent;
  int unsigned exclusive_percent;
  int unsigned outside_percent;
  int unsigned state_percent;
  int unsigned edge_percent;
  int unsigned cross_percent;
  int unsigned hot_percent;
  int unsigned window_lines;
  int unsigned partial_percent;
  int unsigned stray_percent;
  int unsigned valid_percent;
  int unsigned b_ready_percent;
  int unsigned r_ready_percent;
  int unsigned max_outstanding;
  int unsigned resets;
  int unsigned poison_permille;
  int unsigned watchdog_cycles;
  bit racy;
  bit r_waits_for_b;
  bit w_waits_for_r;
  bit expect_full;

  // Reference memory and bytes that a reset left undefined
  line_data_t ref_memory[line_addr_t];
  line_mask_t unknown[line_addr_t];

  // Outstanding bursts
  tb_burst write_queue[NumIds][$];
  tb_burst read_queue[NumIds][$];
  tb_burst w_pending[$];
  tb_burst aw_burst;
  tb_burst ar_burst;
  tb_burst slot_owner[NumSlots];
  line_addr_t slot_line[NumSlots];
  int unsigned w_beat;
  int read_lines[line_addr_t];
  int write_lines[line_addr_t];
  int write_id_lines[id_line_t];
  int read_completions[id_line_t];
  axi_id_t slot_id[NumSlots];

  // Counts
  int unsigned serial;
  int unsigned generated;
  int unsigned outstanding;
  int unsigned errors;
  int unsigned cycles;
  int unsigned last_progress;
  int unsigned reads_done;
  int unsigned writes_done;
  int unsigned beats_checked;
  int unsigned r_beats;
  int unsigned w_beats;
  int unsigned bytes_checked;
  int unsigned read_ops;
  int unsigned write_ops;
  int unsigned expected_ops;
  int unsigned lost_ops;
  int unsigned line_event_count;
  int unsigned decode_event_count;
  int unsigned slave_event_count;
  int unsigned decerr_seen;
  int unsigned slverr_seen;
  int unsigned narrow_count;
  int unsigned unaligned_count;
  int unsigned wrap_count;
  int unsigned revisit_count;
  int unsigned fixed_count;
  int unsigned exclusive_count;
  int unsigned poison_count;
  int unsigned skipped_lines;
  int unsigned same_id_overlaps;
  int unsigned racing_writes;
  int unsigned long_count;
  int unsigned resets_done;
  int unsigned first_transfers;
  bit stopping;

  // Initialization tracking
  bit init_seen;
  int unsigned init_cycle;
  bit aw_first;
  bit ar_first;

  function automatic line_data_t ref_line(line_addr_t line);
    return ref_memory.exists(line) ? ref_memory[line] : initial_line(line);
  endfunction

  function automatic line_mask_t unknown_mask(line_addr_t line);
    return unknown.exists(line) ? unknown[line] : '0;
  endfunction

  // The master starts a burst's W data only once the reads issued before it
  // have returned, and pauses in mid-burst while any read is outstanding
  function automatic bit write_waits_for_read(tb_burst burst, int unsigned beat);
    bit any_read;
    any_read = ar_burst != null;
    for (int id = 0; id < NumIds; id++) begin
      if (read_queue[id].size() > 0) begin
        any_read = 1'b1;
        if (read_queue[id][0].serial < burst.serial) return 1'b1;
      end
    end
    if (ar_burst != null && ar_burst.serial < burst.serial) return 1'b1;
    return beat > 0 && any_read && $urandom_range(99) < 90;
  endfunction

  // The master holds R while a write issued before its oldest read is unanswered
  function automatic bit read_waits_for_write();
    int unsigned oldest_read;
    oldest_read = '1;
    for (int id = 0; id < NumIds; id++) begin
      if (read_queue[id].size() > 0 && read_queue[id][0].serial < oldest_read) begin
        oldest_read = read_queue[id][0].serial;
      end
    end
    for (int id = 0; id < NumIds; id++) begin
      if (write_queue[id].size() > 0 && write_queue[id][0].serial < oldest_read) return 1'b1;
    end
    return 1'b0;
  endfunction

  function automatic id_line_t id_line(axi_id_t id, line_addr_t line);
    return {id, line};
  endfunction

  // Random burst from the AXI4 rules, with address classes and corner cases
  function automatic tb_burst make_burst(bit write);
    axi_ax_t ax;
    address_t number_bytes;
    address_t address;
    int unsigned roll;
    tb_burst burst;
    ax = '0;
    ax.id = axi_id_t'($urandom_range(ids - 1));
    ax.lock = $urandom_range(99) < exclusive_percent;
    ax.cache = 4'($urandom);
    ax.prot = 3'($urandom);
    ax.qos = 4'($urandom);
    ax.size = ($urandom_range(99) < narrow_percent) ? 3'($urandom_range(4)) : 3'd5;
    number_bytes = 64'd1 << ax.size;

    roll = $urandom_range(99);
    if (roll < fixed_percent) begin
      ax.burst = AxiBurstFixed;
    end else if (roll < fixed_percent + wrap_percent) begin
      ax.burst = AxiBurstWrap;
    end else begin
      ax.burst = AxiBurstIncr;
    end

    // Base address
    roll = $urandom_range(99);
    if (roll < outside_percent) begin
      address = (64'd1 << Cfg.mem_bytes_log2) + 64'($urandom_range(4095)) * 64;
      case ($urandom_range(
          3
      ))
        0: address = 64'h80_0000_0000 + 64'($urandom_range(4095)) * 64;
        // Just below the top of the address space, where a burst can wrap
        1: address = (64'd1 << AddrWidth) - 64'($urandom_range(64, 1)) * 64;
        default: ;
      endcase
    end else if (roll < outside_percent + state_percent) begin
      address = state_base(Cfg.mem_bytes_log2) + 64'($urandom_range(4095)) * 64;
    end else if (roll < outside_percent + state_percent + edge_percent) begin
      address = state_base(Cfg.mem_bytes_log2) - 64'($urandom_range(8, 1)) * 64;
    end else if ($urandom_range(99) < hot_percent) begin
      address = HotBase + 64'($urandom_range(HotLines - 1)) * 64;
    end else begin
      address = WindowBase + 64'($urandom_range(window_lines - 1)) * 64;
    end
    if (ax.burst != AxiBurstWrap && $urandom_range(99) < unaligned_percent) begin
      address += 64'($urandom_range(63));
    end else begin
      address += 64'($urandom_range(63)) & ~(number_bytes - 1);
    end

    // Length: WRAP 2 to 16 beats, INCR short, medium or long within 4 KiB
    if (ax.burst == AxiBurstWrap) begin
      ax.len = 8'((1 << $urandom_range(4, 1)) - 1);
    end else begin
      int unsigned max_len;
      address_t aligned;
      aligned = (address / number_bytes) * number_bytes;
      max_len = int'((4096 - (aligned % 4096)) / number_bytes) - 1;
      if ($urandom_range(99) < cross_percent) max_len = 255;
      if (max_len > 255) max_len = 255;
      roll = $urandom_range(99);
      if (roll < long_percent) begin
        ax.len = 8'($urandom_range(max_len));
      end else if (roll < long_percent + 30) begin
        ax.len = 8'($urandom_range(max_len < 15 ? max_len : 15));
      end else begin
        ax.len = 8'($urandom_range(max_len < 3 ? max_len : 3));
      end
    end

    // Out-of-rule requests that the bridge must refuse
    if ($urandom_range(99) < illegal_percent) begin
      case ($urandom_range(
          2
      ))
        0: ax.size = 3'($urandom_range(7, 6));
        1: ax.burst = 2'b11;
        default: begin
          ax.burst = AxiBurstWrap;
          ax.len   = 8'($urandom_range(15, 4)) & ~8'h3 | 8'h2;
        end
      endcase
    end
    ax.addr = addr_t'(address);

    burst   = new(serial, write, ax, Cfg.mem_bytes_log2, poison_permille);
    if (write) burst.make_write_data(partial_percent, stray_percent);

    // Keep writes apart from everything of another ID, and from reads
    if (burst.is_ok()) begin
      foreach (burst.lines[i]) begin
        line_addr_t line;
        int other_writes;
        line = burst.lines[i];
        other_writes = write_lines.exists(line) ? write_lines[line] : 0;
        if (write) begin
          int own;
          own = write_id_lines.exists(id_line(ax.id, line)) ? write_id_lines[id_line(ax.id, line)] :
              0;
          if (!racy && other_writes - own > 0) return null;
          if (!racy && read_lines.exists(line) && read_lines[line] > 0) return null;
        end else if (!racy && other_writes > 0) begin
          return null;
        end
      end
    end
    serial++;
    return burst;
  endfunction

  function automatic tb_burst try_burst(bit write);
    tb_burst burst;
    for (int attempt = 0; attempt < 8; attempt++) begin
      burst = make_burst(write);
      if (burst != null) return burst;
    end
    return null;
  endfunction

  function automatic void count_shape(tb_burst burst);
    if (burst.ax.size != 3'd5) narrow_count++;
    if (burst.ax.addr[4:0] != 0) unaligned_count++;
    if (burst.ax.burst == AxiBurstWrap) wrap_count++;
    if (burst.ax.burst == AxiBurstWrap && burst.is_ok() && burst.lines.size() > 1 &&
        burst.ax.addr[5:0] != 0) begin
      revisit_count++;
    end
    if (burst.ax.burst == AxiBurstFixed) fixed_count++;
    if (burst.ax.lock) exclusive_count++;
    if (burst.ax.len >= 8'd64) long_count++;
    if (burst.is_ok() && burst.poison_any) poison_count++;
    if (burst.decode_error && !burst.unsupported) decerr_seen++;
    if (burst.unsupported) slverr_seen++;
  endfunction

  // AW accepted: the writes take effect in the reference in AW order
  task automatic accept_write(tb_burst burst);
    write_queue[burst.ax.id].push_back(burst);
    count_shape(burst);
    if (!burst.is_ok()) return;
    expected_ops += burst.lines.size();
    foreach (burst.lines[i]) begin
      line_addr_t line;
      line = burst.lines[i];
      // Outstanding reads of this line can no longer predict it
      for (int id = 0; id < NumIds; id++) begin
        for (int j = 0; j < read_queue[id].size(); j++) begin
          if (read_queue[id][j].write_mask.exists(line)) read_queue[id][j].skip_line[line] = 1'b1;
        end
      end
    end
    for (int beat = 0; beat < burst.beats(); beat++) begin
      lanes_t written;
      written = burst.wstrb[beat] & burst.active_lanes(beat);
      for (int lane = 0; lane < BusBytes; lane++) begin
        if (written[lane]) begin
          address_t byte_address;
          line_addr_t line;
          line_data_t data;
          line_mask_t mask;
          int unsigned position;
          byte_address = (burst.beat_address[beat] / 64'(BusBytes)) * 64'(BusBytes) + 64'(lane);
          line = line_addr_t'(byte_address >> LineOffsetWidth);
          position = int'(byte_address % 64'(LineBytes));
          if (!poisoned(poison_permille, line)) begin
            data = ref_line(line);
            data[position*8+:8] = burst.wdata[beat][lane*8+:8];
            ref_memory[line] = data;
            mask = unknown_mask(line);
            mask[position] = 1'b0;
            unknown[line] = mask;
          end
        end
      end
    end

    // Racing writes of other IDs leave the bytes that both write undefined
    for (int id = 0; id < NumIds; id++) begin
      if (id == int'(burst.ax.id)) continue;
      for (int j = 0; j < write_queue[id].size(); j++) begin
        tb_burst other;
        other = write_queue[id][j];
        if (!other.is_ok()) continue;
        foreach (burst.lines[i]) begin
          line_addr_t line;
          line = burst.lines[i];
          if (other.write_mask.exists(line) && !poisoned(poison_permille, line)) begin
            unknown[line] = unknown_mask(line) | (burst.write_mask[line] & other.write_mask[line]);
            racing_writes++;
          end
        end
      end
    end
  endtask

  // AR accepted: expected data comes from the reference as it stands
  task automatic accept_read(tb_burst burst);
    read_queue[burst.ax.id].push_back(burst);
    count_shape(burst);
    if (!burst.is_ok()) return;
    expected_ops += burst.lines.size();
    foreach (burst.lines[i]) begin
      line_addr_t line;
      line = burst.lines[i];
      if (write_lines.exists(line) && write_lines[line] > 0) burst.skip_line[line] = 1'b1;
    end
    for (int beat = 0; beat < burst.beats(); beat++) begin
      beat_t data;
      lanes_t check;
      lanes_t lanes;
      line_addr_t line;
      line_data_t line_data;
      line_mask_t line_unknown;
      int unsigned base;
      line = burst.beat_line(beat);
      line_data = ref_line(line);
      line_unknown = unknown_mask(line);
      base = int'(burst.beat_address[beat][5]) * 32;
      lanes = burst.active_lanes(beat);
      data = '0;
      check = '0;
      for (int lane = 0; lane < BusBytes; lane++) begin
        data[lane*8+:8] = line_data[(base+lane)*8+:8];
        check[lane] = lanes[lane] && !line_unknown[base+lane];
      end
      burst.rdata.push_back(data);
      burst.rcheck.push_back(check);
    end
  endtask

  // Lines are reserved from generation to response
  task automatic reserve_lines(tb_burst burst);
    if (!burst.is_ok()) return;
    foreach (burst.lines[i]) begin
      line_addr_t line;
      line = burst.lines[i];
      if (burst.write) begin
        if (write_id_lines.exists(
                id_line(burst.ax.id, line)
            ) && write_id_lines[id_line(
                burst.ax.id, line
            )] > 0) begin
          same_id_overlaps++;
        end
        write_lines[line] = (write_lines.exists(line) ? write_lines[line] : 0) + 1;
        write_id_lines[id_line(burst.ax.id, line)] =
            (write_id_lines.exists(id_line(burst.ax.id, line)) ?
             write_id_lines[id_line(burst.ax.id, line)] : 0) + 1;
      end else begin
        read_lines[line] = (read_lines.exists(line) ? read_lines[line] : 0) + 1;
      end
    end
  endtask

  task automatic release_lines(tb_burst burst);
    if (!burst.is_ok()) return;
    foreach (burst.lines[i]) begin
      line_addr_t line;
      line = burst.lines[i];
      if (burst.write) begin
        write_lines[line]--;
        write_id_lines[id_line(burst.ax.id, line)]--;
      end else begin
        read_lines[line]--;
      end
    end
  endtask

  // Line operation issued: it must belong to an outstanding burst of its ID,
  // and a write only to the oldest burst of its ID with lines left to issue
  task automatic check_op();
    tb_burst owner;
    int unsigned slot;
    slot  = int'(op.slot);
    owner = null;
    if (op.write) begin
      write_ops++;
      for (int i = 0; i < write_queue[op.id].size(); i++) begin
        tb_burst burst;
        burst = write_queue[op.id][i];
        if (!burst.is_ok()) continue;
        if (burst.ops_issued < burst.lines.size()) begin
          owner = burst;
          break;
        end
        if (burst.ops_done != burst.lines.size()) begin
          errors++;
          $error("write op to line %h of ID %0d before burst %0d of that ID completed", op.line,
                 op.id, burst.serial);
        end
      end
    end else begin
      read_ops++;
      for (int i = 0; i < read_queue[op.id].size(); i++) begin
        tb_burst burst;
        burst = read_queue[op.id][i];
        if (burst.is_ok() && burst.write_mask.exists(
                op.line
            ) && !burst.line_issued.exists(
                op.line
            )) begin
          owner = burst;
          break;
        end
      end
    end
    if (owner == null || !owner.write_mask.exists(
            op.line
        ) || owner.line_issued.exists(
            op.line
        )) begin
      errors++;
      $error("%s op to line %h for ID %0d matches no outstanding burst line",
             op.write ? "write" : "read", op.line, op.id);
      return;
    end
    if (op.write && op.mask != owner.write_mask[op.line]) begin
      errors++;
      $error("write op to line %h of burst %0d: mask %h, expected %h", op.line, owner.serial,
             op.mask, owner.write_mask[op.line]);
    end
    owner.line_issued[op.line] = 1'b1;
    owner.ops_issued++;
    slot_owner[slot] = owner;
    slot_line[slot] = op.line;
    slot_id[slot] = op.id;
  endtask

  task automatic check_done();
    int unsigned slot;
    slot = int'(done.slot);
    if (slot >= NumSlots || slot_owner[slot] == null) begin
      errors++;
      $error("completion for slot %0d with no operation", slot);
      return;
    end
    slot_owner[slot].line_done[slot_line[slot]] = 1'b1;
    slot_owner[slot].ops_done++;
    if (!slot_owner[slot].write) begin
      id_line_t key;
      key = id_line(slot_id[slot], slot_line[slot]);
      read_completions[key] = (read_completions.exists(key) ? read_completions[key] : 0) + 1;
    end
    slot_owner[slot] = null;
  endtask

  task automatic check_b();
    tb_burst burst;
    axi_id_t id;
    id = axi_rsp.b.id;
    if (write_queue[id].size() == 0) begin
      errors++;
      $error("B for ID %0d with no write outstanding", id);
      return;
    end
    burst = write_queue[id].pop_front();
    if (axi_rsp.b.resp != burst.expected_resp) begin
      errors++;
      $error(
          "B of write %0d (ID %0d, addr %h, len %0d, size %0d, burst %0d): resp %0d, expected %0d",
          burst.serial, id, burst.ax.addr, burst.ax.len, burst.ax.size, burst.ax.burst,
          axi_rsp.b.resp, burst.expected_resp);
    end
    if (burst.is_ok() && burst.ops_done != burst.lines.size()) begin
      errors++;
      $error("B of write %0d after %0d of its %0d line operations completed", burst.serial,
             burst.ops_done, burst.lines.size());
    end
    if (!burst.is_ok() && burst.ops_issued != 0) begin
      errors++;
      $error("write %0d answered %0d issued line operations", burst.serial, burst.ops_issued);
    end
    release_lines(burst);
    writes_done++;
    outstanding--;
  endtask

  task automatic check_r();
    tb_burst burst;
    axi_id_t id;
    int unsigned beat;
    logic [1:0] expected_resp;
    line_addr_t line;
    id = axi_rsp.r.id;
    if (read_queue[id].size() == 0) begin
      errors++;
      $error("R beat for ID %0d with no read outstanding", id);
      return;
    end
    burst = read_queue[id][0];
    beat  = burst.beats_seen;
    if (axi_rsp.r.last != (beat == burst.beats() - 1)) begin
      errors++;
      $error("read %0d (ID %0d): RLAST %0b on beat %0d of %0d", burst.serial, id, axi_rsp.r.last,
             beat + 1, burst.beats());
    end
    if (!burst.is_ok()) begin
      expected_resp = burst.expected_resp;
    end else begin
      line = burst.beat_line(beat);
      expected_resp = poisoned(poison_permille, line) ? AxiRespSlverr : AxiRespOkay;
      if (!burst.line_claimed.exists(line)) begin
        id_line_t key;
        key = id_line(id, line);
        if (!read_completions.exists(key) || read_completions[key] == 0) begin
          errors++;
          $error("read %0d: beat %0d of line %h sent before a line operation completed",
                 burst.serial, beat, line);
        end else begin
          read_completions[key]--;
        end
        burst.line_claimed[line] = 1'b1;
      end
    end
    if (axi_rsp.r.resp != expected_resp) begin
      errors++;
      $error(
          "read %0d (ID %0d, addr %h, len %0d, size %0d, burst %0d) beat %0d: resp %0d, expected %0d",
          burst.serial, id, burst.ax.addr, burst.ax.len, burst.ax.size, burst.ax.burst, beat,
          axi_rsp.r.resp, expected_resp);
    end else if (expected_resp != AxiRespOkay) begin
      if (axi_rsp.r.data != '0) begin
        errors++;
        $error("read %0d beat %0d: error beat carries data", burst.serial, beat);
      end
    end else if (burst.skip_line.exists(line)) begin
      skipped_lines++;
    end else begin
      for (int lane = 0; lane < BusBytes; lane++) begin
        if (burst.rcheck[beat][lane]) begin
          bytes_checked++;
          if (axi_rsp.r.data[lane*8+:8] !== burst.rdata[beat][lane*8+:8]) begin
            errors++;
            $error(
                "read %0d (ID %0d, addr %h, len %0d, size %0d, burst %0d) beat %0d lane %0d: %h, expected %h",
                burst.serial, id, burst.ax.addr, burst.ax.len, burst.ax.size, burst.ax.burst, beat,
                lane, axi_rsp.r.data[lane*8+:8], burst.rdata[beat][lane*8+:8]);
            break;
          end
        end
      end
      beats_checked++;
    end
    burst.beats_seen++;
    if (axi_rsp.r.last || burst.beats_seen == burst.beats()) begin
      void'(read_queue[id].pop_front());
      release_lines(burst);
      reads_done++;
      outstanding--;
    end
  endtask

  // Reset: everything outstanding is lost, and bytes of lost writes are undefined
  task automatic drop_all();
    for (int id = 0; id < NumIds; id++) begin
      for (int i = 0; i < write_queue[id].size(); i++) begin
        tb_burst burst;
        burst = write_queue[id][i];
        if (!burst.is_ok()) continue;
        lost_ops += burst.lines.size() - burst.ops_issued;
        foreach (burst.lines[j]) begin
          line_addr_t line;
          line = burst.lines[j];
          if (!poisoned(poison_permille, line))
            unknown[line] = unknown_mask(line) | burst.write_mask[line];
        end
      end
      for (int i = 0; i < read_queue[id].size(); i++) begin
        if (read_queue[id][i].is_ok()) begin
          lost_ops += read_queue[id][i].lines.size() - read_queue[id][i].ops_issued;
        end
      end
      write_queue[id].delete();
      read_queue[id].delete();
    end
    w_pending.delete();
    aw_burst = null;
    ar_burst = null;
    for (int slot = 0; slot < NumSlots; slot++) slot_owner[slot] = null;
    read_lines.delete();
    write_lines.delete();
    write_id_lines.delete();
    read_completions.delete();
    outstanding = 0;
    w_beat = 0;
  endtask

  initial begin
    if (!$value$plusargs("bursts=%d", bursts)) bursts = 3000;
    if (!$value$plusargs("write_percent=%d", write_percent)) write_percent = 50;
    if (!$value$plusargs("ids=%d", ids)) ids = NumIds;
    if (!$value$plusargs("wrap_percent=%d", wrap_percent)) wrap_percent = 20;
    if (!$value$plusargs("fixed_percent=%d", fixed_percent)) fixed_percent = 2;
    if (!$value$plusargs("illegal_percent=%d", illegal_percent)) illegal_percent = 0;
    if (!$value$plusargs("narrow_percent=%d", narrow_percent)) narrow_percent = 30;
    if (!$value$plusargs("unaligned_percent=%d", unaligned_percent)) unaligned_percent = 30;
    if (!$value$plusargs("long_percent=%d", long_percent)) long_percent = 5;
    if (!$value$plusargs("exclusive_percent=%d", exclusive_percent)) exclusive_percent = 5;
    if (!$value$plusargs("outside_percent=%d", outside_percent)) outside_percent = 2;
    if (!$value$plusargs("state_percent=%d", state_percent)) state_percent = 2;
    if (!$value$plusargs("edge_percent=%d", edge_percent)) edge_percent = 2;
    if (!$value$plusargs("cross_percent=%d", cross_percent)) cross_percent = 0;
    if (!$value$plusargs("hot_percent=%d", hot_percent)) hot_percent = 20;
    if (!$value$plusargs("window_lines=%d", window_lines)) window_lines = 512;
    if (!$value$plusargs("partial_percent=%d", partial_percent)) partial_percent = 20;
    if (!$value$plusargs("stray_percent=%d", stray_percent)) stray_percent = 0;
    if (!$value$plusargs("valid_percent=%d", valid_percent)) valid_percent = 70;
    if (!$value$plusargs("b_ready_percent=%d", b_ready_percent)) b_ready_percent = 70;
    if (!$value$plusargs("r_ready_percent=%d", r_ready_percent)) r_ready_percent = 70;
    if (!$value$plusargs("max_outstanding=%d", max_outstanding)) max_outstanding = 24;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("poison_permille=%d", poison_permille)) poison_permille = 0;
    if (!$value$plusargs("watchdog_cycles=%d", watchdog_cycles)) watchdog_cycles = 2000000;
    racy = $test$plusargs("racy");
    r_waits_for_b = $test$plusargs("r_waits_for_b");
    w_waits_for_r = $test$plusargs("w_waits_for_r");
    expect_full = $test$plusargs("expect_full");
    if (ids < 1 || ids > NumIds) $fatal(1, "ids must be 1 to %0d", NumIds);
    if (WindowBase + 64'(window_lines) * 64 + 4096 > state_base(Cfg.mem_bytes_log2)) begin
      $fatal(1, "window of %0d lines does not fit below the state region", window_lines);
    end
  end

  // Reset at the start and in mid-traffic. init_done follows each reset
  // after a random delay, as the homes' state-region zeroing would
  initial begin
    int unsigned next_reset;
    rst_n = 1'b1;
    init_done = 1'b0;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    repeat ($urandom_range(40, 3)) @(negedge clk);
    init_done = 1'b1;
    for (int index = 0; index < resets; index++) begin
      next_reset = (index + 1) * bursts / (resets + 1) + $urandom_range(20);
      while (generated < next_reset) @(negedge clk);
      repeat ($urandom_range(30)) @(negedge clk);
      rst_n = 1'b0;
      init_done = 1'b0;
      resets_done++;
      repeat ($urandom_range(4, 1)) @(negedge clk);
      rst_n = 1'b1;
      repeat ($urandom_range(40, 1)) @(negedge clk);
      init_done = 1'b1;
    end
  end

  // Master, monitors and scoreboard
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_all();
      axi_req <= '0;
      init_seen = 1'b0;
      aw_first  = 1'b1;
      ar_first  = 1'b1;
    end else begin
      logic aw_take;
      logic ar_take;
      logic w_take;
      cycles++;

      if (init_done && !init_seen) begin
        init_seen  = 1'b1;
        init_cycle = cycles;
      end
      if ((axi_rsp.aw_ready || axi_rsp.ar_ready || axi_rsp.w_ready) &&
          !(init_seen && cycles > init_cycle)) begin
        errors++;
        $error("a ready is high before the cycle after init_done");
      end

      aw_take = axi_req.aw_valid && axi_rsp.aw_ready;
      ar_take = axi_req.ar_valid && axi_rsp.ar_ready;
      w_take  = axi_req.w_valid && axi_rsp.w_ready;
      if (aw_take || ar_take || w_take || (axi_rsp.b_valid && axi_req.b_ready) ||
          (axi_rsp.r_valid && axi_req.r_ready) || (op_valid && op_ready) || done_valid) begin
        last_progress = cycles;
      end

      // Monitors
      if (events.read_line || events.write_line) line_event_count++;
      if (events.decode_error) decode_event_count++;
      if (events.slave_error) slave_event_count++;
      if (axi_rsp.r_valid && axi_req.r_ready) r_beats++;
      if (w_take) w_beats++;
      if (op_valid && op_ready) check_op();
      if (done_valid) check_done();
      if (axi_rsp.b_valid && axi_req.b_ready) check_b();
      if (axi_rsp.r_valid && axi_req.r_ready) check_r();

      // First transfer after initialization: held from reset, taken at once
      if (aw_take && aw_first) begin
        if (cycles != init_cycle + 1) begin
          errors++;
          $error("first AW taken %0d cycles after init_done", cycles - init_cycle);
        end
        first_transfers++;
      end
      if (ar_take && ar_first) begin
        if (cycles != init_cycle + 1) begin
          errors++;
          $error("first AR taken %0d cycles after init_done", cycles - init_cycle);
        end
        first_transfers++;
      end

      // Address handshakes
      if (aw_take) begin
        accept_write(aw_burst);
        aw_burst = null;
        aw_first = 1'b0;
      end
      if (ar_take) begin
        accept_read(ar_burst);
        ar_burst = null;
        ar_first = 1'b0;
      end
      if (w_take) begin
        if (w_beat + 1 == w_pending[0].beats()) begin
          void'(w_pending.pop_front());
          w_beat = 0;
        end else begin
          w_beat++;
        end
      end

      // New requests, the first of each run offered before init_done
      if (aw_burst == null && !stopping && outstanding < max_outstanding &&
          (aw_first || $urandom_range(
              99
          ) < valid_percent * write_percent / 50)) begin
        aw_burst = try_burst(1'b1);
        if (aw_burst != null) begin
          reserve_lines(aw_burst);
          w_pending.push_back(aw_burst);
          outstanding++;
          generated++;
          if (generated >= bursts) stopping = 1'b1;
        end
      end
      if (ar_burst == null && !stopping && outstanding < max_outstanding &&
          (ar_first || $urandom_range(
              99
          ) < valid_percent * (100 - write_percent) / 50)) begin
        ar_burst = try_burst(1'b0);
        if (ar_burst != null) begin
          reserve_lines(ar_burst);
          outstanding++;
          generated++;
          if (generated >= bursts) stopping = 1'b1;
        end
      end
      axi_req.aw_valid <= aw_burst != null;
      if (aw_burst != null) axi_req.aw <= aw_burst.ax;
      axi_req.ar_valid <= ar_burst != null;
      if (ar_burst != null) axi_req.ar <= ar_burst.ax;

      // W beats in AW order, possibly ahead of their AW
      if (!axi_req.w_valid || w_take) begin
        bit offer;
        offer = w_pending.size() > 0 && $urandom_range(99) < valid_percent;
        if (offer && w_waits_for_r) offer = !write_waits_for_read(w_pending[0], w_beat);
        if (offer) begin
          axi_req.w_valid <= 1'b1;
          axi_req.w.data  <= w_pending[0].wdata[w_beat];
          axi_req.w.strb  <= w_pending[0].wstrb[w_beat];
          axi_req.w.last  <= w_beat + 1 == w_pending[0].beats();
        end else begin
          axi_req.w_valid <= 1'b0;
        end
      end

      axi_req.b_ready <= $urandom_range(99) < b_ready_percent;
      axi_req.r_ready <= $urandom_range(
          99
      ) < r_ready_percent && !(r_waits_for_b && read_waits_for_write());

      if (outstanding > 0 && cycles - last_progress > StallLimit) begin
        $fatal(1, "no progress for %0d cycles with %0d bursts outstanding", StallLimit,
               outstanding);
      end
    end
  end

  // Final memory image: every defined byte of every touched line
  task automatic check_image();
    line_addr_t  line;
    int unsigned mismatches;
    mismatches = 0;
    if (ref_memory.first(line) != 0) begin
      do begin
        line_data_t expected;
        line_data_t actual;
        line_mask_t undefined;
        expected = ref_line(line);
        actual = u_ring.memory.exists(line) ? u_ring.memory[line] : initial_line(line);
        undefined = unknown_mask(line);
        for (int byte_index = 0; byte_index < LineBytes; byte_index++) begin
          if (!undefined[byte_index] && actual[byte_index*8+:8] !== expected[byte_index*8+:8]) begin
            mismatches++;
            if (mismatches <= 10) begin
              $error("memory line %h byte %0d: %h, expected %h", line, byte_index,
                     actual[byte_index*8+:8], expected[byte_index*8+:8]);
            end
          end
        end
      end while (ref_memory.next(
          line
      ));
    end
    if (u_ring.memory.first(line) != 0) begin
      do begin
        if (!ref_memory.exists(
                line
            ) && u_ring.memory[line] != initial_line(
                line
            ) && unknown_mask(
                line
            ) != '1) begin
          mismatches++;
          $error("memory line %h written but never in a write burst", line);
        end
      end while (u_ring.memory.next(
          line
      ));
    end
    errors += mismatches;
  endtask

  // Drain, then report
  initial begin
    stopping = 1'b0;
    errors   = 0;
    do
    @(posedge clk);
    while (!(stopping && outstanding == 0 && aw_burst == null && ar_burst == null));
    repeat (50) @(posedge clk);
    check_image();
    if (u_ring.in_flight != 0) begin
      errors++;
      $error("%0d line operations still in flight", u_ring.in_flight);
    end
    if (read_ops + write_ops + lost_ops != expected_ops) begin
      errors++;
      $error("%0d line operations issued and %0d lost in resets, %0d lines in accepted bursts",
             read_ops + write_ops, lost_ops, expected_ops);
    end
    if (line_event_count != read_ops + write_ops) begin
      errors++;
      $error("%0d line events for %0d line operations", line_event_count, read_ops + write_ops);
    end
    if (resets == 0 && (decerr_seen > 0) != (decode_event_count > 0)) begin
      errors++;
      $error("%0d DECERR bursts but %0d decode-error events", decerr_seen, decode_event_count);
    end
    if (resets == 0 && (slverr_seen + poison_count > 0) != (slave_event_count > 0)) begin
      errors++;
      $error("%0d SLVERR bursts but %0d slave-error events", slverr_seen + poison_count,
             slave_event_count);
    end
    if (beats_checked == 0 || writes_done == 0) begin
      errors++;
      $error("nothing checked: %0d read beats, %0d writes", beats_checked, writes_done);
    end
    if (first_transfers != 2 * (resets_done + 1)) begin
      errors++;
      $error("%0d first transfers after init_done, expected %0d", first_transfers,
             2 * (resets_done + 1));
    end
    if (resets_done != resets) begin
      errors++;
      $error("%0d of %0d resets done", resets_done, resets);
    end
    if (expect_full && u_ring.max_in_flight != NumSlots) begin
      errors++;
      $error("at most %0d line operations in flight, expected %0d", u_ring.max_in_flight, NumSlots);
    end
    $display("bursts: %0d reads, %0d writes; %0d read beats and %0d bytes checked, %0d skipped",
             reads_done, writes_done, beats_checked, bytes_checked, skipped_lines);
    $display("line operations: %0d reads, %0d writes, %0d lost in resets; at most %0d in flight",
             read_ops, write_ops, lost_ops, u_ring.max_in_flight);
    $display("shapes: %0d narrow, %0d unaligned, %0d wrap (%0d returning), %0d long, %0d fixed",
             narrow_count, unaligned_count, wrap_count, revisit_count, long_count, fixed_count);
    $display(
        "errors: %0d DECERR, %0d SLVERR by shape, %0d poisoned; %0d exclusive; %0d same-ID overlaps, %0d racing writes",
        decerr_seen, slverr_seen, poison_count, exclusive_count, same_id_overlaps, racing_writes);
    $display("resets %0d, first transfers %0d, cycles %0d; R %0d.%02d and W %0d.%02d beats a cycle",
             resets_done, first_transfers, cycles, r_beats / cycles, r_beats * 100 / cycles % 100,
             w_beats / cycles, w_beats * 100 / cycles % 100);
    if (errors + u_ring.errors != 0) begin
      $fatal(1, "%0d checks failed", errors + u_ring.errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (rst_n === 1'b1);
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", watchdog_cycles);
  end

endmodule
