// DmaWrite staging and transfer windows of the I/O bridge. An owned write
// line is read from the front end's buffer, one at a time, and waits with its
// header in the staging registers until a block slot takes it. The slot's
// window then opens and runs one loop and one cycle past the last pass of
// that DmaWrite, and the bridge nacks every probe to the line meanwhile.
module lnc_io_bridge_dma_write #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type line_write_t = lnc_io_pkg::line_write_t,
    localparam int unsigned NumSlots = Cfg.bridge_inflight
) (
    input  logic                                   clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Only a block slot's header matters here
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::stop_view_t                    view_i,
    // verilator lint_on UNUSEDSIGNAL
    input  logic                                   block_open_i,
    // Operation table
    input  logic                    [NumSlots-1:0] owner_i,
    input  lnc_pkg::line_addr_t     [NumSlots-1:0] line_i,
    // Line buffer of the front end
    output logic                                   buffer_read_o,
    output lnc_io_pkg::slot_index_t                buffer_slot_o,
    input  line_write_t                            buffer_i,
    // Staged DmaWrite and its insertion
    output logic                                   staging_valid_o,
    output lnc_io_pkg::slot_index_t                staging_slot_o,
    output lnc_pkg::slot_hdr_t                     staging_hdr_o,
    output lnc_pkg::line_data_t                    staging_data_o,
    output logic                                   block_fire_o,
    output logic                                   block_starving_o,
    // Transfer windows, one per slot
    output logic                    [NumSlots-1:0] window_valid_o,
    output lnc_pkg::line_addr_t     [NumSlots-1:0] window_line_o
);

  import lnc_pkg::*;
  import lnc_io_pkg::*;

  localparam int unsigned IndexWidth = (NumSlots > 1) ? $clog2(NumSlots) : 1;
  localparam int unsigned LoopCycles = 3 * Cfg.num_frames;
  localparam int unsigned WindowCycles = LoopCycles + 1;
  localparam int unsigned WindowWidth = $clog2(WindowCycles + 1);
  localparam stop_id_t StopId = stop_id_t'(IoStopId);

  typedef logic [IndexWidth-1:0] index_t;
  typedef logic [WindowWidth-1:0] window_t;

  logic       [NumSlots-1:0] window_valid_q;
  line_addr_t [NumSlots-1:0] window_line_q;
  window_t    [NumSlots-1:0] window_count_q;

  // Own DmaWrite coming round restarts its window
  logic                      view_block;
  logic                      dma_seen;
  index_t                    dma_seen_index;

  assign view_block = view_i.valid && view_i.hdr.kind == SlotBlock;
  assign dma_seen_index = index_t'(view_i.hdr.tag);
  assign dma_seen = view_block && view_i.hdr.valid && view_i.hdr.msg == MsgDmaWrite &&
      view_i.hdr.source == StopId && window_valid_q[dma_seen_index] &&
      window_line_q[dma_seen_index] == view_i.hdr.line;

  // Write data staging: one DmaWrite at a time is read from the buffer
  logic [NumSlots-1:0] owner_ok;
  logic owner_any_q;
  index_t owner_pick_q;
  logic read_pending_q;
  index_t read_index_q;
  logic staging_valid_q;
  index_t staging_index_q;
  slot_hdr_t staging_hdr_q;
  line_data_t staging_data_q;
  logic buffer_read;
  logic block_fire;

  always_comb begin
    for (int i = 0; i < NumSlots; i++) begin
      owner_ok[i] = owner_i[i] && !window_valid_q[i];
    end
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      owner_any_q  <= 1'b0;
      owner_pick_q <= '0;
    end else begin
      owner_any_q <= |owner_ok;
      for (int i = NumSlots - 1; i >= 0; i--) begin
        if (owner_ok[i]) owner_pick_q <= index_t'(i);
      end
    end
  end

  assign buffer_read = owner_any_q && owner_ok[owner_pick_q] && !read_pending_q && !staging_valid_q;
  assign block_fire = block_open_i && staging_valid_q;

  slot_hdr_t staging_hdr_d;

  always_comb begin
    staging_hdr_d = '0;
    staging_hdr_d.valid = 1'b1;
    staging_hdr_d.msg = MsgDmaWrite;
    staging_hdr_d.line = line_i[read_index_q];
    staging_hdr_d.source = StopId;
    staging_hdr_d.tag = tag_t'(read_index_q);
    staging_hdr_d.dest = home_stop_id(line_home(Cfg, line_i[read_index_q]));
    staging_hdr_d.byte_mask = buffer_i.mask;
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pending_q  <= 1'b0;
      read_index_q    <= '0;
      staging_valid_q <= 1'b0;
      staging_index_q <= '0;
      staging_hdr_q   <= '0;
    end else begin
      read_pending_q <= buffer_read;
      if (buffer_read) read_index_q <= owner_pick_q;
      if (read_pending_q) begin
        staging_valid_q <= 1'b1;
        staging_index_q <= read_index_q;
        staging_hdr_q   <= staging_hdr_d;
      end else if (block_fire) begin
        staging_valid_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_pending_q) staging_data_q <= buffer_i.data;
  end

  assign buffer_read_o = buffer_read;
  assign buffer_slot_o = slot_index_t'(owner_pick_q);
  assign staging_valid_o = staging_valid_q;
  assign staging_slot_o = slot_index_t'(staging_index_q);
  assign staging_hdr_o = staging_hdr_q;
  assign staging_data_o = staging_data_q;
  assign block_fire_o = block_fire;

  // The staged DmaWrite asks for the block grant after one loop
  logic [$clog2(LoopCycles)-1:0] block_wait_q;
  logic block_starving_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      block_wait_q     <= '0;
      block_starving_q <= 1'b0;
    end else if (block_fire || !staging_valid_q) begin
      block_wait_q     <= '0;
      block_starving_q <= 1'b0;
    end else if (block_wait_q == ($clog2(LoopCycles))'(LoopCycles - 1)) begin
      block_starving_q <= 1'b1;
    end else begin
      block_wait_q <= block_wait_q + 1'b1;
    end
  end

  assign block_starving_o = block_starving_q;

  // Windows open at the DmaWrite insertion and run one loop past its last pass
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      window_valid_q <= '0;
      window_line_q  <= '0;
      window_count_q <= '0;
    end else begin
      for (int i = 0; i < NumSlots; i++) begin
        if (block_fire && staging_index_q == index_t'(i)) begin
          window_valid_q[i] <= 1'b1;
          window_line_q[i]  <= staging_hdr_q.line;
          window_count_q[i] <= window_t'(WindowCycles);
        end else if (dma_seen && dma_seen_index == index_t'(i)) begin
          window_count_q[i] <= window_t'(WindowCycles);
        end else if (window_valid_q[i]) begin
          window_count_q[i] <= window_count_q[i] - 1'b1;
          if (window_count_q[i] == window_t'(1)) window_valid_q[i] <= 1'b0;
        end
      end
    end
  end

  assign window_valid_o = window_valid_q;
  assign window_line_o  = window_line_q;

  // Assertions

  bridge_window_free :
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    block_fire |-> !window_valid_q[staging_index_q])
  else $error("lnc_io_bridge: DmaWrite while its slot's window is open");


endmodule
