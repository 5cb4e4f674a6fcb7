// One arbiter size against a round-robin reference model
module tb_lnc_rr_arbiter_case #(
    parameter int unsigned NumRequesters = 4,
    parameter int unsigned Cycles = 4000
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned IndexWidth = (NumRequesters > 1) ? $clog2(NumRequesters) : 1;

  logic rst_n;
  logic [NumRequesters-1:0] request;
  logic [NumRequesters-1:0] grant;
  logic [IndexWidth-1:0] grant_index;
  logic valid;
  logic ready;

  lnc_rr_arbiter #(
      .NumRequesters(NumRequesters)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .request_i    (request),
      .grant_o      (grant),
      .grant_index_o(grant_index),
      .valid_o      (valid),
      .ready_i      (ready)
  );

  int unsigned last_granted;
  int unsigned accepted;
  int unsigned grants_per_requester[NumRequesters];
  logic [NumRequesters-1:0] expected_grant;

  int unsigned errors;

  initial begin
    done_o = 1'b0;
    errors = 0;
  end

  // Reference: search upward from the last accepted grant
  always_comb begin
    expected_grant = '0;
    for (int step = 1; step <= NumRequesters; step++) begin
      if (expected_grant == '0 && request[(last_granted+step)%NumRequesters]) begin
        expected_grant[(last_granted+step)%NumRequesters] = 1'b1;
      end
    end
  end

  // Stimulus: bursts of held requests, random requests, all requesting
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    accepted = 0;
    for (int i = 0; i < NumRequesters; i++) begin
      grants_per_requester[i] = 0;
    end
    request = '0;
    ready   = 1'b0;
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    for (int cycle = 0; cycle < Cycles; cycle++) begin
      @(negedge clk_i);
      if (cycle == Cycles / 2) begin
        rst_n = 1'b0;
        @(negedge clk_i);
        rst_n = 1'b1;
      end
      case ((cycle / 500) % 3)
        0: request = NumRequesters'($urandom);
        1: request = '1;
        default: request = request | NumRequesters'($urandom & $urandom);
      endcase
      ready = ($urandom_range(3) != 0);
    end
    request = '0;
    ready   = 1'b0;
    $display("arbiter of %0d: %0d grants accepted", NumRequesters, accepted);
    for (int i = 0; i < NumRequesters; i++) begin
      if (grants_per_requester[i] == 0) begin
        errors++;
        $error("arbiter of %0d: requester %0d never granted", NumRequesters, i);
      end
    end
    done_o = 1'b1;
  end

  // Each cycle, the grant must match the model
  always @(posedge clk_i or negedge rst_n) begin
    if (!rst_n) begin
      last_granted <= NumRequesters - 1;
    end else begin
      if (grant != expected_grant) begin
        errors++;
        $error("arbiter of %0d: grant %b, expected %b for requests %b", NumRequesters, grant,
               expected_grant, request);
      end
      if (valid != (request != '0)) begin
        errors++;
        $error("arbiter of %0d: valid %0b for requests %b", NumRequesters, valid, request);
      end
      if (grant != '0 && (NumRequesters'(1) << grant_index) != grant) begin
        errors++;
        $error("arbiter of %0d: index %0d, grant %b", NumRequesters, grant_index, grant);
      end
      if (valid && ready) begin
        for (int i = 0; i < NumRequesters; i++) begin
          if (expected_grant[i]) begin
            last_granted <= i;
            grants_per_requester[i]++;
          end
        end
        accepted++;
      end
    end
  end

endmodule
