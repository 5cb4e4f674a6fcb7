// Burst decoder of the DMA port: checks one AXI address-channel request and
// turns it into the line walk that the read and write paths follow. The
// result is registered, so the address arithmetic has a cycle of its own.
module lnc_io_axi_decode #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type axi_ax_t = lnc_pkg::axi_ax_t,
    parameter type burst_t = lnc_io_pkg::burst_t
) (
    input  logic    clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic    rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic    in_valid_i,
    output logic    in_ready_o,
    // Cache, protection, QoS and lock do not change how a burst is served
    // verilator lint_off UNUSEDSIGNAL
    input  axi_ax_t ax_i,
    // verilator lint_on UNUSEDSIGNAL
    output logic    out_valid_o,
    input  logic    out_ready_i,
    output burst_t  burst_o
);

  import lnc_pkg::*;
  import lnc_io_pkg::*;

  localparam int unsigned SpanWidth = 13;
  localparam int unsigned RegionWidth = 9;
  localparam logic [2:0] MaxSize = 3'd5;

  // Size and burst type
  logic size_ok;
  logic incr;
  logic wrap;
  logic wrap_len_ok;
  logic [4:0] size_mask;
  logic burst_ok;

  assign size_ok = ax_i.size <= MaxSize;
  assign incr = ax_i.burst == AxiBurstIncr;
  assign wrap = ax_i.burst == AxiBurstWrap;
  assign wrap_len_ok = ax_i.len inside {8'd1, 8'd3, 8'd7, 8'd15};
  assign size_mask = size_ok ? 5'((6'd1 << ax_i.size) - 6'd1) : 5'h1F;
  assign burst_ok = size_ok && (incr || (wrap && wrap_len_ok && (ax_i.addr[4:0] & size_mask) == '0));

  // Bytes covered: INCR from the start address, WRAP the aligned region.
  // Only the low SpanWidth bits of the last byte are added up. The bits above
  // take the carry, and both of their outcomes are range-checked before the
  // carry is known, so no full-width add sits in front of the checks.
  localparam int unsigned HighWidth = AddrWidth - SpanWidth;

  logic [SpanWidth-1:0] span;
  logic [SpanWidth-1:0] aligned_low;
  logic [SpanWidth:0] incr_low;
  logic [RegionWidth-1:0] region_mask;
  logic [SpanWidth-1:0] wrap_low;
  logic [SpanWidth-1:0] last_low;
  logic carry;

  assign span = SpanWidth'(ax_i.len) << ax_i.size;
  assign aligned_low = {ax_i.addr[SpanWidth-1:5], ax_i.addr[4:0] & ~size_mask};
  assign incr_low = ({1'b0, aligned_low} + (SpanWidth + 1)'(span)) | (SpanWidth + 1)'(size_mask);
  assign region_mask = RegionWidth'(span) | RegionWidth'(size_mask);
  assign wrap_low = {ax_i.addr[SpanWidth-1:RegionWidth], ax_i.addr[RegionWidth-1:0] | region_mask};
  assign last_low = wrap ? wrap_low : incr_low[SpanWidth-1:0];
  assign carry = !wrap && incr_low[SpanWidth];

  // Memory starts at zero and the state region is its top, so the last byte
  // of the burst decides for every line of it
  function automatic logic out_of_range(logic [AddrWidth:0] last_addr);
    return last_addr[AddrWidth] || !in_memory(Cfg, last_addr[AddrWidth-1:0]) ||
        in_state_region(Cfg, last_addr[AddrWidth-1:0]);
  endfunction

  logic [HighWidth:0] high_same;
  logic [HighWidth:0] high_carried;
  logic error_same;
  logic error_carried;
  logic decode_error;

  assign high_same = {1'b0, ax_i.addr[AddrWidth-1:SpanWidth]};
  assign high_carried = high_same + (HighWidth + 1)'(1);
  assign error_same = out_of_range({high_same, last_low});
  assign error_carried = out_of_range({high_carried, last_low});
  assign decode_error = carry ? error_carried : error_same;

  // Line walk. An INCR burst's line count comes from its offset in the first
  // line plus the span, so the start line is never subtracted.
  logic single_run;
  // Only the line bits of the reach are used
  // verilator lint_off UNUSEDSIGNAL
  logic [SpanWidth:0] incr_reach;
  // verilator lint_on UNUSEDSIGNAL
  line_count_t incr_lines;
  burst_t burst;

  assign single_run = wrap && region_mask[RegionWidth-1:LineOffsetWidth] == '0;
  assign incr_reach = {1'b0, SpanWidth'(aligned_low[LineOffsetWidth-1:0])} + (SpanWidth + 1)'(span);
  assign incr_lines = line_count_t'(incr_reach[SpanWidth:LineOffsetWidth]) + 1'b1;

  always_comb begin
    burst = '0;
    burst.id = ax_i.id;
    burst.beats = beat_count_t'(ax_i.len) + 1'b1;
    burst.size = size_ok ? ax_i.size : MaxSize;
    burst.offset = ax_i.addr[LineOffsetWidth-1:0];
    burst.wrap_mask = single_run ? region_mask[LineOffsetWidth-1:0] : '1;
    burst.single_run = single_run;
    burst.line = ax_i.addr[AddrWidth-1:LineOffsetWidth];
    burst.wrap_lines = wrap && !single_run;
    burst.line_mask = region_mask[LineOffsetWidth+:WrapLineWidth];
    burst.revisit = wrap && !single_run && ax_i.addr[LineOffsetWidth-1:0] != '0;
    if (wrap) begin
      burst.lines = single_run ? line_count_t'(1) :
          line_count_t'(region_mask[RegionWidth-1:LineOffsetWidth]) + 1'b1;
    end else begin
      burst.lines = incr_lines;
    end
    if (!burst_ok) begin
      burst.resp = AxiRespSlverr;
    end else if (decode_error) begin
      burst.resp = AxiRespDecerr;
    end else begin
      burst.resp = AxiRespOkay;
    end
  end

  // Output register
  logic out_valid_q;

  assign in_ready_o  = !out_valid_q || out_ready_i;
  assign out_valid_o = out_valid_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      out_valid_q <= 1'b0;
    end else if (in_ready_o) begin
      out_valid_q <= in_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (in_valid_i && in_ready_o) begin
      burst_o <= burst;
    end
  end

`ifndef SYNTHESIS
  // Handshakes
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({in_valid_i, out_ready_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) in_valid_i |-> !$isunknown(ax_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      burst_o
  ));

  // A burst that is served touches 1 to 129 lines, and a WRAP at most 8
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && burst_o.resp == AxiRespOkay |->
                   burst_o.lines >= 1 && burst_o.lines <= 129 &&
                   (!burst_o.wrap_lines || burst_o.lines <= 8));
`endif

endmodule
