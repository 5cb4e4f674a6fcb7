// Home agent on its ring stop. A probe for one of our lines is looked up in
// the state cache as it passes, checked against the ordering table, the
// transfer windows and the escalation records in the next cycle, decided in
// the one after, and answered or ignored when its trailing slot arrives. Acked
// reads get a tracker and a DataReply from memory, and incoming blocks and
// notices go into buffers that write memory and update the bits on their own.
module lnc_home #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type axi_req_t = lnc_pkg::axi_req_t,
    parameter type axi_rsp_t = lnc_pkg::axi_rsp_t,
    parameter type mem_cmd_t = lnc_pkg::mem_cmd_t,
    parameter type mem_done_t = lnc_pkg::mem_done_t,
    parameter int unsigned HomeIndex = 0,
    parameter int unsigned ReplyBuffers = Cfg.home_reply_buffers,
    parameter int unsigned BlockEntries = Cfg.home_block_entries,
    parameter int unsigned EscalationRecords = 4
) (
    input  logic                  clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Stop port. Parity is already folded into the view's valid bit.
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::stop_view_t   view_i,
    // verilator lint_on UNUSEDSIGNAL
    input  lnc_pkg::line_data_t   view_data_i,
    output lnc_pkg::stop_cmd_t    cmd_o,
    output lnc_pkg::line_data_t   insert_data_o,
    output logic                  take_o,
    // Memory
    output axi_req_t              axi_req_o,
    input  axi_rsp_t              axi_rsp_i,
    // Status
    output logic                  init_done_o,
    output lnc_pkg::home_events_t events_o
);

  import lnc_pkg::*;

  localparam stop_id_t StopId = home_stop_id(HomeIndex);
  localparam int unsigned Loop = ring_stages(Cfg);
  localparam int unsigned Trackers = Cfg.home_trackers;
  localparam int unsigned CountWidth = $clog2(Trackers + 1);
  localparam int unsigned RecordCountWidth = $clog2(EscalationRecords + 1);
  localparam int unsigned StateFills = Cfg.home_state_fills;
  localparam int unsigned WriteTags = 4;
  localparam int unsigned ReplyTagBase = 0;
  localparam int unsigned StateTagBase = ReplyTagBase + ReplyBuffers;
  localparam int unsigned WriteTagBase = StateTagBase + StateFills;
  localparam int unsigned BlockWaitWidth = $clog2(Loop);

  typedef logic [CountWidth-1:0] count_t;

  typedef struct packed {
    logic       valid;
    msg_e       msg;
    line_addr_t line;
    stop_id_t   source;
    tag_t       tag;
    logic       escalated;
  } probe_t;

  typedef enum logic [2:0] {
    NackNone,
    NackInit,
    NackStateMiss,
    NackBusy,
    NackFull
  } nack_cause_e;

  // What a decided probe will do when its trailing slot arrives
  typedef struct packed {
    nack_cause_e cause;
    logic        valid;
    logic        answer;
    probe_resp_t resp;
    logic        allocate;
    logic        error;
    logic        update;
    logic        dirty;
    logic        cached;
    logic        window;
    line_addr_t  line;
    stop_id_t    source;
    tag_t        tag;
  } decision_t;

  logic init_done;
  // Stamps, mask and parity of the slot are the stop's business
  // verilator lint_off UNUSEDSIGNAL
  slot_hdr_t hdr;
  // verilator lint_on UNUSEDSIGNAL

  assign hdr = view_i.hdr;

  // Slot classification
  logic ours;
  logic probe_slot;
  logic block_slot;
  logic probe_here;
  logic notice_here;
  logic block_here;

  assign ours = line_home(Cfg, hdr.line) == HomeIndex;
  assign probe_slot = is_probe_kind(hdr.kind);
  assign block_slot = hdr.kind == SlotBlock;
  assign probe_here = view_i.valid && hdr.valid && probe_slot && ours &&
      (hdr.msg inside {[MsgReadShared : MsgFlushLine]});
  assign notice_here = view_i.valid && hdr.valid && probe_slot && ours && hdr.msg == MsgEvictNotice;
  assign block_here = view_i.valid && hdr.valid && block_slot;

  // Probe stage 1: ordering table, windows and records
  probe_t probe1_q;
  probe_t probe2_q;
  decision_t decide3_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe1_q <= '0;
    end else begin
      probe1_q.valid <= probe_here;
      if (probe_here) begin
        probe1_q.msg       <= hdr.msg;
        probe1_q.line      <= hdr.line;
        probe1_q.source    <= hdr.source;
        probe1_q.tag       <= hdr.tag;
        probe1_q.escalated <= hdr.escalated;
      end
    end
  end

  logic tracker_busy;
  logic block_busy;
  logic window_hit;
  logic record_other;
  logic record_mine;
  logic busy2_q;
  logic taken2_q;
  logic late_take;
  logic window2_q;
  logic record_other2_q;
  logic record_mine2_q;

  // Transfer windows and escalation records
  logic window_open;
  logic [EscalationRecords-1:0] record_live;
  line_addr_t [EscalationRecords-1:0] record_line;
  logic [RecordCountWidth-1:0] lasting_count;
  logic [RecordCountWidth-1:0] added_count;
  logic record_added;

  lnc_home_records #(
      .Cfg              (Cfg),
      .EscalationRecords(EscalationRecords)
  ) u_records (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .probe_escalated_i(probe1_q.valid && probe1_q.escalated),
      .probe_line_i     (probe1_q.line),
      .probe_source_i   (probe1_q.source),
      .window_hit_o     (window_hit),
      .record_other_o   (record_other),
      .record_mine_o    (record_mine),
      .window_open_i    (window_open),
      .window_line_i    (decide3_q.line),
      .record_live_o    (record_live),
      .record_line_o    (record_line),
      .lasting_count_o  (lasting_count),
      .record_added_o   (record_added)
  );

  // Probe stage 2 registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      probe2_q        <= '0;
      busy2_q         <= 1'b0;
      window2_q       <= 1'b0;
      record_other2_q <= 1'b0;
      record_mine2_q  <= 1'b0;
    end else begin
      probe2_q        <= probe1_q;
      busy2_q         <= tracker_busy || block_busy;
      window2_q       <= window_hit;
      record_other2_q <= record_other;
      record_mine2_q  <= record_mine;
    end
  end

  // State cache
  logic state_lookup_valid;
  line_addr_t state_lookup_line;
  logic result_valid;
  logic result_hit;
  logic result_dirty;
  logic result_cached;
  logic result_pinned;
  logic state_update_valid;
  line_addr_t state_update_line;
  logic state_update_dirty;
  logic state_update_cached;
  logic [EscalationRecords-1:0] pin_valid;
  logic state_mem_valid;
  logic state_mem_ready;
  mem_cmd_t state_mem_cmd;
  logic state_done_valid;
  mem_done_t mem_done;
  logic mem_done_valid;
  logic state_fill_error;
  logic state_write_error;
  addr_t state_error_addr;

  logic block_lookup_valid;
  line_addr_t block_lookup_line;
  logic block_room;
  logic block_stuck;
  logic [BlockEntries-1:0] block_waiting;
  line_addr_t [BlockEntries-1:0] block_waiting_line;
  logic block_update_valid;
  line_addr_t block_update_line;
  logic block_update_cached;

  // Probes use the lookup in probe-slot cycles and the buffers in block-slot
  // cycles. The line is chosen by the slot kind alone, which arrives well
  // before the probe checks, to shorten the path to the state cache's write
  // enables.
  assign state_lookup_valid = probe_here || block_lookup_valid;
  assign state_lookup_line  = block_slot ? block_lookup_line : hdr.line;

  for (genvar i = 0; i < EscalationRecords; i++) begin : g_pins
    assign pin_valid[i] = record_live[i];
  end

  // Records can pin every way of a set while every buffer waits for other
  // entries of it, and the blocks we cannot take then keep our replies off
  // the ring. So once the buffers are stuck behind pins, their lookups may
  // evict a pinned entry. The entries that buffers wait for are held against
  // other misses.
  logic block_urgent;

  assign block_urgent = block_lookup_valid && block_stuck;

  lnc_home_state #(
      .Cfg         (Cfg),
      .mem_cmd_t   (mem_cmd_t),
      .mem_done_t  (mem_done_t),
      .HomeIndex   (HomeIndex),
      .NumFills    (StateFills),
      .MaxPins     (EscalationRecords),
      .Holds       (BlockEntries),
      .UpdateWindow(2),
      .TagBase     (StateTagBase)
  ) u_state (
      .clk_i           (clk_i),
      .rst_ni          (rst_ni),
      .lookup_valid_i  (state_lookup_valid),
      .lookup_line_i   (state_lookup_line),
      .lookup_urgent_i (block_urgent),
      .result_valid_o  (result_valid),
      .result_hit_o    (result_hit),
      .result_dirty_o  (result_dirty),
      .result_cached_o (result_cached),
      .result_pinned_o (result_pinned),
      .update_valid_i  (state_update_valid),
      .update_line_i   (state_update_line),
      .update_dirty_i  (state_update_dirty),
      .update_cached_i (state_update_cached),
      .pin_valid_i     (pin_valid),
      .pin_line_i      (record_line),
      .hold_valid_i    (block_waiting),
      .hold_line_i     (block_waiting_line),
      .mem_cmd_valid_o (state_mem_valid),
      .mem_cmd_ready_i (state_mem_ready),
      .mem_cmd_o       (state_mem_cmd),
      .mem_done_valid_i(state_done_valid),
      .mem_done_i      (mem_done),
      .init_done_o     (init_done),
      .fill_error_o    (state_fill_error),
      .write_error_o   (state_write_error),
      .error_addr_o    (state_error_addr)
  );

  // Probe stage 2: decision
  count_t free_count;
  count_t tracker_room;
  logic pending_allocate;
  logic needs_tracker;
  logic tracker_over_lasting;
  logic tracker_over_added;
  logic tracker_ok;
  logic unknown;
  logic tracker_check;
  decision_t decide_granted;
  decision_t decide;

  // Lines of an entry that could not be read show both bits set. Anyone may
  // own them, so we ack every probe, DMA writes included, with an error reply
  // that also carries keep_shared, and leave the bits alone. The requester
  // then knows it was granted nothing, and the bridge ends a write line in
  // error and sends no DmaWrite.
  assign unknown = result_dirty && result_cached;

  assign pending_allocate = decide3_q.valid && decide3_q.allocate;
  assign tracker_room = free_count - count_t'(pending_allocate);
  assign needs_tracker = probe2_q.msg inside {MsgReadShared, MsgReadUnique, MsgReadOnce};

  // Every live record holds one tracker back for its own requester. Both
  // compares come from registers, and the record the probe in stage 1 adds
  // only picks between them.
  assign tracker_over_lasting = tracker_room > count_t'(lasting_count);
  assign added_count = lasting_count + RecordCountWidth'(1);
  assign tracker_over_added = tracker_room > count_t'(added_count);
  assign tracker_ok = (probe2_q.escalated && record_mine2_q) ? tracker_room != '0 :
      record_added ? tracker_over_added : tracker_over_lasting;

  // The added record bit depends on the probe in stage 1 and arrives last, so
  // the chain below assumes a tracker and the full nack is muxed in after it.
  always_comb begin
    decide_granted = '0;
    decide_granted.valid = probe2_q.valid;
    decide_granted.line = probe2_q.line;
    decide_granted.source = probe2_q.source;
    decide_granted.tag = probe2_q.tag;
    decide_granted.answer = 1'b1;
    decide_granted.resp = RespNone;
    tracker_check = 1'b0;
    // An open window nacks even with dirty set, because the new owner may not
    // have read its ack yet when the probe passes it.
    if (!init_done || busy2_q || late_take || !result_hit || window2_q) begin
      decide_granted.resp.nack = 1'b1;
      if (!init_done) begin
        decide_granted.cause = NackInit;
      end else if (!result_hit) begin
        decide_granted.cause = NackStateMiss;
      end else begin
        decide_granted.cause = NackBusy;
      end
    end else if (result_dirty && !result_cached) begin
      decide_granted.answer = 1'b0;
    end else if (record_other2_q) begin
      decide_granted.resp.nack = 1'b1;
      decide_granted.cause = NackBusy;
    end else if (unknown) begin
      tracker_check = 1'b1;
      decide_granted.resp.ack = 1'b1;
      decide_granted.resp.data_follows = 1'b1;
      decide_granted.allocate = 1'b1;
      decide_granted.error = 1'b1;
      // Sharers drop their copies on this ack as on any other, and the entry
      // may be read well again before an Upgrade sent from such a copy gets
      // here, so the window opens as after a granted invalidating probe
      decide_granted.window = is_invalidating(probe2_q.msg);
    end else begin
      tracker_check = needs_tracker;
      decide_granted.resp.ack = 1'b1;
      decide_granted.allocate = needs_tracker;
      decide_granted.resp.data_follows = needs_tracker;
      decide_granted.dirty = 1'b1;
      decide_granted.cached = 1'b0;
      unique case (probe2_q.msg)
        MsgReadShared: begin
          decide_granted.resp.exclusive = !result_cached;
          decide_granted.update = !result_cached;
          decide_granted.window = !result_cached;
        end
        MsgReadUnique, MsgUpgrade, MsgWriteFull, MsgWritePartial: begin
          decide_granted.update = 1'b1;
          decide_granted.window = 1'b1;
        end
        MsgFlushLine: begin
          decide_granted.update = 1'b1;
          decide_granted.dirty  = 1'b0;
          decide_granted.window = 1'b1;
        end
        default: begin
        end
      endcase
    end
  end

  // No tracker left
  always_comb begin
    decide = decide_granted;
    if (tracker_check && !tracker_ok) begin
      decide.resp      = RespNone;
      decide.resp.nack = 1'b1;
      decide.cause     = NackFull;
      decide.allocate  = 1'b0;
      decide.error     = 1'b0;
      decide.update    = 1'b0;
      decide.dirty     = 1'b0;
      decide.cached    = 1'b0;
      decide.window    = 1'b0;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      decide3_q <= '0;
    end else begin
      decide3_q <= decide;
    end
  end

  // Probe stage 3: commit into an empty trailing response field
  logic field_empty;
  logic commit;
  logic acked;

  // A decided probe's trailing slot is always a probe slot (checked below), so
  // the slot kind is left out of the commit to keep its decode off this path
  assign field_empty = view_i.valid && !hdr.resp.ack && !hdr.resp.nack;
  assign commit = decide3_q.valid && decide3_q.answer && field_empty;
  assign acked = commit && decide3_q.resp.ack;
  assign window_open = acked && decide3_q.window;

  // Block intake
  logic block_mem_valid;
  logic block_mem_ready;
  mem_cmd_t block_mem_cmd;
  logic block_done_valid;
  logic block_write_error;
  addr_t block_error_addr;
  logic block_alloc;
  logic block_write;
  logic block_cached;
  logic reply_copy;
  logic block_take;
  logic block_remove;
  logic unmatched;
  logic notice_take;

  assign reply_copy = block_here && ours && hdr.msg == MsgDataReply && hdr.update_home &&
      !hdr.home_taken;
  assign unmatched = block_here && hdr.msg == MsgDataReply && hdr.dest == StopId;
  assign notice_take = init_done && notice_here && block_room;

  always_comb begin
    block_alloc  = 1'b0;
    block_remove = 1'b0;
    block_take   = 1'b0;
    block_write  = 1'b1;
    block_cached = 1'b0;
    if (init_done && block_here && ours && block_room) begin
      if (hdr.msg inside {MsgWriteBack, MsgDmaWrite}) begin
        block_alloc  = 1'b1;
        block_remove = 1'b1;
        block_cached = hdr.msg == MsgWriteBack && hdr.keep_shared;
      end else if (reply_copy) begin
        block_alloc  = 1'b1;
        block_write  = hdr.dirty;
        block_cached = 1'b1;
        block_remove = hdr.requester_taken;
        block_take   = !hdr.requester_taken;
      end
    end
    if (unmatched) begin
      block_remove = 1'b1;
    end
    if (notice_take) begin
      block_alloc = 1'b1;
      block_write = 1'b0;
    end
  end

  // A block taken after the lookup makes the home owner before its bits say
  // so. The old owner's window may already be closed when this probe gets
  // there, so we must answer, and we nack because the entry is busy.
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      taken2_q <= 1'b0;
    end else begin
      taken2_q <= block_alloc && hdr.line == probe1_q.line;
    end
  end

  assign late_take = taken2_q || (block_alloc && hdr.line == probe2_q.line);

  lnc_home_blocks #(
      .Cfg       (Cfg),
      .mem_cmd_t (mem_cmd_t),
      .mem_done_t(mem_done_t),
      .Entries   (BlockEntries),
      .WriteTags (WriteTags),
      .TagBase   (WriteTagBase)
  ) u_blocks (
      .clk_i             (clk_i),
      .rst_ni            (rst_ni),
      .alloc_valid_i     (block_alloc),
      .alloc_line_i      (hdr.line),
      .alloc_write_i     (block_write),
      .alloc_mask_i      (hdr.msg == MsgDmaWrite ? hdr.byte_mask : '1),
      .alloc_data_i      (view_data_i),
      .alloc_cached_i    (block_cached),
      .room_o            (block_room),
      .compare_line_i    (probe1_q.line),
      .compare_busy_o    (block_busy),
      .lookup_slot_i     (block_slot && !probe_here),
      .lookup_valid_o    (block_lookup_valid),
      .lookup_line_o     (block_lookup_line),
      .result_valid_i    (result_valid),
      .result_hit_i      (result_hit),
      .result_pinned_i   (result_pinned),
      .update_valid_o    (block_update_valid),
      .update_line_o     (block_update_line),
      .update_cached_o   (block_update_cached),
      .waiting_o         (block_waiting),
      .waiting_line_o    (block_waiting_line),
      .stuck_o           (block_stuck),
      .mem_cmd_valid_o   (block_mem_valid),
      .mem_cmd_ready_i   (block_mem_ready),
      .mem_cmd_o         (block_mem_cmd),
      .mem_done_valid_i  (block_done_valid),
      .mem_done_i        (mem_done),
      .write_error_o     (block_write_error),
      .write_error_addr_o(block_error_addr)
  );

  // Bit updates: probe commits and buffer updates fall in different slot kinds.
  // A buffer update sets both bits whatever they were, so it also makes an
  // unknown line known again.
  assign state_update_valid  = (acked && decide3_q.update) || block_update_valid;
  assign state_update_line   = block_update_valid ? block_update_line : decide3_q.line;
  assign state_update_dirty  = block_update_valid ? 1'b0 : decide3_q.dirty;
  assign state_update_cached = block_update_valid ? block_update_cached : decide3_q.cached;

  // Replies
  logic reply_mem_valid;
  logic reply_mem_ready;
  mem_cmd_t reply_mem_cmd;
  logic reply_done_valid;
  logic reply_read_error;
  addr_t reply_error_addr;
  logic staged;
  logic reply_pending;
  slot_hdr_t staged_hdr;
  line_data_t staged_data;
  logic insert;

  lnc_home_replies #(
      .Cfg         (Cfg),
      .mem_cmd_t   (mem_cmd_t),
      .mem_done_t  (mem_done_t),
      .StopId      (StopId),
      .ReplyBuffers(ReplyBuffers),
      .TagBase     (ReplyTagBase)
  ) u_replies (
      .clk_i            (clk_i),
      .rst_ni           (rst_ni),
      .alloc_valid_i    (acked && decide3_q.allocate),
      .alloc_line_i     (decide3_q.line),
      .alloc_source_i   (decide3_q.source),
      .alloc_tag_i      (decide3_q.tag),
      .alloc_exclusive_i(decide3_q.resp.exclusive),
      .alloc_error_i    (decide3_q.error),
      .free_count_o     (free_count),
      .compare_line_i   (probe1_q.line),
      .compare_busy_o   (tracker_busy),
      .mem_cmd_valid_o  (reply_mem_valid),
      .mem_cmd_ready_i  (reply_mem_ready),
      .mem_cmd_o        (reply_mem_cmd),
      .mem_done_valid_i (reply_done_valid),
      .mem_done_i       (mem_done),
      .read_error_o     (reply_read_error),
      .read_error_addr_o(reply_error_addr),
      .insert_valid_o   (staged),
      .insert_hdr_o     (staged_hdr),
      .insert_data_o    (staged_data),
      .insert_done_i    (insert),
      .pending_o        (reply_pending)
  );

  // A block slot may be refilled in the pass that empties it
  logic slot_free;

  assign slot_free = !hdr.valid || block_remove;
  assign insert = staged && view_i.valid && block_slot && slot_free &&
      (!hdr.reserved || hdr.reserved_for == StopId);

  // Block grant request after one loop of waiting
  logic [BlockWaitWidth-1:0] block_wait_q;
  logic block_starving_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_wait_q <= '0;
      block_starving_q <= 1'b0;
    end else if (!staged || insert) begin
      block_wait_q <= '0;
      block_starving_q <= 1'b0;
    end else if (block_wait_q == BlockWaitWidth'(Loop - 1)) begin
      block_starving_q <= 1'b1;
    end else begin
      block_wait_q <= block_wait_q + 1'b1;
    end
  end

  // Stop command
  always_comb begin
    cmd_o = StopCmdIdle;
    cmd_o.remove = block_remove || notice_take;
    cmd_o.insert = insert;
    cmd_o.insert_hdr = staged_hdr;
    cmd_o.resp_write = commit;
    cmd_o.resp = decide3_q.resp;
    cmd_o.block_starving = block_starving_q;
  end

  assign insert_data_o = staged_data;
  assign take_o = block_take && !block_remove;

  // Memory port: the state cache first, then block writes, then reply reads.
  // The winner is loaded into a register, so a command under backpressure
  // never changes when another source wins the next cycle.
  logic mem_cmd_valid_q;
  logic mem_cmd_ready;
  mem_cmd_t mem_cmd_q;
  logic mem_load;
  logic pick_valid;
  mem_cmd_t pick_cmd;

  assign mem_load = !mem_cmd_valid_q || mem_cmd_ready;

  always_comb begin
    pick_valid = 1'b0;
    pick_cmd = state_mem_cmd;
    state_mem_ready = 1'b0;
    block_mem_ready = 1'b0;
    reply_mem_ready = 1'b0;
    if (state_mem_valid || !init_done) begin
      pick_valid = state_mem_valid;
      state_mem_ready = mem_load;
    end else if (block_mem_valid) begin
      pick_valid = 1'b1;
      pick_cmd = block_mem_cmd;
      block_mem_ready = mem_load;
    end else if (reply_mem_valid) begin
      pick_valid = 1'b1;
      pick_cmd = reply_mem_cmd;
      reply_mem_ready = mem_load;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      mem_cmd_valid_q <= 1'b0;
    end else if (mem_load) begin
      mem_cmd_valid_q <= pick_valid;
    end
  end

  always_ff @(posedge clk_i) begin
    if (mem_load && pick_valid) begin
      mem_cmd_q <= pick_cmd;
    end
  end

  lnc_mem_port #(
      .Cfg       (Cfg),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .mem_cmd_t (mem_cmd_t),
      .mem_done_t(mem_done_t)
  ) u_mem_port (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .init_i      (!init_done),
      .cmd_valid_i (mem_cmd_valid_q),
      .cmd_ready_o (mem_cmd_ready),
      .cmd_i       (mem_cmd_q),
      .done_valid_o(mem_done_valid),
      .done_o      (mem_done),
      .axi_req_o   (axi_req_o),
      .axi_rsp_i   (axi_rsp_i)
  );

  // Completions by tag; during initialization every completion is a zeroing write
  logic done_state_tag;
  logic done_write_tag;

  assign done_state_tag   = int'(mem_done.tag) >= StateTagBase && int'(mem_done.tag) < WriteTagBase;
  assign done_write_tag   = int'(mem_done.tag) >= WriteTagBase;
  assign state_done_valid = mem_done_valid && (!init_done || done_state_tag);
  assign block_done_valid = mem_done_valid && init_done && done_write_tag;
  assign reply_done_valid = mem_done_valid && init_done && !done_state_tag && !done_write_tag;

  // Events
  logic init_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      init_done_q <= 1'b0;
      events_o <= '0;
    end else begin
      init_done_q <= init_done;
      events_o.init_done <= init_done && !init_done_q;
      events_o.nack_sent <= commit && decide3_q.resp.nack;
      events_o.read_error <= reply_read_error || state_fill_error;
      events_o.write_error <= block_write_error || state_write_error;
      events_o.unmatched_block <= unmatched;
      events_o.read_line <= acked && decide3_q.allocate;
      events_o.write_back <= block_alloc && block_here && hdr.msg == MsgWriteBack;
      events_o.notice <= notice_take;
      events_o.dma_write <= block_alloc && block_here && hdr.msg == MsgDmaWrite;
      events_o.state_hit <= probe2_q.valid && init_done && result_hit && !unknown;
      events_o.state_miss <= probe2_q.valid && init_done && (!result_hit || unknown);
      events_o.nack_state_miss <= commit && decide3_q.cause == NackStateMiss;
      events_o.nack_busy <= commit && decide3_q.cause == NackBusy;
      events_o.nack_full <= commit && decide3_q.cause == NackFull;
      events_o.nack_init <= commit && decide3_q.cause == NackInit;
      if (reply_read_error) begin
        events_o.error_addr <= reply_error_addr;
      end else if (block_write_error) begin
        events_o.error_addr <= block_error_addr;
      end else if (state_fill_error || state_write_error) begin
        events_o.error_addr <= state_error_addr;
      end
    end
  end

  // Readiness port. Its register has no reset, because the set-reset flop's
  // slower clock-to-output does not fit the port's budget. It rises a cycle
  // after the state cache is ready and clears at the first edge in reset,
  // since init_done is low throughout reset.
  logic init_done_port_q;

  always_ff @(posedge clk_i) begin
    init_done_port_q <= init_done;
  end

  assign init_done_o = init_done_port_q;

  // Checks
  initial begin
    assert (HomeIndex < Cfg.num_homes && WriteTagBase + WriteTags <= (1 << TagWidth))
    else $fatal(1, "lnc_home: bad home index or tag split");
  end

  // No ack without a hit that showed the line clean and the home owner, or
  // unknown, and then only with an error reply and no change of the bits
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide.resp.ack |-> init_done && result_valid && result_hit &&
                   (!result_dirty || unknown) && !busy2_q && !late_take && !window2_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide.resp.ack && unknown |-> decide.error && decide.allocate &&
                   decide.resp.data_follows && !decide.resp.exclusive && !decide.update &&
                   decide.window == is_invalidating(probe2_q.msg));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide.error |-> unknown && decide.resp.ack);
  // One answer per probe, written only into an empty field of the same parity
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide3_q.valid && view_i.valid |-> probe_slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit |-> (decide3_q.resp.ack ^ decide3_q.resp.nack));
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe2_q.valid |-> result_valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !(acked && decide3_q.update && block_update_valid));
  // Tracker bounds
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   acked && decide3_q.allocate |-> free_count != '0);
  // The slot kind tells the two lookup sources apart
  assert property (@(posedge clk_i) disable iff (!rst_ni) probe_here |-> !block_slot);
  assert property (@(posedge clk_i) disable iff (!rst_ni) block_lookup_valid |-> block_slot);
  // Taken blocks always find an entry
  assert property (@(posedge clk_i) disable iff (!rst_ni) (take_o || block_alloc) |-> block_room);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(notice_take && block_here));
  // A staged reply still holds its tracker
  assert property (@(posedge clk_i) disable iff (!rst_ni) staged |-> reply_pending);
  // Every nack has exactly one cause
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   decide.valid && decide.answer |-> decide.resp.nack == (decide.cause != NackNone));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $countones(
      {events_o.nack_state_miss, events_o.nack_busy, events_o.nack_full, events_o.nack_init}
  ) == 32'(events_o.nack_sent));

endmodule
