// Transaction-level model of the per-line store order
//
// Each line keeps the set of states it may be in now. Core stores are
// points in time, because only a core holding the line E or M performs
// them. DMA writes, AMOs and SC successes are ordered somewhere between
// their acceptance and their response, so until they respond the set holds
// every state reachable by applying them in any order. Loads are checked
// against every value the set took while they were in flight.
package lnc_ref_model_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;

  localparam int unsigned MaxPending = 16;
  localparam int unsigned MaxCandidates = 4096;
  localparam int unsigned MaxWriteRecords = 64;

  typedef line_data_t line_values_t[$];

  typedef enum int {
    PendDmaWrite,
    PendAmo,
    PendStoreConditional
  } pending_kind_e;

  class lnc_ref_pending;
    pending_kind_e kind;
    int agent;
    string what;
    longint start;
    longint arrival;
    line_data_t data;
    line_mask_t mask;
    amo_op_e amo;
    int unsigned offset;
    bit double_word;
    logic [63:0] operand;

    // Two AMOs with the same effect on the same bytes
    function bit twin_of(lnc_ref_pending other);
      return other != null && kind == PendAmo && other.kind == PendAmo && amo == other.amo &&
             double_word == other.double_word && offset == other.offset && operand === other.operand;
    endfunction
  endclass

  // A candidate is one state of the line: its value, the pending writes
  // already in it and the old value that each applied AMO read there.
  // placed is the last settle of the line at which the write could still
  // have been applied, which decides whether two twin AMOs may trade places.
  class lnc_ref_candidate;
    line_data_t value;
    logic [MaxPending-1:0] applied;
    logic [63:0] old[MaxPending];
    longint placed[MaxPending];
    bit owner_live;

    function new();
      applied = '0;
      owner_live = 1'b0;
      for (int s = 0; s < MaxPending; s++) begin
        old[s] = '0;
        placed[s] = 0;
      end
    endfunction

    function lnc_ref_candidate clone();
      lnc_ref_candidate copy;
      copy = new();
      copy.value = value;
      copy.applied = applied;
      copy.old = old;
      copy.placed = placed;
      copy.owner_live = owner_live;
      return copy;
    endfunction

    function string key();
      string text;
      text = $sformatf("%h/%h/%0d", value, applied, owner_live);
      for (int s = 0; s < MaxPending; s++) if (applied[s]) text = {text, $sformatf("/%h", old[s])};
      return text;
    endfunction

    // The same state reached along another path keeps the later places
    function bit absorb(lnc_ref_candidate other);
      bit grew;
      grew = 1'b0;
      for (int s = 0; s < MaxPending; s++) begin
        if (applied[s] && other.placed[s] > placed[s]) begin
          placed[s] = other.placed[s];
          grew = 1'b1;
        end
      end
      return grew;
    endfunction

    function void forget(int slot);
      applied[slot] = 1'b0;
      old[slot] = '0;
      placed[slot] = 0;
    endfunction
  endclass

  // A load in flight collects every value its line may have held
  class lnc_ref_observer;
    string what;
    longint start;
    line_data_t seen[$];

    function void add(line_data_t value);
      foreach (seen[i]) if (seen[i] === value) return;
      seen.push_back(value);
    endfunction

    function bit saw(line_data_t data, line_mask_t mask);
      foreach (seen[i]) if (same_bytes(seen[i], data, mask)) return 1'b1;
      return 1'b0;
    endfunction
  endclass

  class lnc_ref_write_record;
    int agent;
    longint start;
    longint finish;
  endclass

  class lnc_ref_line;
    line_addr_t line;
    lnc_ref_candidate candidates[$];
    lnc_ref_pending pending[MaxPending];
    lnc_ref_observer observers[$];
    bit history[string];
    lnc_ref_write_record writes[$];
    int owner;
    line_state_e state[MaxNodes];
    line_data_t copy[MaxNodes];
    bit condemned[MaxNodes];
    longint recall_due[MaxNodes];
    string due_reason[MaxNodes];
    longint settles;

    function new(line_addr_t line, line_data_t value);
      lnc_ref_candidate first;
      this.line = line;
      first = new();
      first.value = value;
      candidates.push_back(first);
      history[$sformatf("%h", value)] = 1'b1;
      settles = 0;
      owner = -1;
      for (int c = 0; c < MaxNodes; c++) begin
        state[c] = LineI;
        copy[c] = '0;
        condemned[c] = 1'b0;
        recall_due[c] = 0;
        due_reason[c] = "";
      end
      for (int s = 0; s < MaxPending; s++) pending[s] = null;
    endfunction

    function bit has_value(line_data_t value);
      foreach (candidates[i]) if (candidates[i].value === value) return 1'b1;
      return 1'b0;
    endfunction

    function bit owner_alive();
      foreach (candidates[i]) if (candidates[i].owner_live) return 1'b1;
      return 1'b0;
    endfunction

    function int pending_count();
      int count;
      count = 0;
      for (int s = 0; s < MaxPending; s++) if (pending[s] != null) count++;
      return count;
    endfunction
  endclass

  // Handle of a request or DMA line operation in flight
  class lnc_ref_ticket;
    int key;
    int agent;
    string what;
    longint start;
    int unsigned ahead;
    line_addr_t line;
    int slot;
    lnc_ref_observer observer;
    core_request_t request;
    bit has_request;
    bit expect_error;
  endclass

  class lnc_ref_model;
    cfg_t cfg;
    longint cycle;

    // Checking limits
    longint recall_grace;
    longint request_timeout;
    bit allow_error_responses;

    // Violations are raised with $error, or only recorded when quiet
    bit quiet;
    string violations[$];
    int unsigned violation_count;

    // Statistics
    int unsigned loads_checked;
    int unsigned stores_ordered;
    int unsigned stale_hits;
    int unsigned condemned_stores;
    int unsigned memory_writes_checked;
    int unsigned most_states;

    lnc_ref_line lines[line_addr_t];
    lnc_ref_ticket open_requests[int];
    lnc_ref_ticket open_dma[int];
    int next_dma_key;

    // Last LR per core: line and completion cycle
    bit reserved[MaxNodes];
    line_addr_t reserved_line[MaxNodes];
    longint reserved_cycle[MaxNodes];

    function new(cfg_t cfg);
      this.cfg = cfg;
      cycle = 0;
      recall_grace = 2000;
      request_timeout = 20000;
      allow_error_responses = 1'b0;
      quiet = 1'b0;
      violation_count = 0;
      loads_checked = 0;
      stores_ordered = 0;
      stale_hits = 0;
      condemned_stores = 0;
      memory_writes_checked = 0;
      most_states = 0;
      next_dma_key = 0;
      for (int c = 0; c < MaxNodes; c++) begin
        reserved[c] = 1'b0;
        reserved_line[c] = '0;
        reserved_cycle[c] = 0;
      end
    endfunction

    function void violation(string text);
      string message;
      message = $sformatf("lnc_ref_model: cycle %0d: %s", cycle, text);
      violation_count++;
      if (quiet) violations.push_back(message);
      else $error("%s", message);
    endfunction

    function lnc_ref_line get_line(line_addr_t line);
      if (!lines.exists(line)) lines[line] = new(line, initial_line(line));
      return lines[line];
    endfunction

    function string line_text(line_addr_t line);
      return $sformatf("line 0x%010h", addr_of(line));
    endfunction

    // Values of the set, for reports
    function string values_text(lnc_ref_line entry);
      string text;
      text = "";
      foreach (entry.candidates[i]) begin
        if (i == 4) begin
          text = {text, $sformatf(" ... (%0d values)", entry.candidates.size())};
          break;
        end
        text = {
          text,
          $sformatf(
              " %0h..%0h", entry.candidates[i].value[511:448], entry.candidates[i].value[63:0]
          )
        };
      end
      return text;
    endfunction

    // Candidate set upkeep

    function bit can_apply(lnc_ref_pending op, lnc_ref_candidate cand);
      // Only a full-line DMA write may be ordered while a core holds the
      // line, because it overwrites whatever that core still stores.
      if (cand.owner_live) return op.kind == PendDmaWrite && (&op.mask);
      return 1'b1;
    endfunction

    function lnc_ref_candidate apply(lnc_ref_line entry, int slot, lnc_ref_candidate cand);
      lnc_ref_candidate result;
      lnc_ref_pending op;
      logic [63:0] old;
      int unsigned size;
      op = entry.pending[slot];
      result = cand.clone();
      result.applied[slot] = 1'b1;
      result.placed[slot] = entry.settles;
      result.owner_live = 1'b0;
      case (op.kind)
        PendAmo: begin
          size = op.double_word ? 8 : 4;
          old = take_word(cand.value, op.offset, size);
          result.old[slot] = old;
          result.value = merge_bytes(
              cand.value,
              place_word(
                  op.offset, size, amo_result(op.amo, old, op.operand, op.double_word)
              ),
              size_mask(
                  op.offset, size)
          );
        end
        default: result.value = merge_bytes(cand.value, op.data, op.mask);
      endcase
      return result;
    endfunction

    function bit same_word(logic [63:0] a, logic [63:0] b, int unsigned size);
      return (size == 8) ? (a === b) : (a[31:0] === b[31:0]);
    endfunction

    // Twin AMOs change the value alike, so the set keeps only the orders
    // that apply the lower slot first. A response then may take the place
    // of an applied twin (see resolve).
    function bit twin_waits(lnc_ref_line entry, lnc_ref_candidate cand, int slot);
      for (int t = 0; t < slot; t++) begin
        if (!cand.applied[t] && entry.pending[slot].twin_of(entry.pending[t])) return 1'b1;
      end
      return 1'b0;
    endfunction

    function void dedupe(lnc_ref_line entry);
      lnc_ref_candidate kept[$];
      int index[string];
      foreach (entry.candidates[i]) begin
        string key;
        key = entry.candidates[i].key();
        if (index.exists(key)) void'(kept[index[key]].absorb(entry.candidates[i]));
        else begin
          index[key] = kept.size();
          kept.push_back(entry.candidates[i]);
        end
      end
      entry.candidates = kept;
    endfunction

    // Add every order in which the pending writes may have been applied.
    // A state reached again takes the later places, and the loop runs until
    // no place moves, so that the states derived from it move as well.
    function void close(lnc_ref_line entry);
      int index[string];
      bit grew;
      if (entry.pending_count() == 0) return;
      foreach (entry.candidates[i]) index[entry.candidates[i].key()] = i;
      do begin
        grew = 1'b0;
        for (int position = 0; position < entry.candidates.size(); position++) begin
          lnc_ref_candidate cand;
          cand = entry.candidates[position];
          for (int s = 0; s < MaxPending; s++) begin
            lnc_ref_candidate next;
            string key;
            if (entry.pending[s] == null || cand.applied[s]) continue;
            if (!can_apply(entry.pending[s], cand) || twin_waits(entry, cand, s)) continue;
            next = apply(entry, s, cand);
            key  = next.key();
            if (index.exists(key)) begin
              if (entry.candidates[index[key]].absorb(next)) grew = 1'b1;
            end else if (entry.candidates.size() >= MaxCandidates) begin
              violation($sformatf(
                        "%s: more than %0d possible states from %0d unresolved writes",
                        line_text(
                            entry.line
                        ),
                        MaxCandidates,
                        entry.pending_count()
                        ));
              return;
            end else begin
              index[key] = entry.candidates.size();
              entry.candidates.push_back(next);
            end
          end
        end
      end while (grew);
    endfunction

    function line_values_t distinct_values(lnc_ref_line entry);
      line_values_t values;
      bit seen[string];
      foreach (entry.candidates[i]) begin
        string key;
        key = $sformatf("%h", entry.candidates[i].value);
        if (!seen.exists(key)) begin
          seen[key] = 1'b1;
          values.push_back(entry.candidates[i].value);
        end
      end
      return values;
    endfunction

    function void record_history(lnc_ref_line entry);
      foreach (entry.candidates[i])
      entry.history[$sformatf("%h", entry.candidates[i].value)] = 1'b1;
    endfunction

    function void set_due(lnc_ref_line entry, int core, string reason);
      if (entry.recall_due[core] == 0) begin
        entry.recall_due[core] = cycle + recall_grace;
        entry.due_reason[core] = reason;
      end
    endfunction

    // Run after every change of a line's set
    function void settle(lnc_ref_line entry);
      entry.settles++;
      dedupe(entry);
      close(entry);
      if (entry.candidates.size() > most_states) most_states = entry.candidates.size();
      record_history(entry);
      if (entry.observers.size() > 0) begin
        line_data_t values[$];
        values = distinct_values(entry);
        foreach (entry.observers[i]) foreach (values[k]) entry.observers[i].add(values[k]);
      end
      for (int c = 0; c < MaxNodes; c++) begin
        if (entry.state[c] == LineS && !entry.has_value(entry.copy[c])) begin
          set_due(entry, c, "its S copy was superseded by a later write");
        end
        if (entry.owner == c && !entry.condemned[c] && !entry.owner_alive()) begin
          entry.condemned[c] = 1'b1;
          set_due(entry, c, "a full-line DMA write was ordered while it held the line");
        end
      end
    endfunction

    function int alloc_slot(lnc_ref_line entry);
      for (int s = 0; s < MaxPending; s++) if (entry.pending[s] == null) return s;
      violation($sformatf("%s: more than %0d unresolved writes", line_text(entry.line), MaxPending
                ));
      return -1;
    endfunction

    function void add_write_record(lnc_ref_line entry, int agent, longint start);
      lnc_ref_write_record record;
      record = new();
      record.agent = agent;
      record.start = start;
      record.finish = cycle;
      entry.writes.push_back(record);
      if (entry.writes.size() > MaxWriteRecords) void'(entry.writes.pop_front());
    endfunction

    // Resolve a pending write. It must now be applied (must_apply), or must
    // never have been, and check_old keeps only the states in which an AMO
    // read the old value of its response.
    function void resolve(lnc_ref_line entry, int slot, bit must_apply, bit check_old,
                          logic [63:0] old, string what);
      lnc_ref_candidate kept[$];
      lnc_ref_pending op;
      int unsigned size;
      op   = entry.pending[slot];
      size = op.double_word ? 8 : 4;
      foreach (entry.candidates[i]) begin
        lnc_ref_candidate cand;
        lnc_ref_candidate next;
        cand = entry.candidates[i];
        if (!must_apply) begin
          if (!cand.applied[slot]) kept.push_back(cand);
          continue;
        end

        if (cand.applied[slot]) begin
          if (!check_old || same_word(cand.old[slot], old, size)) begin
            next = cand.clone();
            next.forget(slot);
            kept.push_back(next);
          end
        end else if (can_apply(op, cand)) begin
          next = apply(entry, slot, cand);
          if (!check_old || same_word(next.old[slot], old, size)) begin
            next.forget(slot);
            kept.push_back(next);
          end
        end
        if (!check_old) continue;

        // An applied twin that read this old value may have been this AMO.
        // The two trade places where each was pending at the other's place.
        for (int t = 0; t < MaxPending; t++) begin
          if (t == slot || !cand.applied[t] || !op.twin_of(entry.pending[t])) continue;
          if (!same_word(cand.old[t], old, size) || op.arrival > cand.placed[t]) continue;
          next = cand.clone();
          if (cand.applied[slot]) begin
            if (entry.pending[t].arrival > cand.placed[slot]) continue;
            next.old[t] = cand.old[slot];
            next.placed[t] = cand.placed[slot];
          end else begin
            next.forget(t);
          end
          next.forget(slot);
          kept.push_back(next);
        end
      end

      if (kept.size() == 0) begin
        lnc_ref_candidate fallback;
        violation($sformatf(
                  "%s: %s has no legal place in the store order (values before:%s)",
                  line_text(
                      entry.line
                  ),
                  what,
                  values_text(
                      entry
                  )
                  ));
        fallback = entry.candidates[0];
        if (must_apply && !fallback.applied[slot]) fallback = apply(entry, slot, fallback);
        fallback = fallback.clone();
        fallback.forget(slot);
        fallback.owner_live = 1'b0;
        kept.push_back(fallback);
      end
      entry.candidates = kept;
      entry.pending[slot] = null;
      if (must_apply) add_write_record(entry, op.agent, op.start);
      settle(entry);
    endfunction

    // Observer bookkeeping

    function lnc_ref_observer watch(lnc_ref_line entry, string what);
      lnc_ref_observer observer;
      observer = new();
      observer.what = what;
      observer.start = cycle;
      foreach (entry.candidates[i]) observer.add(entry.candidates[i].value);
      entry.observers.push_back(observer);
      return observer;
    endfunction

    function void unwatch(lnc_ref_line entry, lnc_ref_observer observer);
      foreach (entry.observers[i]) begin
        if (entry.observers[i] == observer) begin
          entry.observers.delete(i);
          return;
        end
      end
    endfunction

    // The last write performed before a load was accepted, which the load
    // must return or follow. A core store is performed at one cycle, so a
    // read accepted later must not share a fill that the store overtook.
    function string overtaken_by(lnc_ref_line entry, longint start);
      for (int i = entry.writes.size() - 1; i >= 0; i--) begin
        if (entry.writes[i].finish < start)
          return $sformatf(
              "; %s wrote the line at cycle %0d, before the load was accepted, so the load must return that write or a later one",
              agent_name(
                  entry.writes[i].agent
              ),
              entry.writes[i].finish
          );
      end
      return "";
    endfunction

    function void check_load(lnc_ref_line entry, lnc_ref_observer observer, line_data_t data,
                             line_mask_t mask, string what);
      loads_checked++;
      if (!observer.saw(data, mask)) begin
        violation($sformatf(
                  "%s: %s returned %0h..%0h (mask %h), which was never the latest value between cycle %0d and now%s; values now:%s",
                  line_text(
                      entry.line
                  ),
                  what,
                  data[511:448],
                  data[63:0],
                  mask,
                  observer.start,
                  overtaken_by(
                      entry, observer.start
                  ),
                  values_text(
                      entry
                  )
                  ));
      end
    endfunction

    // Exclusive grants: the data must be the latest value, and no other
    // core may still hold the line E or M unless a DMA write took it away
    function void grant_exclusive(lnc_ref_line entry, int core, line_state_e state,
                                  line_data_t data, string what);
      lnc_ref_candidate kept[$];
      foreach (entry.candidates[i])
      if (entry.candidates[i].value === data) kept.push_back(entry.candidates[i]);
      if (kept.size() == 0) begin
        lnc_ref_candidate fresh;
        violation($sformatf(
                  "%s: %s granted %s to core%0d with %0h..%0h, not the latest value; values now:%s",
                  line_text(
                      entry.line
                  ),
                  what,
                  state_name(
                      state
                  ),
                  core,
                  data[511:448],
                  data[63:0],
                  values_text(
                      entry
                  )
                  ));
        fresh = new();
        fresh.value = data;
        kept.push_back(fresh);
      end
      entry.candidates = kept;
      for (int c = 0; c < MaxNodes; c++) begin
        if (c == core || entry.state[c] == LineI) continue;
        if (entry.state[c] inside {LineE, LineM} && !entry.condemned[c]) begin
          violation($sformatf(
                    "%s: core%0d was granted %s while core%0d holds it %s",
                    line_text(
                        entry.line
                    ),
                    core,
                    state_name(
                        state
                    ),
                    c,
                    state_name(
                        entry.state[c]
                    )
                    ));
        end else begin
          set_due(entry, c, $sformatf("core%0d was granted %s", core, state_name(state)));
        end
      end
      foreach (entry.candidates[i]) entry.candidates[i].owner_live = 1'b1;
      entry.owner = core;
      entry.state[core] = state;
      entry.condemned[core] = 1'b0;
      entry.recall_due[core] = 0;
      settle(entry);
    endfunction

    function void drop_holder(lnc_ref_line entry, int core, line_state_e new_state,
                              line_data_t held_copy);
      bit was_live_owner;
      was_live_owner = entry.owner == core && !entry.condemned[core];
      entry.state[core] = new_state;
      if (new_state == LineI) entry.recall_due[core] = 0;
      if (!(new_state inside {LineE, LineM})) begin
        if (entry.owner == core) begin
          entry.owner = -1;
          foreach (entry.candidates[i]) entry.candidates[i].owner_live = 1'b0;
        end
        // A Read-Write core that keeps S after a recall keeps its own data
        if (new_state == LineS) begin
          entry.copy[core] = held_copy;
          if (was_live_owner) entry.recall_due[core] = 0;
        end
        entry.condemned[core] = 1'b0;
      end
      settle(entry);
    endfunction

    // Core port events

    function bit legal_response(core_op_e op, core_rsp_kind_e kind, line_state_e state);
      case (op)
        // The L1 is never given E
        CoreReadShared: return kind == RspFill && state inside {LineI, LineS};
        CoreReadUnique: return kind == RspFill && state == LineM;
        CoreUpgrade: return kind inside {RspFill, RspGrant} && state == LineM;
        CoreAmo, CoreLoadReserved, CoreStoreConditional: return kind == RspDone && state == LineI;
        default: return kind == RspDone;
      endcase
    endfunction

    // An atomic access that RISC-V or the address map refuses: misaligned,
    // outside memory, or in a home's state region
    function bit atomic_refused(core_request_t request);
      int unsigned size;
      size = request.double_word ? 8 : 4;
      if (request.addr % size != 0) return 1'b1;
      if (!in_memory(cfg, request.addr) || in_state_region(cfg, request.addr)) return 1'b1;
      return 1'b0;
    endfunction

    function void core_request(int core, core_request_t request);
      lnc_ref_ticket ticket;
      lnc_ref_line entry;
      int key;
      key = core * CoreIds + int'(request.id);
      if (open_requests.exists(key)) begin
        violation($sformatf("core%0d reused id %0d while it was outstanding", core, request.id));
      end
      entry = get_line(line_of(request.addr));
      ticket = new();
      ticket.key = key;
      ticket.agent = core;
      ticket.start = cycle;
      ticket.line = entry.line;
      ticket.slot = -1;
      ticket.observer = null;
      ticket.request = request;
      ticket.has_request = 1'b1;
      ticket.expect_error = request.op inside {CoreAmo, CoreLoadReserved, CoreStoreConditional} &&
                            atomic_refused(request);
      ticket.what = $sformatf(
          "core%0d %s id %0d at 0x%010h (accepted cycle %0d)",
          core,
          core_op_name(
              request.op
          ),
          request.id,
          request.addr,
          cycle
      );
      // A refused atomic changes nothing, so it opens no write
      if (ticket.expect_error) begin
        open_requests[key] = ticket;
        return;
      end
      case (request.op)
        CoreReadShared, CoreReadUnique, CoreUpgrade, CoreLoadReserved: begin
          ticket.observer = watch(entry, ticket.what);
        end
        CoreAmo, CoreStoreConditional: begin
          lnc_ref_pending op;
          int unsigned size;
          size = request.double_word ? 8 : 4;
          op = new();
          op.kind = (request.op == CoreAmo) ? PendAmo : PendStoreConditional;
          op.agent = core;
          op.what = ticket.what;
          op.start = cycle;
          op.arrival = entry.settles + 1;
          op.amo = request.amo;
          op.offset = offset_of(request.addr);
          op.double_word = request.double_word;
          op.operand = request_word(request.data, request.double_word);
          op.data = place_word(op.offset, size, request.data);
          op.mask = size_mask(op.offset, size);
          ticket.slot = alloc_slot(entry);
          if (ticket.slot >= 0) begin
            entry.pending[ticket.slot] = op;
            settle(entry);
          end
        end
        default: ;
      endcase
      open_requests[key] = ticket;
    endfunction

    function void core_response(int core, core_response_t response, line_data_t held_copy);
      lnc_ref_ticket ticket;
      lnc_ref_line entry;
      int key;
      core_op_e op;
      key = core * CoreIds + int'(response.id);
      if (!open_requests.exists(key)) begin
        violation($sformatf(
                  "core%0d got a response for id %0d with no request outstanding", core, response.id
                  ));
        return;
      end
      ticket = open_requests[key];
      open_requests.delete(key);
      entry = get_line(ticket.line);
      op = ticket.request.op;

      if (ticket.expect_error) begin
        if (response.kind != RspError)
          violation($sformatf("%s answered with kind %0d, not Error", ticket.what, response.kind));
        return;
      end

      if (response.kind == RspError) begin
        if (!allow_error_responses) violation({ticket.what, " completed with an error"});
        if (op == CoreStoreConditional) reserved[core] = 1'b0;
        if (ticket.observer != null) unwatch(entry, ticket.observer);
        if (ticket.slot >= 0) resolve(entry, ticket.slot, 1'b0, 1'b0, '0, ticket.what);
        // The line keeps its value. A read error comes from a home that owned
        // the line, so memory held that value. A fill timeout here comes from
        // latency alone, because no test loses a message on the ring, and the
        // cluster must stay coherent whatever the latencies are, so the data
        // that the timed-out fill carried is still owed to the line.
        return;
      end

      if (!legal_response(op, response.kind, response.state)) begin
        violation($sformatf(
                  "%s answered with kind %0d state %s",
                  ticket.what,
                  response.kind,
                  state_name(
                      response.state
                  )
                  ));
      end

      case (op)
        CoreReadShared, CoreReadUnique, CoreUpgrade: begin
          line_data_t data;
          data = (response.kind == RspGrant) ? held_copy : response.data;
          if (op == CoreUpgrade && response.kind == RspGrant && entry.state[core] != LineS) begin
            violation($sformatf(
                      "%s granted without data while the core holds the line %s",
                      ticket.what,
                      state_name(
                          entry.state[core]
                      )
                      ));
          end
          check_load(entry, ticket.observer, data, '1, ticket.what);
          unwatch(entry, ticket.observer);
          if (response.state inside {LineE, LineM}) begin
            grant_exclusive(entry, core, response.state, data, ticket.what);
          end else if (response.state == LineS) begin
            if (entry.owner >= 0 && entry.owner != core && !entry.condemned[entry.owner]) begin
              violation($sformatf(
                        "%s: core%0d filled S while core%0d holds the line %s",
                        line_text(
                            entry.line
                        ),
                        core,
                        entry.owner,
                        state_name(
                            entry.state[entry.owner]
                        )
                        ));
            end
            entry.state[core] = LineS;
            entry.copy[core] = data;
            entry.recall_due[core] = 0;
            settle(entry);
          end
        end
        CoreLoadReserved: begin
          if (!response_sign_ok(response.data, ticket.request.double_word))
            violation({ticket.what, " returned a word that is not sign-extended"});
          check_load(entry, ticket.observer, place_word(
                     offset_of(
                         ticket.request.addr
                     ),
                     ticket.request.double_word ? 8 : 4,
                     response.data[63:0]
                     ), size_mask(offset_of(ticket.request.addr), ticket.request.double_word ? 8 : 4
                     ), ticket.what);
          unwatch(entry, ticket.observer);
          reserved[core] = 1'b1;
          reserved_line[core] = entry.line;
          reserved_cycle[core] = cycle;
        end
        CoreAmo: begin
          logic [63:0] old;
          old = response_word(response.data, ticket.request.double_word);
          if (!response_sign_ok(response.data, ticket.request.double_word))
            violation({ticket.what, " returned a word that is not sign-extended"});
          loads_checked++;
          if (ticket.slot >= 0) begin
            resolve(entry, ticket.slot, 1'b1, 1'b1, old, $sformatf(
                    "%s returning old value %0h", ticket.what, old));
          end
          stores_ordered++;
        end
        CoreStoreConditional: begin
          if (ticket.slot >= 0) begin
            resolve(entry, ticket.slot, !response.sc_fail, 1'b0, '0, $sformatf(
                    "%s (%s)", ticket.what, response.sc_fail ? "failed" : "succeeded"));
          end
          if (!response.sc_fail) begin
            stores_ordered++;
            check_reservation(entry, core, ticket);
          end
          reserved[core] = 1'b0;
        end
        default: ;
      endcase
    endfunction

    // A successful SC needs an LR of the same core and line before it, and
    // no other agent's write ordered wholly between the two
    function void check_reservation(lnc_ref_line entry, int core, lnc_ref_ticket ticket);
      if (!reserved[core] || reserved_line[core] != entry.line) begin
        violation({ticket.what, " succeeded without a reservation from an LR to the line"});
        return;
      end
      foreach (entry.writes[i]) begin
        if (entry.writes[i].agent != core && entry.writes[i].start > reserved_cycle[core] &&
            entry.writes[i].finish < ticket.start) begin
          violation($sformatf(
                    "%s succeeded although %s wrote the line between cycles %0d and %0d, after the LR completed at cycle %0d",
                    ticket.what,
                    agent_name(
                        entry.writes[i].agent
                    ),
                    entry.writes[i].start,
                    entry.writes[i].finish,
                    reserved_cycle[core]
                    ));
          return;
        end
      end
    endfunction

    function void core_store(int core, addr_t addr, int unsigned size, logic [63:0] data);
      lnc_ref_line entry;
      line_mask_t  mask;
      line_data_t  bytes;
      entry = get_line(line_of(addr));
      if (!(entry.state[core] inside {LineE, LineM})) begin
        violation($sformatf(
                  "%s: core%0d stored while holding the line %s",
                  line_text(
                      entry.line
                  ),
                  core,
                  state_name(
                      entry.state[core]
                  )
                  ));
        return;
      end
      if (entry.condemned[core] || entry.owner != core) begin
        condemned_stores++;
        return;
      end
      mask  = size_mask(offset_of(addr), size);
      bytes = place_word(offset_of(addr), size, data);
      foreach (entry.candidates[i]) begin
        if (entry.candidates[i].owner_live) begin
          entry.candidates[i].value = merge_bytes(entry.candidates[i].value, bytes, mask);
        end
      end
      entry.state[core] = LineM;
      stores_ordered++;
      add_write_record(entry, core, cycle);
      settle(entry);
    endfunction

    function void core_load_hit(int core, addr_t addr, int unsigned size, line_data_t held_copy);
      lnc_ref_line entry;
      line_mask_t  mask;
      entry = get_line(line_of(addr));
      loads_checked++;
      mask = size_mask(offset_of(addr), size);
      if (entry.state[core] == LineI) begin
        violation($sformatf(
                  "%s: core%0d hit in its L1 while the model has it I", line_text(entry.line), core
                  ));
        return;
      end
      foreach (entry.candidates[i])
      if (same_bytes(entry.candidates[i].value, held_copy, mask)) return;
      if (entry.recall_due[core] != 0) begin
        stale_hits++;
        return;
      end
      violation($sformatf(
                "%s: core%0d read %0h at offset %0d from its %s copy, which is not the latest value; values now:%s",
                line_text(
                    entry.line
                ),
                core,
                take_word(
                    held_copy, offset_of(addr), size
                ),
                offset_of(
                    addr
                ),
                state_name(
                    entry.state[core]
                ),
                values_text(
                    entry
                )
                ));
    endfunction

    // A recall answer or an L1 eviction changes what the core holds. The
    // data of a Read-Write core is its own stores, so it is not compared.
    function void core_lose(int core, line_addr_t line, line_state_e new_state,
                            line_data_t held_copy);
      drop_holder(get_line(line), core, new_state, held_copy);
    endfunction

    // DMA line operations

    function lnc_ref_ticket dma_write_begin(string what, line_addr_t line, line_data_t data,
                                            line_mask_t mask, int unsigned ahead = 0);
      lnc_ref_ticket ticket;
      lnc_ref_line entry;
      lnc_ref_pending op;
      entry = get_line(line);
      ticket = new();
      ticket.key = next_dma_key++;
      ticket.agent = DmaAgent;
      ticket.what = $sformatf("%s line 0x%010h (issued cycle %0d)", what, addr_of(line), cycle);
      ticket.start = cycle;
      ticket.ahead = ahead;
      ticket.line = line;
      ticket.observer = null;
      ticket.has_request = 1'b0;
      op = new();
      op.kind = PendDmaWrite;
      op.agent = DmaAgent;
      op.what = ticket.what;
      op.start = cycle;
      op.arrival = entry.settles + 1;
      op.data = data;
      op.mask = mask;
      ticket.slot = alloc_slot(entry);
      if (ticket.slot >= 0) begin
        entry.pending[ticket.slot] = op;
        settle(entry);
      end
      open_dma[ticket.key] = ticket;
      return ticket;
    endfunction

    function void dma_write_end(lnc_ref_ticket ticket, bit performed);
      lnc_ref_line entry;
      entry = get_line(ticket.line);
      open_dma.delete(ticket.key);
      if (ticket.slot >= 0) resolve(entry, ticket.slot, performed, 1'b0, '0, ticket.what);
      if (performed) stores_ordered++;
    endfunction

    function lnc_ref_ticket dma_read_begin(string what, line_addr_t line,
                                           int unsigned ahead = 0);
      lnc_ref_ticket ticket;
      lnc_ref_line   entry;
      entry = get_line(line);
      ticket = new();
      ticket.key = next_dma_key++;
      ticket.agent = DmaAgent;
      ticket.what = $sformatf("%s line 0x%010h (issued cycle %0d)", what, addr_of(line), cycle);
      ticket.start = cycle;
      ticket.ahead = ahead;
      ticket.line = line;
      ticket.slot = -1;
      ticket.has_request = 1'b0;
      ticket.observer = watch(entry, ticket.what);
      open_dma[ticket.key] = ticket;
      return ticket;
    endfunction

    function void dma_read_check(lnc_ref_ticket ticket, line_data_t data, line_mask_t mask);
      check_load(get_line(ticket.line), ticket.observer, data, mask, ticket.what);
    endfunction

    function void dma_read_end(lnc_ref_ticket ticket);
      unwatch(get_line(ticket.line), ticket.observer);
      open_dma.delete(ticket.key);
    endfunction

    // Memory side: every committed line must be a value the line once had
    function void memory_write(line_addr_t line, line_data_t value);
      lnc_ref_line entry;
      if (in_state_region(cfg, addr_of(line))) return;
      entry = get_line(line);
      memory_writes_checked++;
      if (entry.history.exists($sformatf("%h", value))) return;
      if (entry.has_value(value)) return;
      violation($sformatf(
                "%s: memory was written with %0h..%0h, which the line never held",
                line_text(
                    line
                ),
                value[511:448],
                value[63:0]
                ));
    endfunction

    // A cluster reset loses every cached copy and every request in flight.
    // Each line starts again from what its memory holds.
    function void restart_line(line_addr_t line, line_data_t memory);
      lines[line] = new(line, memory);
    endfunction

    function void restart();
      lines.delete();
      open_requests.delete();
      open_dma.delete();
      for (int c = 0; c < MaxNodes; c++) reserved[c] = 1'b0;
    endfunction

    // Time and bounds

    function void tick();
      cycle++;
      if (cycle[5:0] != 0) return;
      foreach (lines[line]) begin
        lnc_ref_line entry;
        entry = lines[line];
        for (int c = 0; c < MaxNodes; c++) begin
          if (entry.recall_due[c] != 0 && cycle > entry.recall_due[c] && entry.state[c] != LineI) begin
            violation($sformatf(
                      "%s: core%0d still holds the line %s %0d cycles after %s",
                      line_text(
                          line
                      ),
                      c,
                      state_name(
                          entry.state[c]
                      ),
                      recall_grace,
                      entry.due_reason[c]
                      ));
            entry.recall_due[c] = 0;
          end
        end
      end
      foreach (open_requests[key]) begin
        if (cycle - open_requests[key].start > request_timeout) begin
          violation($sformatf(
                    "%s has not completed after %0d cycles, past the escalation bound",
                    open_requests[key].what,
                    request_timeout
                    ));
          open_requests[key].start = cycle;
        end
      end
      foreach (open_dma[key]) begin
        if (cycle - open_dma[key].start > dma_line_limit(open_dma[key])) begin
          violation($sformatf(
                    "%s has not completed after %0d cycles",
                    open_dma[key].what,
                    dma_line_limit(
                        open_dma[key]
                    )
                    ));
          open_dma[key].start = cycle;
        end
      end
    endfunction

    // A DMA line waits for a slot behind the line operations that the DMA
    // master counted ahead of it, and the bridge's slots each finish one
    // operation within the request bound
    function longint dma_line_limit(lnc_ref_ticket ticket);
      return longint'(ticket.ahead / cfg.bridge_inflight + 1) * request_timeout;
    endfunction

    // End of test

    function int unsigned outstanding();
      return open_requests.size() + open_dma.size();
    endfunction

    function void report_outstanding();
      foreach (open_requests[key]) violation({open_requests[key].what, " never completed"});
      foreach (open_dma[key]) violation({open_dma[key].what, " never completed"});
    endfunction

    // The end of a test is one more load of every line: memory must hold
    // one of the values the line may have now, and nothing may be in flight
    function void compare_memory(line_addr_t line, line_data_t memory);
      lnc_ref_line entry;
      entry = get_line(line);
      if (entry.pending_count() != 0) begin
        violation($sformatf(
                  "%s: %0d writes still unresolved at the end of the test",
                  line_text(
                      line
                  ),
                  entry.pending_count()
                  ));
        return;
      end
      if (!entry.has_value(memory)) begin
        violation($sformatf(
                  "%s: memory holds %0h..%0h at the end of the test; the store order ends with%s",
                  line_text(
                      line
                  ),
                  memory[511:448],
                  memory[63:0],
                  values_text(
                      entry
                  )
                  ));
        return;
      end
      begin
        lnc_ref_candidate kept[$];
        foreach (entry.candidates[i])
        if (entry.candidates[i].value === memory) kept.push_back(entry.candidates[i]);
        entry.candidates = kept;
      end
    endfunction

    function void check_no_holders();
      foreach (lines[line]) begin
        for (int c = 0; c < MaxNodes; c++) begin
          if (lines[line].state[c] != LineI) begin
            violation($sformatf(
                      "%s: core%0d still holds the line %s after the final drain",
                      line_text(
                          line
                      ),
                      c,
                      state_name(
                          lines[line].state[c]
                      )
                      ));
          end
        end
      end
    endfunction

    function void summary();
      $display(
          "lnc_ref_model: %0d lines, %0d loads checked, %0d stores ordered, %0d stale S hits, %0d stores dropped by a DMA write, %0d memory writes checked, at most %0d states of one line, %0d violations",
          lines.size(), loads_checked, stores_ordered, stale_hits, condemned_stores,
          memory_writes_checked, most_states, violation_count);
    endfunction
  endclass

endpackage
