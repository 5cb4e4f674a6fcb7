// AXI4 memory model for the home testbench: set latency, random ready, injected errors
module tb_lnc_home_mem #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
) (
    input  logic              clk_i,
    input  logic              rst_ni,
    input  lnc_pkg::axi_req_t axi_req_i,
    output lnc_pkg::axi_rsp_t axi_rsp_o
);

  import lnc_pkg::*;

  typedef logic [AxiDataWidth-1:0] beat_t;

  typedef struct {
    axi_ax_t ax;
    int      due;
    bit      error;
  } pending_t;

  // Settings, changed by the bench
  int ready_percent = 80;
  int latency = 10;
  // Lines whose reads or writes answer SLVERR; writes still land
  bit read_poison[line_addr_t];
  bit write_poison[line_addr_t];
  int state_writes_done = 0;
  int line_writes_done = 0;
  // Holds AW and W ready low
  bit hold_writes = 0;
  int data_reads = 0;
  // Reads of state entries still to answer SLVERR, and those answered so far
  int state_read_errors = 0;
  int state_errors_done = 0;
  // State entries, by address, whose every read answers SLVERR
  bit dead_entry[addr_t];
  int dead_reads = 0;

  beat_t beats[logic [AddrWidth-1:0]];

  function automatic beat_t initial_beat(addr_t beat_addr);
    return {8{32'h5A00_0000 ^ 32'(beat_addr)}};
  endfunction

  function automatic beat_t read_beat(addr_t beat_addr);
    if (beats.exists(beat_addr)) return beats[beat_addr];
    return initial_beat(beat_addr);
  endfunction

  function automatic line_data_t read_line(line_addr_t line);
    addr_t base;
    base = addr_t'({line, 6'b0});
    return {read_beat(base + 32), read_beat(base)};
  endfunction

  axi_ax_t aw_queue[$];
  axi_w_t w_queue[$];
  pending_t b_queue[$];
  pending_t r_queue[$];
  int cycle = 0;
  int r_beat = 0;
  logic aw_ready, w_ready, ar_ready;

  always_comb begin
    axi_rsp_o = '0;
    axi_rsp_o.aw_ready = aw_ready;
    axi_rsp_o.w_ready = w_ready;
    axi_rsp_o.ar_ready = ar_ready;
    if (b_queue.size() > 0 && b_queue[0].due <= cycle) begin
      axi_rsp_o.b_valid = 1'b1;
      axi_rsp_o.b.id = b_queue[0].ax.id;
      axi_rsp_o.b.resp = write_poison.exists(line_addr_t'(b_queue[0].ax.addr >> 6)) ?
          AxiRespSlverr : AxiRespOkay;
    end
    if (r_queue.size() > 0 && r_queue[0].due <= cycle) begin
      axi_rsp_o.r_valid = 1'b1;
      axi_rsp_o.r.id = r_queue[0].ax.id;
      axi_rsp_o.r.data = read_beat(r_queue[0].ax.addr + addr_t'(32 * r_beat));
      axi_rsp_o.r.resp = read_poison.exists(line_addr_t'(r_queue[0].ax.addr >> 6)) ||
          r_queue[0].error ? AxiRespSlverr : AxiRespOkay;
      axi_rsp_o.r.last = r_beat == int'(r_queue[0].ax.len);
    end
  end

  // Write data lands when its B response is taken
  task automatic apply_write(axi_ax_t ax);
    for (int k = 0; k <= int'(ax.len); k++) begin
      axi_w_t w;
      addr_t  beat_addr;
      beat_t  old_beat;
      w = w_queue.pop_front();
      beat_addr = ax.addr + addr_t'(32 * k);
      old_beat = read_beat(beat_addr);
      for (int b = 0; b < 32; b++) begin
        if (w.strb[b]) old_beat[8*b+:8] = w.data[8*b+:8];
      end
      beats[beat_addr] = old_beat;
    end
    if (in_state_region(Cfg, ax.addr)) state_writes_done++;
    else line_writes_done++;
  endtask

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_queue.delete();
      b_queue.delete();
      r_queue.delete();
      r_beat   <= 0;
      aw_ready <= 1'b0;
      w_ready  <= 1'b0;
      ar_ready <= 1'b0;
      state_writes_done = 0;
      line_writes_done  = 0;
    end else begin
      cycle++;
      if (axi_req_i.aw_valid && aw_ready) aw_queue.push_back(axi_req_i.aw);
      if (axi_req_i.w_valid && w_ready) begin
        w_queue.push_back(axi_req_i.w);
        if (axi_req_i.w.last) begin
          pending_t p;
          p.ax = aw_queue.pop_front();
          p.due = cycle + latency;
          p.error = 1'b0;
          b_queue.push_back(p);
        end
      end
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) begin
        pending_t p;
        p = b_queue.pop_front();
        apply_write(p.ax);
      end
      if (axi_req_i.ar_valid && ar_ready) begin
        pending_t p;
        p.ax = axi_req_i.ar;
        p.due = cycle + latency;
        p.error = 1'b0;
        if (in_state_region(Cfg, axi_req_i.ar.addr) && state_read_errors > 0) begin
          p.error = 1'b1;
          state_read_errors--;
          state_errors_done++;
        end
        if (dead_entry.exists(axi_req_i.ar.addr)) begin
          p.error = 1'b1;
          dead_reads++;
        end
        r_queue.push_back(p);
        if (!in_state_region(Cfg, axi_req_i.ar.addr)) data_reads++;
      end
      if (axi_rsp_o.r_valid && axi_req_i.r_ready) begin
        if (axi_rsp_o.r.last) begin
          void'(r_queue.pop_front());
          r_beat <= 0;
        end else begin
          r_beat <= r_beat + 1;
        end
      end
      aw_ready <= ($urandom_range(99) < ready_percent) && aw_queue.size() < 8 && !hold_writes;
      w_ready  <= ($urandom_range(99) < ready_percent) && aw_queue.size() > 0 && !hold_writes;
      ar_ready <= $urandom_range(99) < ready_percent;
    end
  end

endmodule
