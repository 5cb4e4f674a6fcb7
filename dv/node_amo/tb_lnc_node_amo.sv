// Atomics unit test: directed boundary sweeps, reservation cases and random traffic
module tb_lnc_node_amo;

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  localparam int unsigned WatchdogCycles = 400000;
  localparam int unsigned Lines = 4;
  localparam int unsigned RandomCycles = 20000;
  localparam int unsigned NumBoundaries = 14;

  localparam logic [63:0] Boundaries[NumBoundaries] = '{
      64'h0000_0000_0000_0000,
      64'h0000_0000_0000_0001,
      64'hFFFF_FFFF_FFFF_FFFF,
      64'h7FFF_FFFF_FFFF_FFFF,
      64'h8000_0000_0000_0000,
      64'h8000_0000_0000_0001,
      64'h0000_0000_7FFF_FFFF,
      64'h0000_0000_8000_0000,
      64'h0000_0000_FFFF_FFFF,
      64'h0000_0001_0000_0000,
      64'hFFFF_FFFF_8000_0000,
      64'hFFFF_FFFF_7FFF_FFFF,
      64'h1234_5678_9ABC_DEF0,
      64'hFEDC_BA98_7654_3210
  };

  localparam amo_op_e AmoOps[9] = '{
      AmoAdd,
      AmoSwap,
      AmoXor,
      AmoOr,
      AmoAnd,
      AmoMin,
      AmoMax,
      AmoMinu,
      AmoMaxu
  };

  logic clk = 1'b0;
  logic rst_n;
  logic op_valid;
  amo_req_t op;
  line_data_t op_data;
  logic rsp_valid;
  amo_rsp_t rsp;
  logic clear_valid;
  line_addr_t clear_line;
  reservation_t reservation;
  rt_cfg_t rt_cfg;

  always #5 clk = !clk;

  lnc_node_amo #(
      .Cfg(DefaultCfg)
  ) u_dut (
      .clk_i        (clk),
      .rst_ni       (rst_n),
      .op_valid_i   (op_valid),
      .op_i         (op),
      .op_data_i    (op_data),
      .rsp_valid_o  (rsp_valid),
      .rsp_o        (rsp),
      .clear_valid_i(clear_valid),
      .clear_line_i (clear_line),
      .reservation_o(reservation),
      .rt_cfg_i     (rt_cfg)
  );

  // Lines in use, and one more that only clears name
  function automatic line_addr_t line_address(int unsigned index);
    return line_addr_t'(34'h0_1234_5600 + 34'(index) * 34'h41);
  endfunction

  // Reference arithmetic, written on the C integer types rather than on bit vectors
  function automatic logic [63:0] reference_new(amo_op_e amo, bit double_word, logic [63:0] old,
                                                logic [63:0] operand);
    if (double_word) begin
      longint signed_old = old;
      longint signed_operand = operand;
      longint unsigned plain_old = old;
      longint unsigned plain_operand = operand;
      case (amo)
        AmoAdd:  return plain_old + plain_operand;
        AmoSwap: return plain_operand;
        AmoXor:  return plain_old ^ plain_operand;
        AmoOr:   return plain_old | plain_operand;
        AmoAnd:  return plain_old & plain_operand;
        AmoMin:  return (signed_old <= signed_operand) ? plain_old : plain_operand;
        AmoMax:  return (signed_old >= signed_operand) ? plain_old : plain_operand;
        AmoMinu: return (plain_old <= plain_operand) ? plain_old : plain_operand;
        AmoMaxu: return (plain_old >= plain_operand) ? plain_old : plain_operand;
        default: begin
          $fatal(1, "reference: unknown AMO %0d", amo);
          return '0;
        end
      endcase
    end else begin
      int signed_old = int'(old[31:0]);
      int signed_operand = int'(operand[31:0]);
      int unsigned plain_old = old[31:0];
      int unsigned plain_operand = operand[31:0];
      int unsigned value;
      case (amo)
        AmoAdd:  value = plain_old + plain_operand;
        AmoSwap: value = plain_operand;
        AmoXor:  value = plain_old ^ plain_operand;
        AmoOr:   value = plain_old | plain_operand;
        AmoAnd:  value = plain_old & plain_operand;
        AmoMin:  value = (signed_old <= signed_operand) ? plain_old : plain_operand;
        AmoMax:  value = (signed_old >= signed_operand) ? plain_old : plain_operand;
        AmoMinu: value = (plain_old <= plain_operand) ? plain_old : plain_operand;
        AmoMaxu: value = (plain_old >= plain_operand) ? plain_old : plain_operand;
        default: begin
          $fatal(1, "reference: unknown AMO %0d", amo);
          value = 0;
        end
      endcase
      return {32'h0, value};
    end
  endfunction

  function automatic logic [63:0] read_bytes(line_data_t line, int unsigned offset,
                                             int unsigned size);
    logic [63:0] value = '0;
    for (int unsigned i = 0; i < size; i++) value[i*8+:8] = line[(offset+i)*8+:8];
    return value;
  endfunction

  function automatic line_data_t write_bytes(line_data_t line, int unsigned offset,
                                             int unsigned size, logic [63:0] value);
    for (int unsigned i = 0; i < size; i++) line[(offset+i)*8+:8] = value[i*8+:8];
    return line;
  endfunction

  function automatic logic [63:0] sign_extend(logic [63:0] value, bit double_word);
    if (double_word) return value;
    return longint'(int'(value[31:0]));
  endfunction

  // What the L2 holds (results written as they leave the unit) and what the
  // architecture says (each operation applied in the cycle it is issued)
  line_data_t l2_data[Lines];
  line_data_t reference_data[Lines];
  longint last_issue[Lines];

  // Reference reservation
  bit reference_valid;
  int unsigned reference_line;
  longint window_end;

  typedef struct {
    longint due;
    bit write;
    bit sc_fail;
    logic [63:0] old;
    int unsigned line;
    line_data_t data;
    string what;
  } expected_t;

  expected_t expected[$];

  longint cycle;
  int unsigned errors;
  int unsigned checked;

  // Coverage of the cases that matter
  int unsigned cover_op[9][2];
  int unsigned cover_lr;
  int unsigned cover_sc_success;
  int unsigned cover_sc_fail;
  int unsigned cover_forward_next;
  int unsigned cover_forward_second;
  int unsigned cover_window_expired;
  int unsigned cover_clear_same_cycle;
  int unsigned cover_reset_mid_traffic;

  // Values from the boundary list or random
  function automatic logic [63:0] pick_value();
    if ($urandom_range(1, 0) == 1) return Boundaries[$urandom_range(NumBoundaries-1, 0)];
    return {$urandom(), $urandom()};
  endfunction

  function automatic line_data_t random_line();
    line_data_t line;
    for (int i = 0; i < int'(LineWidth / 64); i++) line[i*64+:64] = pick_value();
    return line;
  endfunction

  // One operation to issue in the coming cycle
  typedef struct {
    bit valid;
    core_op_e kind;
    amo_op_e amo;
    bit double_word;
    int unsigned offset;
    logic [63:0] operand;
    int unsigned line;
  } stimulus_t;

  typedef struct {
    bit valid;
    int unsigned line;
  } clear_t;

  localparam stimulus_t NoOp = '{valid: 1'b0, kind: CoreAmo, amo: AmoAdd, default: '0};
  localparam clear_t NoClear = '{valid: 1'b0, line: 0};

  function automatic stimulus_t random_op(int unsigned line);
    stimulus_t   stimulus;
    int unsigned pick;
    stimulus.valid = 1'b1;
    pick = $urandom_range(99, 0);
    stimulus.kind = pick < 60 ? CoreAmo : (pick < 80 ? CoreLoadReserved : CoreStoreConditional);
    stimulus.amo = AmoOps[$urandom_range(8, 0)];
    stimulus.double_word = $urandom_range(1, 0);
    stimulus.offset = stimulus.double_word ? 8 * $urandom_range(7, 0) : 4 * $urandom_range(15, 0);
    stimulus.operand = pick_value();
    stimulus.line = line;
    return stimulus;
  endfunction

  function automatic string describe(stimulus_t stimulus);
    return $sformatf(
        "%s%s line %0d offset %0d operand %h",
        stimulus.kind == CoreAmo ? stimulus.amo.name() : stimulus.kind.name(),
        stimulus.double_word ? ".D" : ".W",
        stimulus.line,
        stimulus.offset,
        stimulus.operand
    );
  endfunction

  // A result is written to the L2 copy only after the operation of the same
  // cycle has taken its data, the latest that the unit's contract allows
  bit pending_write;
  int unsigned pending_line;
  line_data_t pending_data;

  // Check the outputs of the current cycle
  task automatic check_outputs();
    bit window_expected;
    if (expected.size() != 0 && expected[0].due < cycle) begin
      $error("cycle %0d: no result for %s", cycle, expected[0].what);
      errors++;
      void'(expected.pop_front());
    end
    if (expected.size() != 0 && expected[0].due == cycle) begin
      expected_t want;
      want = expected.pop_front();
      checked++;
      if (rsp_valid !== 1'b1) begin
        $error("cycle %0d: %s: result missing", cycle, want.what);
        errors++;
      end else begin
        if (rsp.write !== want.write || rsp.sc_fail !== want.sc_fail || rsp.old !== want.old) begin
          $error("cycle %0d: %s: write %b sc_fail %b old %h, expected %b %b %h", cycle, want.what,
                 rsp.write, rsp.sc_fail, rsp.old, want.write, want.sc_fail, want.old);
          errors++;
        end
        if (want.write && rsp.data !== want.data) begin
          for (int i = 0; i < int'(LineBytes); i++) begin
            if (rsp.data[i*8+:8] !== want.data[i*8+:8]) begin
              $error("cycle %0d: %s: new line byte %0d is %h, expected %h", cycle, want.what, i,
                     rsp.data[i*8+:8], want.data[i*8+:8]);
              errors++;
              break;
            end
          end
        end
        if (rsp.write === 1'b1) begin
          pending_write = 1'b1;
          pending_line  = want.line;
          pending_data  = rsp.data;
        end
      end
    end else if (rsp_valid !== 1'b0) begin
      $error("cycle %0d: result without an operation", cycle);
      errors++;
    end

    window_expected = reference_valid && cycle <= window_end;
    if (reservation.valid !== reference_valid || reservation.window !== window_expected
        || (reference_valid && reservation.line !== line_address(
            reference_line
        ))) begin
      $error("cycle %0d: reservation valid %b window %b line %h, expected %b %b %h", cycle,
             reservation.valid, reservation.window, reservation.line, reference_valid,
             window_expected, line_address(reference_line));
      errors++;
    end
    if (reference_valid && !window_expected && cycle == window_end + 1) cover_window_expired++;
  endtask

  // Drive one cycle: check this cycle's outputs, apply the inputs, update the references
  task automatic step(stimulus_t stimulus, clear_t clear);
    @(negedge clk);
    pending_write = 1'b0;
    check_outputs();

    op_valid = stimulus.valid;
    clear_valid = clear.valid;
    clear_line = line_address(clear.line);
    if (stimulus.valid) begin
      op.op = stimulus.kind;
      op.amo = stimulus.amo;
      op.double_word = stimulus.double_word;
      op.offset = 6'(stimulus.offset);
      op.operand = stimulus.operand;
      op.line = line_address(stimulus.line);
      op_data = l2_data[stimulus.line];
    end else begin
      op = amo_req_t'({$urandom(), $urandom(), $urandom(), $urandom()});
      op_data = random_line();
    end
    if (pending_write) l2_data[pending_line] = pending_data;

    if (stimulus.valid) begin
      expected_t want;
      int unsigned size;
      logic [63:0] old;
      bit clear_same;
      size = stimulus.double_word ? 8 : 4;
      old = read_bytes(reference_data[stimulus.line], stimulus.offset, size);
      clear_same = clear.valid && clear.line == stimulus.line;
      want.due = cycle + AmoLatency;
      want.line = stimulus.line;
      want.what = describe(stimulus);
      want.sc_fail = 1'b0;
      want.write = 1'b0;
      want.old = sign_extend(old, stimulus.double_word);
      case (stimulus.kind)
        CoreAmo: begin
          want.write = 1'b1;
          reference_data[stimulus.line] = write_bytes(
              reference_data[stimulus.line],
              stimulus.offset,
              size,
              reference_new(
                  stimulus.amo, stimulus.double_word, old, stimulus.operand)
          );
          foreach (AmoOps[i]) begin
            if (AmoOps[i] == stimulus.amo) cover_op[i][stimulus.double_word]++;
          end
        end
        CoreLoadReserved: begin
          cover_lr++;
          if (clear_same) begin
            reference_valid = 1'b0;
          end else begin
            reference_valid = 1'b1;
            reference_line = stimulus.line;
            window_end = cycle + longint'(rt_cfg.resv_window);
          end
        end
        default: begin
          bit success;
          success = reference_valid && reference_line == stimulus.line && !clear_same;
          want.write = success;
          want.sc_fail = !success;
          want.old = success ? 64'd0 : 64'd1;
          if (success) begin
            cover_sc_success++;
            reference_data[stimulus.line] =
                write_bytes(reference_data[stimulus.line], stimulus.offset, size, stimulus.operand);
          end else begin
            cover_sc_fail++;
          end
          reference_valid = 1'b0;
        end
      endcase
      want.data = reference_data[stimulus.line];
      if (last_issue[stimulus.line] == cycle - 1) cover_forward_next++;
      if (last_issue[stimulus.line] == cycle - 2) cover_forward_second++;
      if (clear_same) cover_clear_same_cycle++;
      last_issue[stimulus.line] = cycle;
      expected.push_back(want);
    end

    if (clear.valid && reference_valid && clear.line == reference_line
        && !(stimulus.valid && stimulus.kind inside {CoreLoadReserved, CoreStoreConditional})) begin
      reference_valid = 1'b0;
    end
    cycle++;
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) step(NoOp, NoClear);
  endtask

  // Set a word of a line in both the L2 and the reference, while nothing is in flight for it
  task automatic preset(int unsigned line, int unsigned offset, bit double_word,
                        logic [63:0] value);
    if (last_issue[line] > cycle - 1 - longint'(AmoLatency)) begin
      $fatal(1, "bench: preset of line %0d while an operation is in flight", line);
    end
    l2_data[line] = write_bytes(l2_data[line], offset, double_word ? 8 : 4, value);
    reference_data[line] = write_bytes(reference_data[line], offset, double_word ? 8 : 4, value);
  endtask

  task automatic reset_unit(int unsigned cycles);
    @(negedge clk);
    rst_n = 1'b0;
    op_valid = 1'b0;
    clear_valid = 1'b0;
    expected.delete();
    reference_valid = 1'b0;
    repeat (cycles) begin
      @(negedge clk);
      if (rsp_valid !== 1'b0 || reservation.valid !== 1'b0 || reservation.window !== 1'b0) begin
        $error("cycle %0d: outputs active in reset", cycle);
        errors++;
      end
      cycle++;
    end
    rst_n = 1'b1;
    // The L2 is reset with the unit, so results lost in flight are lost for it too
    for (int line = 0; line < int'(Lines); line++) begin
      l2_data[line] = random_line();
      reference_data[line] = l2_data[line];
      last_issue[line] = -10;
    end
  endtask

  // Every operation and size against every pair of boundary values, one
  // operation a cycle round the lines
  task automatic boundary_sweep();
    int unsigned line = 0;
    for (int kind = 0; kind < 11; kind++) begin
      for (int size = 0; size < 2; size++) begin
        for (int first = 0; first < int'(NumBoundaries); first++) begin
          for (int second = 0; second < int'(NumBoundaries); second++) begin
            stimulus_t stimulus;
            stimulus.valid = 1'b1;
            stimulus.kind = kind < 9 ? CoreAmo : (kind == 9 ? CoreLoadReserved : CoreStoreConditional);
            stimulus.amo = AmoOps[kind<9?kind : 0];
            stimulus.double_word = size[0];
            stimulus.offset = size ? 8 * $urandom_range(7, 0) : 4 * $urandom_range(15, 0);
            stimulus.operand = Boundaries[second];
            stimulus.line = line;
            preset(line, stimulus.offset, stimulus.double_word, Boundaries[first]);
            // Give every other SC a reservation to work with
            if (stimulus.kind == CoreStoreConditional && second % 2 == 0) begin
              stimulus_t load;
              load = stimulus;
              load.kind = CoreLoadReserved;
              step(load, NoClear);
            end
            step(stimulus, NoClear);
            line = (line + 1) % Lines;
          end
        end
      end
    end
    idle(4);
  endtask

  function automatic stimulus_t make(core_op_e kind, int unsigned line, amo_op_e amo = AmoAdd);
    stimulus_t stimulus;
    stimulus = random_op(line);
    stimulus.kind = kind;
    stimulus.amo = amo;
    return stimulus;
  endfunction

  function automatic clear_t clear_of(int unsigned line);
    return '{valid: 1'b1, line: line};
  endfunction

  localparam logic [7:0] Windows[3] = '{8'd0, 8'd1, 8'd255};

  // Reservation cases, checked cycle by cycle against the reference
  task automatic reservation_cases();
    rt_cfg.resv_window = 8'd6;
    // LR, window runs out, the reservation stays, SC succeeds, a second SC fails
    step(make(CoreLoadReserved, 0), NoClear);
    idle(10);
    step(make(CoreStoreConditional, 0), NoClear);
    step(make(CoreStoreConditional, 0), NoClear);
    idle(3);
    // LR then SC in the next cycle, and an SC to another line, which fails and clears
    step(make(CoreLoadReserved, 1), NoClear);
    step(make(CoreStoreConditional, 1), NoClear);
    step(make(CoreLoadReserved, 1), NoClear);
    step(make(CoreStoreConditional, 2), NoClear);
    step(make(CoreStoreConditional, 1), NoClear);
    idle(3);
    // A clear for another line leaves it, a clear for its line removes it
    step(make(CoreLoadReserved, 2), NoClear);
    step(NoOp, clear_of(3));
    step(NoOp, clear_of(1));
    step(NoOp, clear_of(2));
    step(make(CoreStoreConditional, 2), NoClear);
    idle(3);
    // A clear in the window, a clear in the same cycle as the LR, and as the SC
    step(make(CoreLoadReserved, 0), NoClear);
    idle(2);
    step(NoOp, clear_of(0));
    step(make(CoreStoreConditional, 0), NoClear);
    step(make(CoreLoadReserved, 0), clear_of(0));
    step(make(CoreStoreConditional, 0), NoClear);
    step(make(CoreLoadReserved, 0), NoClear);
    step(make(CoreStoreConditional, 0), clear_of(0));
    step(make(CoreLoadReserved, 1), NoClear);
    step(make(CoreStoreConditional, 1), clear_of(2));
    idle(3);
    // A second LR replaces the first and restarts the window
    step(make(CoreLoadReserved, 0), NoClear);
    idle(3);
    step(make(CoreLoadReserved, 1), NoClear);
    idle(4);
    step(make(CoreLoadReserved, 1), NoClear);
    step(make(CoreStoreConditional, 0), NoClear);
    step(make(CoreLoadReserved, 1), NoClear);
    step(make(CoreAmo, 1), clear_of(0));
    step(make(CoreStoreConditional, 1), NoClear);
    idle(3);
    // Window lengths of zero, one and the largest setting
    foreach (Windows[i]) begin
      rt_cfg.resv_window = Windows[i];
      step(make(CoreLoadReserved, 3), NoClear);
      idle(int'(rt_cfg.resv_window) + 3);
      step(make(CoreStoreConditional, 3), NoClear);
      idle(2);
    end
    // An AMO neither sets nor clears it
    rt_cfg.resv_window = 8'd4;
    step(make(CoreLoadReserved, 2), NoClear);
    step(make(CoreAmo, 2, AmoSwap), NoClear);
    step(make(CoreAmo, 1, AmoOr), NoClear);
    step(make(CoreStoreConditional, 2), NoClear);
    idle(4);
  endtask

  // Random traffic over few lines, so results are forwarded often
  task automatic random_traffic(int unsigned cycles, int unsigned idle_percent,
                                int unsigned clear_percent, bit with_reset);
    int unsigned reset_at;
    reset_at = with_reset ? $urandom_range(cycles - 1, cycles / 2) : cycles;
    for (int unsigned i = 0; i < cycles; i++) begin
      stimulus_t stimulus;
      clear_t clear;
      int unsigned line;
      if (i == reset_at) begin
        if (expected.size() != 0) cover_reset_mid_traffic++;
        reset_unit($urandom_range(3, 1));
        // first cycle after reset
        step(random_op($urandom_range(Lines - 1, 0)), NoClear);
      end
      line = ($urandom_range(3, 0) == 0) ?
          $urandom_range(Lines - 1, 0) : (reference_valid ? reference_line : 0);
      stimulus = ($urandom_range(99, 0) < idle_percent) ? NoOp : random_op(line);
      clear = ($urandom_range(99, 0) < clear_percent) ? clear_of($urandom_range(Lines, 0)) :
          NoClear;
      step(stimulus, clear);
    end
    idle(4);
  endtask

  initial begin
    errors = 0;
    checked = 0;
    cycle = 0;
    reference_valid = 1'b0;
    window_end = -1;
    op_valid = 1'b0;
    clear_valid = 1'b0;
    op = '0;
    op_data = '0;
    clear_line = '0;
    rt_cfg = '0;
    rt_cfg.retry_limit = 5'(DefaultCfg.retry_limit_reset);
    rt_cfg.fill_timeout = 16'(DefaultCfg.fill_timeout_reset);
    rt_cfg.resv_window = 8'(DefaultCfg.resv_window_reset);
    rt_cfg.filter_enable = 1'b1;
    for (int i = 0; i < 9; i++) cover_op[i] = '{0, 0};
    rst_n = 1'b0;
    repeat (3) @(negedge clk);
    reset_unit(2);

    boundary_sweep();
    reservation_cases();
    rt_cfg.resv_window = 8'(DefaultCfg.resv_window_reset);
    random_traffic(RandomCycles, 0, 10, 1'b0);
    rt_cfg.resv_window = 8'(3);
    random_traffic(RandomCycles / 2, 40, 5, 1'b1);
    rt_cfg.resv_window = 8'(0);
    random_traffic(RandomCycles / 4, 70, 20, 1'b1);
    rt_cfg.resv_window = 8'(DefaultCfg.resv_window_reset);
    random_traffic(RandomCycles / 4, 10, 2, 1'b1);

    // The L2 copy, written from results, matches the reference
    idle(4);
    for (int line = 0; line < int'(Lines); line++) begin
      if (l2_data[line] !== reference_data[line]) begin
        $error("line %0d: written results differ from the reference", line);
        errors++;
      end
    end

    // Coverage floor
    for (int i = 0; i < 9; i++) begin
      for (int size = 0; size < 2; size++) begin
        if (cover_op[i][size] < 200) begin
          $error("coverage: %s size %0d ran %0d times", AmoOps[i].name(), size, cover_op[i][size]);
          errors++;
        end
      end
    end
    if (cover_lr < 100 || cover_sc_success < 100 || cover_sc_fail < 100 || cover_forward_next < 100
        || cover_forward_second < 100 || cover_window_expired < 10 || cover_clear_same_cycle < 10
        || cover_reset_mid_traffic < 1) begin
      $error(
          "coverage: LR %0d, SC success %0d, SC fail %0d, forward next %0d, second %0d, window expired %0d, clear with op %0d, reset in traffic %0d",
          cover_lr, cover_sc_success, cover_sc_fail, cover_forward_next, cover_forward_second,
          cover_window_expired, cover_clear_same_cycle, cover_reset_mid_traffic);
      errors++;
    end

    $display(
        "%0d results checked over %0d cycles: SC %0d succeeded, %0d failed, %0d forwarded next, %0d second",
        checked, cycle, cover_sc_success, cover_sc_fail, cover_forward_next, cover_forward_second);
    if (errors != 0) $fatal(1, "%0d checks failed", errors);
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    repeat (WatchdogCycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", WatchdogCycles);
  end

endmodule
