// Eviction path of the L2: evicted Read-Write lines wait in the write-back
// buffer and every write-back or notice waits in the send queue for the
// node's block send channel. The pipeline reserves room at its compare stage
// by counting the evictions still on their way to the data stage.
module lnc_l2_evict #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter lnc_pkg::stop_id_t StopId = '0,
    localparam int unsigned WbEntryWidth = (Cfg.wb_entries > 1) ? $clog2(Cfg.wb_entries) : 1
) (
    input  logic                            clk_i,
    input  logic                            rst_ni,
    // Room for evictions decided now, beside the ones in flight
    input  logic                      [1:0] inflight_wb_i,
    input  logic                      [1:0] inflight_send_i,
    output logic                            room_wb_o,
    output logic                            room_send_o,
    // Eviction from the pipeline's data stage
    input  logic                            evict_valid_i,
    input  lnc_pkg::line_addr_t             evict_line_i,
    input  logic                            evict_notice_i,
    input  logic                            evict_keep_shared_i,
    input  lnc_pkg::line_data_t             evict_data_i,
    // Write-backs and notices
    output logic                            block_send_valid_o,
    input  logic                            block_send_ready_i,
    output lnc_node_pkg::block_send_t       block_send_o,
    output lnc_pkg::line_data_t             block_send_data_o,
    output logic                            idle_o
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam int unsigned Entries = Cfg.wb_entries;
  // A power of two, so the queue's read index never passes its end
  localparam int unsigned SendDepth = 1 << $clog2(Entries + 2);

  typedef struct packed {
    logic                    notice;
    logic                    keep_shared;
    line_addr_t              line;
    logic [WbEntryWidth-1:0] entry;
  } send_item_t;

  logic wb_alloc_ready;
  logic [WbEntryWidth-1:0] wb_alloc_entry;
  // Only the data is read back
  // verilator lint_off UNUSEDSIGNAL
  line_addr_t wb_read_line;
  // verilator lint_on UNUSEDSIGNAL
  line_data_t wb_read_data;
  logic [Entries-1:0] wb_valid;
  logic send_push_ready;
  logic send_head_valid;
  send_item_t send_head;
  logic send_pop;
  logic [$clog2(SendDepth+1)-1:0] send_count;

  // Outputs we have no use for are left open
  // verilator lint_off PINCONNECTEMPTY
  lnc_wb_buffer #(
      .Cfg       (Cfg),
      .NumLookups(1)
  ) u_wb_buffer (
      .clk_i         (clk_i),
      .rst_ni        (rst_ni),
      .alloc_valid_i (evict_valid_i && !evict_notice_i),
      .alloc_ready_o (wb_alloc_ready),
      .alloc_line_i  (evict_line_i),
      .alloc_data_i  (evict_data_i),
      .alloc_entry_o (wb_alloc_entry),
      .lookup_line_i ('0),
      .lookup_hit_o  (),
      .lookup_entry_o(),
      .read_entry_i  (send_head.entry),
      .read_line_o   (wb_read_line),
      .read_data_o   (wb_read_data),
      .free_valid_i  (send_pop && !send_head.notice),
      .free_entry_i  (send_head.entry),
      .valid_o       (wb_valid)
  );
  // verilator lint_on PINCONNECTEMPTY

  lnc_fifo #(
      .Depth (SendDepth),
      .data_t(send_item_t)
  ) u_send_queue (
      .clk_i(clk_i),
      .rst_ni(rst_ni),
      .in_valid_i(evict_valid_i),
      .in_ready_o(send_push_ready),
      .in_data_i(
      '{
          notice: evict_notice_i,
          keep_shared: evict_keep_shared_i,
          line: evict_line_i,
          entry: wb_alloc_entry
      }
      ),
      .out_valid_o(send_head_valid),
      .out_ready_i(send_pop),
      .out_data_o(send_head),
      .count_o(send_count)
  );

  // Room
  logic [$clog2(Entries+1)-1:0] wb_used;

  always_comb begin
    wb_used = '0;
    for (int entry = 0; entry < Entries; entry++) begin
      wb_used = wb_used + $bits(wb_used)'(wb_valid[entry]);
    end
  end

  assign room_wb_o = 32'(wb_used) + 32'(inflight_wb_i) < Entries;
  assign room_send_o = 32'(send_count) + 32'(inflight_send_i) < SendDepth;

  // Send channel
  assign send_pop = send_head_valid && block_send_ready_i;
  assign block_send_valid_o = send_head_valid;

  always_comb begin
    block_send_o = '0;
    block_send_o.hdr.kind = send_head.notice ?
        (line_parity(send_head.line) ? SlotProbeOdd : SlotProbeEven) : SlotBlock;
    block_send_o.hdr.valid = 1'b1;
    block_send_o.hdr.msg = send_head.notice ? MsgEvictNotice : MsgWriteBack;
    block_send_o.hdr.line = send_head.line;
    block_send_o.hdr.source = StopId;
    block_send_o.hdr.dest = home_stop_id(line_home(Cfg, send_head.line));
    block_send_o.hdr.dirty = !send_head.notice;
    block_send_o.hdr.keep_shared = send_head.keep_shared;
  end

  assign block_send_data_o = send_head.notice ? '0 : wb_read_data;
  assign idle_o = !send_head_valid && wb_valid == '0;

`ifndef SYNTHESIS
  // Assertions
  // Evictions arrive only into room reserved at the compare stage
  assert property (@(posedge clk_i) disable iff (!rst_ni) evict_valid_i |-> send_push_ready)
  else $error("lnc_l2_evict: send queue full at an eviction");
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   evict_valid_i && !evict_notice_i |-> wb_alloc_ready)
  else $error("lnc_l2_evict: write-back buffer full at an eviction");

  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   block_send_valid_o && !block_send_ready_i |=> block_send_valid_o &&
                   $stable(
      {block_send_o, block_send_data_o}
  ))
  else $error("lnc_l2_evict: block send dropped or changed before it was taken");
`endif

endmodule
