// Node side of the power interface, with timing set by the bench
module tb_lnc_power_node_model (
    input  logic                        clk_i,
    input  logic                        rst_ni,
    input  lnc_pkg::node_power_ctrl_t   power_i,
    output lnc_pkg::node_power_status_t power_o,
    // Timing of the next sequence, in node clock cycles
    input  int unsigned                 drain_delay,
    input  int unsigned                 walk_delay,
    input  int unsigned                 window_delay,
    input  int unsigned                 dip_start,
    input  int unsigned                 dip_length,
    input  int unsigned                 cold_delay,
    input  bit                          idle_before,
    input  bit                          windows_open_before,
    input  bit                          cold_done_sticky
);

  // Requests as the node sees them
  logic        drain_q;
  logic        flush_q;
  logic        cold_q;

  // Progress
  int unsigned drain_timer;
  int unsigned walk_timer;
  int unsigned window_timer;
  int unsigned flush_cycles;
  int unsigned cold_timer;
  logic        quiet_q;
  logic        cold_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drain_q      <= 1'b0;
      flush_q      <= 1'b0;
      cold_q       <= 1'b0;
      drain_timer  <= 0;
      walk_timer   <= 0;
      window_timer <= 0;
      flush_cycles <= 0;
      cold_timer   <= 0;
      quiet_q      <= 1'b0;
      cold_done_q  <= 1'b0;
    end else begin
      drain_q <= power_i.drain;
      flush_q <= power_i.flush;
      cold_q  <= power_i.cold_init;

      // MSHRs finish some cycles after the channel closes
      if (power_i.drain && !drain_q) begin
        drain_timer <= drain_delay;
      end else if (drain_timer != 0) begin
        drain_timer <= drain_timer - 1;
      end

      // The walk, its write-backs and their windows
      if (power_i.flush && !flush_q) begin
        walk_timer   <= walk_delay;
        window_timer <= window_delay;
        flush_cycles <= 0;
      end else begin
        if (walk_timer != 0) walk_timer <= walk_timer - 1;
        if (window_timer != 0) window_timer <= window_timer - 1;
        if (flush_q) flush_cycles <= flush_cycles + 1;
      end

      // Once drained, flushed and closed under a flush, nothing reopens them
      if (flush_q && power_o.drained && power_o.flushed && power_o.windows_closed) begin
        quiet_q <= 1'b1;
      end

      if (power_i.cold_init && !cold_q) begin
        cold_timer <= cold_delay;
      end else if (cold_timer != 0) begin
        cold_timer <= cold_timer - 1;
      end
      if (cold_q && cold_timer == 0) begin
        cold_done_q <= 1'b1;
      end else if (!power_i.cold_init && !cold_done_sticky) begin
        cold_done_q <= 1'b0;
      end
    end
  end

  logic dip;

  assign dip = flush_q && dip_length != 0 && flush_cycles >= dip_start &&
      flush_cycles < dip_start + dip_length;

  always_comb begin
    power_o = '0;
    if (quiet_q) begin
      power_o.drained = 1'b1;
      power_o.flushed = 1'b1;
      power_o.windows_closed = 1'b1;
    end else if (flush_q) begin
      power_o.drained = !dip;
      power_o.flushed = walk_timer == 0;
      power_o.windows_closed = window_timer == 0;
    end else if (drain_q) begin
      power_o.drained = drain_timer == 0;
      power_o.flushed = 1'b0;
      power_o.windows_closed = !windows_open_before;
    end else begin
      power_o.drained = idle_before;
      power_o.flushed = idle_before;
      power_o.windows_closed = !windows_open_before;
    end
    power_o.cold_done = cold_done_q;
  end

endmodule
