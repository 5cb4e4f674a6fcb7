// Atomics unit: performs AMO, LR and SC on a line that the node owns and keeps
// the LR reservation. The first stage checks the reservation and selects the
// word from the line, the second computes the new word and merges it back, and
// the result leaves exactly AmoLatency cycles after the operation. An operation
// on the line of one still in the unit sees that operation's result, so the L2
// may issue one operation per cycle to any mix of lines.
module lnc_node_amo #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type amo_req_t = lnc_node_pkg::amo_req_t,
    parameter type amo_rsp_t = lnc_node_pkg::amo_rsp_t,
    parameter type reservation_t = lnc_node_pkg::reservation_t
) (
    input  logic                clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Operation from the L2 pipeline
    input  logic                op_valid_i,
    input  amo_req_t            op_i,
    input  lnc_pkg::line_data_t op_data_i,
    // Result, AmoLatency cycles later
    output logic                rsp_valid_o,
    output amo_rsp_t            rsp_o,
    // Line taken from the L2 by an eviction or a snoop command
    input  logic                clear_valid_i,
    input  lnc_pkg::line_addr_t clear_line_i,
    // Reservation
    output reservation_t        reservation_o,
    // Only the window length is used here
    // verilator lint_off UNUSEDSIGNAL
    input  lnc_pkg::rt_cfg_t    rt_cfg_i
    // verilator lint_on UNUSEDSIGNAL
);

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam int unsigned WordsPerLine = LineWidth / WordWidth;
  localparam int unsigned WordBytes = WordWidth / 8;
  localparam int unsigned HalfWidth = WordWidth / 2;
  localparam int unsigned WindowWidth = $bits(rt_cfg_i.resv_window);

  typedef logic [WordWidth-1:0] word_t;
  typedef logic [WindowWidth-1:0] window_count_t;
  typedef logic [$clog2(WordsPerLine)-1:0] word_index_t;

  // Reservation
  logic reservation_valid_q;
  line_addr_t reservation_line_q;
  logic window_q;
  window_count_t window_count_q;

  // Operation stage
  logic is_load_reserved;
  logic is_store_conditional;
  logic clear_hits_op;
  logic clear_hits_reservation;
  logic sc_success;
  logic writes;
  logic forward_result;
  logic forward_previous;
  line_data_t base_line;
  word_index_t word_index;
  word_t selected_word;
  line_mask_t byte_mask;
  logic [WordBytes-1:0] forward_bytes;

  // Compute stage registers
  logic calc_valid_q;
  core_op_e calc_op_q;
  amo_op_e calc_amo_q;
  logic calc_double_q;
  logic calc_upper_q;
  logic calc_writes_q;
  logic calc_sc_fail_q;
  logic calc_forward_line_q;
  logic [WordBytes-1:0] calc_forward_bytes_q;
  word_t calc_word_q;
  word_t calc_operand_q;
  line_addr_t calc_line_q;
  line_mask_t calc_mask_q;
  line_data_t calc_data_q;

  // Compute stage
  word_t old_word;
  logic [HalfWidth-1:0] old_half;
  logic unsigned_compare;
  word_t alu_old;
  word_t alu_operand;
  logic [WordWidth:0] difference;
  logic old_less;
  word_t sum;
  word_t result;
  word_t result_lanes;
  word_t old_value;
  line_data_t merge_base;
  line_data_t new_line;

  // Result registers
  logic rsp_valid_q;
  amo_rsp_t rsp_q;
  line_addr_t rsp_line_q;
  word_t rsp_lanes_q;

  // Operation decode
  assign is_load_reserved = op_valid_i && op_i.op == CoreLoadReserved;
  assign is_store_conditional = op_valid_i && op_i.op == CoreStoreConditional;
  assign clear_hits_op = clear_valid_i && clear_line_i == op_i.line;
  assign clear_hits_reservation = clear_valid_i && clear_line_i == reservation_line_q;

  // A clear in the same cycle as an SC to the line counts as coming first, so
  // the SC fails rather than write a line that is being taken.
  assign sc_success = reservation_valid_q && reservation_line_q == op_i.line && !clear_hits_op;
  assign writes = op_i.op == CoreAmo || (op_i.op == CoreStoreConditional && sc_success);

  // Reservation and window
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      reservation_valid_q <= 1'b0;
      window_q <= 1'b0;
      window_count_q <= '0;
    end else if (is_load_reserved) begin
      reservation_valid_q <= !clear_hits_op;
      window_q <= !clear_hits_op && rt_cfg_i.resv_window != '0;
      window_count_q <= clear_hits_op ? '0 : rt_cfg_i.resv_window;
    end else if (is_store_conditional || (reservation_valid_q && clear_hits_reservation)) begin
      reservation_valid_q <= 1'b0;
      window_q <= 1'b0;
      window_count_q <= '0;
    end else if (window_count_q != '0) begin
      window_q <= window_count_q > window_count_t'(1);
      window_count_q <= window_count_q - window_count_t'(1);
    end
  end

  always_ff @(posedge clk_i) begin
    if (is_load_reserved) begin
      reservation_line_q <= op_i.line;
    end
  end

  assign reservation_o = '{
          valid: reservation_valid_q,
          window: window_q,
          line: reservation_line_q
      };

  // Results still in the unit are not in the L2's data yet, so the one leaving
  // now replaces the line and the one being computed is merged next cycle.
  // The L2 must write no other data to a line with an operation in the unit.
  assign forward_result = rsp_valid_q && rsp_line_q == op_i.line;
  assign forward_previous = calc_valid_q && calc_line_q == op_i.line;
  assign base_line = forward_result ? rsp_q.data : op_data_i;

  // Word select
  assign word_index = op_i.offset[LineOffsetWidth-1:3];
  assign selected_word = base_line[word_index*WordWidth+:WordWidth];

  always_comb begin
    byte_mask = '0;
    if (op_i.double_word) begin
      byte_mask[word_index*WordBytes+:WordBytes] = '1;
    end else begin
      byte_mask[op_i.offset[LineOffsetWidth-1:2]*(WordBytes/2)+:(WordBytes/2)] = '1;
    end
  end

  assign forward_bytes = (forward_previous && calc_writes_q)
                       ? calc_mask_q[word_index*WordBytes+:WordBytes] : '0;

  // Compute stage registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      calc_valid_q <= 1'b0;
    end else begin
      calc_valid_q <= op_valid_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (op_valid_i) begin
      calc_op_q <= op_i.op;
      calc_amo_q <= op_i.amo;
      calc_double_q <= op_i.double_word;
      calc_upper_q <= op_i.offset[2];
      calc_writes_q <= writes;
      calc_sc_fail_q <= op_i.op == CoreStoreConditional && !sc_success;
      calc_forward_line_q <= forward_previous;
      calc_forward_bytes_q <= forward_bytes;
      calc_word_q <= selected_word;
      calc_operand_q <= op_i.operand;
      calc_line_q <= op_i.line;
      calc_mask_q <= byte_mask;
      calc_data_q <= base_line;
    end
  end

  // Old word, with the previous result's bytes where it wrote them
  always_comb begin
    for (int lane = 0; lane < int'(WordBytes); lane++) begin
      old_word[lane*8+:8] = calc_forward_bytes_q[lane] ? rsp_lanes_q[lane*8+:8]
                                                       : calc_word_q[lane*8+:8];
    end
  end

  assign old_half = calc_upper_q ? old_word[WordWidth-1:HalfWidth] : old_word[HalfWidth-1:0];
  assign unsigned_compare = calc_amo_q == AmoMinu || calc_amo_q == AmoMaxu;

  // Word operations run on 64 bits: sign-extended, or zero-extended for the
  // unsigned compares. The low half of the result is the same either way.
  always_comb begin
    if (calc_double_q) begin
      alu_old = old_word;
      alu_operand = calc_operand_q;
    end else if (unsigned_compare) begin
      alu_old = {{HalfWidth{1'b0}}, old_half};
      alu_operand = {{HalfWidth{1'b0}}, calc_operand_q[HalfWidth-1:0]};
    end else begin
      alu_old = {{HalfWidth{old_half[HalfWidth-1]}}, old_half};
      alu_operand = {{HalfWidth{calc_operand_q[HalfWidth-1]}}, calc_operand_q[HalfWidth-1:0]};
    end
  end

  assign old_value = calc_double_q ? old_word : {{HalfWidth{old_half[HalfWidth-1]}}, old_half};

  // Arithmetic
  assign sum = alu_old + alu_operand;
  assign difference = {!unsigned_compare && alu_old[WordWidth-1], alu_old}
                    - {!unsigned_compare && alu_operand[WordWidth-1], alu_operand};
  assign old_less = difference[WordWidth];

  always_comb begin
    if (calc_op_q == CoreAmo) begin
      unique case (calc_amo_q)
        AmoAdd: result = sum;
        AmoSwap: result = alu_operand;
        AmoXor: result = alu_old ^ alu_operand;
        AmoOr: result = alu_old | alu_operand;
        AmoAnd: result = alu_old & alu_operand;
        AmoMin, AmoMinu: result = old_less ? alu_old : alu_operand;
        AmoMax, AmoMaxu: result = old_less ? alu_operand : alu_old;
        default: result = alu_operand;
      endcase
    end else begin
      result = alu_operand;
    end
  end

  assign result_lanes = calc_double_q ? result : {2{result[HalfWidth-1:0]}};

  // Merge
  assign merge_base   = calc_forward_line_q ? rsp_q.data : calc_data_q;

  always_comb begin
    for (int lane = 0; lane < int'(LineBytes); lane++) begin
      new_line[lane*8+:8] = (calc_writes_q && calc_mask_q[lane])
                          ? result_lanes[(lane%WordBytes)*8+:8] : merge_base[lane*8+:8];
    end
  end

  // Result registers
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      rsp_valid_q <= 1'b0;
    end else begin
      rsp_valid_q <= calc_valid_q;
    end
  end

  // SC returns its outcome where the others return the old value
  always_ff @(posedge clk_i) begin
    if (calc_valid_q) begin
      rsp_q.write <= calc_writes_q;
      rsp_q.sc_fail <= calc_sc_fail_q;
      rsp_q.old <= (calc_op_q == CoreStoreConditional) ? word_t'(calc_sc_fail_q) : old_value;
      rsp_q.data <= new_line;
      rsp_line_q <= calc_line_q;
      rsp_lanes_q <= result_lanes;
    end
  end

  assign rsp_valid_o = rsp_valid_q;
  assign rsp_o = rsp_q;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (AmoLatency == 2)
    else $fatal(1, "lnc_node_amo: the pipeline has two stages, AmoLatency is %0d", AmoLatency);
    assert (Cfg.resv_window_reset < (1 << WindowWidth))
    else $fatal(1, "lnc_node_amo: window reset value %0d does not fit", Cfg.resv_window_reset);
  end

  // Control known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown({op_valid_i, clear_valid_i}));
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i |-> !$isunknown(op_i));
  assert property (@(posedge clk_i) disable iff (!rst_ni) clear_valid_i |-> !$isunknown(
      clear_line_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {rsp_valid_o, reservation_o.valid, reservation_o.window}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> !$isunknown(
      {rsp_o.write, rsp_o.sc_fail, rsp_o.old}
  ));

  // Only atomics, naturally aligned
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_i |-> op_i.op inside {CoreAmo, CoreLoadReserved, CoreStoreConditional})
  else $error("lnc_node_amo: operation %0d is not an atomic", op_i.op);
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i |-> !amo_misaligned(
      addr_t'(op_i.offset), op_i.double_word
  ))
  else $error("lnc_node_amo: misaligned offset %0d", op_i.offset);

  // Fixed latency
  assert property (@(posedge clk_i) disable iff (!rst_ni) op_valid_i |-> ##AmoLatency rsp_valid_o);
  assert property (@(posedge clk_i) disable iff (!rst_ni) rsp_valid_o |-> $past(
      op_valid_i, AmoLatency
  ));

  // Write only for an AMO or a successful SC
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   op_valid_i |-> ##AmoLatency rsp_o.write == (
                       $past(
      op_i.op, AmoLatency
  ) == CoreAmo || ($past(
      op_i.op, AmoLatency
  ) == CoreStoreConditional && !rsp_o.sc_fail)));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   rsp_valid_o && rsp_o.sc_fail |-> !rsp_o.write);

  // An SC succeeds only with a live reservation on its line
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   is_store_conditional && sc_success |-> reservation_o.valid
                   && reservation_o.line == op_i.line);

  // The window lies inside the reservation and lasts at most the setting
  assert property (@(posedge clk_i) disable iff (!rst_ni) reservation_o.window |-> reservation_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni) window_q == (window_count_q != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   !is_load_reserved && window_count_q != '0 |=> window_count_q < $past(
      window_count_q
  ) || window_count_q == '0);

  // A line that is taken leaves no reservation behind, and an SC always clears it
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_valid_i |=> !(reservation_o.valid
                                       && reservation_o.line == $past(
      clear_line_i
  )));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   is_store_conditional |=> !reservation_o.valid);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   is_load_reserved && !clear_hits_op |=> reservation_o.valid
                   && reservation_o.line == $past(
      op_i.line
  ));
`endif

endmodule
