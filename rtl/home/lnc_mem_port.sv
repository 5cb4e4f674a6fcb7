// Home memory port: turns the home's line and state-entry commands into AXI4
// bursts and returns one completion per command. Commands wait in a small
// queue until no outstanding transaction to the same line conflicts (any
// earlier write, or an earlier read for a write) and their tag is free, then
// issue in order. Responses are buffered, read beats are gathered by ID, and
// completions leave one a cycle, alternating between reads and writes.
module lnc_mem_port #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type axi_req_t = lnc_pkg::axi_req_t,
    parameter type axi_rsp_t = lnc_pkg::axi_rsp_t,
    parameter type mem_cmd_t = lnc_pkg::mem_cmd_t,
    parameter type mem_done_t = lnc_pkg::mem_done_t
) (
    input  logic      clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic      rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Read only by an assertion that allows nothing but writes during init
    // verilator lint_off UNUSEDSIGNAL
    input  logic      init_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic      cmd_valid_i,
    output logic      cmd_ready_o,
    input  mem_cmd_t  cmd_i,
    output logic      done_valid_o,
    output mem_done_t done_o,
    output axi_req_t  axi_req_o,
    input  axi_rsp_t  axi_rsp_i
);

  import lnc_pkg::*;

  localparam int unsigned NumTags = 1 << TagWidth;
  localparam int unsigned BeatWidth = AxiDataWidth;
  localparam int unsigned BeatBytes = AxiStrbWidth;
  localparam int unsigned CountWidth = $clog2(NumTags + 1);
  localparam logic [CountWidth-1:0] MaxOutstanding = CountWidth'(Cfg.mem_outstanding);
  localparam int unsigned BeatOffsetWidth = $clog2(BeatBytes);
  localparam logic [2:0] BeatSize = 3'(BeatOffsetWidth);
  localparam logic [3:0] CacheNormal = 4'b0011;
  localparam int unsigned CmdDepth = 2;

  typedef struct packed {
    logic [BeatWidth-1:0] data;
    logic [BeatBytes-1:0] strb;
    logic                 last;
  } write_beat_t;

  typedef struct packed {
    logic                   single_beat;
    logic [2*BeatWidth-1:0] data;
    logic [2*BeatBytes-1:0] strb;
  } write_data_t;

  typedef struct packed {
    logic       valid;
    logic       write;
    logic       single_beat;
    line_addr_t line;
  } tracker_t;

  // Queue fill levels are not needed here
  // verilator lint_off UNUSEDSIGNAL
  logic [1:0] ar_queue_count;
  logic [1:0] aw_queue_count;
  logic [1:0] w_queue_count;
  logic [1:0] b_queue_count;
  logic [1:0] r_queue_count;
  // verilator lint_on UNUSEDSIGNAL

  logic active_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      active_q <= 1'b0;
    end else begin
      active_q <= 1'b1;
    end
  end

  // Outstanding transactions by tag
  tracker_t [NumTags-1:0] tracker_q;
  logic [CountWidth-1:0] outstanding_q;
  logic issue;
  logic issue_read;
  logic issue_write;
  logic retire;
  tag_t retire_tag;
  logic [NumTags-1:0] retired;

  assign retired = retire ? NumTags'(1) << retire_tag : '0;

  // Command queue. The head is slot 0, and every entry carries its own
  // conflict and busy bits: they are set when the command arrives or when a
  // command ahead of it issues, and cleared by completions. Keeping them in
  // flops takes the line compare off the issue path.
  logic [CmdDepth-1:0] entry_valid_q;
  logic [CmdDepth-1:0][NumTags-1:0] entry_conflict_q;
  logic [CmdDepth-1:0] entry_busy_q;
  mem_cmd_t entry_cmd_q[CmdDepth];
  mem_cmd_t head;
  line_addr_t head_line;
  logic push;

  assign head = entry_cmd_q[0];
  assign head_line = head.addr[AddrWidth-1:LineOffsetWidth];
  assign cmd_ready_o = !entry_valid_q[CmdDepth-1] && active_q;
  assign push = cmd_valid_i && cmd_ready_o;

  // Bits of the arriving command: the transactions in flight that it
  // conflicts with, and the head if it issues in the same cycle
  line_addr_t cmd_line;
  logic [NumTags-1:0] cmd_conflict;
  logic cmd_busy;

  assign cmd_line = cmd_i.addr[AddrWidth-1:LineOffsetWidth];

  always_comb begin
    for (int t = 0; t < NumTags; t++) begin
      cmd_conflict[t] = tracker_q[t].valid && !retired[t] && tracker_q[t].line == cmd_line &&
                        (tracker_q[t].write || cmd_i.write);
    end
    if (issue && head_line == cmd_line && (head.write || cmd_i.write)) begin
      cmd_conflict[head.tag] = 1'b1;
    end
  end

  assign cmd_busy = (tracker_q[cmd_i.tag].valid && !retired[cmd_i.tag]) ||
                    (issue && head.tag == cmd_i.tag);

  // Entries behind the head pick up the head's tag when it issues
  logic [CmdDepth-1:0][NumTags-1:0] aged_conflict;
  logic [CmdDepth-1:0] aged_busy;

  always_comb begin
    for (int i = 0; i < CmdDepth; i++) begin
      aged_conflict[i] = entry_conflict_q[i] & ~retired;
      aged_busy[i] = entry_busy_q[i] && !retired[entry_cmd_q[i].tag];
      if (issue && head_line == entry_cmd_q[i].addr[AddrWidth-1:LineOffsetWidth] &&
          (head.write || entry_cmd_q[i].write)) begin
        aged_conflict[i][head.tag] = 1'b1;
      end
      if (issue && head.tag == entry_cmd_q[i].tag) begin
        aged_busy[i] = 1'b1;
      end
    end
  end

  // Shift on issue, then append behind the last valid entry
  logic [CmdDepth-1:0] valid_d;
  logic [CmdDepth-1:0][NumTags-1:0] conflict_d;
  logic [CmdDepth-1:0] busy_d;
  logic [CmdDepth-1:0] load_new;
  logic [CmdDepth-1:0] load_next;

  always_comb begin
    logic placed;
    valid_d = entry_valid_q;
    conflict_d = aged_conflict;
    busy_d = aged_busy;
    load_next = '0;
    if (issue) begin
      valid_d = entry_valid_q >> 1;
      for (int i = 0; i + 1 < CmdDepth; i++) begin
        conflict_d[i] = aged_conflict[i+1];
        busy_d[i] = aged_busy[i+1];
        load_next[i] = 1'b1;
      end
    end
    load_new = '0;
    placed   = 1'b0;
    for (int i = 0; i < CmdDepth; i++) begin
      if (push && !placed && !valid_d[i]) begin
        valid_d[i] = 1'b1;
        conflict_d[i] = cmd_conflict;
        busy_d[i] = cmd_busy;
        load_new[i] = 1'b1;
        load_next[i] = 1'b0;
        placed = 1'b1;
      end
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      entry_valid_q <= '0;
      entry_conflict_q <= '0;
      entry_busy_q <= '0;
    end else begin
      entry_valid_q <= valid_d;
      entry_conflict_q <= conflict_d;
      entry_busy_q <= busy_d;
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < CmdDepth; i++) begin
      if (load_new[i]) begin
        entry_cmd_q[i] <= cmd_i;
      end
    end
    for (int i = 0; i + 1 < CmdDepth; i++) begin
      if (load_next[i]) begin
        entry_cmd_q[i] <= entry_cmd_q[i+1];
      end
    end
  end

  // Issue path
  logic ar_in_ready;
  logic aw_in_ready;
  logic w_in_ready;
  axi_ax_t issue_ax;
  write_data_t issue_data;

  always_comb begin
    issue_ax = '0;
    issue_ax.id = axi_id_t'(head.tag);
    issue_ax.len = head.state_entry ? 8'd0 : 8'd1;
    issue_ax.size = BeatSize;
    issue_ax.burst = AxiBurstIncr;
    issue_ax.cache = CacheNormal;
    if (head.state_entry) begin
      issue_ax.addr = {head.addr[AddrWidth-1:BeatOffsetWidth], BeatOffsetWidth'(0)};
    end else begin
      issue_ax.addr = {head_line, LineOffsetWidth'(0)};
    end
  end

  assign issue_data.single_beat = head.state_entry;
  assign issue_data.data = head.data;
  assign issue_data.strb = head.mask;

  assign issue = entry_valid_q[0] && entry_conflict_q[0] == '0 && !entry_busy_q[0] &&
                 outstanding_q < MaxOutstanding &&
                 (head.write ? (aw_in_ready && w_in_ready) : ar_in_ready);
  assign issue_read = issue && !head.write;
  assign issue_write = issue && head.write;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_q <= '0;
      outstanding_q <= '0;
    end else begin
      if (retire) begin
        tracker_q[retire_tag].valid <= 1'b0;
      end
      if (issue) begin
        tracker_q[head.tag] <= '{
            valid: 1'b1,
            write: head.write,
            single_beat: head.state_entry,
            line: head_line
        };
      end
      if (issue && !retire) begin
        outstanding_q <= outstanding_q + 1'b1;
      end else if (retire && !issue) begin
        outstanding_q <= outstanding_q - 1'b1;
      end
    end
  end

  // Address channels
  lnc_fifo #(
      .Depth (2),
      .data_t(axi_ax_t)
  ) u_ar_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_read),
      .in_ready_o (ar_in_ready),
      .in_data_i  (issue_ax),
      .out_valid_o(axi_req_o.ar_valid),
      .out_ready_i(axi_rsp_i.ar_ready),
      .out_data_o (axi_req_o.ar),
      .count_o    (ar_queue_count)
  );

  lnc_fifo #(
      .Depth (2),
      .data_t(axi_ax_t)
  ) u_aw_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_write),
      .in_ready_o (aw_in_ready),
      .in_data_i  (issue_ax),
      .out_valid_o(axi_req_o.aw_valid),
      .out_ready_i(axi_rsp_i.aw_ready),
      .out_data_o (axi_req_o.aw),
      .count_o    (aw_queue_count)
  );

  // Write data, pushed with its AW so beats follow AW order
  logic w_head_valid;
  logic w_head_pop;
  write_data_t w_head;
  logic second_beat_q;
  write_beat_t w_beat;

  lnc_fifo #(
      .Depth (2),
      .data_t(write_data_t)
  ) u_w_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (issue_write),
      .in_ready_o (w_in_ready),
      .in_data_i  (issue_data),
      .out_valid_o(w_head_valid),
      .out_ready_i(w_head_pop),
      .out_data_o (w_head),
      .count_o    (w_queue_count)
  );

  always_comb begin
    if (second_beat_q) begin
      w_beat.data = w_head.data[BeatWidth+:BeatWidth];
      w_beat.strb = w_head.strb[BeatBytes+:BeatBytes];
      w_beat.last = 1'b1;
    end else begin
      w_beat.data = w_head.data[BeatWidth-1:0];
      w_beat.strb = w_head.strb[BeatBytes-1:0];
      w_beat.last = w_head.single_beat;
    end
  end

  assign axi_req_o.w_valid = w_head_valid;
  assign axi_req_o.w.data = w_beat.data;
  assign axi_req_o.w.strb = w_beat.strb;
  assign axi_req_o.w.last = w_beat.last;
  assign w_head_pop = w_head_valid && axi_rsp_i.w_ready && w_beat.last;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      second_beat_q <= 1'b0;
    end else if (axi_req_o.w_valid && axi_rsp_i.w_ready) begin
      second_beat_q <= !w_beat.last;
    end
  end

  // Response buffers
  logic   b_valid;
  logic   b_pop;
  axi_b_t b_head;
  logic   r_valid;
  logic   r_pop;
  axi_r_t r_head;
  logic   b_in_ready;
  logic   r_in_ready;

  lnc_fifo #(
      .Depth (2),
      .data_t(axi_b_t)
  ) u_b_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_rsp_i.b_valid),
      .in_ready_o (b_in_ready),
      .in_data_i  (axi_rsp_i.b),
      .out_valid_o(b_valid),
      .out_ready_i(b_pop),
      .out_data_o (b_head),
      .count_o    (b_queue_count)
  );

  lnc_fifo #(
      .Depth (2),
      .data_t(axi_r_t)
  ) u_r_queue (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (axi_rsp_i.r_valid),
      .in_ready_o (r_in_ready),
      .in_data_i  (axi_rsp_i.r),
      .out_valid_o(r_valid),
      .out_ready_i(r_pop),
      .out_data_o (r_head),
      .count_o    (r_queue_count)
  );

  assign axi_req_o.b_ready = b_in_ready;
  assign axi_req_o.r_ready = r_in_ready;

  // First read beats by ID, since AXI4 may interleave reads of different IDs
  logic [NumTags-1:0][BeatWidth-1:0] first_beat_q;
  logic [NumTags-1:0] first_error_q;
  tag_t r_tag;
  logic r_single;
  logic r_completes;
  logic r_error;
  logic read_turn_q;
  logic take_read;
  logic take_write;

  assign r_tag = tag_t'(r_head.id);
  assign r_single = tracker_q[r_tag].single_beat;
  assign r_completes = r_valid && r_head.last;
  assign r_error = r_head.resp[1] || (!r_single && first_error_q[r_tag]);

  always_ff @(posedge clk_i) begin
    if (r_valid && !r_head.last) begin
      first_beat_q[r_tag] <= r_head.data;
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      first_error_q <= '0;
    end else if (r_valid && !r_head.last) begin
      first_error_q[r_tag] <= r_head.resp[1];
    end
  end

  // One completion a cycle; reads and writes alternate when both wait
  assign take_read = r_completes && (!b_valid || read_turn_q);
  assign take_write = b_valid && (!r_completes || !read_turn_q);
  assign r_pop = r_valid && (!r_head.last || take_read);
  assign b_pop = take_write;
  assign retire = take_read || take_write;
  assign retire_tag = take_read ? r_tag : tag_t'(b_head.id);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_turn_q <= 1'b0;
    end else if (take_read) begin
      read_turn_q <= 1'b0;
    end else if (take_write) begin
      read_turn_q <= 1'b1;
    end
  end

  // Completion register
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      done_valid_o <= 1'b0;
    end else begin
      done_valid_o <= retire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (take_read) begin
      done_o.write <= 1'b0;
      done_o.tag   <= r_tag;
      done_o.error <= r_error;
      if (r_single) begin
        done_o.data <= {BeatWidth'(0), r_head.data};
      end else begin
        done_o.data <= {r_head.data, first_beat_q[r_tag]};
      end
    end else if (take_write) begin
      done_o.write <= 1'b1;
      done_o.tag   <= tag_t'(b_head.id);
      done_o.error <= b_head.resp[1];
      done_o.data  <= '0;
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (AxiIdWidth == TagWidth && 2 * BeatWidth == LineWidth)
    else $fatal(1, "lnc_mem_port: tags must fill the AXI ID and a line must be two beats");
    assert (Cfg.mem_outstanding >= 1 && Cfg.mem_outstanding <= NumTags)
    else $fatal(1, "lnc_mem_port: mem_outstanding must be 1 to %0d", NumTags);
  end

  // Command handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({cmd_valid_i, init_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) cmd_valid_i |-> !$isunknown(
      {cmd_i.write, cmd_i.state_entry, cmd_i.tag, cmd_i.addr}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && !cmd_ready_o |=> cmd_valid_i && $stable(
      cmd_i
  ))
  else $error("lnc_mem_port: command dropped or changed under backpressure");
  assert property (@(posedge clk_i) disable iff (!rst_ni) !active_q |-> !cmd_ready_o);

  // Queued bits match the table: every transaction in flight is older
  logic [CmdDepth-1:0][NumTags-1:0] table_conflict;

  always_comb begin
    for (int i = 0; i < CmdDepth; i++) begin
      for (int t = 0; t < NumTags; t++) begin
        table_conflict[i][t] = tracker_q[t].valid &&
                               tracker_q[t].line == entry_cmd_q[i].addr[AddrWidth-1:LineOffsetWidth] &&
                               (tracker_q[t].write || entry_cmd_q[i].write);
      end
    end
  end

  for (genvar i = 0; i < CmdDepth; i++) begin : g_entry_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     entry_valid_q[i] |-> entry_conflict_q[i] == table_conflict[i] &&
                     entry_busy_q[i] == tracker_q[entry_cmd_q[i].tag].valid)
    else $error("lnc_mem_port: queue entry %0d disagrees with the transaction table", i);
  end
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ((entry_valid_q + 1'b1) & entry_valid_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) issue |-> entry_valid_q[0]);

  // Initialization carries only writes
  assert property (@(posedge clk_i) disable iff (!rst_ni) init_i && cmd_valid_i |-> cmd_i.write)
  else $error("lnc_mem_port: read command during initialization");

  // Alignment: lines on 64 bytes, state entries on one beat
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && !cmd_i.state_entry |-> cmd_i.addr[LineOffsetWidth-1:0] == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   cmd_valid_i && cmd_i.state_entry |-> cmd_i.addr[BeatOffsetWidth-1:0] == '0);

  // Master channels: no valid in reset, held and stable until ready
  // An internal reset can start low without a falling edge, and then the
  // flops take it only at the first clock edge, so the reset check starts one
  // edge later.
  assert property (@(posedge clk_i) 1'b1 |=>
                   rst_ni || (!axi_req_o.aw_valid && !axi_req_o.w_valid && !axi_req_o.ar_valid));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_o.aw_valid && !axi_rsp_i.aw_ready |=>
                   axi_req_o.aw_valid && $stable(
      axi_req_o.aw
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_o.w_valid && !axi_rsp_i.w_ready |=>
                   axi_req_o.w_valid && $stable(
      axi_req_o.w
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_o.ar_valid && !axi_rsp_i.ar_ready |=>
                   axi_req_o.ar_valid && $stable(
      axi_req_o.ar
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        axi_req_o.aw_valid,
        axi_req_o.w_valid,
        axi_req_o.ar_valid,
        axi_req_o.b_ready,
        axi_req_o.r_ready
      }
  ));

  // Burst shape
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_o.aw_valid |-> axi_req_o.aw.size == BeatSize &&
                   axi_req_o.aw.burst == AxiBurstIncr && axi_req_o.aw.len <= 8'd1 &&
                   !axi_req_o.aw.lock);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_req_o.ar_valid |-> axi_req_o.ar.size == BeatSize &&
                   axi_req_o.ar.burst == AxiBurstIncr && axi_req_o.ar.len <= 8'd1 &&
                   !axi_req_o.ar.lock);

  // Slave channels: held and stable until ready
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_i.b_valid && !axi_req_o.b_ready |=>
                   axi_rsp_i.b_valid && $stable(
      axi_rsp_i.b
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_i.r_valid && !axi_req_o.r_ready |=>
                   axi_rsp_i.r_valid && $stable(
      axi_rsp_i.r
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        axi_rsp_i.aw_ready,
        axi_rsp_i.w_ready,
        axi_rsp_i.ar_ready,
        axi_rsp_i.b_valid,
        axi_rsp_i.r_valid
      }
  ));

  // Responses match an outstanding transaction, read bursts end on time
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   b_valid |-> tracker_q[b_head.id].valid && tracker_q[b_head.id].write)
  else $error("lnc_mem_port: B response for ID %0d with no write outstanding", b_head.id);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid |-> tracker_q[r_tag].valid && !tracker_q[r_tag].write)
  else $error("lnc_mem_port: R beat for ID %0d with no read outstanding", r_tag);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   r_valid && tracker_q[r_tag].single_beat |-> r_head.last);

  // Table invariants: count, and no two conflicting transactions to one line
  assert property (@(posedge clk_i) disable iff (!rst_ni) outstanding_q <= MaxOutstanding);
  logic [NumTags-1:0] tracker_valid;

  for (genvar t = 0; t < NumTags; t++) begin : g_tracker_valid
    assign tracker_valid[t] = tracker_q[t].valid;
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) 32'(outstanding_q) == $countones(
      tracker_valid
  ));

  for (genvar a = 0; a < NumTags; a++) begin : g_pair_a
    for (genvar b = a + 1; b < NumTags; b++) begin : g_pair_b
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(tracker_q[a].valid && tracker_q[b].valid &&
                         tracker_q[a].line == tracker_q[b].line &&
                         (tracker_q[a].write || tracker_q[b].write)))
      else $error("lnc_mem_port: tags %0d and %0d conflict on one line", a, b);
    end
  end

  // A completion retires a live tag
  assert property (@(posedge clk_i) disable iff (!rst_ni) retire |-> tracker_q[retire_tag].valid);
`endif

endmodule
