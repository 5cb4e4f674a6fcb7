// Snoop-side dual tag directory in an even and an odd bank, chosen by line
// address bit 0. Each bank has its own read and write port, so an even and
// an odd access never meet.
module lnc_dual_tags #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter int unsigned WriteBufferDepth = 4,
    localparam int unsigned NumBanks = 2,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Cfg.l2_sets),
    localparam int unsigned WayWidth = $clog2(Ways),
    localparam int unsigned LineTagWidth = lnc_pkg::LineAddrWidth - SetWidth
) (
    input  logic                                                                clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                                                rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Invalidate walk, both banks together
    input  logic                                                                clear_i,
    output logic                                                                clear_busy_o,
    output logic                                                                clear_done_o,
    // Reads, one per bank, data in the next cycle
    input  logic                 [NumBanks-1:0]                                 read_valid_i,
    input  lnc_pkg::line_addr_t  [NumBanks-1:0]                                 read_line_i,
    output logic                 [NumBanks-1:0]                                 read_valid_o,
    output logic                 [NumBanks-1:0][    Ways-1:0][LineTagWidth-1:0] read_tags_o,
    output lnc_pkg::line_state_e [NumBanks-1:0][    Ways-1:0]                   read_states_o,
    // Writes, one per bank
    input  logic                 [NumBanks-1:0]                                 write_valid_i,
    output logic                 [NumBanks-1:0]                                 write_ready_o,
    input  lnc_pkg::line_addr_t  [NumBanks-1:0]                                 write_line_i,
    input  logic                 [NumBanks-1:0][WayWidth-1:0]                   write_way_i,
    input  lnc_pkg::line_state_e [NumBanks-1:0]                                 write_state_i
);

  import lnc_pkg::*;

  localparam int unsigned BankSetWidth = SetWidth - 1;

  logic [NumBanks-1:0] clear_busy;
  logic [NumBanks-1:0] clear_done;
  logic [NumBanks-1:0] read_valid_q;

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_banks
    lnc_dual_tags_bank #(
        .Cfg             (Cfg),
        .WriteBufferDepth(WriteBufferDepth)
    ) u_bank (
        .clk_i        (clk_i),
        .rst_ni       (rst_ni),
        .clear_i      (clear_i),
        .clear_busy_o (clear_busy[bank]),
        .clear_done_o (clear_done[bank]),
        .read_valid_i (read_valid_i[bank]),
        .read_set_i   (read_line_i[bank][SetWidth-1:1]),
        .read_tags_o  (read_tags_o[bank]),
        .read_states_o(read_states_o[bank]),
        .write_valid_i(write_valid_i[bank]),
        .write_ready_o(write_ready_o[bank]),
        .write_set_i  (write_line_i[bank][SetWidth-1:1]),
        .write_way_i  (write_way_i[bank]),
        .write_tag_i  (write_line_i[bank][LineAddrWidth-1:SetWidth]),
        .write_state_i(write_state_i[bank])
    );
  end

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_valid_q <= '0;
    end else begin
      read_valid_q <= read_valid_i;
    end
  end

  assign read_valid_o = read_valid_q;
  assign clear_busy_o = clear_busy[0];
  assign clear_done_o = clear_done[0];

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (BankSetWidth >= 1)
    else $fatal(1, "lnc_dual_tags: at least two sets per bank are needed");
  end

  for (genvar bank = 0; bank < NumBanks; bank++) begin : g_bank_checks
    // Each access goes to the bank of its line parity
    assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_i[bank] |-> line_parity(
        read_line_i[bank]
    ) == 1'(bank))
    else $error("lnc_dual_tags: read of line %h on bank %0d", read_line_i[bank], bank);
    assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_i[bank] |-> line_parity(
        write_line_i[bank]
    ) == 1'(bank))
    else $error("lnc_dual_tags: write of line %h on bank %0d", write_line_i[bank], bank);
  end

  // Both walks run in step
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_busy[0] == clear_busy[1] && clear_done[0] == clear_done[1]);
`endif

endmodule
