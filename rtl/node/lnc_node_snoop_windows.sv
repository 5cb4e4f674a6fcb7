// Transfer windows and escalation records of one snoop half. A window entry
// holds a line whose ownership the node gave away and counts down one loop
// plus a cycle after the ownership message last passed, or stays held while
// that message is still queued. A hand-over's window is written a cycle
// after the hand-over from registers of its own, and lookups count it as
// open meanwhile. A record holds the line and source of an escalated probe
// for three loops. The decision reads both as flops.
module lnc_node_snoop_windows #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter int unsigned WindowEntries = 8,
    parameter int unsigned RecordEntries = 4,
    parameter int unsigned Mshrs = Cfg.num_mshrs,
    localparam int unsigned WindowIndexWidth = $clog2(WindowEntries)
) (
    input  logic                                       clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                       rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Decision lookup
    input  lnc_pkg::line_addr_t                        probe_line_i,
    input  lnc_pkg::stop_id_t                          probe_source_i,
    output logic                                       window_open_o,
    output logic                                       window_room_o,
    output logic                                       escalated_room_o,
    output logic                [WindowIndexWidth-1:0] window_index_o,
    output logic                                       record_other_o,
    // Commit
    input  logic                                       commit_open_i,
    input  logic                [WindowIndexWidth-1:0] commit_index_i,
    input  logic                                       commit_held_i,
    input  lnc_pkg::line_addr_t                        commit_line_i,
    input  logic                                       record_write_i,
    input  lnc_pkg::stop_id_t                          record_source_i,
    // Hand-over that gives up ownership (eviction or clean)
    input  lnc_pkg::line_addr_t                        handover_line_i,
    output logic                                       handover_room_o,
    input  logic                                       handover_open_i,
    // Own ownership message passing the stop, and an insert of one
    input  logic                                       own_pass_i,
    input  lnc_pkg::line_addr_t                        own_pass_line_i,
    input  logic                                       sent_valid_i,
    input  lnc_pkg::line_addr_t                        sent_line_i,
    // Lines of the MSHRs, and which of them this half's windows cover
    input  lnc_pkg::line_addr_t [           Mshrs-1:0] mshr_line_i,
    output logic                [           Mshrs-1:0] mshr_window_o,
    output logic                                       windows_closed_o
);

  import lnc_pkg::*;

  localparam int unsigned WindowLength = ring_stages(Cfg) + 1;
  localparam int unsigned RecordLength = 3 * ring_stages(Cfg);
  localparam int unsigned WindowCountWidth = $clog2(WindowLength + 1);
  localparam int unsigned RecordCountWidth = $clog2(RecordLength + 1);
  localparam int unsigned RecordIndexWidth = $clog2(RecordEntries);

  typedef logic [WindowCountWidth-1:0] window_count_t;
  typedef logic [RecordCountWidth-1:0] record_count_t;
  typedef logic [WindowIndexWidth-1:0] window_index_t;
  typedef logic [RecordIndexWidth-1:0] record_index_t;

  localparam window_count_t WindowFull = window_count_t'(WindowLength);
  localparam record_count_t RecordFull = record_count_t'(RecordLength);

  // Window entries
  logic [WindowEntries-1:0] window_held_q;
  window_count_t [WindowEntries-1:0] window_count_q;
  line_addr_t [WindowEntries-1:0] window_line_q;
  logic [WindowEntries-1:0] window_live;
  logic [WindowEntries-1:0] probe_match;
  logic [WindowEntries-1:0] handover_match;
  logic [WindowEntries-1:0] pending_entry;
  logic pending_q;
  line_addr_t pending_line_q;
  window_index_t pending_index_q;

  assign pending_entry = pending_q ? WindowEntries'(1) << pending_index_q : '0;

  for (genvar entry = 0; entry < WindowEntries; entry++) begin : g_window_live
    assign window_live[entry] = window_held_q[entry] || window_count_q[entry] != '0;
    assign probe_match[entry] = window_live[entry] && window_line_q[entry] == probe_line_i;
    assign handover_match[entry] = window_live[entry] && window_line_q[entry] == handover_line_i;
  end

  // A line reuses its own entry, otherwise the lowest free one
  window_index_t free_index;
  window_index_t probe_index;
  window_index_t handover_index;

  always_comb begin
    free_index = '0;
    probe_index = '0;
    handover_index = '0;
    for (int entry = WindowEntries - 1; entry >= 0; entry--) begin
      if (!window_live[entry] && !pending_entry[entry]) free_index = window_index_t'(entry);
    end
    probe_index = free_index;
    handover_index = free_index;
    for (int entry = WindowEntries - 1; entry >= 0; entry--) begin
      if (probe_match[entry]) probe_index = window_index_t'(entry);
      if (handover_match[entry]) handover_index = window_index_t'(entry);
    end
  end

  // A stop sends no request for a line while its own window on it is open,
  // because nobody else would answer the probe
  always_comb begin
    for (int index = 0; index < Mshrs; index++) begin
      mshr_window_o[index] = pending_q && pending_line_q == mshr_line_i[index];
      for (int entry = 0; entry < WindowEntries; entry++) begin
        if (window_live[entry] && window_line_q[entry] == mshr_line_i[index]) begin
          mshr_window_o[index] = 1'b1;
        end
      end
    end
  end

  // The last free entry is kept for escalated probes, so that they are never
  // nacked for lack of room. Two free entries or more leave a bit of the free
  // vector set after its lowest set bit is cleared. The entry of a pending
  // hand-over is not free.
  logic [WindowEntries-1:0] window_free;
  logic spare_free;
  logic pending_probe;

  assign window_free = ~window_live & ~pending_entry;
  assign spare_free = (window_free & (window_free - 1'b1)) != '0;
  assign pending_probe = pending_q && pending_line_q == probe_line_i;

  assign window_open_o = |probe_match || pending_probe;
  assign window_room_o = spare_free || window_open_o;
  assign escalated_room_o = window_free != '0 || window_open_o;
  assign window_index_o = probe_index;
  assign handover_room_o = spare_free || |handover_match;
  assign windows_closed_o = !(|window_live) && !pending_q;

  // Pending hand-over
  logic pending_sent;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      pending_q <= 1'b0;
    end else begin
      pending_q <= handover_open_i;
    end
  end

  // Loaded in every cycle and read only with pending_q, which keeps the late
  // hand-over off the enable
  always_ff @(posedge clk_i) begin
    pending_line_q  <= handover_line_i;
    pending_index_q <= handover_index;
  end

  assign pending_sent = sent_valid_i && sent_line_i == pending_line_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_held_q  <= '0;
      window_count_q <= '0;
    end else begin
      for (int entry = 0; entry < WindowEntries; entry++) begin
        if (window_count_q[entry] != '0 && !window_held_q[entry]) begin
          window_count_q[entry] <= window_count_q[entry] - 1'b1;
        end
        if (window_live[entry] && ((own_pass_i && window_line_q[entry] == own_pass_line_i) ||
                                   (sent_valid_i && window_line_q[entry] == sent_line_i))) begin
          window_count_q[entry] <= WindowFull;
        end
        if (sent_valid_i && window_line_q[entry] == sent_line_i) begin
          window_held_q[entry] <= 1'b0;
        end
      end
      if (commit_open_i) begin
        window_count_q[commit_index_i] <= WindowFull;
        window_held_q[commit_index_i]  <= commit_held_i;
      end
      if (pending_q) begin
        window_count_q[pending_index_q] <= WindowFull;
        window_held_q[pending_index_q]  <= !pending_sent;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (commit_open_i) window_line_q[commit_index_i] <= commit_line_i;
    if (pending_q) window_line_q[pending_index_q] <= pending_line_q;
  end

  // Escalation records
  logic [RecordEntries-1:0] record_valid;
  record_count_t [RecordEntries-1:0] record_count_q;
  line_addr_t [RecordEntries-1:0] record_line_q;
  stop_id_t [RecordEntries-1:0] record_source_q;
  record_index_t record_victim_q;

  for (genvar entry = 0; entry < RecordEntries; entry++) begin : g_record_valid
    assign record_valid[entry] = record_count_q[entry] != '0;
  end

  always_comb begin
    record_other_o = 1'b0;
    for (int entry = 0; entry < RecordEntries; entry++) begin
      if (record_valid[entry] && record_line_q[entry] == probe_line_i &&
          record_source_q[entry] != probe_source_i) begin
        record_other_o = 1'b1;
      end
    end
  end

  // A line refreshes its own record, then a free one, then the oldest victim
  record_index_t record_index;
  logic record_replace;

  always_comb begin
    logic found;
    found = 1'b0;
    record_index = record_victim_q;
    for (int entry = RecordEntries - 1; entry >= 0; entry--) begin
      if (!record_valid[entry]) record_index = record_index_t'(entry);
    end
    for (int entry = RecordEntries - 1; entry >= 0; entry--) begin
      if (record_valid[entry] && record_line_q[entry] == commit_line_i) begin
        record_index = record_index_t'(entry);
        found = 1'b1;
      end
    end
    record_replace = !found && &record_valid;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      record_count_q  <= '0;
      record_victim_q <= '0;
    end else begin
      for (int entry = 0; entry < RecordEntries; entry++) begin
        if (record_count_q[entry] != '0) begin
          record_count_q[entry] <= record_count_q[entry] - 1'b1;
        end
      end
      if (record_write_i) begin
        record_count_q[record_index] <= RecordFull;
        if (record_replace) record_victim_q <= record_victim_q + 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (record_write_i) begin
      record_line_q[record_index]   <= commit_line_i;
      record_source_q[record_index] <= record_source_i;
    end
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (WindowEntries >= 2 && (1 << WindowIndexWidth) == WindowEntries)
    else $fatal(1, "lnc_node_snoop_windows: window entries must be a power of two");
    assert (RecordEntries >= 2 && (1 << RecordIndexWidth) == RecordEntries)
    else $fatal(1, "lnc_node_snoop_windows: record entries must be a power of two");
  end

  // A line has at most one live window, and a new one needs room
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(probe_match))
  else $error("lnc_node_snoop_windows: line %h has two windows", probe_line_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   commit_open_i |-> !window_live[commit_index_i] ||
                   window_line_q[commit_index_i] == commit_line_i)
  else $error("lnc_node_snoop_windows: window of another line overwritten");
  assert property (@(posedge clk_i) disable iff (!rst_ni) handover_open_i |-> handover_room_o)
  else $error("lnc_node_snoop_windows: eviction window opened without room");

  // The commit and the hand-over never open a window in one cycle, and a
  // pending entry is still free when it is written
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(commit_open_i && pending_q));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   pending_q |-> !window_live[pending_index_q] ||
                   window_line_q[pending_index_q] == pending_line_q)
  else $error("lnc_node_snoop_windows: hand-over window over another line");
  assert property (@(posedge clk_i) disable iff (!rst_ni) pending_q |-> !handover_open_i)
  else $error("lnc_node_snoop_windows: two hand-overs in a row");
`endif

endmodule
