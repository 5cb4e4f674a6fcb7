// Round-robin arbiter. The grant is combinational from the requests, and
// priority moves past the granted requester once the grant is accepted.
module lnc_rr_arbiter #(
    parameter int unsigned NumRequesters = 4,
    localparam int unsigned IndexWidth = (NumRequesters > 1) ? $clog2(NumRequesters) : 1
) (
    input  logic                     clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                     rst_ni,
    // verilator lint_on SYNCASYNCNET
    input  logic [NumRequesters-1:0] request_i,
    output logic [NumRequesters-1:0] grant_o,
    output logic [   IndexWidth-1:0] grant_index_o,
    output logic                     valid_o,
    input  logic                     ready_i
);

  typedef logic [NumRequesters-1:0] vector_t;

  // Requesters at or after the next priority position
  vector_t priority_mask_q;
  vector_t masked_request;
  vector_t candidates;
  vector_t grant;
  logic accept;

  assign masked_request = request_i & priority_mask_q;
  assign candidates = (masked_request != '0) ? masked_request : request_i;
  assign grant = candidates & (~candidates + 1'b1);

  assign grant_o = grant;
  assign valid_o = (request_i != '0);
  assign accept = valid_o && ready_i;

  always_comb begin
    grant_index_o = '0;
    for (int i = 0; i < NumRequesters; i++) begin
      if (grant[i]) begin
        grant_index_o = IndexWidth'(i);
      end
    end
  end

  // Everything above the granted requester keeps priority next time
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      priority_mask_q <= '1;
    end else if (accept) begin
      priority_mask_q <= ~((grant << 1) - 1'b1);
    end
  end

`ifndef SYNTHESIS
  // One-hot grant exactly when a request is present
  assert property (@(posedge clk_i) disable iff (!rst_ni) $onehot0(grant_o));
  assert property (@(posedge clk_i) disable iff (!rst_ni) valid_o == (grant_o != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni) (grant_o & ~request_i) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({request_i, ready_i}));

  // A waiting requester is passed over by at most NumRequesters - 1 accepted grants
  int unsigned passed_over_q[NumRequesters];

  for (genvar i = 0; i < NumRequesters; i++) begin : g_fairness
    always_ff @(posedge clk_i or negedge rst_ni) begin
      if (!rst_ni) begin
        passed_over_q[i] <= 0;
      end else if (!request_i[i] || (accept && grant[i])) begin
        passed_over_q[i] <= 0;
      end else if (accept) begin
        passed_over_q[i] <= passed_over_q[i] + 1;
      end
    end

    assert property (@(posedge clk_i) disable iff (!rst_ni) passed_over_q[i] < NumRequesters)
    else $error("lnc_rr_arbiter: requester %0d passed over %0d times", i, passed_over_q[i]);
  end
`endif

endmodule
