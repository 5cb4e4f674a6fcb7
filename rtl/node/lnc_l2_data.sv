// L2 data array in one-port RAM banks picked by the low way bits, one bank
// per way at full size. The core side and the snoop side each present one
// access per cycle, go ahead together when their banks differ, and the snoop
// read wins a bank conflict. Requests are registered before the RAMs, so read
// data comes out two cycles after acceptance. A word write is a read, a merge
// and a line write done here, and snoop reads of the line meanwhile get the
// merged line.
module lnc_l2_data #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned Sets = Cfg.l2_sets,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned WayWidth = $clog2(Ways),
    localparam int unsigned WordsPerLine = lnc_pkg::LineWidth / lnc_pkg::WordWidth,
    localparam int unsigned WordIndexWidth = $clog2(WordsPerLine),
    localparam int unsigned WordBytes = lnc_pkg::WordWidth / 8
) (
    input  logic                                         clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                         rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Core side: line read, line write or word write
    input  logic                                         core_valid_i,
    output logic                                         core_ready_o,
    input  logic                                         core_write_i,
    input  logic                                         core_word_i,
    input  logic                [          SetWidth-1:0] core_set_i,
    input  logic                [          WayWidth-1:0] core_way_i,
    input  lnc_pkg::line_data_t                          core_wdata_i,
    input  logic                [    WordIndexWidth-1:0] core_word_index_i,
    input  logic                [lnc_pkg::WordWidth-1:0] core_word_data_i,
    input  logic                [         WordBytes-1:0] core_byte_enable_i,
    output logic                                         core_rvalid_o,
    output lnc_pkg::line_data_t                          core_rdata_o,
    // Snoop side: line read, never refused
    input  logic                                         snoop_valid_i,
    input  logic                [          SetWidth-1:0] snoop_set_i,
    input  logic                [          WayWidth-1:0] snoop_way_i,
    output logic                                         snoop_rvalid_o,
    output lnc_pkg::line_data_t                          snoop_rdata_o,
    // Core side held back by a snoop read of the same bank
    output logic                                         bank_conflict_o
);

  import lnc_pkg::*;

  // A bank per way while every bank keeps at least 128 lines, fewer below that,
  // so that small builds do not leave most rows of each macro empty
  localparam int unsigned MinBankLines = 128;
  localparam int unsigned Lines = Sets * Ways;
  localparam int unsigned SpreadBanks = Lines / MinBankLines;
  localparam int unsigned Banks = (SpreadBanks >= Ways) ? Ways : (SpreadBanks >= 2) ? SpreadBanks : 2;
  localparam int unsigned BankWidth = $clog2(Banks);

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [WayWidth-1:0] way_t;
  typedef logic [BankWidth-1:0] bank_t;
  typedef logic [SetWidth+WayWidth-BankWidth-1:0] row_t;
  typedef logic [WordIndexWidth-1:0] word_index_t;
  typedef logic [WordWidth-1:0] word_t;
  typedef logic [WordBytes-1:0] byte_enable_t;

  function automatic line_data_t merge_word(line_data_t line, word_index_t index, word_t word,
                                            byte_enable_t enables);
    line_data_t result;
    result = line;
    for (int byte_index = 0; byte_index < WordBytes; byte_index++) begin
      if (enables[byte_index]) begin
        result[int'(index)*WordWidth+byte_index*8+:8] = word[byte_index*8+:8];
      end
    end
    return result;
  endfunction

  // Ways that share a bank sit in consecutive rows of their set
  function automatic row_t row_of(set_t set, way_t way);
    return (row_t'(set) << (WayWidth - BankWidth)) | (row_t'(way) >> BankWidth);
  endfunction

  // Word write in progress
  logic rmw_active_q;
  logic rmw_pending_q;
  set_t rmw_set_q;
  way_t rmw_way_q;
  line_data_t rmw_line_q;

  // Arbitration: a pending merged line goes ahead of new core requests
  bank_t core_bank;
  bank_t snoop_bank;
  bank_t rmw_bank;
  logic core_side_request;
  logic core_blocked;
  bank_t core_side_bank;
  logic conflict;
  logic core_fire;
  logic rmw_write_fire;
  logic word_fire;

  assign core_bank = core_way_i[BankWidth-1:0];
  assign snoop_bank = snoop_way_i[BankWidth-1:0];
  assign rmw_bank = rmw_way_q[BankWidth-1:0];
  assign core_side_request = rmw_pending_q || (core_valid_i && !rmw_active_q);
  assign core_side_bank = rmw_pending_q ? rmw_bank : core_bank;
  assign conflict = snoop_valid_i && core_side_request && snoop_bank == core_side_bank;

  assign core_blocked = snoop_valid_i && snoop_bank == core_bank;
  assign core_ready_o = !rmw_active_q && !core_blocked;
  assign core_fire = core_valid_i && core_ready_o;
  assign word_fire = core_fire && core_write_i && core_word_i;
  assign rmw_write_fire = rmw_pending_q && !conflict;
  assign bank_conflict_o = conflict;

  // Access stage registers
  logic access_core_q;
  logic access_write_q;
  logic access_word_q;
  row_t access_core_row_q;
  bank_t access_core_bank_q;
  line_data_t access_wdata_q;
  word_index_t access_word_index_q;
  word_t access_word_data_q;
  byte_enable_t access_byte_enable_q;
  logic access_snoop_q;
  logic access_snoop_bypass_q;
  row_t access_snoop_row_q;
  bank_t access_snoop_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_core_q <= 1'b0;
      access_write_q <= 1'b0;
      access_word_q <= 1'b0;
      access_snoop_q <= 1'b0;
      access_snoop_bypass_q <= 1'b0;
    end else begin
      access_core_q <= rmw_write_fire || core_fire;
      access_write_q <= rmw_write_fire || (core_fire && core_write_i && !core_word_i);
      access_word_q <= !rmw_write_fire && word_fire;
      access_snoop_q <= snoop_valid_i;
      access_snoop_bypass_q <= snoop_valid_i && rmw_active_q && snoop_set_i == rmw_set_q &&
          snoop_way_i == rmw_way_q;
    end
  end

  always_ff @(posedge clk_i) begin
    // The line register loads in every cycle, because only a write that
    // fires in the same cycle reads it and a late fire would enable every bit
    if (rmw_write_fire) begin
      access_core_row_q <= row_of(rmw_set_q, rmw_way_q);
      access_core_bank_q <= rmw_bank;
      access_wdata_q <= rmw_line_q;
    end else begin
      access_wdata_q <= core_wdata_i;
    end
    if (!rmw_write_fire && core_fire) begin
      access_core_row_q <= row_of(core_set_i, core_way_i);
      access_core_bank_q <= core_bank;
      access_word_index_q <= core_word_index_i;
      access_word_data_q <= core_word_data_i;
      access_byte_enable_q <= core_byte_enable_i;
    end
    if (snoop_valid_i) begin
      access_snoop_row_q  <= row_of(snoop_set_i, snoop_way_i);
      access_snoop_bank_q <= snoop_bank;
    end
  end

  // Banks
  line_data_t [Banks-1:0] bank_rdata;

  for (genvar bank = 0; bank < Banks; bank++) begin : g_banks
    logic core_here;
    logic snoop_here;

    assign core_here  = access_core_q && access_core_bank_q == bank_t'(bank);
    assign snoop_here = access_snoop_q && access_snoop_bank_q == bank_t'(bank);

    lnc_sram_1p #(
        .Depth(Lines / Banks),
        .Width(LineWidth)
    ) u_ram (
        .clk_i  (clk_i),
        .rst_ni (rst_ni),
        .req_i  (core_here || snoop_here),
        .write_i(core_here && access_write_q),
        .addr_i (core_here ? access_core_row_q : access_snoop_row_q),
        .wdata_i(access_wdata_q),
        .wmask_i(1'b1),
        .rdata_o(bank_rdata[bank])
    );

`ifndef SYNTHESIS
    assert property (@(posedge clk_i) disable iff (!rst_ni) !(core_here && snoop_here))
    else $error("lnc_l2_data: core and snoop access bank %0d together", bank);
`endif
  end

  // Data stage registers
  logic data_core_read_q;
  logic data_merge_q;
  bank_t data_core_bank_q;
  word_index_t data_word_index_q;
  word_t data_word_data_q;
  byte_enable_t data_byte_enable_q;
  logic data_snoop_q;
  logic data_snoop_bypass_q;
  bank_t data_snoop_bank_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      data_core_read_q <= 1'b0;
      data_merge_q <= 1'b0;
      data_snoop_q <= 1'b0;
      data_snoop_bypass_q <= 1'b0;
    end else begin
      data_core_read_q <= access_core_q && !access_write_q && !access_word_q;
      data_merge_q <= access_core_q && access_word_q;
      data_snoop_q <= access_snoop_q;
      data_snoop_bypass_q <= access_snoop_q && access_snoop_bypass_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (access_core_q) begin
      data_core_bank_q   <= access_core_bank_q;
      data_word_index_q  <= access_word_index_q;
      data_word_data_q   <= access_word_data_q;
      data_byte_enable_q <= access_byte_enable_q;
    end
    if (access_snoop_q) begin
      data_snoop_bank_q <= access_snoop_bank_q;
    end
  end

  // Merged line of a word write
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rmw_active_q  <= 1'b0;
      rmw_pending_q <= 1'b0;
    end else begin
      if (word_fire) begin
        rmw_active_q <= 1'b1;
      end else if (rmw_write_fire) begin
        rmw_active_q <= 1'b0;
      end
      if (data_merge_q) begin
        rmw_pending_q <= 1'b1;
      end else if (rmw_write_fire) begin
        rmw_pending_q <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (word_fire) begin
      rmw_set_q <= core_set_i;
      rmw_way_q <= core_way_i;
    end
    if (data_merge_q) begin
      rmw_line_q <= merge_word(bank_rdata[data_core_bank_q], data_word_index_q, data_word_data_q,
                               data_byte_enable_q);
    end
  end

  // Read data
  assign core_rvalid_o  = data_core_read_q;
  assign core_rdata_o   = bank_rdata[data_core_bank_q];
  assign snoop_rvalid_o = data_snoop_q;
  assign snoop_rdata_o  = data_snoop_bypass_q ? rmw_line_q : bank_rdata[data_snoop_bank_q];

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Sets >= 2 && (1 << SetWidth) == Sets && Ways >= 2 && (1 << WayWidth) == Ways)
    else $fatal(1, "lnc_l2_data: sets and ways must be powers of two, at least two");
  end

  // Core requests held until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_valid_i && !core_ready_o |=> core_valid_i && $stable(
      {core_write_i, core_word_i, core_set_i, core_way_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_valid_i && core_word_i |-> core_write_i)
  else $error("lnc_l2_data: word access without write");

  // One word write at a time: merge, then the line write, then the next request
  assert property (@(posedge clk_i) disable iff (!rst_ni) rmw_pending_q |-> rmw_active_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) data_merge_q |-> !rmw_pending_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rmw_active_q |-> !core_fire);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   word_fire |=> ##1 data_merge_q ##1 rmw_pending_q);

  // The merged line goes back to the line it came from
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   data_merge_q |-> data_core_bank_q == rmw_bank);

  // A snoop read is never refused, a core request only for its own bank
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_valid_i && !rmw_active_q && !core_ready_o |-> bank_conflict_o);

  // Control known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {core_valid_i, snoop_valid_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) core_valid_i |-> !$isunknown(
      {core_write_i, core_word_i, core_set_i, core_way_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   core_valid_i && core_word_i |-> !$isunknown(
      {core_word_index_i, core_byte_enable_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) snoop_valid_i |-> !$isunknown(
      {snoop_set_i, snoop_way_i}
  ));
`endif

endmodule
