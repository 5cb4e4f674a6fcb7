// Reply side of a home: one tracker for every read the home has acked, held
// until its DataReply leaves in a block slot. Trackers queue for a reply
// buffer in the order they were acked, each buffer reads its line from memory
// under its own tag, and filled buffers move in completion order into one
// staging register that drives the stop's insert header and data. A tracker
// allocated with an error (a probe to an unknown line) still reads its line,
// and its reply carries error, zero data and keep_shared.
module lnc_home_replies #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type mem_cmd_t = lnc_pkg::mem_cmd_t,
    parameter type mem_done_t = lnc_pkg::mem_done_t,
    parameter lnc_pkg::stop_id_t StopId = lnc_pkg::stop_id_t'(lnc_pkg::HomeStopBase),
    parameter int unsigned ReplyBuffers = 8,
    parameter int unsigned TagBase = 0,
    localparam int unsigned Trackers = Cfg.home_trackers,
    localparam int unsigned TrackerWidth = (Trackers > 1) ? $clog2(Trackers) : 1,
    localparam int unsigned CountWidth = $clog2(Trackers + 1)
) (
    input  logic                                 clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Allocation at the commit of an acked read
    input  logic                                 alloc_valid_i,
    input  lnc_pkg::line_addr_t                  alloc_line_i,
    input  lnc_pkg::stop_id_t                    alloc_source_i,
    input  lnc_pkg::tag_t                        alloc_tag_i,
    input  logic                                 alloc_exclusive_i,
    input  logic                                 alloc_error_i,
    output logic                [CountWidth-1:0] free_count_o,
    // Ordering table lookup
    input  lnc_pkg::line_addr_t                  compare_line_i,
    output logic                                 compare_busy_o,
    // Memory reads
    output logic                                 mem_cmd_valid_o,
    input  logic                                 mem_cmd_ready_i,
    output mem_cmd_t                             mem_cmd_o,
    input  logic                                 mem_done_valid_i,
    input  mem_done_t                            mem_done_i,
    output logic                                 read_error_o,
    output lnc_pkg::addr_t                       read_error_addr_o,
    // Staged DataReply for the stop
    output logic                                 insert_valid_o,
    output lnc_pkg::slot_hdr_t                   insert_hdr_o,
    output lnc_pkg::line_data_t                  insert_data_o,
    input  logic                                 insert_done_i,
    // Some acked read still owes its DataReply
    output logic                                 pending_o
);

  import lnc_pkg::*;

  localparam int unsigned BufferWidth = (ReplyBuffers > 1) ? $clog2(ReplyBuffers) : 1;

  typedef logic [TrackerWidth-1:0] tracker_index_t;
  typedef logic [BufferWidth-1:0] buffer_index_t;

  typedef struct packed {
    line_addr_t line;
    stop_id_t   source;
    tag_t       tag;
    logic       exclusive;
    logic       error;
  } tracker_t;

  // Trackers
  // The next free tracker is kept in a register. It is searched among the
  // trackers that are free now, less the one being allocated, so a release
  // becomes visible a cycle later. The free count follows the same view,
  // which keeps it equal to the number of candidates of the search.
  logic [Trackers-1:0] tracker_valid_q;
  tracker_t tracker_q[Trackers];
  logic [CountWidth-1:0] free_count_q;
  tracker_index_t free_index_q;
  logic free_found_q;
  logic tracker_release;
  logic release_q;
  tracker_index_t release_index;

  // Tracker indices
  // With a tracker count that is not a power of two, an index register can
  // hold values past the last tracker, though none is reachable from reset.
  // We clamp every read index so that synthesis has no out-of-range read to
  // fill with any value, and decode every write against the tracker numbers.
  function automatic tracker_index_t tracker_slot(tracker_index_t index);
    return (int'(index) >= Trackers) ? tracker_index_t'(Trackers - 1) : index;
  endfunction

  // Lowest free tracker, with and without the one being allocated
  // The search runs in groups of eight in parallel, and then over the groups
  // as a binary tree, to keep the priority chain short.
  localparam int unsigned GroupSize = 8;
  localparam int unsigned Groups = (Trackers + GroupSize - 1) / GroupSize;
  localparam int unsigned GroupLevels = (Groups > 1) ? $clog2(Groups) : 0;
  localparam int unsigned TreeWidth = 1 << GroupLevels;

  typedef struct packed {
    logic           found;
    tracker_index_t index;
  } search_t;

  function automatic search_t lowest_free(logic [Trackers-1:0] taken);
    logic [Groups-1:0] group_found;
    int unsigned group_index[Groups];
    search_t tree[TreeWidth];
    for (int unsigned group = 0; group < Groups; group++) begin
      group_found[group] = 1'b0;
      group_index[group] = 0;
      for (int offset = GroupSize - 1; offset >= 0; offset--) begin
        if (group * GroupSize + offset < Trackers && !taken[group*GroupSize+offset]) begin
          group_found[group] = 1'b1;
          group_index[group] = offset;
        end
      end
    end
    for (int unsigned node = 0; node < TreeWidth; node++) begin
      tree[node] = '0;
    end
    for (int unsigned group = 0; group < Groups; group++) begin
      if (group_found[group]) begin
        tree[group].found = 1'b1;
        tree[group].index = tracker_index_t'(group * GroupSize + group_index[group]);
      end
    end
    for (int unsigned level = 0; level < GroupLevels; level++) begin
      for (int unsigned node = 0; node < (TreeWidth >> (level + 1)); node++) begin
        tree[node] = tree[2*node].found ? tree[2*node] : tree[2*node+1];
      end
    end
    return tree[0];
  endfunction

  logic [Trackers-1:0] taken_after_alloc;
  search_t next_free;
  search_t next_free_after;

  assign taken_after_alloc = tracker_valid_q | (Trackers'(1) << free_index_q);
  assign next_free = lowest_free(tracker_valid_q);
  assign next_free_after = lowest_free(taken_after_alloc);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      tracker_valid_q <= '0;
      free_count_q    <= CountWidth'(Trackers);
      free_index_q    <= '0;
      free_found_q    <= 1'b1;
      release_q       <= 1'b0;
    end else begin
      if (alloc_valid_i) begin
        free_index_q <= next_free_after.index;
        free_found_q <= next_free_after.found;
      end else begin
        free_index_q <= next_free.index;
        free_found_q <= next_free.found;
      end
      for (int i = 0; i < Trackers; i++) begin
        if (alloc_valid_i && free_index_q == tracker_index_t'(i)) begin
          tracker_valid_q[i] <= 1'b1;
        end
        if (tracker_release && release_index == tracker_index_t'(i)) begin
          tracker_valid_q[i] <= 1'b0;
        end
      end
      release_q    <= tracker_release;
      free_count_q <= free_count_q - CountWidth'(alloc_valid_i) + CountWidth'(release_q);
    end
  end

  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Trackers; i++) begin
      if (alloc_valid_i && free_index_q == tracker_index_t'(i)) begin
        tracker_q[i] <= '{
            line: alloc_line_i,
            source: alloc_source_i,
            tag: alloc_tag_i,
            exclusive: alloc_exclusive_i,
            error: alloc_error_i
        };
      end
    end
  end

  assign free_count_o = free_count_q;
  assign pending_o = tracker_valid_q != '0;

  // Ordering table compare
  always_comb begin
    compare_busy_o = 1'b0;
    for (int i = 0; i < Trackers; i++) begin
      if (tracker_valid_q[i] && tracker_q[i].line == compare_line_i) begin
        compare_busy_o = 1'b1;
      end
    end
  end

  // Fill levels are not needed here
  // verilator lint_off UNUSEDSIGNAL
  logic [$clog2(Trackers+1)-1:0] waiting_count;
  logic [$clog2(ReplyBuffers+1)-1:0] ready_count;
  // verilator lint_on UNUSEDSIGNAL

  // Trackers waiting for a reply buffer, in ack order
  logic waiting_valid;
  tracker_index_t waiting_index;
  logic waiting_pop;
  logic waiting_push_ready;

  lnc_fifo #(
      .Depth (Trackers),
      .data_t(tracker_index_t)
  ) u_waiting (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (alloc_valid_i),
      .in_ready_o (waiting_push_ready),
      .in_data_i  (free_index_q),
      .out_valid_o(waiting_valid),
      .out_ready_i(waiting_pop),
      .out_data_o (waiting_index),
      .count_o    (waiting_count)
  );

  // Reply buffers
  logic [ReplyBuffers-1:0] buffer_valid_q;
  logic [ReplyBuffers-1:0] buffer_filled_q;
  logic [ReplyBuffers-1:0] buffer_error_q;
  logic [ReplyBuffers-1:0] buffer_forced_q;
  tracker_index_t buffer_tracker_q[ReplyBuffers];
  line_data_t buffer_data_q[ReplyBuffers];
  buffer_index_t buffer_free_index;
  logic buffer_free_found;
  logic buffer_release;
  buffer_index_t release_buffer;

  always_comb begin
    buffer_free_found = 1'b0;
    buffer_free_index = '0;
    for (int i = ReplyBuffers - 1; i >= 0; i--) begin
      if (!buffer_valid_q[i]) begin
        buffer_free_found = 1'b1;
        buffer_free_index = buffer_index_t'(i);
      end
    end
  end

  // Memory read of the oldest waiting tracker
  logic read_issue;
  logic done_mine;
  buffer_index_t done_buffer;

  assign mem_cmd_valid_o = waiting_valid && buffer_free_found;
  assign read_issue = mem_cmd_valid_o && mem_cmd_ready_i;
  assign waiting_pop = read_issue;

  always_comb begin
    mem_cmd_o = '0;
    mem_cmd_o.write = 1'b0;
    mem_cmd_o.state_entry = 1'b0;
    mem_cmd_o.tag = tag_t'(TagBase + int'(buffer_free_index));
    mem_cmd_o.addr = addr_t'({tracker_q[tracker_slot(waiting_index)].line, LineOffsetWidth'(0)});
  end

  assign done_mine   = mem_done_valid_i && !mem_done_i.write;
  assign done_buffer = buffer_index_t'(mem_done_i.tag - tag_t'(TagBase));

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      buffer_valid_q  <= '0;
      buffer_filled_q <= '0;
      buffer_error_q  <= '0;
      buffer_forced_q <= '0;
    end else begin
      if (read_issue) begin
        buffer_valid_q[buffer_free_index]  <= 1'b1;
        buffer_filled_q[buffer_free_index] <= 1'b0;
        buffer_forced_q[buffer_free_index] <= tracker_q[tracker_slot(waiting_index)].error;
      end
      if (done_mine) begin
        buffer_filled_q[done_buffer] <= 1'b1;
        buffer_error_q[done_buffer]  <= mem_done_i.error || buffer_forced_q[done_buffer];
      end
      if (buffer_release) begin
        buffer_valid_q[release_buffer] <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_issue) begin
      buffer_tracker_q[buffer_free_index] <= waiting_index;
    end
    for (int i = 0; i < ReplyBuffers; i++) begin
      if (done_mine && done_buffer == buffer_index_t'(i)) begin
        buffer_data_q[i] <= buffer_forced_q[i] ? '0 : mem_done_i.data;
      end
    end
  end

  // Read errors
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_error_o      <= 1'b0;
      read_error_addr_o <= '0;
    end else begin
      read_error_o <= done_mine && mem_done_i.error;
      if (done_mine && mem_done_i.error) begin
        read_error_addr_o <= addr_t'({
          tracker_q[tracker_slot(buffer_tracker_q[done_buffer])].line, LineOffsetWidth'(0)
        });
      end
    end
  end

  // Filled buffers in completion order
  logic ready_valid;
  buffer_index_t ready_buffer;
  logic ready_pop;
  logic ready_push_ready;

  lnc_fifo #(
      .Depth (ReplyBuffers),
      .data_t(buffer_index_t)
  ) u_ready (
      .clk_i      (clk_i),
      .rst_ni     (rst_ni),
      .in_valid_i (done_mine),
      .in_ready_o (ready_push_ready),
      .in_data_i  (done_buffer),
      .out_valid_o(ready_valid),
      .out_ready_i(ready_pop),
      .out_data_o (ready_buffer),
      .count_o    (ready_count)
  );

  // Staging register
  logic staged_q;
  slot_hdr_t staged_hdr_q;
  line_data_t staged_data_q;
  tracker_index_t staged_tracker_q;
  // The error bit was taken into the buffer at the read
  // verilator lint_off UNUSEDSIGNAL
  tracker_t ready_tracker;
  // verilator lint_on UNUSEDSIGNAL
  slot_hdr_t ready_hdr;

  assign ready_pop = ready_valid && !staged_q;
  assign buffer_release = ready_pop;
  assign release_buffer = ready_buffer;
  assign ready_tracker = tracker_q[tracker_slot(buffer_tracker_q[ready_buffer])];

  always_comb begin
    ready_hdr = '0;
    ready_hdr.kind = SlotBlock;
    ready_hdr.valid = 1'b1;
    ready_hdr.msg = MsgDataReply;
    ready_hdr.line = ready_tracker.line;
    ready_hdr.source = StopId;
    ready_hdr.tag = ready_tracker.tag;
    ready_hdr.dest = ready_tracker.source;
    ready_hdr.exclusive = ready_tracker.exclusive;
    ready_hdr.error = buffer_error_q[ready_buffer];
    // On a DataReply keep_shared marks the answer for an unknown line, which
    // grants nothing. A reply whose memory read failed leaves it clear.
    ready_hdr.keep_shared = buffer_forced_q[ready_buffer];
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      staged_q <= 1'b0;
    end else if (ready_pop) begin
      staged_q <= 1'b1;
    end else if (insert_done_i) begin
      staged_q <= 1'b0;
    end
  end

  always_ff @(posedge clk_i) begin
    if (ready_pop) begin
      staged_hdr_q     <= ready_hdr;
      staged_data_q    <= buffer_data_q[ready_buffer];
      staged_tracker_q <= buffer_tracker_q[ready_buffer];
    end
  end

  assign insert_valid_o  = staged_q;
  assign insert_hdr_o    = staged_hdr_q;
  assign insert_data_o   = staged_data_q;
  assign tracker_release = insert_done_i;
  assign release_index   = staged_tracker_q;

  // Checks
  initial begin
    assert (ReplyBuffers >= 1 && TagBase + ReplyBuffers <= (1 << TagWidth) && Trackers >= 1)
    else $fatal(1, "lnc_home_replies: bad buffer, tag or tracker count");
  end

  assert property (@(posedge clk_i) disable iff (!rst_ni) int'(free_index_q) < Trackers);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   waiting_valid |-> int'(waiting_index) < Trackers);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tracker_release |-> int'(release_index) < Trackers);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_mine |-> int'(buffer_tracker_q[done_buffer]) < Trackers);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   ready_valid |-> int'(buffer_tracker_q[ready_buffer]) < Trackers);
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> free_found_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_found_q |-> !tracker_valid_q[free_index_q]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_found_q == (free_count_q != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> waiting_push_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) done_mine |-> ready_push_ready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   done_mine |-> buffer_valid_q[done_buffer] && !buffer_filled_q[done_buffer]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) insert_done_i |-> staged_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   tracker_release |-> tracker_valid_q[release_index]);
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_count_q <= CountWidth'(Trackers));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_count_q + CountWidth'(release_q) == CountWidth'(Trackers - $countones(
      tracker_valid_q
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   mem_cmd_valid_o && !mem_cmd_ready_i |=> mem_cmd_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   insert_valid_o && insert_hdr_o.keep_shared |->
                   insert_hdr_o.error && insert_data_o == '0);

endmodule
