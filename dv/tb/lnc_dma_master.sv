// AXI4 master for DMA traffic into the I/O bridge
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_dma_master_pkg;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;

  class lnc_axi_txn;
    bit write;
    axi_ax_t ax;
    axi_data_t data[$];
    axi_strb_t strb[$];

    // Response the slave must give, or any error when accept_error is set
    logic [1:0] expect_resp;
    bit accept_error;

    // Progress
    bit aw_sent;
    int unsigned w_sent;
    int unsigned r_beats;
    logic [1:0] resp;
    bit done;
    longint issued;
    longint finished;

    // Reference model tickets, one per line
    lnc_ref_ticket tickets[line_addr_t];
    int unsigned last_beat[line_addr_t];
    line_data_t read_data[line_addr_t];
    line_mask_t read_mask[line_addr_t];
    bit read_error[line_addr_t];

    function string describe();
      return $sformatf(
          "DMA %s id %0d addr 0x%010h len %0d size %0d %s%s",
          write ? "write" : "read",
          ax.id,
          ax.addr,
          ax.len,
          ax.size,
          axi_burst_name(
              ax.burst
          ),
          ax.lock ? " exclusive" : ""
      );
    endfunction
  endclass

  class lnc_dma_master;
    virtual lnc_axi_if vif;
    string name;
    cfg_t cfg;
    lnc_ref_model ref_model;
    longint cycle;

    // Settings
    int unsigned max_outstanding;
    int unsigned w_early_percent;
    int unsigned valid_gap_percent;
    lnc_backpressure b_ready;
    lnc_backpressure r_ready;

    lnc_axi_txn aw_queue[$];
    lnc_axi_txn w_queue[$];
    lnc_axi_txn ar_queue[$];
    lnc_axi_txn writes_open[axi_id_t][$];
    lnc_axi_txn reads_open[axi_id_t][$];
    int unsigned in_flight;

    // Writes in flight per line, bounded so that the reference model's
    // set of possible values stays small
    int unsigned line_writes[line_addr_t];
    int unsigned max_line_writes;

    // Statistics
    int unsigned writes_done;
    int unsigned reads_done;
    int unsigned errors_seen;

    function new(string name, cfg_t cfg, virtual lnc_axi_if vif);
      this.name = name;
      this.cfg = cfg;
      this.vif = vif;
      ref_model = null;
      cycle = 0;
      max_outstanding = 16;
      max_line_writes = 3;
      w_early_percent = 0;
      valid_gap_percent = 0;
      b_ready = new(100);
      r_ready = new(100);
      in_flight = 0;
      writes_done = 0;
      reads_done = 0;
      errors_seen = 0;
    endfunction

    function void set_backpressure(int unsigned ready_percent);
      b_ready = new(ready_percent);
      r_ready = new(ready_percent);
    endfunction

    // Transaction construction

    function lnc_axi_txn make(bit write, axi_id_t id, addr_t addr, int unsigned len,
                              int unsigned size, logic [1:0] burst);
      lnc_axi_txn txn;
      txn = new();
      txn.write = write;
      txn.ax = '0;
      txn.ax.id = id;
      txn.ax.addr = addr;
      txn.ax.len = 8'(len);
      txn.ax.size = 3'(size);
      txn.ax.burst = burst;
      txn.ax.cache = 4'b0011;
      txn.expect_resp = AxiRespOkay;
      txn.accept_error = 1'b0;
      txn.aw_sent = 1'b0;
      txn.w_sent = 0;
      txn.r_beats = 0;
      txn.done = 1'b0;
      if (write) begin
        for (int n = 0; n <= int'(len); n++) begin
          axi_data_t value;
          for (int w = 0; w < AxiDataWidth / 32; w++) value[w*32+:32] = $urandom;
          txn.data.push_back(value);
          txn.strb.push_back(axi_beat_lanes(txn.ax, n));
        end
      end
      return txn;
    endfunction

    // A random legal burst starting inside [base, base + span)
    function lnc_axi_txn make_random(bit write, addr_t base, addr_t span, bit allow_fixed,
                                     bit allow_exclusive);
      lnc_axi_txn txn;
      int unsigned size;
      int unsigned len;
      int unsigned kind;
      logic [1:0] burst;
      addr_t addr;
      addr_t bytes;
      size  = pick(0, 5);
      bytes = addr_t'(1 << size);
      kind  = pick(0, 99);
      burst = AxiBurstIncr;
      if (kind < 15) burst = AxiBurstWrap;
      else if (allow_fixed && kind < 20) burst = AxiBurstFixed;
      case (burst)
        AxiBurstWrap: len = (1 << pick(1, 4)) - 1;
        AxiBurstFixed: len = pick(0, 3);
        default: len = chance(50) ? pick(0, 3) : pick(0, 15);
      endcase
      addr = base + (addr_t'({$urandom, $urandom}) % span);
      if (burst == AxiBurstWrap || chance(50)) addr = addr & ~(bytes - 1);
      if (burst == AxiBurstIncr) begin
        // Keep INCR inside its 4 KiB page
        addr_t page_left;
        page_left = 40'h1000 - (addr & 40'hfff);
        while (len > 0 && ((addr & ~(bytes - 1)) & 40'hfff) + addr_t'(len + 1) * bytes > 40'h1000)
        len--;
        if (bytes > page_left) addr = addr & ~(bytes - 1);
      end
      txn = make(write, axi_id_t'(pick(0, (1 << AxiIdWidth) - 1)), addr, len, size, burst);
      if (allow_exclusive && burst != AxiBurstFixed && chance(10)) begin
        addr_t total;
        total = bytes * addr_t'(len + 1);
        if (total <= 128 && (total & (total - 1)) == 0) begin
          txn.ax.lock = 1'b1;
          txn.ax.addr = txn.ax.addr & ~(total - 1);
          txn.strb.delete();
          for (int n = 0; n <= int'(len); n++) txn.strb.push_back(axi_beat_lanes(txn.ax, n));
        end
      end
      if (write) begin
        // Sparse strobes inside the beat's lanes now and then
        foreach (txn.strb[n])
        if (chance(20)) txn.strb[n] = txn.strb[n] & axi_strb_t'({$urandom, $urandom});
      end
      return txn;
    endfunction

    // Response rules of the I/O bridge: SLVERR for a burst the bridge does
    // not take, which wins over DECERR for a line outside memory or in a
    // state region
    function void expect_bridge(lnc_axi_txn txn);
      bit wrap_legal;
      bit decode_error;
      wrap_legal = txn.ax.len inside {8'd1, 8'd3, 8'd7, 8'd15} &&
          (txn.ax.addr & addr_t'(axi_bytes(txn.ax.size) - 1)) == 0;
      decode_error = 1'b0;
      for (int n = 0; n <= int'(txn.ax.len); n++) begin
        addr_t addr;
        addr = axi_beat_addr(txn.ax, n);
        if (!in_memory(cfg, addr) || in_state_region(cfg, addr)) decode_error = 1'b1;
      end
      if (txn.ax.burst inside {AxiBurstFixed, 2'b11} || txn.ax.size > 3'd5 ||
          (txn.ax.burst == AxiBurstWrap && !wrap_legal)) begin
        txn.expect_resp = AxiRespSlverr;
      end else if (decode_error) begin
        txn.expect_resp = AxiRespDecerr;
      end else begin
        txn.expect_resp = AxiRespOkay;
      end
    endfunction

    function void lines_of(lnc_axi_txn txn, ref line_addr_t lines[$]);
      lines.delete();
      for (int n = 0; n <= int'(txn.ax.len); n++) begin
        line_addr_t line;
        line = line_of(axi_lane_base(txn.ax, n));
        if (lines.size() == 0 || lines[lines.size()-1] != line) lines.push_back(line);
      end
    endfunction

    function bit line_room(lnc_axi_txn txn);
      line_addr_t lines[$];
      if (!txn.write) return 1'b1;
      lines_of(txn, lines);
      foreach (lines[i])
      if (line_writes.exists(lines[i]) && line_writes[lines[i]] >= max_line_writes) return 1'b0;
      return 1'b1;
    endfunction

    function void submit(lnc_axi_txn txn);
      txn.issued = cycle;
      if (txn.write) begin
        line_addr_t lines[$];
        lines_of(txn, lines);
        foreach (lines[i]) begin
          if (!line_writes.exists(lines[i])) line_writes[lines[i]] = 0;
          line_writes[lines[i]]++;
        end
        aw_queue.push_back(txn);
        w_queue.push_back(txn);
      end else begin
        ar_queue.push_back(txn);
      end
    endfunction

    // Submit once the lines the burst writes have room
    task submit_when_free(lnc_axi_txn txn);
      while (!line_room(txn)) @(posedge vif.clk_i);
      submit(txn);
    endtask

    task wait_done(lnc_axi_txn txn);
      while (!txn.done) @(posedge vif.clk_i);
    endtask

    function int unsigned pending();
      return aw_queue.size() + ar_queue.size() + in_flight;
    endfunction

    // Reference model hooks

    function void open_tickets(lnc_axi_txn txn);
      line_addr_t order[$];
      int unsigned queued;
      int unsigned ahead[line_addr_t];
      for (int n = 0; n <= int'(txn.ax.len); n++) begin
        addr_t base;
        base = axi_lane_base(txn.ax, n);
        txn.last_beat[line_of(base)] = n;
      end
      if (ref_model == null) return;

      // Line operations each line may wait behind. Before each earlier line
      // of the burst, every slot of the bridge can also go to a line of a
      // later burst of the other kind (reads and writes take turns on a
      // contested slot, and reads take the slots that free while a write
      // gathers its next line). A write line is seen to complete only at the
      // burst's B response, so it waits as long as the burst's last line.
      foreach (txn.last_beat[line]) order.push_back(line);
      order.sort() with (txn.last_beat[item]);
      queued = ref_model.open_dma.size();
      foreach (order[place]) begin
        ahead[order[place]] = queued + (cfg.bridge_inflight + 1) *
            (txn.write ? order.size() - 1 : place);
      end
      if (txn.write) begin
        line_data_t data[line_addr_t];
        line_mask_t mask[line_addr_t];
        foreach (txn.data[n]) begin
          addr_t base;
          axi_strb_t strobes;
          line_addr_t line;
          int unsigned half;
          base = axi_lane_base(txn.ax, n);
          line = line_of(base);
          half = offset_of(base) / AxiStrbWidth;
          strobes = txn.strb[n] & axi_beat_lanes(txn.ax, n);
          if (!data.exists(line)) begin
            data[line] = '0;
            mask[line] = '0;
          end
          for (int b = 0; b < AxiStrbWidth; b++) begin
            if (strobes[b]) begin
              data[line][(half*AxiStrbWidth+b)*8+:8] = txn.data[n][b*8+:8];
              mask[line][half*AxiStrbWidth+b] = 1'b1;
            end
          end
        end
        foreach (data[line]) begin
          if (mask[line] != 0 && in_memory(cfg, addr_of(line))) begin
            txn.tickets[line] =
                ref_model.dma_write_begin(txn.describe(), line, data[line], mask[line],
                                          ahead[line]);
          end
        end
      end else begin
        foreach (txn.last_beat[line]) begin
          if (in_memory(cfg, addr_of(line))) begin
            txn.tickets[line] = ref_model.dma_read_begin(txn.describe(), line, ahead[line]);
            txn.read_data[line] = '0;
            txn.read_mask[line] = '0;
            txn.read_error[line] = 1'b0;
          end
        end
      end
    endfunction

    function bit resp_ok(lnc_axi_txn txn, logic [1:0] resp);
      if (resp == txn.expect_resp) return 1'b1;
      return txn.accept_error && resp inside {AxiRespSlverr, AxiRespDecerr};
    endfunction

    function void take_b(axi_b_t b);
      lnc_axi_txn txn;
      if (!writes_open.exists(b.id) || writes_open[b.id].size() == 0) begin
        $error("%s: B for ID %0d with no write outstanding", name, b.id);
        return;
      end
      txn = writes_open[b.id].pop_front();
      if (txn.w_sent <= txn.ax.len) begin
        $error("%s: B for %s before its last W beat", name, txn.describe());
      end
      if (!resp_ok(txn, b.resp)) begin
        $error("%s: %s answered %0d, expected %0d", name, txn.describe(), b.resp, txn.expect_resp);
      end
      if (b.resp != AxiRespOkay) errors_seen++;
      txn.resp = b.resp;
      begin
        line_addr_t lines[$];
        lines_of(txn, lines);
        foreach (lines[i]) begin
          line_writes[lines[i]]--;
          if (line_writes[lines[i]] == 0) line_writes.delete(lines[i]);
        end
      end
      if (ref_model != null) begin
        foreach (txn.tickets[line])
        ref_model.dma_write_end(txn.tickets[line], b.resp == AxiRespOkay);
      end
      txn.done = 1'b1;
      txn.finished = cycle;
      in_flight--;
      writes_done++;
    endfunction

    function void take_r(axi_r_t r);
      lnc_axi_txn txn;
      int unsigned beat;
      addr_t base;
      line_addr_t line;
      axi_strb_t lanes;
      int unsigned half;
      if (!reads_open.exists(r.id) || reads_open[r.id].size() == 0) begin
        $error("%s: R beat for ID %0d with no read outstanding", name, r.id);
        return;
      end
      txn  = reads_open[r.id][0];
      beat = txn.r_beats;
      txn.r_beats++;
      if (r.last != (beat == txn.ax.len)) begin
        $error("%s: RLAST %0d on beat %0d of %s", name, r.last, beat, txn.describe());
      end
      if (!resp_ok(txn, r.resp)) begin
        $error("%s: %s beat %0d answered %0d, expected %0d", name, txn.describe(), beat, r.resp,
               txn.expect_resp);
      end
      if (r.resp != AxiRespOkay && beat == txn.ax.len) errors_seen++;
      base  = axi_lane_base(txn.ax, beat);
      line  = line_of(base);
      half  = offset_of(base) / AxiStrbWidth;
      lanes = axi_beat_lanes(txn.ax, beat);
      if (txn.tickets.exists(line)) begin
        if (r.resp != AxiRespOkay) txn.read_error[line] = 1'b1;
        if (txn.ax.burst == AxiBurstFixed) begin
          txn.read_data[line] = '0;
          txn.read_mask[line] = '0;
        end
        for (int b = 0; b < AxiStrbWidth; b++) begin
          if (lanes[b]) begin
            txn.read_data[line][(half*AxiStrbWidth+b)*8+:8] = r.data[b*8+:8];
            txn.read_mask[line][half*AxiStrbWidth+b] = 1'b1;
          end
        end
        // FIXED bursts reread the same bytes, so each beat is its own load
        if (!txn.read_error[line] && (txn.ax.burst == AxiBurstFixed || beat == txn.last_beat[line])) begin
          ref_model.dma_read_check(txn.tickets[line], txn.read_data[line], txn.read_mask[line]);
        end
        if (beat == txn.last_beat[line]) ref_model.dma_read_end(txn.tickets[line]);
      end
      if (beat >= txn.ax.len) begin
        void'(reads_open[r.id].pop_front());
        txn.resp = r.resp;
        txn.done = 1'b1;
        txn.finished = cycle;
        in_flight--;
        reads_done++;
      end
    endfunction

    function void step();
      axi_req_t next;
      cycle++;
      next = vif.req;

      if (vif.req.aw_valid && vif.rsp.aw_ready) begin
        lnc_axi_txn txn;
        txn = aw_queue.pop_front();
        txn.aw_sent = 1'b1;
        open_tickets(txn);
        writes_open[txn.ax.id].push_back(txn);
        in_flight++;
      end
      if (vif.req.w_valid && vif.rsp.w_ready) begin
        w_queue[0].w_sent++;
        if (w_queue[0].w_sent > w_queue[0].ax.len) void'(w_queue.pop_front());
      end
      if (vif.req.ar_valid && vif.rsp.ar_ready) begin
        lnc_axi_txn txn;
        txn = ar_queue.pop_front();
        open_tickets(txn);
        reads_open[txn.ax.id].push_back(txn);
        in_flight++;
      end
      if (vif.rsp.b_valid && vif.req.b_ready) take_b(vif.rsp.b);
      if (vif.rsp.r_valid && vif.req.r_ready) take_r(vif.rsp.r);

      // Address channels
      if (!(vif.req.aw_valid && !vif.rsp.aw_ready)) begin
        next.aw_valid = aw_queue.size() > 0 && in_flight < max_outstanding &&
            !chance(valid_gap_percent);
        if (next.aw_valid) next.aw = aw_queue[0].ax;
      end
      if (!(vif.req.ar_valid && !vif.rsp.ar_ready)) begin
        next.ar_valid = ar_queue.size() > 0 && in_flight < max_outstanding &&
            !chance(valid_gap_percent);
        if (next.ar_valid) next.ar = ar_queue[0].ax;
      end

      // Write data follows AW order, and may lead its AW when allowed
      if (!(vif.req.w_valid && !vif.rsp.w_ready)) begin
        next.w_valid = 1'b0;
        if (w_queue.size() > 0 && !chance(valid_gap_percent)) begin
          lnc_axi_txn txn;
          txn = w_queue[0];
          if (txn.aw_sent || (next.aw_valid && next.aw == txn.ax) || chance(
                  w_early_percent
              ) || txn.w_sent > 0) begin
            next.w_valid = 1'b1;
            next.w.data  = txn.data[txn.w_sent];
            next.w.strb  = txn.strb[txn.w_sent];
            next.w.last  = txn.w_sent == txn.ax.len;
          end
        end
      end

      next.b_ready = b_ready.ready();
      next.r_ready = r_ready.ready();
      vif.req <= next;
    endfunction

    function void reset_outputs();
      axi_req_t idle;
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
      $display("%s: %0d writes and %0d reads completed, %0d error responses", name, writes_done,
               reads_done, errors_seen);
    endfunction
  endclass

endpackage
// verilator lint_on DECLFILENAME
