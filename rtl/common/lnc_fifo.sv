// Ready/valid FIFO in flops. With FallThrough set, a push into an empty
// FIFO is offered at the output in the same cycle; otherwise the output
// comes from storage only, so nothing combinational runs from input to output.
module lnc_fifo #(
    parameter int unsigned Depth = 2,
    parameter type data_t = logic,
    parameter bit FallThrough = 1'b0,
    localparam int unsigned PointerWidth = (Depth > 1) ? $clog2(Depth) : 1,
    localparam int unsigned CountWidth = $clog2(Depth + 1)
) (
    input  logic                   clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                   rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic                   in_valid_i,
    output logic                   in_ready_o,
    input  data_t                  in_data_i,
    output logic                   out_valid_o,
    input  logic                   out_ready_i,
    output data_t                  out_data_o,
    output logic  [CountWidth-1:0] count_o
);

  localparam logic [PointerWidth-1:0] LastIndex = PointerWidth'(Depth - 1);
  localparam logic [CountWidth-1:0] FullCount = CountWidth'(Depth);
  localparam bit PointerFull = (Depth == (1 << PointerWidth));

  data_t storage_q[Depth];
  logic [PointerWidth-1:0] read_pointer_q;
  logic [PointerWidth-1:0] write_pointer_q;
  logic [CountWidth-1:0] count_q;
  logic started_q;
  logic empty;
  logic full;
  logic bypass;
  logic push;
  logic pop;

  // Entry of a pointer
  // When the depth is not a power of two, a pointer register can hold values
  // past the last entry, though none is reachable from reset. We clamp the
  // read inside the index itself, so that synthesis sees no read past the
  // end that it could fill with any value.
  function automatic logic [PointerWidth-1:0] entry_of(logic [PointerWidth-1:0] pointer);
    return (int'(pointer) >= Depth) ? LastIndex : pointer;
  endfunction

  assign empty = (count_q == '0);
  assign full = (count_q == FullCount);

  // Handshakes, none while in reset or in the cycle it ends
  assign in_ready_o = !full && started_q;
  assign bypass = FallThrough && empty && in_valid_i && in_ready_o && out_ready_i;
  assign push = in_valid_i && in_ready_o && !bypass;
  assign pop = out_valid_o && out_ready_i && !bypass;

  assign out_valid_o = !empty || (FallThrough && in_valid_i && started_q);
  assign out_data_o = (FallThrough && empty) ? in_data_i : storage_q[entry_of(read_pointer_q)];
  assign count_o = count_q;

  // Pointers and count
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_pointer_q <= '0;
      write_pointer_q <= '0;
      count_q <= '0;
      started_q <= 1'b0;
    end else begin
      started_q <= 1'b1;
      if (push) begin
        write_pointer_q <= (write_pointer_q >= LastIndex) ? '0 : write_pointer_q + 1'b1;
      end
      if (pop) begin
        read_pointer_q <= (read_pointer_q >= LastIndex) ? '0 : read_pointer_q + 1'b1;
      end
      if (push && !pop) begin
        count_q <= count_q + 1'b1;
      end else if (pop && !push) begin
        count_q <= count_q - 1'b1;
      end
    end
  end

  // Storage
  always_ff @(posedge clk_i) begin
    for (int i = 0; i < Depth; i++) begin
      if (push && write_pointer_q == PointerWidth'(i)) begin
        storage_q[i] <= in_data_i;
      end
    end
  end

`ifndef SYNTHESIS
  initial begin
    assert (Depth >= 1)
    else $fatal(1, "lnc_fifo: depth must be at least one");
  end

  // No push when full, no pop when empty
  assert property (@(posedge clk_i) disable iff (!rst_ni) push |-> !full);
  assert property (@(posedge clk_i) disable iff (!rst_ni) pop |-> !empty);

  // Output held under backpressure
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   out_valid_o && !out_ready_i |=> out_valid_o && $stable(
      out_data_o
  ));

  // Pointers stay on the entries
  if (!PointerFull) begin : g_pointer_checks
    assert property (@(posedge clk_i) disable iff (!rst_ni)
                     read_pointer_q <= LastIndex && write_pointer_q <= LastIndex);
  end

  // Pointer distance matches the count
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   (count_q == '0 || count_q == FullCount) == (read_pointer_q == write_pointer_q));

  // Control known out of reset
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {in_valid_i, out_ready_i, out_valid_o, in_ready_o}
  ));
`endif

endmodule
