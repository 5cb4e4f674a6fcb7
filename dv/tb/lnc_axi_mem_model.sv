// AXI4 slave memory behind each home
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_axi_mem_model_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;
  import lnc_reissue_bound_pkg::Unlimited;

  class lnc_axi_error_rule;
    addr_t low;
    addr_t high;
    bit write;
    logic [1:0] resp;
    int count;
    int unsigned answered;
  endclass

  class lnc_axi_slow_rule;
    addr_t low;
    addr_t high;
    int unsigned latency;
  endclass

  class lnc_axi_mem_burst;
    axi_ax_t ax;
    bit slow;
    axi_w_t beats[$];
    logic [1:0] resp;
    longint due;
    longint start;
    longint deadline;
    bit checked;
    int unsigned beat;
    bit presented;
    axi_data_t data;
    axi_data_t snapshot[$];
  endclass

  class lnc_axi_mem_model;
    virtual lnc_axi_if vif;
    string name;
    cfg_t cfg;
    lnc_ref_model ref_model;
    longint cycle;

    // Settings
    int unsigned read_latency;
    int unsigned write_latency;
    int unsigned extra_latency;
    int unsigned response_gap_percent;
    bit commit_at_response;
    bit snapshot_reads;
    bit reorder_ids;
    bit keep_limits;
    int unsigned max_outstanding;
    lnc_backpressure aw_ready;
    lnc_backpressure w_ready;
    lnc_backpressure ar_ready;

    // Contents, one entry per 32-byte beat
    axi_data_t contents[addr_t];

    lnc_axi_error_rule rules[$];
    lnc_axi_slow_rule slow_rules[$];

    // A failed read of a state entry, after which the home may hold a given-up
    // entry until the next cluster reset
    bit state_read_failed;
    axi_ax_t aw_queue[$];
    axi_w_t w_queue[$];
    lnc_axi_mem_burst writes[$];
    lnc_axi_mem_burst reads[$];
    lnc_axi_mem_burst b_current;
    lnc_axi_mem_burst r_current;

    // Deadlines of the addresses not yet taken, and of those of aw_queue
    longint ar_since;
    longint aw_since;
    longint ar_limit;
    longint aw_limit;
    longint aw_deadlines[$];
    longint aw_starts[$];

    // Statistics
    int unsigned read_bursts;
    int unsigned write_bursts;
    int unsigned error_responses;
    int unsigned peak_outstanding;
    longint last_activity;
    int unsigned late_responses;
    longint latest_read;
    longint latest_write;
    int unsigned slow_reads_done;

    function new(string name, cfg_t cfg, virtual lnc_axi_if vif);
      this.name = name;
      this.cfg = cfg;
      this.vif = vif;
      ref_model = null;
      cycle = 0;
      read_latency = 20;
      write_latency = 4;
      extra_latency = 0;
      response_gap_percent = 0;
      commit_at_response = 1'b1;
      snapshot_reads = 1'b0;
      reorder_ids = 1'b1;
      keep_limits = 1'b0;
      max_outstanding = 64;
      aw_ready = new(100);
      w_ready = new(100);
      ar_ready = new(100);
      b_current = null;
      r_current = null;
      read_bursts = 0;
      write_bursts = 0;
      error_responses = 0;
      peak_outstanding = 0;
      last_activity = 0;
      late_responses = 0;
      latest_read = 0;
      latest_write = 0;
      slow_reads_done = 0;
      ar_since = -1;
      aw_since = -1;
    endfunction

    // Random ready on every channel and gaps between response beats
    function void set_backpressure(int unsigned ready_percent, int unsigned gap_percent);
      aw_ready = new(ready_percent);
      w_ready = new(ready_percent);
      ar_ready = new(ready_percent);
      response_gap_percent = gap_percent;
    endfunction

    // Latency limits of the Interface document, kept whatever the settings.
    // A read ends with its last beat and a write with its B response,
    // counted from the first cycle of the address valid. Cycles in which the
    // home holds back data or a ready are not counted.

    function longint stall_cycles(lnc_backpressure channel);
      return channel.ready_percent >= 100 ? 1 : longint'(channel.max_stall) + 1;
    endfunction

    // Beats that can be queued ahead of a response once it is urgent
    function longint read_drain();
      return 2 * longint'(cfg.mem_outstanding) + 6;
    endfunction

    function longint write_drain();
      return 3 * longint'(cfg.mem_outstanding) + 8;
    endfunction

    function longint read_limit_for(int unsigned latency);
      return stall_cycles(ar_ready) + latency + extra_latency + read_drain() + 2;
    endfunction

    function longint read_limit();
      return read_limit_for(read_latency);
    endfunction

    function longint write_limit();
      return stall_cycles(aw_ready) + ((write_latency == 0) ? 1 : write_latency) + extra_latency +
          write_drain() + 2;
    endfunction

    // The limits hold for a home's traffic, bursts of one line with at most
    // Cfg.mem_outstanding of them open, and only where the environment asks
    // for them
    function bit within_shape(lnc_axi_mem_burst burst);
      return keep_limits && burst.ax.len <= 1 && outstanding() <= cfg.mem_outstanding + 1;
    endfunction

    // Answer the next count bursts that touch [low, high] with resp, or
    // every such burst while count is negative
    function void inject_error(addr_t low, addr_t high, bit write, logic [1:0] resp, int count = 1);
      lnc_axi_error_rule rule;
      rule = new();
      rule.low = low;
      rule.high = high;
      rule.write = write;
      rule.resp = resp;
      rule.count = count;
      rule.answered = 0;
      rules.push_back(rule);
    endfunction

    // Reads that touch [low, high] take latency cycles instead of
    // read_latency, and their deadline moves out to match
    function void slow_reads(addr_t low, addr_t high, int unsigned latency);
      lnc_axi_slow_rule rule;
      rule = new();
      rule.low = low;
      rule.high = high;
      rule.latency = latency;
      slow_rules.push_back(rule);
    endfunction

    function void clear_slow_reads();
      slow_rules.delete();
    endfunction

    function int slow_latency(axi_ax_t ax);
      addr_t last;
      int latency;
      last = ax.addr + addr_t'(burst_bytes(ax)) - 1;
      latency = -1;
      foreach (slow_rules[i]) begin
        if (ax.addr <= slow_rules[i].high && last >= slow_rules[i].low &&
            int'(slow_rules[i].latency) > latency)
          latency = int'(slow_rules[i].latency);
      end
      return latency;
    endfunction

    // Backdoor access

    function axi_data_t peek_beat(addr_t addr);
      addr_t key;
      key = addr >> 5;
      if (contents.exists(key)) return contents[key];
      return initial_beat(addr);
    endfunction

    function line_data_t peek_line(line_addr_t line);
      return {peek_beat(addr_of(line) + 40'd32), peek_beat(addr_of(line))};
    endfunction

    function void poke_line(line_addr_t line, line_data_t value);
      contents[addr_of(line)>>5] = value[255:0];
      contents[(addr_of(line)+40'd32)>>5] = value[511:256];
    endfunction

    // Burst bookkeeping

    function int unsigned burst_bytes(axi_ax_t ax);
      return axi_bytes(ax.size) * (int'(ax.len) + 1);
    endfunction

    function logic [1:0] decide_resp(axi_ax_t ax, bit write);
      addr_t last;
      last = ax.addr + addr_t'(burst_bytes(ax)) - 1;
      if (!in_memory(cfg, ax.addr) || !in_memory(cfg, last)) return AxiRespDecerr;
      foreach (rules[i]) begin
        if (rules[i].write == write && rules[i].count != 0 && ax.addr <= rules[i].high &&
            last >= rules[i].low) begin
          if (rules[i].count > 0) rules[i].count--;
          rules[i].answered++;
          if (!write && rules[i].resp != AxiRespOkay && in_state_region(cfg, ax.addr))
            state_read_failed = 1'b1;
          return rules[i].resp;
        end
      end
      return AxiRespOkay;
    endfunction

    function void commit(lnc_axi_mem_burst burst);
      line_addr_t touched[$];
      foreach (burst.beats[n]) begin
        addr_t base;
        axi_strb_t strobes;
        axi_data_t value;
        base = axi_lane_base(burst.ax, n);
        strobes = burst.beats[n].strb & axi_beat_lanes(burst.ax, n);
        value = peek_beat(base);
        for (int b = 0; b < AxiStrbWidth; b++) begin
          if (strobes[b]) value[b*8+:8] = burst.beats[n].data[b*8+:8];
        end
        contents[base>>5] = value;
        if (strobes != 0 && (touched.size() == 0 || touched[touched.size()-1] != line_of(
                base
            ))) begin
          touched.push_back(line_of(base));
        end
      end
      if (ref_model != null) begin
        foreach (touched[i]) ref_model.memory_write(touched[i], peek_line(touched[i]));
      end
    endfunction

    // The oldest burst of each ID may respond; pick one of them. Near a
    // deadline the head with the earliest deadline goes first, due or not,
    // so the limit holds.
    function int choose(lnc_axi_mem_burst queue[$], bit urgent);
      int heads[$];
      int earliest;
      bit seen[axi_id_t];
      earliest = -1;
      foreach (queue[i]) begin
        if (seen.exists(queue[i].ax.id)) continue;
        seen[queue[i].ax.id] = 1'b1;
        if (earliest < 0 || queue[i].deadline < queue[earliest].deadline) earliest = i;
        if (queue[i].due <= cycle) heads.push_back(i);
        if (!reorder_ids) break;
      end
      if (urgent) return earliest;
      if (heads.size() == 0) return -1;
      return heads[$urandom%heads.size()];
    endfunction

    // A limit stays in force while a burst taken under it is open
    function longint read_limit_in_force();
      longint limit;
      limit = read_limit();
      if (ar_since >= 0 && ar_limit > limit) limit = ar_limit;
      if (r_current != null && r_current.deadline - r_current.start > limit)
        limit = r_current.deadline - r_current.start;
      foreach (reads[i])
      if (reads[i].deadline - reads[i].start > limit) limit = reads[i].deadline - reads[i].start;
      return limit;
    endfunction

    function longint write_limit_in_force();
      longint limit;
      limit = write_limit();
      if (aw_since >= 0 && aw_limit > limit) limit = aw_limit;
      if (b_current != null && b_current.deadline - b_current.start > limit)
        limit = b_current.deadline - b_current.start;
      foreach (writes[i])
      if (writes[i].deadline - writes[i].start > limit)
        limit = writes[i].deadline - writes[i].start;
      foreach (aw_deadlines[i])
      if (aw_deadlines[i] - aw_starts[i] > limit) limit = aw_deadlines[i] - aw_starts[i];
      return limit;
    endfunction

    // A burst of one ID never has an earlier deadline than an older one,
    // which only a lowered limit could give it
    function void keep_id_order(lnc_axi_mem_burst burst, lnc_axi_mem_burst queue[$],
                                lnc_axi_mem_burst current);
      if (current != null && current.ax.id == burst.ax.id && current.deadline > burst.deadline)
        burst.deadline = current.deadline;
      foreach (queue[i])
      if (queue[i].ax.id == burst.ax.id && queue[i].deadline > burst.deadline)
        burst.deadline = queue[i].deadline;
    endfunction

    function longint read_slack();
      longint slack;
      slack = Unlimited;
      if (r_current != null) slack = r_current.deadline - cycle;
      foreach (reads[i]) if (reads[i].deadline - cycle < slack) slack = reads[i].deadline - cycle;
      return slack;
    endfunction

    function longint write_slack();
      longint slack;
      slack = Unlimited;
      if (b_current != null) slack = b_current.deadline - cycle;
      foreach (writes[i])
      if (writes[i].deadline - cycle < slack) slack = writes[i].deadline - cycle;
      foreach (aw_deadlines[i])
      if (aw_deadlines[i] - cycle < slack) slack = aw_deadlines[i] - cycle;
      return slack;
    endfunction

    function void finish_burst(lnc_axi_mem_burst burst, bit write);
      longint taken;
      taken = cycle - burst.start;
      if (burst.checked && cycle > burst.deadline) begin
        late_responses++;
        $error("%s: %s of 0x%010h answered %0d cycles after its deadline", name,
               write ? "write" : "read", burst.ax.addr, cycle - burst.deadline);
      end
      if (write && taken > latest_write) latest_write = taken;
      if (!write && taken > latest_read) latest_read = taken;
    endfunction

    function int unsigned outstanding();
      return aw_queue.size() + writes.size() + reads.size() + (b_current != null) + (r_current != null);
    endfunction

    // One clock edge: take the handshakes that just happened, then drive
    function void step();
      axi_rsp_t next;
      bit aw_fire;
      bit w_fire;
      bit ar_fire;
      bit b_fire;
      bit r_fire;
      bit read_urgent;
      bit write_urgent;
      cycle++;
      next = vif.rsp;
      aw_fire = vif.req.aw_valid && vif.rsp.aw_ready;
      w_fire = vif.req.w_valid && vif.rsp.w_ready;
      ar_fire = vif.req.ar_valid && vif.rsp.ar_ready;
      b_fire = vif.rsp.b_valid && vif.req.b_ready;
      r_fire = vif.rsp.r_valid && vif.req.r_ready;
      if (aw_fire || w_fire || ar_fire || b_fire || r_fire) last_activity = cycle;

      // Deadlines run from the first cycle of an address valid, and stand
      // still while the home holds back a response or its write data
      if (vif.req.ar_valid && ar_since < 0) begin
        ar_since = cycle;
        ar_limit = 0;
      end
      if (vif.req.aw_valid && aw_since < 0) begin
        aw_since = cycle;
        aw_limit = 0;
      end
      // A waiting address keeps the longest limit it has seen
      if (ar_since >= 0 && read_limit() > ar_limit) ar_limit = read_limit();
      if (aw_since >= 0 && write_limit() > aw_limit) aw_limit = write_limit();
      if (vif.rsp.r_valid && !vif.req.r_ready) begin
        if (r_current != null) r_current.deadline++;
        foreach (reads[i]) reads[i].deadline++;
      end
      if (vif.rsp.b_valid && !vif.req.b_ready) begin
        if (b_current != null) b_current.deadline++;
        foreach (writes[i]) writes[i].deadline++;
      end
      if (aw_queue.size() > 0 && !vif.req.w_valid) begin
        foreach (aw_deadlines[i]) aw_deadlines[i]++;
      end

      if (aw_fire) begin
        aw_queue.push_back(vif.req.aw);
        aw_deadlines.push_back(aw_since + aw_limit);
        aw_starts.push_back(aw_since);
        aw_since = -1;
      end
      if (w_fire) w_queue.push_back(vif.req.w);
      if (ar_fire) begin
        lnc_axi_mem_burst burst;
        int latency;
        burst = new();
        burst.ax = vif.req.ar;
        burst.resp = decide_resp(vif.req.ar, 1'b0);
        latency = slow_latency(vif.req.ar);
        burst.slow = latency >= 0;
        if (!burst.slow) latency = int'(read_latency);
        burst.due = cycle + latency - 1 + pick(0, extra_latency);
        burst.start = ar_since;
        burst.deadline = ar_since + ar_limit;
        if (burst.slow && ar_since + read_limit_for(latency) > burst.deadline)
          burst.deadline = ar_since + read_limit_for(latency);
        burst.checked = within_shape(burst);
        keep_id_order(burst, reads, r_current);
        burst.beat = 0;
        burst.presented = 1'b0;
        reads.push_back(burst);
        read_bursts++;
        ar_since = -1;
      end

      if (b_fire && b_current.resp != AxiRespOkay) error_responses++;
      if (r_fire && r_current.resp != AxiRespOkay && r_current.beat == r_current.ax.len)
        error_responses++;
      if (b_fire) begin
        if (commit_at_response && b_current.resp == AxiRespOkay) commit(b_current);
        finish_burst(b_current, 1'b1);
        b_current = null;
      end
      if (r_fire) begin
        r_current.beat++;
        r_current.presented = 1'b0;
        if (r_current.beat > r_current.ax.len) begin
          if (r_current.slow) slow_reads_done++;
          finish_burst(r_current, 1'b0);
          r_current = null;
        end
      end

      // Assemble write bursts whose data has all arrived
      while (aw_queue.size() > 0 && w_queue.size() > int'(aw_queue[0].len)) begin
        lnc_axi_mem_burst burst;
        burst = new();
        burst.ax = aw_queue.pop_front();
        burst.deadline = aw_deadlines.pop_front();
        keep_id_order(burst, writes, b_current);
        burst.checked = within_shape(burst);
        burst.start   = aw_starts.pop_front();
        for (int n = 0; n <= int'(burst.ax.len); n++) burst.beats.push_back(w_queue.pop_front());
        burst.resp = decide_resp(burst.ax, 1'b1);
        burst.due  = cycle + ((write_latency == 0) ? 1 : write_latency) + pick(0, extra_latency);
        writes.push_back(burst);
        write_bursts++;
      end
      read_urgent  = keep_limits && read_slack() <= read_drain();
      write_urgent = keep_limits && write_slack() <= write_drain();

      // Write responses
      if (b_current == null && (write_urgent || !chance(response_gap_percent))) begin
        int index;
        index = choose(writes, write_urgent);
        if (index >= 0) begin
          b_current = writes[index];
          writes.delete(index);
          if (!commit_at_response && b_current.resp == AxiRespOkay) commit(b_current);
        end
      end
      next.b_valid = b_current != null;
      if (b_current != null) begin
        next.b.id   = b_current.ax.id;
        next.b.resp = b_current.resp;
      end

      // Read data, one beat per cycle
      if (r_current == null) begin
        int index;
        index = choose(reads, read_urgent);
        if (index >= 0) begin
          r_current = reads[index];
          reads.delete(index);
        end
      end
      next.r_valid = 1'b0;
      if (r_current != null && (r_current.presented || read_urgent || !chance(
              response_gap_percent
          ))) begin
        if (!r_current.presented) begin
          // A snapshot read takes the whole burst from memory at its first beat
          if (snapshot_reads && r_current.beat == 0) begin
            for (int n = 0; n <= int'(r_current.ax.len); n++) begin
              r_current.snapshot.push_back(peek_beat(axi_lane_base(r_current.ax, n)));
            end
          end
          if (r_current.resp != AxiRespOkay) r_current.data = {8{32'hdead_beef}};
          else if (snapshot_reads) r_current.data = r_current.snapshot[r_current.beat];
          else r_current.data = peek_beat(axi_lane_base(r_current.ax, r_current.beat));
          r_current.presented = 1'b1;
        end
        next.r_valid = 1'b1;
        next.r.id = r_current.ax.id;
        next.r.data = r_current.data;
        next.r.resp = r_current.resp;
        next.r.last = r_current.beat == r_current.ax.len;
      end

      // Ready to accept more
      next.aw_ready = aw_ready.ready() && outstanding() < max_outstanding;
      next.w_ready  = w_ready.ready() || write_urgent;
      next.ar_ready = ar_ready.ready() && outstanding() < max_outstanding;
      if (outstanding() > peak_outstanding) peak_outstanding = outstanding();
      vif.rsp <= next;
    endfunction

    function void reset_outputs();
      axi_rsp_t idle;
      idle = '0;
      vif.rsp <= idle;
      aw_queue.delete();
      aw_deadlines.delete();
      aw_starts.delete();
      ar_since = -1;
      aw_since = -1;
      w_queue.delete();
      writes.delete();
      reads.delete();
      b_current = null;
      r_current = null;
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

    function bit idle_for(longint cycles);
      return outstanding() == 0 && w_queue.size() == 0 && cycle - last_activity >= cycles;
    endfunction

    function void summary();
      $display(
          "%s: %0d read bursts, %0d write bursts, %0d error responses, peak %0d outstanding, longest read %0d and write %0d cycles, %0d late",
          name, read_bursts, write_bursts, error_responses, peak_outstanding, latest_read,
          latest_write, late_responses);
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
