// Unit testbench of lnc_l2 with a core model, a request engine and snoop side
// stand-in, and a reference of every line's latest value.
module tb_lnc_l2;

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam cfg_t Cfg = '{
      num_nodes: 8,
      num_homes: 2,
      io_present: 1'b1,
      num_frames: 8,
      mem_bytes_log2: 32,
      l2_sets: 4,
      l2_ways: 8,
      num_mshrs: 8,
      wb_entries: 4,
      filter_counters: 16384,
      home_trackers: 80,
      state_cache_entries: 512,
      mem_outstanding: 16,
      bridge_inflight: 16,
      retry_limit_reset: 8,
      fill_timeout_reset: 4096,
      resv_window_reset: 32,
      reply_entries: 2,
      request_timer_width: 16,
      home_reply_buffers: 8,
      home_block_entries: 4,
      home_state_fills: 4
  };
  localparam int unsigned Lines = 56;
  localparam int unsigned Mshrs = 8;
  localparam int unsigned Ids = 1 << CoreIdWidth;

  logic clk;
  logic rst_n;

  core_req_t core_req;
  core_rsp_t core_rsp;
  logic miss_valid;
  logic miss_ready;
  miss_req_t miss;
  logic fill_valid;
  logic fill_ready;
  fill_t fill;
  logic fill_done_valid;
  fill_done_t fill_done;
  logic probe_seen_valid;
  probe_seen_t probe_seen;
  logic snoop_cmd_valid;
  logic snoop_cmd_ready;
  snoop_cmd_t snoop_cmd;
  logic snoop_data_valid;
  logic snoop_data_ready;
  snoop_data_t snoop_data;
  logic dir_valid;
  logic dir_ready;
  dir_update_t dir;
  logic [1:0] handover;
  logic send_valid;
  logic send_ready;
  block_send_t send;
  line_data_t send_data;
  logic idle;
  logic [Mshrs-1:0] mshr_stale;
  snoop_lock_t [1:0] snoop_lock;
  logic reply_room;
  owed_t owed_lines;
  reservation_t reservation;
  logic amo_done;
  logic sc_success;
  logic sc_failure;
  rt_cfg_t rt_cfg;
  node_power_ctrl_t power;
  logic flushed;
  logic cold_done;

  lnc_l2 #(
      .Cfg   (Cfg),
      .StopId(stop_id_t'(2))
  ) dut (
      .clk_i             (clk),
      .rst_ni            (rst_n),
      .core_req_i        (core_req),
      .core_rsp_o        (core_rsp),
      .miss_valid_o      (miss_valid),
      .miss_ready_i      (miss_ready),
      .miss_o            (miss),
      .fill_valid_i      (fill_valid),
      .fill_ready_o      (fill_ready),
      .fill_i            (fill),
      .mshr_stale_i      (mshr_stale),
      .fill_done_valid_o (fill_done_valid),
      .fill_done_o       (fill_done),
      .recalled_valid_o  (),
      .recalled_line_o   (),
      .probe_seen_valid_i(probe_seen_valid),
      .probe_seen_i      (probe_seen),
      .snoop_cmd_valid_i (snoop_cmd_valid),
      .snoop_cmd_ready_o (snoop_cmd_ready),
      .snoop_cmd_i       (snoop_cmd),
      .snoop_lock_i      (snoop_lock),
      .reply_room_o      (reply_room),
      .owed_o            (owed_lines),
      .snoop_data_valid_o(snoop_data_valid),
      .snoop_data_ready_i(snoop_data_ready),
      .snoop_data_o      (snoop_data),
      .dir_update_valid_o(dir_valid),
      .dir_update_ready_i(dir_ready),
      .dir_update_o      (dir),
      .handover_i        (handover),
      .block_send_valid_o(send_valid),
      .block_send_ready_i(send_ready),
      .block_send_o      (send),
      .block_send_data_o (send_data),
      .reservation_o     (reservation),
      .amo_done_o        (amo_done),
      .sc_success_o      (sc_success),
      .sc_failure_o      (sc_failure),
      .rt_cfg_i          (rt_cfg),
      .power_i           (power),
      .flushed_o         (flushed),
      .cold_done_o       (cold_done),
      .idle_o            (idle)
  );

  initial clk = 1'b0;
  always #5 clk = ~clk;

  assign rt_cfg = '{
          retry_limit: 8,
          fill_timeout: 16'd4096,
          resv_window: 8'd8,
          filter_enable: 1'b1
      };

  // Settings
  int unsigned cycles_limit = 60000;
  int unsigned requests_target = 1500;
  int unsigned snoop_rate = 6;
  int unsigned send_stall = 20;
  int unsigned stale_rate = 0;
  int unsigned error_rate = 0;
  int unsigned resets = 0;
  int unsigned rcl_stall = 0;
  int unsigned amo_rate = 14;
  bit amo_cover_check;
  int unsigned snoop_peak = 0;
  int unsigned lock_cycles = 0;
  int unsigned min_cycles = 0;
  bit flush_end;
  bit flushing;
  bit trace;
  int trace_line = -1;

  // Reference: latest value of every line, and memory's copy
  line_data_t latest[Lines];
  line_data_t memory[Lines];

  // Core model: L1 copy of every line. Every line the L1 drops is released,
  // so the L2's presence bit is exact and a recall may only name a line the
  // L1 holds or one whose release has not been taken yet.
  line_state_e l1_state[Lines];
  logic l1_dirty[Lines];
  logic drop_pending[Lines];
  int unsigned reads_out[Lines];
  logic write_out[Lines];
  logic id_busy[Ids];
  core_request_t id_req[Ids];
  int unsigned rcl_wait;
  core_release_t rcl_queue[$];
  logic rcl_open[Lines];
  longint unsigned dropped_at[Lines];
  longint unsigned rcl_offered_at;
  logic rcl_was_valid;
  int unsigned rcl_hold_left;
  int unsigned stall_responses;

  // Recalls owed because a probe took the L1's copy, and each fill's view of
  // them when it was first offered
  logic owed[Lines];
  int unsigned owed_mark[Lines];
  int fill_owed[Mshrs][Lines];
  logic fill_seen[Mshrs];
  int id_mshr[Ids];

  // Error fills. An id that waited on the line when its error fill was
  // offered may be answered with Error, and one bound to that fill's MSHR
  // when it is taken must be.
  logic mshr_error[Mshrs];
  logic id_error_ok[Ids];
  logic id_error_must[Ids];
  int unsigned error_answers;

  // Snoop lock stand-in
  logic lock_active;
  int lock_line;
  int unsigned lock_left;
  longint unsigned lock_start;
  snoop_cmd_t lock_cmd;
  longint unsigned snoop_times[$];

  // Request engine stand-in
  typedef struct {
    logic        valid;
    line_addr_t  line;
    msg_e        msg;
    int unsigned timer;
    logic        sent;
    logic        copy_lost;
    logic        stale;
  } mshr_t;
  mshr_t mshrs[Mshrs];

  // Snoop side stand-in: a copy of the directory
  line_state_e dual_state[Lines];
  way_t dual_way[Lines];
  logic snoop_waiting;
  logic snoop_expect_data;
  snoop_cmd_t snoop_data_cmd;
  line_data_t snoop_issue_data;
  line_state_e snoop_old_state;

  int unsigned errors;
  int unsigned responses;
  int unsigned issued;
  int unsigned snoops;
  int unsigned writebacks;
  int unsigned notices;
  int unsigned stale_fills;
  int unsigned recalls;
  int unsigned owed_checks;
  longint unsigned cycle;
  longint unsigned last_progress;

  // Atomics reference. Only one LR or SC is outstanding at a time, so their
  // order is the order of the responses, and no other request goes to their
  // line meanwhile. A take of the line while an LR is out leaves the LR's
  // reservation only if the node gets the line back before the LR's response,
  // because the LR needs the line E or M. An SC in flight when the line is
  // taken succeeds exactly when the data that leaves with the take holds its
  // store.
  typedef enum int {
    ResvNone,
    ResvValid
  } resv_model_e;
  resv_model_e resv_model;
  int resv_line;
  logic lrsc_busy;
  int lrsc_id;
  logic lrsc_taken;
  logic lr_take_seen;
  int unsigned lr_taken_count;
  int unsigned lr_regained_count;
  logic sc_store_seen;
  logic sc_store_missed;
  logic snoop_during_sc;
  resv_model_e sc_resv_at_issue;
  int sc_resv_line_at_issue;
  logic resv_was_taken;
  logic id_bad[Ids];
  logic amo_pending[Lines];
  line_data_t evicted_value[Lines];
  line_data_t evicted_alternative[Lines];
  line_data_t amo_pending_value[Lines];
  int unsigned amo_cover[2][9][3];
  int unsigned atomics_out;
  int unsigned amo_count, lr_count, sc_ok_count, sc_fail_count, sc_fail_taken_count, bad_count;
  int unsigned other_under_amo;
  int unsigned amo_done_events, sc_success_events, sc_failure_events;

  function automatic line_data_t random_line();
    line_data_t value;
    for (int word = 0; word < LineWidth / 32; word++) value[word*32+:32] = $urandom;
    return value;
  endfunction

  function automatic int index_of(line_addr_t line);
    return int'(line);
  endfunction

  function automatic int amo_index(amo_op_e op);
    unique case (op)
      AmoAdd:  return 0;
      AmoSwap: return 1;
      AmoXor:  return 2;
      AmoOr:   return 3;
      AmoAnd:  return 4;
      AmoMin:  return 5;
      AmoMax:  return 6;
      AmoMinu: return 7;
      default: return 8;
    endcase
  endfunction

  function automatic amo_op_e amo_of(int index);
    amo_op_e ops[9] = '{AmoAdd, AmoSwap, AmoXor, AmoOr, AmoAnd, AmoMin, AmoMax, AmoMinu, AmoMaxu};
    return ops[index];
  endfunction

  // RISC-V A semantics on the reference line; returns the value the core gets
  function automatic logic [63:0] atomic_ref(core_request_t request, ref line_data_t line,
                                             input logic store);
    int position;
    logic [63:0] loaded;
    position = int'(request.addr[5:0]) * 8;
    if (request.double_word) begin
      longint a, b, n;
      longint unsigned ua, ub;
      a = line[position+:64];
      b = request.data;
      ua = a;
      ub = b;
      loaded = a;
      unique case (request.amo)
        AmoAdd:  n = a + b;
        AmoSwap: n = b;
        AmoXor:  n = a ^ b;
        AmoOr:   n = a | b;
        AmoAnd:  n = a & b;
        AmoMin:  n = (a < b) ? a : b;
        AmoMax:  n = (a > b) ? a : b;
        AmoMinu: n = (ua < ub) ? a : b;
        default: n = (ua > ub) ? a : b;
      endcase
      if (request.op == CoreStoreConditional) n = b;
      if (store) line[position+:64] = n;
    end else begin
      int a, b, n;
      int unsigned ua, ub;
      a = line[position+:32];
      b = request.data[31:0];
      ua = a;
      ub = b;
      loaded = {{32{a[31]}}, a};
      unique case (request.amo)
        AmoAdd:  n = a + b;
        AmoSwap: n = b;
        AmoXor:  n = a ^ b;
        AmoOr:   n = a | b;
        AmoAnd:  n = a & b;
        AmoMin:  n = (a < b) ? a : b;
        AmoMax:  n = (a > b) ? a : b;
        AmoMinu: n = (ua < ub) ? a : b;
        default: n = (ua > ub) ? a : b;
      endcase
      if (request.op == CoreStoreConditional) n = b;
      if (store) line[position+:32] = n;
    end
    return loaded;
  endfunction

  // A probe, eviction or loss of write permission took a line. The LR or SC
  // in flight is marked by its own line, which is not yet the reserved one
  // while an LR is out.
  task automatic line_taken(int line);
    if (lrsc_busy && line == index_of(id_req[lrsc_id].addr[AddrWidth-1:LineOffsetWidth])) begin
      lrsc_taken   = 1'b1;
      lr_take_seen = 1'b1;
    end
    if (line != resv_line) return;
    if (resv_model != ResvNone && !(lrsc_busy && id_req[lrsc_id].op == CoreLoadReserved)) begin
      resv_model = ResvNone;
      resv_was_taken = 1'b1;
    end
  endtask

  task automatic fail(string message);
    errors++;
    $error("%0d: %s", cycle, message);
  endtask

  // Hand-over cycles follow the frame: even half after the even probe slot
  logic [1:0] phase;
  assign handover = {phase == 2'd2, phase == 2'd1};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) phase <= '0;
    else phase <= (phase == 2'd2) ? 2'd0 : phase + 2'd1;
  end

  task automatic reset_models();
    for (int line = 0; line < Lines; line++) begin
      // A node reset is only used on a drained node, so memory is current
      memory[line] = latest[line];
      l1_state[line] = LineI;
      l1_dirty[line] = 1'b0;
      drop_pending[line] = 1'b0;
      reads_out[line] = 0;
      write_out[line] = 1'b0;
      dual_state[line] = LineI;
      rcl_open[line] = 1'b0;
      owed[line] = 1'b0;
      owed_mark[line] = 0;
      dropped_at[line] = 0;
    end
    for (int id = 0; id < Ids; id++) id_busy[id] = 1'b0;
    for (int id = 0; id < Ids; id++) id_bad[id] = 1'b0;
    for (int id = 0; id < Ids; id++) id_error_ok[id] = 1'b0;
    for (int id = 0; id < Ids; id++) id_error_must[id] = 1'b0;
    for (int m = 0; m < Mshrs; m++) mshr_error[m] = 1'b0;
    for (int line = 0; line < Lines; line++) amo_pending[line] = 1'b0;
    resv_model = ResvNone;
    resv_line = -1;
    lrsc_busy = 1'b0;
    lrsc_taken = 1'b0;
    lr_take_seen = 1'b0;
    sc_store_seen = 1'b0;
    sc_store_missed = 1'b0;
    snoop_during_sc = 1'b0;
    resv_was_taken = 1'b0;
    atomics_out = 0;
    for (int id = 0; id < Ids; id++) id_mshr[id] = -1;
    for (int m = 0; m < Mshrs; m++) mshrs[m].valid = 1'b0;
    for (int m = 0; m < Mshrs; m++) fill_seen[m] = 1'b0;
    rcl_queue.delete();
    rcl_hold_left = 0;
    snoop_waiting = 1'b0;
    lock_active   = 1'b0;
    snoop_times.delete();
  endtask

  task automatic drive_idle();
    core_req <= '0;
    miss_ready <= 1'b0;
    fill_valid <= 1'b0;
    probe_seen_valid <= 1'b0;
    snoop_cmd_valid <= 1'b0;
    snoop_data_ready <= 1'b0;
    send_ready <= 1'b0;
    dir_ready <= 1'b1;
    snoop_lock <= '0;
    power <= '0;
    mshr_stale <= '0;
  endtask

  function automatic int lrsc_line();
    return index_of(id_req[lrsc_id].addr[AddrWidth-1:LineOffsetWidth]);
  endfunction

  function automatic logic sc_in_flight(int line);
    return lrsc_busy && id_req[lrsc_id].op == CoreStoreConditional && line == lrsc_line();
  endfunction

  function automatic logic release_waiting(int line);
    return drop_pending[line] || (core_req.rel_valid && index_of(core_req.rel.line) == line);
  endfunction

  // New core request for a free id
  task automatic new_request();
    int id;
    int line;
    core_request_t request;
    int pick;
    id = -1;
    for (int attempt = 0; attempt < 4; attempt++) begin
      int candidate;
      candidate = $urandom_range(Ids - 1);
      if (!id_busy[candidate]) id = candidate;
    end
    if (id < 0) return;
    line = $urandom_range(Lines - 1);
    if (lock_active && $urandom_range(1) == 0) line = lock_line;
    if (write_out[line]) return;
    // No request for a line while a release of it waits on the release
    // channel (Interface document, section Core port)
    if (release_waiting(line)) return;
    if (lrsc_busy && line == lrsc_line()) return;
    request = '0;
    request.id = core_id_t'(id);
    request.addr = addr_t'(line) << LineOffsetWidth;
    request.addr[5:3] = 3'($urandom);
    pick = $urandom_range(99);
    if (pick >= 100 - int'(amo_rate)) begin
      if (!atomic_request(request, line)) return;
    end else begin
      pick = pick * 86 / (100 - int'(amo_rate));
      if (!plain_request(request, line, pick)) return;
    end
    id_busy[id] = 1'b1;
    id_req[id] = request;
    id_error_ok[id] = fill_mshr >= 0 && mshr_error[fill_mshr] &&
        mshrs[fill_mshr].line == line_addr_t'(line);
    id_error_must[id] = 1'b0;
    core_req.req_valid <= 1'b1;
    core_req.req <= request;
    issued++;
  endtask

  function automatic logic plain_request(ref core_request_t request, input int line, int pick);
    if (pick < 45) begin
      if (l1_state[line] != LineI) return 1'b0;
      request.op = CoreReadShared;
      reads_out[line]++;
    end else begin
      if (reads_out[line] != 0) return 1'b0;
      if (pick < 70) begin
        if (l1_state[line] == LineM) return 1'b0;
        request.op = (l1_state[line] == LineS) ? CoreUpgrade : CoreReadUnique;
      end else if (pick < 78) begin
        request.op = CoreCleanLine;
      end else begin
        if (l1_state[line] != LineI) return 1'b0;
        request.op = CoreFlushLine;
      end
      write_out[line] = 1'b1;
    end
    id_bad[request.id] = 1'b0;
    return 1'b1;
  endfunction

  // AMO, LR or SC, now and then with a misaligned or bad address
  function automatic logic atomic_request(ref core_request_t request, input int line);
    int kind;
    int category;
    kind = $urandom_range(99);
    request.amo = amo_of($urandom_range(8));
    request.double_word = $urandom_range(1);
    request.data = {$urandom, $urandom};
    request.addr[2] = request.double_word ? 1'b0 : 1'($urandom);
    if (kind < 4) begin
      request.op = core_op_e'($urandom_range(2) == 0 ? CoreAmo :
                              ($urandom_range(1) ? CoreLoadReserved : CoreStoreConditional));
      if (request.double_word) request.addr[2:0] = 3'($urandom_range(7, 1));
      else request.addr[1:0] = 2'($urandom_range(3, 1));
      id_bad[request.id] = 1'b1;
      return 1'b1;
    end
    if (kind < 8) begin
      request.op = CoreAmo;
      // Outside memory, or in a home's state region
      if (kind < 6) request.addr = addr_t'(64'h1_0000_0000 + 64'(line) * 64);
      else request.addr = addr_t'(64'hFF00_0000 + 64'(line) * 64);
      id_bad[request.id] = 1'b1;
      return 1'b1;
    end
    if (kind < 65) begin
      request.op = CoreAmo;
    end else begin
      if (lrsc_busy) return 1'b0;
      if (kind < 82) begin
        request.op = CoreLoadReserved;
      end else begin
        request.op = CoreStoreConditional;
        // Mostly the reserved line, at any offset in it
        if (resv_line >= 0 && $urandom_range(99) < 75) begin
          line = resv_line;
          request.addr[AddrWidth-1:LineOffsetWidth] = line_addr_t'(line);
        end
      end
    end
    if (write_out[line] || reads_out[line] != 0 || release_waiting(line)) return 1'b0;
    write_out[line] = 1'b1;
    id_bad[request.id] = 1'b0;
    atomics_out++;
    category = (dual_state[line] == LineI) ? 0 : (dual_state[line] == LineS) ? 1 : 2;
    if (request.op == CoreAmo) begin
      amo_cover[request.double_word][amo_index(request.amo)][category]++;
      amo_pending[line] = 1'b1;
      amo_pending_value[line] = latest[line];
      void'(atomic_ref(request, amo_pending_value[line], 1'b1));
    end else begin
      lrsc_busy = 1'b1;
      lrsc_id = int'(request.id);
      lrsc_taken = 1'b0;
      lr_take_seen = 1'b0;
      sc_store_seen = 1'b0;
      sc_store_missed = 1'b0;
      if (request.op == CoreStoreConditional) begin
        sc_resv_at_issue = resv_model;
        sc_resv_line_at_issue = resv_line;
        amo_pending[line] = 1'b1;
        amo_pending_value[line] = latest[line];
        void'(atomic_ref(request, amo_pending_value[line], 1'b1));
      end
    end
    return 1'b1;
  endfunction

  // Core response checks against the reference
  task automatic take_response(core_response_t rsp);
    core_request_t request;
    int line;
    request = id_req[rsp.id];
    line = index_of(request.addr[AddrWidth-1:LineOffsetWidth]);
    if (!id_busy[rsp.id]) begin
      fail($sformatf("response for idle id %0d", rsp.id));
      return;
    end
    if (id_bad[rsp.id]) begin
      id_busy[rsp.id] = 1'b0;
      id_bad[rsp.id]  = 1'b0;
      responses++;
      bad_count++;
      last_progress = cycle;
      if (rsp.kind != RspError)
        fail($sformatf("atomic at bad address %h answered kind %0d", request.addr, rsp.kind));
      return;
    end
    if (rsp.kind == RspError || id_error_must[rsp.id]) begin
      if (!id_error_ok[rsp.id])
        fail($sformatf("id %0d of line %0d answered Error without an error fill", rsp.id, line));
      if (rsp.kind != RspError)
        fail($sformatf(
             "id %0d of line %0d answered kind %0d by an error fill", rsp.id, line, rsp.kind));
      if (request.op == CoreReadShared) reads_out[line]--;
      else write_out[line] = 1'b0;
      id_busy[rsp.id] = 1'b0;
      id_mshr[rsp.id] = -1;
      id_error_ok[rsp.id] = 1'b0;
      id_error_must[rsp.id] = 1'b0;
      responses++;
      error_answers++;
      last_progress = cycle;
      return;
    end
    id_error_ok[rsp.id] = 1'b0;
    if (atomics_out != 0 && !(request.op inside {CoreAmo, CoreLoadReserved, CoreStoreConditional}))
      other_under_amo++;
    if (rcl_open[line] && rsp.kind inside {RspFill, RspGrant})
      fail($sformatf("response for line %0d delivered while its recall waits for an answer", line));
    if (lock_active && lock_line == line && cycle > lock_start + 5 &&
        request.op inside {CoreReadUnique, CoreUpgrade})
      fail($sformatf("write of line %0d answered under the snoop lock", line));
    if (rcl_hold_left != 0) stall_responses++;
    id_busy[rsp.id] = 1'b0;
    id_mshr[rsp.id] = -1;
    responses++;
    last_progress = cycle;
    unique case (request.op)
      CoreReadShared: begin
        reads_out[line]--;
        if (rsp.kind != RspFill || !(rsp.state inside {LineS, LineI}))
          fail($sformatf("read of line %0d answered kind %0d state %0d", line, rsp.kind, rsp.state
               ));
        if (rsp.data != latest[line]) fail($sformatf("read of line %0d returned stale data", line));
        if (rsp.state == LineS) l1_state[line] = LineS;
        else stale_fills++;
      end
      CoreReadUnique, CoreUpgrade: begin
        write_out[line] = 1'b0;
        if (rsp.state != LineM || !(rsp.kind inside {RspFill, RspGrant}))
          fail($sformatf("write of line %0d answered kind %0d state %0d", line, rsp.kind, rsp.state
               ));
        if (rsp.kind == RspGrant && l1_state[line] != LineS)
          fail($sformatf("grant for line %0d that the L1 does not hold", line));
        if (rsp.kind == RspFill && rsp.data != latest[line])
          fail($sformatf("write fill of line %0d returned stale data", line));
        l1_state[line] = LineM;
        l1_dirty[line] = 1'b0;
        // Store a word
        if ($urandom_range(3) != 0) begin
          latest[line][int'(request.addr[5:3])*64+:64] = {$urandom, $urandom};
          l1_dirty[line] = 1'b1;
        end
      end
      CoreCleanLine, CoreFlushLine: begin
        write_out[line] = 1'b0;
        if (rsp.kind != RspDone)
          fail($sformatf("maintenance of line %0d answered %0d", line, rsp.kind));
      end
      default: begin
        logic [63:0] expected;
        logic may_succeed;
        logic may_fail;
        write_out[line]   = 1'b0;
        amo_pending[line] = 1'b0;
        atomics_out--;
        if (rsp.kind != RspDone || rsp.state != LineI)
          fail($sformatf(
               "atomic %0d of line %0d answered kind %0d state %0d",
               request.op,
               line,
               rsp.kind,
               rsp.state
               ));
        unique case (request.op)
          CoreAmo: begin
            amo_count++;
            expected = atomic_ref(request, latest[line], 1'b1);
            if (rsp.data[63:0] != expected || rsp.sc_fail)
              fail($sformatf(
                   "AMO %0d.%s on line %0d offset %0d returned %h, expected %h",
                   request.amo,
                   request.double_word ? "D" : "W",
                   line,
                   request.addr[5:0],
                   rsp.data[63:0],
                   expected
                   ));
          end
          CoreLoadReserved: begin
            lr_count++;
            expected = atomic_ref(request, latest[line], 1'b0);
            if (rsp.data[63:0] != expected)
              fail($sformatf(
                   "LR of line %0d returned %h, expected %h", line, rsp.data[63:0], expected));
            resv_line  = line;
            resv_model = lrsc_taken ? ResvNone : ResvValid;
            if (lr_take_seen && lrsc_taken) lr_taken_count++;
            if (lr_take_seen && !lrsc_taken) lr_regained_count++;
            resv_was_taken = 1'b0;
            lrsc_busy = 1'b0;
          end
          default: begin
            // Succeeds with a live reservation on its line and fails without
            // one. Where the line was taken meanwhile, the data that left with
            // the take tells whether the store came first; a take without data
            // (a sharer invalidation) leaves both outcomes.
            may_succeed = sc_resv_at_issue == ResvValid && sc_resv_line_at_issue == line &&
                !sc_store_missed;
            may_fail = !may_succeed || (lrsc_taken && !sc_store_seen);
            if (sc_store_seen && sc_store_missed)
              fail($sformatf("SC of line %0d both in and not in the data of a take", line));
            if (rsp.sc_fail) begin
              sc_fail_count++;
              if (resv_was_taken && sc_resv_line_at_issue == line) sc_fail_taken_count++;
              if (!may_fail) fail($sformatf("SC of line %0d failed with a live reservation", line));
              if (rsp.data[63:0] != 64'd1) fail("failed SC returned a value other than 1");
            end else begin
              sc_ok_count++;
              if (!may_succeed)
                fail($sformatf("SC of line %0d succeeded without a reservation", line));
              if (rsp.data[63:0] != 64'd0) fail("successful SC returned a value other than 0");
              void'(atomic_ref(request, latest[line], 1'b1));
            end
            resv_model = ResvNone;
            resv_was_taken = 1'b0;
            lrsc_busy = 1'b0;
          end
        endcase
      end
    endcase
  endtask

  // A recall changes the L1 when it is taken, and its answer is sent later
  function automatic core_release_t take_recall(core_recall_t recall);
    core_release_t rel;
    int line;
    line = index_of(recall.line);
    rel = '0;
    rel.line = recall.line;
    rel.kind = ReleaseAck;
    if (l1_state[line] == LineM && l1_dirty[line]) begin
      rel.kind = ReleaseData;
      rel.dirty = 1'b1;
      rel.data = latest[line];
      l1_dirty[line] = 1'b0;
    end
    unique case (recall.kind)
      RecallInvalidate: l1_state[line] = LineI;
      RecallShare: if (l1_state[line] != LineI) l1_state[line] = LineS;
      default: ;
    endcase
    return rel;
  endfunction

  // Recall answers and voluntary L1 evictions
  task automatic drive_release();
    core_release_t rel;
    int line;
    rel = '0;
    if (rcl_queue.size() != 0 && rcl_wait == 0) begin
      rel = rcl_queue.pop_front();
      rcl_wait = $urandom_range(6);
      core_req.rel_valid <= 1'b1;
      core_req.rel <= rel;
    end else if ($urandom_range(99) < 3) begin
      line = $urandom_range(Lines - 1);
      if (l1_state[line] == LineI || write_out[line] || reads_out[line] != 0) return;
      rel.line = line_addr_t'(line);
      rel.kind = ReleaseEvict;
      if (l1_state[line] == LineM && l1_dirty[line]) begin
        rel.kind  = ReleaseWriteBack;
        rel.dirty = 1'b1;
        rel.data  = latest[line];
      end
      l1_state[line] = LineI;
      l1_dirty[line] = 1'b0;
      drop_pending[line] = 1'b1;
      core_req.rel_valid <= 1'b1;
      core_req.rel <= rel;
    end else if (rcl_queue.size() != 0) begin
      rcl_wait--;
    end
  endtask

  // Engine stand-in: merge or allocate, then fill after a delay
  function automatic int find_mshr(line_addr_t line);
    for (int m = 0; m < Mshrs; m++) if (mshrs[m].valid && mshrs[m].line == line) return m;
    return -1;
  endfunction

  function automatic int find_open_mshr(line_addr_t line);
    for (int m = 0; m < Mshrs; m++)
    if (mshrs[m].valid && !mshrs[m].sent && mshrs[m].line == line) return m;
    return -1;
  endfunction

  function automatic int free_mshr();
    for (int m = 0; m < Mshrs; m++) if (!mshrs[m].valid) return m;
    return -1;
  endfunction

  int fill_mshr;
  bit probe_driven;


  task automatic engine_step();
    int m;
    if (hs_miss) begin
      // miss_ready is registered here, so a miss taken in the cycle its line's
      // fill was taken gets an MSHR of its own, as the request engine would give it
      m = find_open_mshr(hs_miss_data.line);
      if (m < 0) m = free_mshr();
      if (m < 0) fail("engine stand-in has no MSHR for a miss it took");
      id_mshr[hs_miss_data.id] = m;
      m = find_open_mshr(hs_miss_data.line);
      if (m < 0) begin
        m = free_mshr();
        mshrs[m] = '{
            valid: 1'b1,
            line: hs_miss_data.line,
            msg: hs_miss_data.msg,
            timer: $urandom_range(40, 4),
            sent: 1'b0,
            copy_lost: 1'b0,
            stale: 1'b0
        };
        // The request engine converts an Upgrade allocated in the cycle its copy is lost
        if (hs_probe_seen && !hs_probe_seen_data.nacked && hs_probe_seen_data.line == hs_miss_data.line &&
            is_invalidating(
                hs_probe_seen_data.msg
            ) && hs_miss_data.msg == MsgUpgrade)
          mshrs[m].copy_lost = 1'b1;
      end
    end
    if (hs_fill) begin
      for (int line = 0; line < Lines; line++) begin
        if (owed[line] && fill_owed[fill_mshr][line] == int'(owed_mark[line]))
          fail($sformatf(
               "fill of line %0d taken while the recall of line %0d, owed before it, is unanswered",
               mshrs[fill_mshr].line,
               line
               ));
      end
      if (mshr_error[fill_mshr]) begin
        for (int id = 0; id < Ids; id++) begin
          if (id_busy[id] && id_mshr[id] == fill_mshr) id_error_must[id] = 1'b1;
        end
        mshr_error[fill_mshr] = 1'b0;
      end
      fill_seen[fill_mshr]  = 1'b0;
      mshrs[fill_mshr].sent = 1'b1;
      fill_valid <= 1'b0;
      fill_mshr = -1;
    end
    if (hs_done) begin
      if (!mshrs[hs_done_data.mshr].valid || !mshrs[hs_done_data.mshr].sent)
        fail($sformatf("fill done for MSHR %0d that has no fill", hs_done_data.mshr));
      // Every read that the fill answers has reached the core
      for (int id = 0; id < Ids; id++) begin
        if (id_busy[id] && id_mshr[id] == int'(hs_done_data.mshr) && id_req[id].op == CoreReadShared &&
            id_req[id].addr[AddrWidth-1:LineOffsetWidth] == mshrs[hs_done_data.mshr].line &&
            mshrs[hs_done_data.mshr].msg inside {MsgReadShared, MsgReadUnique})
          fail($sformatf(
               "fill done for MSHR %0d of line %0d while read id %0d still waits for its response",
               hs_done_data.mshr,
               mshrs[hs_done_data.mshr].line,
               id
               ));
      end
      mshrs[hs_done_data.mshr].valid = 1'b0;
    end
    for (int i = 0; i < Mshrs; i++) if (mshrs[i].valid && mshrs[i].timer != 0) mshrs[i].timer--;
    if (fill_mshr < 0) begin
      for (int i = 0; i < Mshrs; i++) begin
        if (fill_mshr < 0 && mshrs[i].valid && !mshrs[i].sent && mshrs[i].timer == 0) begin
          fill_t value;
          int line;
          line = index_of(mshrs[i].line);
          value = '0;
          value.mshr = mshr_index_t'(i);
          value.line = mshrs[i].line;
          value.data = latest[line];
          unique case (mshrs[i].msg)
            MsgReadShared:
            value.state = mshrs[i].stale ? LineI : ($urandom_range(1) ? LineE : LineS);
            MsgReadUnique: value.state = LineM;
            MsgUpgrade: begin
              value.state = LineM;
              value.grant = !mshrs[i].copy_lost;
            end
            default: begin
              value.state = LineI;
              value.grant = 1'b1;
            end
          endcase
          // A read error of the home, on a request that no atomic or
          // maintenance waits for, since those never share an MSHR with it
          if (mshrs[i].msg inside {MsgReadShared, MsgReadUnique} && error_rate != 0 &&
              $urandom_range(
                  99
              ) < error_rate) begin
            logic plain;
            plain = 1'b1;
            for (int id = 0; id < Ids; id++) begin
              if (id_busy[id] && id_req[id].addr[AddrWidth-1:LineOffsetWidth] == mshrs[i].line &&
                  !(id_req[id].op inside {CoreReadShared, CoreReadUnique, CoreUpgrade}))
                plain = 1'b0;
            end
            if (plain) begin
              value.error   = 1'b1;
              value.state   = LineI;
              value.grant   = 1'b0;
              mshr_error[i] = 1'b1;
              for (int id = 0; id < Ids; id++) begin
                if (id_busy[id] && id_req[id].addr[AddrWidth-1:LineOffsetWidth] == mshrs[i].line)
                  id_error_ok[id] = 1'b1;
              end
            end
          end
          fill_mshr = i;
          fill_valid <= 1'b1;
          fill <= value;
          if (!fill_seen[i]) begin
            fill_seen[i] = 1'b1;
            for (int line2 = 0; line2 < Lines; line2++)
            fill_owed[i][line2] = owed[line2] ? int'(owed_mark[line2]) : -1;
          end
        end
      end
    end
    // Like the request engine, no merge into an MSHR whose fill was taken
    // or that holds a stale Read-Only fill
    miss_ready <= $urandom_range(
        99
    ) < 80 && (miss_valid && !hs_miss && find_mshr(
        miss.line
    ) >= 0 ? !mshrs[find_mshr(
        miss.line
    )].sent && !mshrs[find_mshr(
        miss.line
    )].stale : free_mshr() >= 0);
  endtask


  // Snoop stand-in: legal commands for lines the directory copy holds
  task automatic snoop_step();
    int line;
    snoop_cmd_t value;
    if (hs_snoop_cmd) snoop_cmd_valid <= 1'b0;
    if (hs_dir) begin
      dir_update_t dir;
      dir  = hs_dir_data;
      line = index_of(dir.line);
      // The node has the line back, which an LR taken from it needs before
      // it is performed
      if (lrsc_busy && id_req[lrsc_id].op == CoreLoadReserved && line == lrsc_line() &&
          dir.op != DirEvict && dir.state inside {LineE, LineM})
        lrsc_taken = 1'b0;
      // An E line evicted with a notice holds no store of the SC in flight
      if (sc_in_flight(line) && dir.op == DirEvict && dir.state == LineE) sc_store_missed = 1'b1;
      if (dir.op == DirEvict || dir.state inside {LineS, LineI}) begin
        line_taken(line);
        // A write-back may wait in the send queue while the line is fetched
        // and stored to again, so it carries the value of its eviction
        evicted_value[line] = latest[line];
        evicted_alternative[line] = amo_pending[line] ? amo_pending_value[line] : latest[line];
      end
      unique case (dir.op)
        DirFill: begin
          if (dual_state[line] != LineI) fail($sformatf("install of line %0d held already", line));
          dual_state[line] = dir.state;
          dual_way[line]   = dir.way;
        end
        DirEvict: begin
          if (dual_state[line] != dir.state)
            fail($sformatf(
                 "eviction of line %0d in state %0d, directory has %0d",
                 line,
                 dir.state,
                 dual_state[line]
                 ));
          dual_state[line] = LineI;
        end
        default: begin
          if (dual_state[line] == LineI) fail($sformatf("state change of absent line %0d", line));
          dual_state[line] = dir.state;
        end
      endcase
    end
    // A locked owner decision commits after its lock
    if (lock_active) begin
      if (lock_left != 0) begin
        lock_left--;
        return;
      end
      lock_active = 1'b0;
      snoop_lock <= '0;
      issue_snoop(lock_cmd);
      return;
    end
    if (snoop_cmd_valid && !hs_snoop_cmd) return;
    // At most two commits a frame
    while (snoop_times.size() != 0 && snoop_times[0] + 3 <= cycle) void'(snoop_times.pop_front());
    if (snoop_times.size() >= 2) return;
    if ($urandom_range(99) >= snoop_rate) return;
    line = $urandom_range(Lines - 1);
    if (dual_state[line] == LineI) return;
    if (dual_state[line] != LineS && snoop_waiting) return;
    begin
      int m;
      m = find_mshr(line_addr_t'(line));
      // An Upgrade whose grant is offered or taken owns the line and nacks
      if (m >= 0 && !(mshrs[m].msg == MsgUpgrade && !mshrs[m].sent && fill_mshr != m)) return;
      if (m >= 0 && dual_state[line] != LineS) return;
      if (m >= 0) mshrs[m].copy_lost = 1'b1;
    end
    value = '0;
    value.line = line_addr_t'(line);
    value.way = dual_way[line];
    if (dual_state[line] == LineS) begin
      value.action = SnoopInvalidate;
    end else begin
      // Owned lines are never dropped without their data here, because a WriteFull
      // would need the write's new value in the reference
      unique case ($urandom_range(
          2
      ))
        0: value.action = SnoopShare;
        1: value.action = SnoopGiveUp;
        default: value.action = SnoopFetch;
      endcase
      value.need_data = 1'b1;
      snoop_waiting   = 1'b1;
      if (lock_cycles != 0) begin
        if (value.action != SnoopFetch) line_taken(line);
        lock_active = 1'b1;
        lock_line = line;
        lock_left = $urandom_range(lock_cycles);
        lock_start = cycle;
        lock_cmd = value;
        snoop_lock[line_parity(value.line)] <= '{valid: 1'b1, line: value.line};
        snoop_times.push_back(cycle);
        return;
      end
    end
    snoop_times.push_back(cycle);
    issue_snoop(value);
  endtask

  task automatic issue_snoop(snoop_cmd_t value);
    int line;
    line = index_of(value.line);
    if (value.action != SnoopFetch) line_taken(line);
    if (value.need_data) snoop_old_state = dual_state[line];
    unique case (value.action)
      SnoopShare: dual_state[line] = LineS;
      SnoopFetch: ;
      default: dual_state[line] = LineI;
    endcase
    // The L1's copy is owed a recall that every later fill must wait for
    if ((value.action inside {SnoopInvalidate, SnoopGiveUp} && l1_state[line] != LineI) ||
        (value.action inside {SnoopShare, SnoopFetch} && l1_state[line] == LineM)) begin
      owed[line] = 1'b1;
      owed_mark[line]++;
    end
    // Every invalidating probe is announced at its commit, before the command
    if (value.action inside {SnoopInvalidate, SnoopGiveUp}) begin
      probe_seen_valid <= 1'b1;
      probe_seen <= '{
          line: value.line,
          msg: MsgReadUnique,
          source: stop_id_t'(5),
          nacked: 1'b0
      };
      probe_driven = 1'b1;
    end
    snoop_during_sc = sc_in_flight(line) && value.action != SnoopFetch;
    if (value.need_data) begin
      snoop_expect_data = 1'b1;
      snoop_data_cmd = value;
      snoop_issue_data = latest[line];
    end
    snoops++;
    snoop_cmd_valid <= 1'b1;
    snoop_cmd <= value;
  endtask

  task automatic check_snoop_data();
    int line;
    snoop_data_t snoop_data;
    snoop_data = hs_snoop_payload;
    line = index_of(snoop_data.line);
    if (!snoop_waiting) fail("snoop data nobody asked for");
    if (snoop_data.line != snoop_data_cmd.line) fail("snoop data for another line");
    // A store ordered after the command may reach the core before the data leaves
    if (snoop_data.data != latest[line] && snoop_data.data != snoop_issue_data &&
        !(amo_pending[line] && snoop_data.data == amo_pending_value[line]))
      fail($sformatf("snoop data of line %0d stale", line));
    if (snoop_old_state == LineE && snoop_data.dirty) fail("clean E line replied dirty");
    if (snoop_data.data != memory[line] && !snoop_data.dirty)
      fail($sformatf(
           "modified line %0d replied clean (directory had %0d, action %0d, L1 %0d)",
           line,
           snoop_old_state,
           snoop_data_cmd.action,
           l1_state[line]
           ));
    // The SC's store is in the data of a take exactly when it came first
    if (sc_in_flight(line) && amo_pending_value[line] != latest[line]) begin
      if (snoop_data.data == amo_pending_value[line]) sc_store_seen = 1'b1;
      else if (snoop_during_sc) sc_store_missed = 1'b1;
    end
    if (snoop_data_cmd.action != SnoopFetch) begin
      memory[line] = (amo_pending[line] && snoop_data.data == amo_pending_value[line]) ?
          amo_pending_value[line] : latest[line];
    end
    snoop_waiting = 1'b0;
    last_progress = cycle;
  endtask

  task automatic check_send();
    int line;
    block_send_t send;
    line_data_t send_data;
    send = hs_send_hdr;
    send_data = hs_send_data;
    line = index_of(send.hdr.line);
    if (send.hdr.msg == MsgWriteBack) begin
      writebacks++;
      if (sc_in_flight(
              line
          ) && amo_pending_value[line] != latest[line] && send_data == amo_pending_value[line])
        sc_store_seen = 1'b1;
      if ((amo_pending[line] && send_data == amo_pending_value[line]) ||
          send_data == evicted_value[line] || send_data == evicted_alternative[line]) begin
        memory[line] = send_data;
      end else begin
        if (send_data != latest[line]) fail($sformatf("write-back of line %0d stale", line));
        memory[line] = latest[line];
      end
    end else if (send.hdr.msg == MsgEvictNotice) begin
      notices++;
      if (latest[line] != memory[line]) fail($sformatf("notice for modified line %0d", line));
    end else begin
      fail("unexpected block message");
    end
    if (send.hdr.dest != home_stop_id(line_home(Cfg, send.hdr.line)))
      fail("block to the wrong home");
  endtask

  // Stale marks for read misses in flight
  task automatic probe_step();
    if (probe_driven) return;
    if (stale_rate != 0 && $urandom_range(99) < stale_rate / 4) begin
      for (int m = 0; m < Mshrs; m++) begin
        if (mshrs[m].valid && mshrs[m].msg == MsgReadShared && $urandom_range(3) == 0) begin
          probe_seen_valid <= 1'b1;
          probe_seen <= '{
              line: mshrs[m].line,
              msg: MsgReadUnique,
              source: stop_id_t'(5),
              nacked: 1'b0
          };
          if (!mshrs[m].sent) mshrs[m].stale = 1'b1;
          if (miss_valid && miss.line == mshrs[m].line) miss_ready <= 1'b0;
          break;
        end
      end
    end
  endtask

  // Counter events of the atomics
  always @(posedge clk) begin
    if (rst_n) begin
      amo_done_events += int'(amo_done);
      sc_success_events += int'(sc_success);
      sc_failure_events += int'(sc_failure);
    end
  end

  int unsigned reset_points[$];

  // Handshakes sampled before each rising edge
  logic hs_req, hs_rel, hs_rsp, hs_rcl, hs_snoop_data, hs_send, hs_miss, hs_fill, hs_done, hs_dir;
  logic hs_snoop_cmd, hs_idle, hs_req_stall, hs_rel_stall, hs_probe_seen;
  probe_seen_t hs_probe_seen_data;
  core_response_t hs_rsp_data;
  core_recall_t hs_rcl_data;
  core_release_t hs_rel_data;
  snoop_data_t hs_snoop_payload;
  block_send_t hs_send_hdr;
  line_data_t hs_send_data;
  miss_req_t hs_miss_data;
  fill_done_t hs_done_data;
  dir_update_t hs_dir_data;

  task automatic sample ();
    hs_req = core_req.req_valid && core_rsp.req_ready;
    hs_req_stall = core_req.req_valid && !core_rsp.req_ready;
    hs_rel = core_req.rel_valid && core_rsp.rel_ready;
    hs_rel_stall = core_req.rel_valid && !core_rsp.rel_ready;
    hs_rel_data = core_req.rel;
    hs_rsp = core_rsp.rsp_valid && core_req.rsp_ready;
    hs_rsp_data = core_rsp.rsp;
    hs_rcl = core_rsp.rcl_valid && core_req.rcl_ready;
    hs_rcl_data = core_rsp.rcl;
    hs_snoop_data = snoop_data_valid && snoop_data_ready;
    hs_snoop_payload = snoop_data;
    hs_send = send_valid && send_ready;
    hs_send_hdr = send;
    hs_send_data = send_data;
    hs_miss = miss_valid && miss_ready;
    hs_miss_data = miss;
    hs_fill = fill_valid && fill_ready;
    hs_done = fill_done_valid;
    hs_done_data = fill_done;
    hs_dir = dir_valid && dir_ready;
    hs_dir_data = dir;
    hs_snoop_cmd = snoop_cmd_valid && snoop_cmd_ready;
    hs_idle = idle;
    hs_probe_seen = probe_seen_valid;
    hs_probe_seen_data = probe_seen;
  endtask

  initial begin
    void'($value$plusargs("cycles=%d", cycles_limit));
    void'($value$plusargs("requests=%d", requests_target));
    void'($value$plusargs("snoop_rate=%d", snoop_rate));
    void'($value$plusargs("send_stall=%d", send_stall));
    void'($value$plusargs("stale_rate=%d", stale_rate));
    void'($value$plusargs("error_rate=%d", error_rate));
    void'($value$plusargs("resets=%d", resets));
    void'($value$plusargs("rcl_stall=%d", rcl_stall));
    void'($value$plusargs("lock_cycles=%d", lock_cycles));
    void'($value$plusargs("min_cycles=%d", min_cycles));
    void'($value$plusargs("amo_rate=%d", amo_rate));
    amo_cover_check = $test$plusargs("amo_cover");
    flush_end = $test$plusargs("flush_end");
    flushing = 1'b0;
    trace = $test$plusargs("trace_cycles");
    void'($value$plusargs("trace_line=%d", trace_line));
    for (int line = 0; line < Lines; line++) begin
      latest[line] = random_line();
    end
    for (int r = 0; r < resets; r++)
    reset_points.push_back($urandom_range(requests_target - 100, 100));
    errors = 0;
    lr_taken_count = 0;
    lr_regained_count = 0;
    stall_responses = 0;
    responses = 0;
    issued = 0;
    cycle = 0;
    last_progress = 0;
    fill_mshr = -1;
    reset_models();
    drive_idle();
    rst_n = 1'b0;
    repeat (3) @(posedge clk);
    #1 rst_n = 1'b1;

    forever begin
      @(negedge clk);
      sample ();
      if (trace) begin
        $display("%0d a %b/%0d c %b/%0d line %h fill %b/%b dir %b/%b rsp %b rcl %b rel %b", cycle,
                 dut.a_valid, dut.a_op, dut.c_valid_q, dut.c_op_q, dut.c_line_q, fill_valid,
                 fill_ready, dir_valid, dir_ready, core_rsp.rsp_valid, core_rsp.rcl_valid,
                 core_req.rel_valid);
        $display("      counts %0d/%0d epoch %b wait %b/%b quiet %0d clear %b",
                 dut.u_recall.u_barrier.count_q[0], dut.u_recall.u_barrier.count_q[1],
                 dut.u_recall.u_barrier.epoch_q, dut.u_recall.u_barrier.fill_wait_q,
                 dut.u_recall.u_barrier.wait_epoch_q, dut.u_recall.u_barrier.quiet_q,
                 dut.u_recall.fill_clear_o);
        if (dut.u_recall.count_up || dut.u_recall.count_down)
          $display(
              "      count up %b down %b/%b cur %b line %0d mark %b unmark %b answer %b cancel %b park %b join %b again %b",
              dut.u_recall.count_up,
              dut.u_recall.count_down,
              dut.u_recall.down_epoch,
              dut.u_recall.u_barrier.epoch_q,
              dut.c_line_q,
              dut.mark_valid,
              dut.unmark_valid,
              dut.answer_valid,
              dut.recall_cancel,
              dut.reply_park,
              dut.u_recall.join_entry,
              dut.u_recall.again
          );
        if (dut.c_valid_q) begin
          string ways;
          ways = "";
          for (int w = 0; w < 8; w++)
          ways = {
            ways,
            $sformatf(
                " %0d:%0d%s",
                {
                  dut.result_tags[w], dut.c_line_q[1:0]
                },
                dut.result_states[w],
                dut.result_l1[w] ? "*" : ""
            )
          };
          $display("      ways%s victim %0d write %b %0d way %0d state %0d dir %b %0d/%0d", ways,
                   dut.u_decide.victim_way, dut.tag_write, dut.tag_write_line, dut.tag_write_way,
                   dut.tag_write_state, dut.dir_update_valid_o, dut.dir_update_o.op,
                   dut.dir_update_o.line);
        end
        $display("      recalls %b sent %b lines %p slots %b", dut.u_recall.valid_q,
                 dut.u_recall.sent_q, dut.u_recall.line_q, dut.u_recall.slot_valid_q);
      end
      @(posedge clk);
      cycle++;

      // Reset in mid-traffic, then a request in the first cycle after it
      if (reset_points.size() != 0 && issued >= reset_points[0]) begin
        void'(reset_points.pop_front());
        #1 rst_n = 1'b0;
        reset_models();
        drive_idle();
        fill_mshr = -1;
        @(posedge clk);
        @(posedge clk);
        #1 rst_n = 1'b1;
        new_request();
        last_progress = cycle;
        continue;
      end

      // Handshakes of the cycle that just ended
      if (hs_req) core_req.req_valid <= 1'b0;
      if (hs_rel) core_req.rel_valid <= 1'b0;
      if (hs_rsp && trace_line >= 0 && id_req[hs_rsp_data.id].addr[AddrWidth-1:6] == trace_line)
        $display(
            "%0d rsp id %0d op %0d kind %0d state %0d",
            cycle,
            hs_rsp_data.id,
            id_req[hs_rsp_data.id].op,
            hs_rsp_data.kind,
            hs_rsp_data.state
        );
      if (trace_line >= 0 && dut.c_valid_q && dut.c_line_q == trace_line)
        $display(
            "%0d c op %0d id %0d answer %b outcome %0d msg %0d fill %b/%0d mark %b/%b take %b",
            cycle,
            dut.c_op_q,
            dut.c_id_q,
            dut.c_answer_q,
            dut.outcome,
            dut.outcome_msg,
            fill_valid,
            fill.mshr,
            dut.fill_mark_valid,
            dut.fill_mark_answer,
            fill_ready
        );
      if (trace_line >= 0 && hs_miss && hs_miss_data.line == trace_line)
        $display("%0d miss id %0d msg %0d", cycle, hs_miss_data.id, hs_miss_data.msg);
      if (hs_dir && hs_dir_data.line == trace_line)
        $display("%0d dir op %0d state %0d", cycle, hs_dir_data.op, hs_dir_data.state);
      if (hs_snoop_cmd && snoop_cmd.line == trace_line)
        $display("%0d snoop action %0d", cycle, snoop_cmd.action);
      if (hs_rcl && hs_rcl_data.line == trace_line)
        $display("%0d recall kind %0d", cycle, hs_rcl_data.kind);
      if (hs_rel && hs_rel_data.line == trace_line)
        $display("%0d release kind %0d", cycle, hs_rel_data.kind);
      // A fill of M or a grant waiting at the port makes the snoop unit nack its line
      if (core_rsp.rsp_valid && core_rsp.rsp.state == LineM &&
          core_rsp.rsp.kind inside {RspFill, RspGrant}) begin
        line_addr_t owed_line;
        bit shown;
        owed_line = id_req[core_rsp.rsp.id].addr[AddrWidth-1:LineOffsetWidth];
        shown = 1'b0;
        foreach (owed_lines[entry]) begin
          if (owed_lines[entry].valid && owed_lines[entry].line == owed_line) shown = 1'b1;
        end
        if (!shown)
          fail($sformatf("response of M for line %h waits at the port but is not owed", owed_line));
        owed_checks++;
      end
      if (hs_rsp) take_response(hs_rsp_data);
      if (core_rsp.rcl_valid && !rcl_was_valid) rcl_offered_at = cycle;
      rcl_was_valid = core_rsp.rcl_valid && !hs_rcl;
      if (hs_rcl) begin
        if (rcl_open[index_of(hs_rcl_data.line)])
          fail($sformatf("second recall of line %0d before the first was answered", hs_rcl_data.line
               ));
        // An L1 eviction may cross a recall that is already offered
        if (l1_state[index_of(
                hs_rcl_data.line
            )] == LineI && !drop_pending[index_of(
                hs_rcl_data.line
            )] && dropped_at[index_of(
                hs_rcl_data.line
            )] + 8 < rcl_offered_at)
          fail(
              $sformatf(
              "recall %0d of line %0d that the L1 does not hold", hs_rcl_data.kind, hs_rcl_data.line
              ));
        rcl_open[index_of(hs_rcl_data.line)] = 1'b1;
        if (rcl_queue.size() == 0) rcl_wait = $urandom_range(6);
        rcl_queue.push_back(take_recall(hs_rcl_data));
        recalls++;
        last_progress = cycle;
      end
      if (hs_rel && hs_rel_data.kind inside {ReleaseEvict, ReleaseWriteBack}) begin
        drop_pending[index_of(hs_rel_data.line)] = 1'b0;
        dropped_at[index_of(hs_rel_data.line)] = cycle;
        owed[index_of(hs_rel_data.line)] = 1'b0;
      end
      if (hs_rel && hs_rel_data.kind inside {ReleaseAck, ReleaseData}) begin
        rcl_open[index_of(hs_rel_data.line)] = 1'b0;
        owed[index_of(hs_rel_data.line)] = 1'b0;
      end
      if (hs_snoop_data) check_snoop_data();
      if (hs_send) check_send();
      probe_driven = 1'b0;
      probe_seen_valid <= 1'b0;
      engine_step();
      snoop_step();
      probe_step();
      // Stale marks change with the clock like every other input
      for (int m = 0; m < Mshrs; m++) mshr_stale[m] <= mshrs[m].valid && mshrs[m].stale;

      if (!hs_req_stall && issued < requests_target && $urandom_range(99) < 60) begin
        core_req.req_valid <= 1'b0;
        new_request();
      end
      if (!hs_rel_stall) begin
        core_req.rel_valid <= 1'b0;
        drive_release();
      end
      core_req.rsp_ready <= $urandom_range(99) < 70;
      // Recall channel held shut for a while now and then
      if (rcl_hold_left != 0) begin
        rcl_hold_left--;
      end else if (rcl_stall != 0 && $urandom_range(999) == 0) begin
        rcl_hold_left = rcl_stall;
      end
      core_req.rcl_ready <= rcl_hold_left == 0 && $urandom_range(99) < 70;
      snoop_data_ready <= $urandom_range(99) < 80;
      send_ready <= $urandom_range(99) >= send_stall;
      dir_ready <= 1'b1;

      if (issued >= requests_target && responses + 0 == issued_done() && !snoop_waiting &&
          !lock_active && !(snoop_cmd_valid && !hs_snoop_cmd) && fill_mshr < 0) begin
        // With +flush_end the node is drained and flushed, with probes still coming
        if (!flush_end && hs_idle) break;
        if (flush_end && !flushing) begin
          flushing = 1'b1;
          power.drain <= 1'b1;
          power.flush <= 1'b1;
          last_progress = cycle;
        end
        if (flushing && flushed && hs_idle && rcl_queue.size() == 0 && !core_req.rel_valid) break;
      end
      if (cycle > cycles_limit || cycle - last_progress > 3000) begin
        $display("fill %b answering %b sleep %b miss_valid %b recalls queued %0d", fill_valid,
                 dut.fill_answering_q, dut.fill_sleep_q, miss_valid, rcl_queue.size());
        for (int m = 0; m < Mshrs; m++)
        $display(
            "mshr %0d v %b line %0d msg %0d sent %b",
            m,
            mshrs[m].valid,
            mshrs[m].line,
            mshrs[m].msg,
            mshrs[m].sent
        );
        for (int id = 0; id < Ids; id++)
        if (id_busy[id])
          $display(
              "id %0d op %0d line %0d phase %0d",
              id,
              id_req[id].op,
              id_req[id].addr[AddrWidth-1:6],
              dut.u_table.phase_q[id]
          );
        $fatal(1, "watchdog: cycle %0d, %0d of %0d requests answered", cycle, responses, issued);
      end
    end

    if (cycle < min_cycles) fail($sformatf("ran %0d cycles, fewer than %0d", cycle, min_cycles));
    // After the flush no line is left in the L2 or the L1, and memory holds every value
    if (flush_end) begin
      for (int line = 0; line < Lines; line++) begin
        if (dual_state[line] != LineI)
          fail($sformatf("line %0d left in state %0d by the flush", line, dual_state[line]));
        if (l1_state[line] != LineI) fail($sformatf("line %0d left in the L1 by the flush", line));
        if (memory[line] != latest[line])
          fail($sformatf("line %0d not written back by the flush", line));
      end
    end
    // Atomics: counter events match the responses, and the coverage asked for was reached
    if (resets == 0 && (amo_done_events != amo_count || sc_success_events != sc_ok_count ||
                        sc_failure_events != sc_fail_count))
      fail($sformatf(
           "atomics events %0d/%0d/%0d for %0d AMOs, %0d SC successes, %0d SC failures",
           amo_done_events,
           sc_success_events,
           sc_failure_events,
           amo_count,
           sc_ok_count,
           sc_fail_count
           ));
    if (amo_cover_check) begin
      for (int size = 0; size < 2; size++)
      for (int op = 0; op < 9; op++)
      for (int category = 0; category < 3; category++)
      if (amo_cover[size][op][category] == 0)
        fail($sformatf(
             "no AMO %0d.%s to a %s line",
             amo_of(
                 op
             ),
             size ? "D" : "W",
             category == 0 ? "missing" : category == 1 ? "shared" : "owned"
             ));
      if (lr_count == 0 || sc_ok_count == 0 || sc_fail_taken_count == 0 || bad_count == 0 ||
          other_under_amo == 0)
        fail($sformatf(
             "atomics coverage: %0d LR, %0d SC successes, %0d SC failures after a take, %0d bad addresses, %0d other responses under atomics",
             lr_count,
             sc_ok_count,
             sc_fail_taken_count,
             bad_count,
             other_under_amo
             ));
    end
    $display(
        "atomics: %0d AMOs, %0d LR, %0d SC ok, %0d SC failed (%0d after a take), %0d bad, %0d other responses under atomics",
        amo_count, lr_count, sc_ok_count, sc_fail_count, sc_fail_taken_count, bad_count,
        other_under_amo);
    $display("LRs whose line was taken in flight: %0d left no reservation, %0d got the line back",
             lr_taken_count, lr_regained_count);
    if (rcl_stall != 0 && stall_responses == 0)
      fail("no response reached the core while the recall channel was held shut");
    if (responses == 0 || writebacks + notices == 0 || snoops == 0)
      fail($sformatf(
           "traffic too thin: %0d responses %0d write-backs %0d notices %0d snoops",
           responses,
           writebacks,
           notices,
           snoops
           ));
    $display(
        "cycles %0d responses %0d snoops %0d recalls %0d write-backs %0d notices %0d stale fills %0d",
        cycle, responses, snoops, recalls, writebacks, notices, stale_fills);
    $display("responses while the recall channel was shut %0d", stall_responses);
    $display("fills of M and grants checked against the owed lines %0d", owed_checks);
    if (error_rate != 0) begin
      $display("requests answered by an error fill %0d", error_answers);
      if (error_answers == 0) fail("no request was answered by an error fill");
    end
    if (errors == 0) begin
      $display("TEST PASSED");
      $finish;
    end else begin
      $fatal(1, "%0d checks failed", errors);
    end
  end

  function automatic int unsigned issued_done();
    int unsigned busy;
    busy = 0;
    for (int id = 0; id < Ids; id++) if (id_busy[id]) busy++;
    return (busy == 0) ? responses : responses + 1;
  endfunction

endmodule
