// One FIFO configuration against a queue model, random traffic and resets
module tb_lnc_fifo_case #(
    parameter int unsigned Depth = 2,
    parameter bit FallThrough = 1'b0,
    parameter int unsigned Transfers = 2000
) (
    input  logic clk_i,
    output logic done_o
);

  typedef struct packed {
    logic [11:0] sequence_number;
    logic [3:0]  tag;
  } payload_t;

  localparam int unsigned CountWidth = $clog2(Depth + 1);

  logic rst_n;
  logic in_valid;
  logic in_ready;
  payload_t in_data;
  logic out_valid;
  logic out_ready;
  payload_t out_data;
  logic [CountWidth-1:0] count;

  lnc_fifo #(
      .Depth      (Depth),
      .data_t     (payload_t),
      .FallThrough(FallThrough)
  ) u_dut (
      .clk_i      (clk_i),
      .rst_ni     (rst_n),
      .in_valid_i (in_valid),
      .in_ready_o (in_ready),
      .in_data_i  (in_data),
      .out_valid_o(out_valid),
      .out_ready_i(out_ready),
      .out_data_o (out_data),
      .count_o    (count)
  );

  payload_t model[$];
  int unsigned popped;
  int unsigned pushed;
  int unsigned in_percent;
  int unsigned out_percent;
  int unsigned reset_at;
  bit reset_done;
  logic in_ready_seen;

  int unsigned errors;

  initial begin
    done_o = 1'b0;
    errors = 0;
  end

  // Stimulus on the falling edge, checks on the rising edge
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    in_valid = 1'b0;
    in_data = '0;
    out_ready = 1'b0;
    pushed = 0;
    popped = 0;
    reset_done = 1'b0;
    reset_at = Transfers / 2 + $urandom_range(7);
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    while (popped < Transfers) begin
      @(negedge clk_i);
      if (popped > 0 && popped % 500 == 0) begin
        in_percent  = $urandom_range(10, 100);
        out_percent = $urandom_range(10, 100);
      end else if (popped == 0) begin
        in_percent  = 60;
        out_percent = 60;
      end

      // Reset in mid-traffic, then push in the first cycle after it
      if (!reset_done && pushed >= reset_at) begin
        reset_done = 1'b1;
        rst_n = 1'b0;
        in_valid = 1'b0;
        model.delete();
        @(negedge clk_i);
        rst_n = 1'b1;
        in_valid = 1'b1;
        in_data = '{sequence_number: 12'(pushed), tag: 4'(pushed)};
        pushed++;
        out_ready = 1'b0;
        continue;
      end

      if (!in_valid || in_ready_seen) begin
        in_valid = ($urandom_range(99) < in_percent);
        if (in_valid) begin
          in_data = '{sequence_number: 12'(pushed), tag: 4'($urandom)};
          pushed++;
        end
      end
      out_ready = ($urandom_range(99) < out_percent);
    end
    in_valid  = 1'b0;
    out_ready = 1'b0;
    $display("fifo depth %0d fall-through %0b: %0d transfers checked", Depth, FallThrough, popped);
    done_o = 1'b1;
  end

  // Nothing is accepted in the first cycle out of reset
  logic started;

  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) started <= 1'b0;
    else started <= 1'b1;
  end

  // Check against the model
  always @(posedge clk_i) begin
    in_ready_seen = 1'b0;
    if (rst_n) begin
      if (count != CountWidth'(model.size())) begin
        errors++;
        $error("fifo depth %0d: count %0d, model %0d", Depth, count, model.size());
      end
      if (in_ready != (model.size() < Depth && started)) begin
        errors++;
        $error("fifo depth %0d: in_ready %0b with %0d held", Depth, in_ready, model.size());
      end
      if (out_valid != (model.size() > 0 || (FallThrough && in_valid && started))) begin
        errors++;
        $error("fifo depth %0d: out_valid %0b with %0d held", Depth, out_valid, model.size());
      end
      if (in_valid && in_ready) begin
        model.push_back(in_data);
        in_ready_seen = 1'b1;
      end
      if (out_valid && out_ready) begin
        if (model.size() == 0) begin
          errors++;
          $error("fifo depth %0d: pop with an empty model", Depth);
        end else if (out_data != model[0]) begin
          errors++;
          $error("fifo depth %0d: popped %h, expected %h", Depth, out_data, model[0]);
          void'(model.pop_front());
        end else begin
          void'(model.pop_front());
        end
        popped++;
      end
    end
  end

endmodule
