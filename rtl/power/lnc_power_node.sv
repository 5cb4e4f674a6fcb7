// Power sequencer of one node. A power-down closes the core request channel,
// waits for the node to drain, flush its L2 and close its transfer windows,
// then puts the stop in bypass, holds the node in reset and stops its clock.
// A wake starts the clock, releases the reset, runs the cold init behind the
// bypass and rejoins the ring. A software reset takes the same path but keeps
// the clock running and wakes at once.
module lnc_power_node #(
    parameter type ctrl_t   = lnc_pkg::node_power_ctrl_t,
    parameter type status_t = lnc_pkg::node_power_status_t
) (
    input  logic                         clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                         down_i,
    input  logic                         reset_i,
    input  status_t                      status_i,
    input  logic                         node_rst_ni,
    output ctrl_t                        ctrl_o,
    output logic                         reset_request_no,
    output lnc_power_pkg::power_report_t report_o
);

  import lnc_power_pkg::*;

  // A status sample is trusted two cycles after the request that it answers,
  // because the node registers its answer and we register it again. A node
  // still in reset has not seen the request, so its cycles do not count.
  localparam int unsigned AgeWidth = 2;
  localparam logic [AgeWidth-1:0] SettleAge = 2;
  localparam logic [AgeWidth-1:0] HoldAge = 2;

  typedef enum logic [3:0] {
    StOn      = 4'd0,
    StDrain   = 4'd1,
    StFlush   = 4'd2,
    StIsolate = 4'd3,
    StReset   = 4'd4,
    StOff     = 4'd5,
    StClockOn = 4'd6,
    StRelease = 4'd7,
    StCold    = 4'd8,
    StRejoin  = 4'd9
  } step_e;

  // Node status, registered
  status_t status_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      status_q <= '0;
    end else begin
      status_q <= status_i;
    end
  end

  // Sequence
  step_e                step_q;
  step_e                step_d;
  logic  [AgeWidth-1:0] age_q;
  logic                 settled;
  logic                 held;
  logic                 power_down_q;
  logic                 off_ready;

  assign settled = age_q >= SettleAge;
  assign held = age_q >= HoldAge;
  assign off_ready = status_q.drained && status_q.flushed && status_q.windows_closed;

  always_comb begin
    step_d = step_q;
    unique case (step_q)
      StOn: begin
        if (down_i || reset_i) begin
          step_d = StDrain;
        end
      end
      StDrain: begin
        if (settled && status_q.drained) begin
          step_d = StFlush;
        end
      end
      StFlush: begin
        if (settled && off_ready) begin
          step_d = StIsolate;
        end
      end
      StIsolate: begin
        if (held) begin
          step_d = StReset;
        end
      end
      StReset: begin
        if (held && !node_rst_ni) begin
          step_d = power_down_q ? StOff : StRelease;
        end
      end
      StOff: begin
        if (!down_i) begin
          step_d = StClockOn;
        end
      end
      StClockOn: begin
        if (held) begin
          step_d = StRelease;
        end
      end
      StRelease: begin
        if (node_rst_ni) begin
          step_d = StCold;
        end
      end
      StCold: begin
        if (settled && status_q.cold_done) begin
          step_d = StRejoin;
        end
      end
      StRejoin: begin
        if (held) begin
          step_d = StOn;
        end
      end
      default: step_d = StOn;
    endcase
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      step_q       <= StOn;
      age_q        <= '0;
      power_down_q <= 1'b0;
    end else begin
      step_q <= step_d;
      if (step_d != step_q || (!node_rst_ni && step_q inside {StDrain, StFlush})) begin
        age_q <= '0;
      end else if (age_q != '1) begin
        age_q <= age_q + 1'b1;
      end
      if (step_q == StOn && step_d == StDrain) begin
        power_down_q <= down_i;
      end
    end
  end

  // Node controls, straight from flops
  ctrl_t ctrl_q;
  logic  reset_request_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      ctrl_q              <= '0;
      ctrl_q.clock_enable <= 1'b1;
      reset_request_q     <= 1'b0;
    end else begin
      ctrl_q.drain <= step_d != StOn;
      ctrl_q.flush <= step_d == StFlush;
      ctrl_q.bypass <= step_d inside {StIsolate, StReset, StOff, StClockOn, StRelease, StCold};
      ctrl_q.clock_enable <= step_d != StOff;
      ctrl_q.cold_init <= step_d == StCold;
      reset_request_q <= step_d inside {StReset, StOff, StClockOn};
    end
  end

  always_comb begin
    ctrl_o         = ctrl_q;
    ctrl_o.reset_n = node_rst_ni;
  end

  assign reset_request_no = !reset_request_q;

  // Progress and completion
  logic drained_q;
  logic flushed_q;
  logic windows_closed_q;
  logic cold_done_q;
  logic off_done_q;
  logic on_done_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      drained_q        <= 1'b0;
      flushed_q        <= 1'b0;
      windows_closed_q <= 1'b0;
      cold_done_q      <= 1'b0;
      off_done_q       <= 1'b0;
      on_done_q        <= 1'b0;
    end else begin
      if (step_q == StDrain && step_d == StFlush) begin
        drained_q <= 1'b1;
      end
      if (step_q == StFlush && step_d == StIsolate) begin
        flushed_q        <= 1'b1;
        windows_closed_q <= 1'b1;
      end
      if (step_q == StCold && step_d == StRejoin) begin
        cold_done_q <= 1'b1;
      end
      if (step_q == StOn && step_d == StDrain) begin
        cold_done_q <= 1'b0;
      end
      if (step_q == StRejoin && step_d == StOn) begin
        drained_q        <= 1'b0;
        flushed_q        <= 1'b0;
        windows_closed_q <= 1'b0;
      end
      off_done_q <= step_q != StOff && step_d == StOff;
      on_done_q  <= step_q == StRejoin && step_d == StOn;
    end
  end

  always_comb begin
    report_o.drained = drained_q;
    report_o.flushed = flushed_q;
    report_o.windows_closed = windows_closed_q;
    report_o.cold_done = cold_done_q;
    report_o.off_done = off_done_q;
    report_o.on_done = on_done_q;
    unique case (step_q)
      StOn: report_o.state = PowerOn;
      StDrain: report_o.state = PowerDraining;
      StFlush: report_o.state = PowerFlushing;
      StIsolate, StReset, StOff: report_o.state = PowerOff;
      default: report_o.state = PowerWaking;
    endcase
  end

`ifndef SYNTHESIS
  default clocking cb @(posedge clk_i);
  endclocking
  default disable iff (!rst_ni);

  // verilog_format: off
  // Bypass only once the node has drained, flushed and closed its windows
  power_bypass_after_flush :
  assert property ($rose(ctrl_o.bypass) |-> $past(off_ready) && $past(step_q) == StFlush);

  // The node sits in reset only behind a stop that was already in bypass
  power_reset_behind_bypass :
  assert property (reset_request_q |-> ctrl_o.bypass && $past(ctrl_o.bypass));

  // No clock-off while the node is not in reset
  power_clock_off_in_reset :
  assert property (!ctrl_o.clock_enable |-> !node_rst_ni && reset_request_q);

  // The reset is released with the clock running
  power_release_clocked :
  assert property ($fell(reset_request_q) |-> ctrl_o.clock_enable && $past(ctrl_o.clock_enable, 2));

  // Cold init runs out of reset, clocked and behind the bypass
  power_cold_behind_bypass :
  assert property (ctrl_o.cold_init |-> ctrl_o.bypass && node_rst_ni && ctrl_o.clock_enable);

  // Bypass ends only after the cold init reported done
  power_rejoin_after_cold :
  assert property ($fell(ctrl_o.bypass) |-> $past(step_q) == StCold && $past(status_q.cold_done));

  // The core request channel stays closed from the first step to the rejoin
  power_drain_held :
  assert property (step_q != StOn |-> ctrl_o.drain);

  power_flush_drained :
  assert property (ctrl_o.flush |-> ctrl_o.drain && !ctrl_o.bypass);

  power_known :
  assert property (!$isunknown({ctrl_q, reset_request_q, report_o}));
  // verilog_format: on
`endif

endmodule
