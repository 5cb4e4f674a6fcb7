// Transfer windows and escalation records of a home. An ack of an
// invalidating probe opens a window on its line for one loop and a cycle,
// and an escalated probe creates or refreshes a record of its line and
// source for three loops. A probe in stage 1 is compared against both, one
// comparator per entry. Records are written from stage 1, because the stop's
// view arrives too late for them, and the outputs show a record from stage 1
// on, as if it had been written when the probe passed the stop.
module lnc_home_records #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter int unsigned EscalationRecords = 4,
    localparam int unsigned CountWidth = $clog2(EscalationRecords + 1)
) (
    input  logic                                        clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                        rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Probe in stage 1
    input  logic                                        probe_escalated_i,
    input  lnc_pkg::line_addr_t                         probe_line_i,
    input  lnc_pkg::stop_id_t                           probe_source_i,
    output logic                                        window_hit_o,
    output logic                                        record_other_o,
    output logic                                        record_mine_o,
    // Ack that opens a window
    input  logic                                        window_open_i,
    input  lnc_pkg::line_addr_t                         window_line_i,
    // Live records, which pin their state-cache entries and hold back trackers
    output logic                [EscalationRecords-1:0] record_live_o,
    output lnc_pkg::line_addr_t [EscalationRecords-1:0] record_line_o,
    output logic                [       CountWidth-1:0] lasting_count_o,
    output logic                                        record_added_o
);

  import lnc_pkg::*;

  localparam int unsigned Loop = ring_stages(Cfg);
  localparam int unsigned WindowLength = Loop + 1;
  localparam int unsigned RecordLength = 3 * Loop;
  localparam int unsigned WindowEntries = 2 * Cfg.num_frames + 2;
  localparam int unsigned TimerWidth = $clog2(RecordLength + 1);
  localparam int unsigned WindowIndexWidth = $clog2(WindowEntries);

  typedef logic [TimerWidth-1:0] timer_t;
  typedef logic [WindowIndexWidth-1:0] window_index_t;

  localparam window_index_t LastWindow = window_index_t'(WindowEntries - 1);

  // Transfer windows, allocated in turn
  logic [WindowEntries-1:0] window_live;
  line_addr_t window_line_q[WindowEntries];
  timer_t window_timer_q[WindowEntries];
  window_index_t window_next_q;

  always_comb begin
    window_hit_o = 1'b0;
    for (int i = 0; i < WindowEntries; i++) begin
      window_live[i] = window_timer_q[i] != '0;
      if (window_live[i] && window_line_q[i] == probe_line_i) begin
        window_hit_o = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < WindowEntries; i++) begin
        window_timer_q[i] <= '0;
      end
      window_next_q <= '0;
    end else begin
      for (int i = 0; i < WindowEntries; i++) begin
        if (window_live[i]) begin
          window_timer_q[i] <= window_timer_q[i] - 1'b1;
        end
      end
      // The pointer wraps from any value past the last entry too, and the
      // window write is decoded, so no register value writes past the end.
      for (int i = 0; i < WindowEntries; i++) begin
        if (window_open_i && window_next_q == window_index_t'(i)) begin
          window_timer_q[i] <= timer_t'(WindowLength);
        end
      end
      if (window_open_i) begin
        window_next_q <= (window_next_q >= LastWindow) ? '0 : window_next_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < WindowEntries; i++) begin
      if (window_open_i && window_next_q == window_index_t'(i)) begin
        window_line_q[i] <= window_line_i;
      end
    end
  end

  // Escalation records. The timers run one cycle behind: a timer holds what
  // it would have held a cycle ago had the probe been recorded at the stop.
  // So a timer above zero is a record that the probe in stage 1 can refresh,
  // and a record is live now if that probe records it or its timer is above
  // one.
  logic [EscalationRecords-1:0] record_held;
  logic [EscalationRecords-1:0] record_lasting;
  line_addr_t [EscalationRecords-1:0] record_line_q;
  stop_id_t record_source_q[EscalationRecords];
  timer_t record_timer_q[EscalationRecords];
  logic [EscalationRecords-1:0] record_line_match;
  logic [EscalationRecords-1:0] record_source_match;
  logic [EscalationRecords-1:0] record_refresh;
  logic record_match;
  logic record_free_found;
  logic record_create;
  logic [EscalationRecords-1:0] record_claim;
  logic [EscalationRecords-1:0] record_written;
  logic [EscalationRecords-1:0] record_live;

  always_comb begin
    record_match = 1'b0;
    record_free_found = 1'b0;
    for (int i = 0; i < EscalationRecords; i++) begin
      record_held[i] = record_timer_q[i] != '0;
      record_lasting[i] = record_timer_q[i] > timer_t'(1);
      record_line_match[i] = record_line_q[i] == probe_line_i;
      record_source_match[i] = record_source_q[i] == probe_source_i;
      record_refresh[i] = record_held[i] && record_line_match[i] && record_source_match[i];
      record_match = record_match || record_refresh[i];
    end
    // Lowest free record, one-hot
    for (int i = 0; i < EscalationRecords; i++) begin
      record_claim[i]   = !record_held[i] && !record_free_found;
      record_free_found = record_free_found || !record_held[i];
    end
  end

  assign record_create = probe_escalated_i && !record_match && record_free_found;
  assign record_written = (probe_escalated_i ? record_refresh : '0) |
                          (record_create ? record_claim : '0);
  assign record_live = record_lasting | record_written;

  // Compare with the probe. A record that the probe writes is its own, and
  // every other live record is one that lasts.
  always_comb begin
    record_other_o = 1'b0;
    record_mine_o = record_written != '0;
    for (int i = 0; i < EscalationRecords; i++) begin
      if (record_lasting[i] && record_line_match[i]) begin
        if (record_source_match[i]) begin
          record_mine_o = 1'b1;
        end else begin
          record_other_o = 1'b1;
        end
      end
    end
  end

  // Live record count, split for the tracker check. The lasting records come
  // from registers, and the probe in stage 1 adds at most one record (a new
  // one, or a refresh of one in its last cycle). The home compares both counts
  // early and picks with the added bit.
  always_comb begin
    lasting_count_o = '0;
    for (int i = 0; i < EscalationRecords; i++) begin
      lasting_count_o = lasting_count_o + record_lasting[i];
    end
  end

  assign record_added_o = probe_escalated_i &&
      ((record_refresh & ~record_lasting) != '0 || (record_free_found && !record_match));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int i = 0; i < EscalationRecords; i++) begin
        record_timer_q[i] <= '0;
      end
    end else begin
      for (int i = 0; i < EscalationRecords; i++) begin
        if (record_written[i]) begin
          record_timer_q[i] <= timer_t'(RecordLength);
        end else if (record_held[i]) begin
          record_timer_q[i] <= record_timer_q[i] - 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < EscalationRecords; i++) begin
      if (record_create && record_claim[i]) begin
        record_line_q[i]   <= probe_line_i;
        record_source_q[i] <= probe_source_i;
      end
    end
  end

  assign record_live_o = record_live;

  for (genvar i = 0; i < EscalationRecords; i++) begin : g_record_lines
    assign record_line_o[i] = (record_create && record_claim[i]) ? probe_line_i : record_line_q[i];
  end

  // Checks

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(window_next_q) < WindowEntries);
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(record_claim));

  // A probe creates a record only without a match, so a line and source is
  // held at most once and the probe adds at most one live record
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(record_refresh));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   $countones(record_live) == int'(lasting_count_o) + int'(record_added_o));

  // At most two acks commit in a frame, so an entry has expired before reuse
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   window_open_i |-> window_timer_q[window_next_q] == '0);

endmodule
