// Core and L1 model driving one node's core port
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_core_model_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;

  typedef enum int {
    OpLoad,
    OpStore,
    OpAmo,
    OpLoadReserved,
    OpStoreConditional,
    OpClean,
    OpFlush,
    OpEvict,
    OpPause,
    OpSwap
  } core_op_kind_e;

  // Random numbers of one core's stimulus or port timing. The generator is
  // our own (SplitMix64), so that its sequence depends on its seed alone and
  // not on the objects that other code makes in the same thread.
  class lnc_random;
    logic [63:0] state;

    function new(logic [63:0] seed = 64'h1);
      state = seed;
    endfunction

    static function logic [63:0] mix(logic [63:0] value);
      logic [63:0] z;
      z = value;
      z = (z ^ (z >> 30)) * 64'hbf58_476d_1ce4_e5b9;
      z = (z ^ (z >> 27)) * 64'h94d0_49bb_1331_11eb;
      return z ^ (z >> 31);
    endfunction

    // Seed of one stream: the test's seed, a core and a purpose
    static function logic [63:0] derive(logic [63:0] test_seed, int unsigned core,
                                        int unsigned purpose);
      return mix(mix(test_seed ^ 64'h9e37_79b9_7f4a_7c15) + 64'(core) * 64'h1_0001 + 64'(purpose));
    endfunction

    function logic [63:0] next64();
      state = state + 64'h9e37_79b9_7f4a_7c15;
      return mix(state);
    endfunction

    function logic [31:0] next32();
      logic [63:0] value;
      value = next64();
      return value[63:32];
    endfunction

    function int unsigned below(int unsigned limit);
      if (limit <= 1) return 0;
      return int'(next32() % limit);
    endfunction

    function int unsigned pick(int unsigned low, int unsigned high);
      if (high <= low) return low;
      return low + below(high - low + 1);
    endfunction

    function bit chance(int unsigned percent);
      return below(100) < percent;
    endfunction
  endclass

  // One access of the core's pending_ops
  class lnc_core_op;
    core_op_kind_e kind;
    addr_t addr;
    int unsigned size;
    logic [63:0] data;
    amo_op_e amo;
    int unsigned pause;

    // A request kind the test asks for, sent as soon as the L1 state allows
    bit force_request;
    core_op_e request;

    // A request id the test asks for, waited for until it is free (-1: any)
    int want_id;

    // Results
    bit done;
    bit error;
    bit hit;
    bit sc_fail;
    bit lost;
    logic [63:0] result;
    line_state_e fill_state;
    core_op_e sent;
    core_rsp_kind_e answer;
    longint accepted;
    longint first_data;
    longint finished;

    function new(core_op_kind_e kind = OpLoad, addr_t addr = '0, int unsigned size = 8,
                 logic [63:0] data = '0);
      this.kind = kind;
      this.addr = addr;
      this.size = size;
      this.data = data;
      amo = AmoAdd;
      pause = 0;
      force_request = 1'b0;
      request = CoreReadShared;
      want_id = -1;
      done = 1'b0;
      error = 1'b0;
      hit = 1'b0;
      sc_fail = 1'b0;
      lost = 1'b0;
      result = '0;
      fill_state = LineI;
      sent = CoreReadShared;
      answer = RspDone;
      accepted = -1;
      first_data = -1;
      finished = -1;
    endfunction

    function string describe();
      return $sformatf("%s 0x%010h size %0d", kind.name(), addr, size);
    endfunction
  endclass

  class lnc_l1_line;
    line_state_e state;
    line_data_t  data;
  endclass

  class lnc_core_request;
    core_request_t request;
    lnc_core_op op;
    line_addr_t line;
    bit presented;
  endclass

  class lnc_core_release;
    core_release_t release_item;
    longint ready_cycle;
    line_addr_t line;
  endclass

  class lnc_core_model;
    // Cycles within which a give-up counts as next to a request or response
    localparam longint NearCycles = 4;

    virtual lnc_core_if vif;
    int node;
    cfg_t cfg;
    lnc_ref_model ref_model;
    longint cycle;

    // Settings
    int unsigned l1_lines;
    int unsigned max_outstanding;
    int unsigned lookahead;
    int unsigned answer_delay_min;
    int unsigned answer_delay_max;
    lnc_backpressure rsp_ready;
    lnc_backpressure rcl_ready;
    // When nonzero, every response is taken exactly this many cycles after
    // its request was accepted, or at its first valid cycle if later
    int unsigned response_delay;
    int unsigned same_line_limit;
    // Chance per cycle that the L1 gives up a copy of a line it has no
    // request of open
    int unsigned give_up_percent;

    // Own generators: one for the operations a test draws for this core,
    // one for the port's ready and answer timing
    lnc_random stimulus;
    lnc_random timing;
    // Made only once a test turns give-ups on, because every object made
    // in the thread moves the simulator's own random sequence, which the
    // memory and DMA models draw from
    lnc_random give_up_draw;
    logic [63:0] give_up_seed;

    // L1 contents and requests in flight
    lnc_l1_line l1[line_addr_t];
    int unsigned busy[line_addr_t];
    longint recall_taken[line_addr_t];
    longint invalidated_at[line_addr_t];
    int unsigned releasing[line_addr_t];
    lnc_core_request outstanding[int];
    int free_ids[$];
    lnc_core_request request_queue[$];
    lnc_core_release release_queue[$];
    lnc_core_op pending_ops[$];
    int unsigned pause_left;
    // Last response and give-up of each line, and the last response of all
    longint answered_at[line_addr_t];
    longint last_response;
    longint given_up_at[line_addr_t];

    // Statistics
    int unsigned ops_done;
    int unsigned hits;
    int unsigned misses;
    int unsigned recalls;
    int unsigned write_backs;
    int unsigned error_responses;
    int unsigned peak_outstanding;
    longint busy_cycles_full;
    int unsigned give_ups;
    int unsigned give_up_write_backs;
    int unsigned give_ups_after_response;
    int unsigned give_ups_beside_request;
    int unsigned requests_after_give_up;

    function new(int node, cfg_t cfg, virtual lnc_core_if vif);
      this.node = node;
      this.cfg = cfg;
      this.vif = vif;
      ref_model = null;
      cycle = 0;
      last_response = 0;
      l1_lines = 64;
      max_outstanding = 8;
      lookahead = 8;
      answer_delay_min = 1;
      answer_delay_max = 6;
      rsp_ready = new(100);
      rcl_ready = new(100);
      response_delay = 0;
      same_line_limit = 1;
      give_up_percent = 0;
      stimulus = new(lnc_random::derive(64'h1, node, 0));
      timing = new(lnc_random::derive(64'h1, node, 1));
      give_up_draw = null;
      give_up_seed = lnc_random::derive(64'h1, node, 2);
      pause_left = 0;
      for (int i = 0; i < int'(CoreIds); i++) free_ids.push_back(i);
      ops_done = 0;
      hits = 0;
      misses = 0;
      recalls = 0;
      write_backs = 0;
      error_responses = 0;
      peak_outstanding = 0;
      busy_cycles_full = 0;
      give_ups = 0;
      give_up_write_backs = 0;
      give_ups_after_response = 0;
      give_ups_beside_request = 0;
      requests_after_give_up = 0;
    endfunction

    function void set_backpressure(int unsigned ready_percent);
      rsp_ready = new(ready_percent);
      rcl_ready = new(ready_percent);
    endfunction

    function void seed(logic [63:0] test_seed);
      stimulus = new(lnc_random::derive(test_seed, node, 0));
      timing = new(lnc_random::derive(test_seed, node, 1));
      give_up_seed = lnc_random::derive(test_seed, node, 2);
    endfunction

    // A channel's ready of this cycle, drawn from the core's own timing
    function bit draw_ready(lnc_backpressure channel);
      if (channel.ready_percent >= 100 || channel.stalled >= channel.max_stall || timing.chance(
              channel.ready_percent
          )) begin
        channel.stalled = 0;
        return 1'b1;
      end
      channel.stalled++;
      return 1'b0;
    endfunction

    function void set_answer_delay(int unsigned low, int unsigned high);
      answer_delay_min = (low == 0) ? 1 : low;
      answer_delay_max = (high < answer_delay_min) ? answer_delay_min : high;
    endfunction

    // Ready for the response on the port in the next cycle
    function bit response_due();
      lnc_core_op op;
      if (!vif.rsp.rsp_valid || !outstanding.exists(int'(vif.rsp.rsp.id))) return 1'b0;
      op = outstanding[int'(vif.rsp.rsp.id)].op;
      return op.accepted >= 0 && cycle + 1 - op.accepted >= longint'(response_delay);
    endfunction

    // Operation queue

    function void push(lnc_core_op op);
      pending_ops.push_back(op);
    endfunction

    task run_op(lnc_core_op op);
      push(op);
      while (!op.done) @(posedge vif.clk_i);
    endtask

    function bit idle();
      return pending_ops.size() == 0 && outstanding.size() == 0 && request_queue.size() == 0 &&
             release_queue.size() == 0;
    endfunction

    // Give back every L1 line, writing back the modified ones
    function void drain_l1();
      foreach (l1[line]) begin
        lnc_core_op op;
        op = new(OpEvict, addr_of(line));
        push(op);
      end
    endfunction

    // A cluster reset takes every request in flight and the L1 with it.
    // Operations not yet finished end as lost, so that tests can go on.
    function void restart();
      foreach (outstanding[id]) begin
        outstanding[id].op.lost  = 1'b1;
        outstanding[id].op.error = 1'b1;
        finish(outstanding[id].op);
      end
      foreach (pending_ops[i]) begin
        pending_ops[i].lost  = 1'b1;
        pending_ops[i].error = 1'b1;
        finish(pending_ops[i]);
      end
      outstanding.delete();
      pending_ops.delete();
      request_queue.delete();
      release_queue.delete();
      l1.delete();
      busy.delete();
      releasing.delete();
      recall_taken.delete();
      invalidated_at.delete();
      answered_at.delete();
      given_up_at.delete();
      free_ids.delete();
      for (int i = 0; i < int'(CoreIds); i++) free_ids.push_back(i);
      pause_left = 0;
    endfunction

    function bit holds(line_addr_t line);
      return l1.exists(line) && l1[line].state != LineI;
    endfunction

    function line_data_t copy_of(line_addr_t line);
      return holds(line) ? l1[line].data : '0;
    endfunction

    // L1 changes

    function void queue_release(release_kind_e kind, line_addr_t line, bit dirty, line_data_t data,
                                int unsigned delay);
      lnc_core_release item;
      item = new();
      item.release_item.kind = kind;
      item.release_item.line = line;
      item.release_item.dirty = dirty;
      item.release_item.data = dirty ? data : '0;
      item.ready_cycle = cycle + delay - 1;
      item.line = line;
      release_queue.push_back(item);
      if (!releasing.exists(line)) releasing[line] = 0;
      releasing[line]++;
    endfunction

    function void evict(line_addr_t line);
      lnc_l1_line entry;
      entry = l1[line];
      if (entry.state == LineM) begin
        queue_release(ReleaseWriteBack, line, 1'b1, entry.data, 1);
        write_backs++;
      end else begin
        queue_release(ReleaseEvict, line, 1'b0, '0, 1);
      end
      l1.delete(line);
      if (ref_model != null) ref_model.core_lose(node, line, LineI, '0);
    endfunction

    // Give-ups

    // A copy goes only while no request of the core to its line is open or
    // queued, because a give-up taken while the node decides the response
    // would cross it
    function void draw_give_ups();
      line_addr_t lines[$];
      if (give_up_draw == null) give_up_draw = new(give_up_seed);
      foreach (l1[line]) if (holds(line) && !busy.exists(line)) lines.push_back(line);
      foreach (lines[i]) begin
        if (!give_up_draw.chance(give_up_percent)) continue;
        if (l1[lines[i]].state == LineM) give_up_write_backs++;
        if (answered_at.exists(lines[i]) && cycle - answered_at[lines[i]] <= NearCycles)
          give_ups_after_response++;
        if (same_set_open(lines[i])) give_ups_beside_request++;
        evict(lines[i]);
        given_up_at[lines[i]] = cycle;
        give_ups++;
      end
    endfunction

    function bit same_set_open(line_addr_t line);
      foreach (outstanding[id]) begin
        if (outstanding[id].line != line && outstanding[id].line % cfg.l2_sets == line % cfg.l2_sets)
          return 1'b1;
      end
      return 1'b0;
    endfunction

    function void install(line_addr_t line, line_state_e state, line_data_t data);
      lnc_l1_line entry;
      if (!l1.exists(line) && l1.size() >= l1_lines) begin
        line_addr_t victims[$];
        foreach (l1[other]) if (!busy.exists(other)) victims.push_back(other);
        if (victims.size() > 0) evict(victims[timing.below(victims.size())]);
      end
      entry = new();
      entry.state = state;
      entry.data = data;
      l1[line] = entry;
    endfunction

    function void store_bytes(lnc_core_op op);
      line_addr_t line;
      line = line_of(op.addr);
      l1[line].data = merge_bytes(
          l1[line].data,
          place_word(
              offset_of(op.addr), op.size, op.data
          ),
          size_mask(
              offset_of(op.addr), op.size)
      );
      l1[line].state = LineM;
      if (ref_model != null) ref_model.core_store(node, op.addr, op.size, op.data);
    endfunction

    // Swap done by the L1 on a line it holds E or M: the old word is read
    // and the new one written in the same cycle
    function void swap_bytes(lnc_core_op op);
      line_addr_t line;
      line = line_of(op.addr);
      op.result = take_word(l1[line].data, offset_of(op.addr), op.size);
      if (ref_model != null) ref_model.core_load_hit(node, op.addr, op.size, l1[line].data);
      store_bytes(op);
    endfunction

    function void finish(lnc_core_op op);
      op.done = 1'b1;
      op.finished = cycle;
      ops_done++;
    endfunction

    // Recalls are answered from the L1 as it stands, whatever is in flight
    function void take_recall(core_recall_t recall);
      line_state_e old_state;
      line_state_e new_state;
      bit dirty;
      line_data_t data;
      int unsigned delay;
      recalls++;
      recall_taken[recall.line] = cycle;
      if (recall.kind == RecallInvalidate) invalidated_at[recall.line] = cycle;
      old_state = holds(recall.line) ? l1[recall.line].state : LineI;
      data = copy_of(recall.line);
      dirty = old_state == LineM;
      case (recall.kind)
        RecallInvalidate: new_state = LineI;
        RecallShare: new_state = (old_state == LineI) ? LineI : LineS;
        default: new_state = old_state;
      endcase
      delay = timing.pick(answer_delay_min, answer_delay_max);
      queue_release(dirty ? ReleaseData : ReleaseAck, recall.line, dirty, data, delay);
      if (new_state == LineI) begin
        if (l1.exists(recall.line)) l1.delete(recall.line);
      end else if (new_state != old_state) begin
        l1[recall.line].state = new_state;
      end
      if (new_state != old_state && ref_model != null)
        ref_model.core_lose(node, recall.line, new_state, data);
    endfunction

    function void take_response(core_response_t response);
      lnc_core_request record;
      lnc_core_op op;
      line_addr_t line;
      if (!outstanding.exists(int'(response.id))) begin
        $error("core%0d: response for id %0d, which is not outstanding", node, response.id);
        return;
      end
      record = outstanding[int'(response.id)];
      op = record.op;
      line = record.line;
      if (ref_model != null) ref_model.core_response(node, response, copy_of(line));
      if (give_up_percent > 0) answered_at[line] = cycle;
      last_response = cycle;
      outstanding.delete(int'(response.id));
      free_ids.push_back(int'(response.id));
      if (busy.exists(line)) begin
        busy[line]--;
        if (busy[line] == 0) busy.delete(line);
      end
      op.fill_state = response.state;
      op.answer = response.kind;

      // The L1 cannot merge a fill into a line it has written, so a node
      // that sends one before recalling the line loses the core's stores
      if (response.kind == RspFill && response.state != LineI && holds(
              line
          ) && l1[line].state == LineM && l1[line].data !== response.data) begin
        $error("core%0d: %s filled %s over the L1's modified copy of line 0x%010h", node,
               op.describe(), state_name(response.state), addr_of(line));
      end

      if (response.kind == RspError) begin
        op.error = 1'b1;
        error_responses++;
        finish(op);
        return;
      end

      case (record.request.op)
        CoreReadShared: begin
          if (response.kind == RspFill && response.state != LineI)
            install(line, response.state, response.data);
          op.result = take_word(response.data, offset_of(op.addr), op.size);
        end
        CoreReadUnique, CoreUpgrade: begin
          if (response.kind == RspFill) begin
            install(line, response.state, response.data);
          end else if (holds(line)) begin
            l1[line].state = response.state;
          end else begin
            // A grant without data to a core that has lost its copy
            $error("core%0d: %s granted without data after the L1 lost the line", node,
                   op.describe());
            op.error = 1'b1;
            finish(op);
            return;
          end
          if (op.kind == OpSwap) swap_bytes(op);
          else store_bytes(op);
        end
        CoreAmo, CoreLoadReserved: begin
          op.result = response_word(response.data, op.size == 8);
        end
        CoreStoreConditional: op.sc_fail = response.sc_fail;
        default: ;
      endcase
      finish(op);
    endfunction

    // Issue

    function bit send(lnc_core_op op, core_op_e kind);
      lnc_core_request record;
      int id;
      if (free_ids.size() == 0 || outstanding.size() >= max_outstanding) return 1'b0;
      if (op.want_id < 0) begin
        id = free_ids.pop_front();
      end else begin
        id = -1;
        foreach (free_ids[i]) begin
          if (free_ids[i] == op.want_id) begin
            id = op.want_id;
            free_ids.delete(i);
            break;
          end
        end
        if (id < 0) return 1'b0;
      end
      record = new();
      record.op = op;
      record.line = line_of(op.addr);
      record.presented = 1'b0;
      record.request = '0;
      record.request.op = kind;
      record.request.id = core_id_t'(id);
      record.request.addr = op.addr;
      record.request.amo = op.amo;
      record.request.double_word = op.size == 8;
      record.request.data = op.data;
      op.sent = kind;
      if (given_up_at.exists(record.line) && cycle - given_up_at[record.line] <= NearCycles)
        requests_after_give_up++;
      outstanding[id] = record;
      request_queue.push_back(record);
      if (!busy.exists(record.line)) busy[record.line] = 0;
      busy[record.line]++;
      misses++;
      return 1'b1;
    endfunction

    // What the L1 may hold while the core sends a request: ReadShared,
    // ReadUnique, CleanLine and FlushLine need a modified line written back,
    // Upgrade needs an S copy, and the atomics need the line given back
    function bit may_send(core_op_e kind, line_addr_t line);
      line_state_e state;
      state = holds(line) ? l1[line].state : LineI;
      case (kind)
        CoreUpgrade: return state == LineS;
        CoreAmo, CoreLoadReserved, CoreStoreConditional: return state == LineI;
        default: return !(state inside {LineE, LineM});
      endcase
    endfunction

    function void store_hit(lnc_core_op op);
      op.hit = 1'b1;
      if (op.kind == OpSwap) swap_bytes(op);
      else store_bytes(op);
      hits++;
      finish(op);
    endfunction

    // A request kind chosen by the test. A store still hits a writable
    // line, and an Upgrade whose S copy is gone goes out as ReadUnique.
    function bit try_forced(lnc_core_op op, line_addr_t line);
      core_op_e kind;
      kind = op.request;
      if (kind inside {CoreReadUnique, CoreUpgrade} && holds(
              line
          ) && l1[line].state inside {LineE, LineM}) begin
        store_hit(op);
        return 1'b1;
      end
      if (kind == CoreUpgrade && !holds(line)) kind = CoreReadUnique;
      if (may_send(kind, line)) return send(op, kind);
      // The line is given back first, and never while a request of the
      // core to it is open, because a grant could then cross the release
      if (!busy.exists(line)) evict(line);
      return 1'b0;
    endfunction

    // Try one operation; returns 1 once it has completed or been sent
    function bit try_issue(lnc_core_op op);
      line_addr_t line;
      line = line_of(op.addr);
      if (busy.exists(line) && (same_line_limit <= 1 || busy[line] >= same_line_limit)) return 1'b0;
      // The core port takes no request for a line whose release is still queued
      if (releasing.exists(line)) return 1'b0;
      if (op.force_request) return try_forced(op, line);
      case (op.kind)
        OpLoad: begin
          if (holds(line)) begin
            op.hit = 1'b1;
            op.result = take_word(l1[line].data, offset_of(op.addr), op.size);
            if (ref_model != null) ref_model.core_load_hit(node, op.addr, op.size, l1[line].data);
            hits++;
            finish(op);
            return 1'b1;
          end
          return send(op, CoreReadShared);
        end
        OpStore, OpSwap: begin
          if (holds(line) && l1[line].state inside {LineE, LineM}) begin
            store_hit(op);
            return 1'b1;
          end
          return send(op, holds(line) ? CoreUpgrade : CoreReadUnique);
        end
        OpEvict: begin
          if (busy.exists(line)) return 1'b0;
          if (holds(line)) evict(line);
          finish(op);
          return 1'b1;
        end
        default: begin
          // Atomics and maintenance go to the node once the L1 has given the line back
          if (holds(line)) begin
            if (!busy.exists(line)) evict(line);
            return 1'b0;
          end
          case (op.kind)
            OpAmo: return send(op, CoreAmo);
            OpLoadReserved: return send(op, CoreLoadReserved);
            OpStoreConditional: return send(op, CoreStoreConditional);
            OpClean: return send(op, CoreCleanLine);
            default: return send(op, CoreFlushLine);
          endcase
        end
      endcase
    endfunction

    // Issue at most one operation a cycle, looking past blocked ones but
    // never past an older operation to the same line
    function void issue();
      line_addr_t blocked[$];
      if (pause_left > 0) begin
        pause_left--;
        return;
      end
      for (int i = 0; i < pending_ops.size() && i < int'(lookahead); i++) begin
        lnc_core_op op;
        bit conflict;
        op = pending_ops[i];
        if (op.kind == OpPause) begin
          if (i == 0) begin
            pause_left = op.pause;
            finish(op);
            pending_ops.delete(0);
          end
          return;
        end
        conflict = 1'b0;
        foreach (blocked[b]) if (blocked[b] == line_of(op.addr)) conflict = 1'b1;
        if (!conflict && try_issue(op)) begin
          pending_ops.delete(i);
          return;
        end
        blocked.push_back(line_of(op.addr));
      end
    endfunction

    function void step();
      core_req_t next;
      cycle++;
      next = vif.req;

      // First data for the latency measurement
      if (vif.rsp.rsp_valid && outstanding.exists(int'(vif.rsp.rsp.id))) begin
        lnc_core_op op;
        op = outstanding[int'(vif.rsp.rsp.id)].op;
        if (op.first_data < 0) op.first_data = cycle;
      end

      // Handshakes of the edge just taken
      if (vif.req.req_valid && vif.rsp.req_ready) begin
        lnc_core_request record;
        record = request_queue.pop_front();
        record.op.accepted = cycle;
        if (ref_model != null) ref_model.core_request(node, record.request);
      end
      if (vif.req.rel_valid && vif.rsp.rel_ready) begin
        lnc_core_release item;
        item = release_queue.pop_front();
        releasing[item.line]--;
        if (releasing[item.line] == 0) releasing.delete(item.line);
      end
      if (vif.rsp.rsp_valid && vif.req.rsp_ready) take_response(vif.rsp.rsp);
      if (vif.rsp.rcl_valid && vif.req.rcl_ready) take_recall(vif.rsp.rcl);

      // Give-ups come before the issue, so that a request can follow the
      // give-up of its line as soon as the node has taken the release
      if (give_up_percent > 0) draw_give_ups();
      issue();
      if (outstanding.size() > peak_outstanding) peak_outstanding = outstanding.size();
      if (outstanding.size() >= max_outstanding) busy_cycles_full++;

      // Drive the channels
      if (!(vif.req.req_valid && !vif.rsp.req_ready)) begin
        next.req_valid = request_queue.size() > 0;
        if (next.req_valid) next.req = request_queue[0].request;
      end
      if (!(vif.req.rel_valid && !vif.rsp.rel_ready)) begin
        next.rel_valid = release_queue.size() > 0 && release_queue[0].ready_cycle <= cycle;
        if (next.rel_valid) next.rel = release_queue[0].release_item;
      end
      next.rsp_ready = draw_ready(rsp_ready) && (response_delay == 0 || response_due());
      next.rcl_ready = draw_ready(rcl_ready);
      vif.req <= next;
    endfunction

    function void reset_outputs();
      core_req_t idle;
      idle = '0;
      vif.req <= idle;
    endfunction

    // Outputs drop as soon as reset falls, as a design with asynchronous
    // reset does, so nothing stays valid into the first cycle of reset
    task run();
      reset_outputs();
      fork
        forever begin
          @(negedge vif.rst_ni);
          reset_outputs();
        end
      join_none
      forever begin
        @(posedge vif.clk_i);
        if (!vif.rst_ni) reset_outputs();
        else step();
      end
    endtask

    function void summary();
      $display(
          "core%0d: %0d operations, %0d hits, %0d misses, %0d recalls, %0d write-backs, %0d errors, peak %0d outstanding",
          node, ops_done, hits, misses, recalls, write_backs, error_responses, peak_outstanding);
      if (give_up_percent > 0)
        $display(
            "core%0d: %0d copies given up (%0d written back, %0d within %0d cycles after a response of the line, %0d beside an open request of its set), %0d requests within %0d cycles after a give-up of their line",
            node,
            give_ups,
            give_up_write_backs,
            give_ups_after_response,
            NearCycles,
            give_ups_beside_request,
            requests_after_give_up,
            NearCycles
        );
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
