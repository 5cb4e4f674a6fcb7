// Random test of lnc_dual_tags at one configuration against a per-bank set model
module tb_lnc_dual_tags_case #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  import lnc_pkg::*;

  localparam int unsigned NumBanks = 2;
  localparam int unsigned BankSets = Cfg.l2_sets / 2;
  localparam int unsigned Ways = Cfg.l2_ways;
  localparam int unsigned SetWidth = $clog2(Cfg.l2_sets);
  localparam int unsigned WayWidth = $clog2(Ways);
  localparam int unsigned LineTagWidth = LineAddrWidth - SetWidth;
  localparam int unsigned BufferDepth = 4;

  typedef logic [LineTagWidth-1:0] line_tag_t;

  typedef struct {
    int unsigned due;
    line_addr_t  line;
    line_tag_t   tags[Ways];
    line_state_e states[Ways];
  } expect_t;

  logic rst_n;
  logic clear;
  logic clear_busy;
  logic clear_done;
  logic [NumBanks-1:0] read_valid;
  line_addr_t [NumBanks-1:0] read_line;
  logic [NumBanks-1:0] read_valid_out;
  logic [NumBanks-1:0][Ways-1:0][LineTagWidth-1:0] read_tags;
  line_state_e [NumBanks-1:0][Ways-1:0] read_states;
  logic [NumBanks-1:0] write_valid;
  logic [NumBanks-1:0] write_ready;
  line_addr_t [NumBanks-1:0] write_line;
  logic [NumBanks-1:0][WayWidth-1:0] write_way;
  line_state_e [NumBanks-1:0] write_state;

  lnc_dual_tags #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i        (clk_i),
      .rst_ni       (rst_n),
      .clear_i      (clear),
      .clear_busy_o (clear_busy),
      .clear_done_o (clear_done),
      .read_valid_i (read_valid),
      .read_line_i  (read_line),
      .read_valid_o (read_valid_out),
      .read_tags_o  (read_tags),
      .read_states_o(read_states),
      .write_valid_i(write_valid),
      .write_ready_o(write_ready),
      .write_line_i (write_line),
      .write_way_i  (write_way),
      .write_state_i(write_state)
  );

  // Reference contents of both banks
  line_tag_t model_tag[NumBanks][BankSets][Ways];
  line_state_e model_state[NumBanks][BankSets][Ways];
  int unsigned last_write[NumBanks][BankSets];
  int unsigned buffered[NumBanks];
  int unsigned busy_left;
  bit done_due;

  expect_t reads[NumBanks][$];
  int unsigned cycle;
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned recent_reads;
  int unsigned full_cycles;
  int unsigned resets;
  int unsigned clears;

  task automatic fail(string message);
    errors++;
    $error("dual_tags[%0d sets] cycle %0d: %s", Cfg.l2_sets, cycle, message);
  endtask

  function automatic int unsigned bank_set(line_addr_t line);
    return (line % Cfg.l2_sets) / 2;
  endfunction

  function automatic line_tag_t tag_of(line_addr_t line);
    return line_tag_t'(line / Cfg.l2_sets);
  endfunction

  task automatic wipe();
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int set = 0; set < BankSets; set++) begin
        for (int way = 0; way < Ways; way++) begin
          model_tag[bank][set][way]   = '0;
          model_state[bank][set][way] = LineI;
        end
      end
    end
    busy_left = BankSets;
    done_due  = 0;
    buffered  = '{default: 0};
  endtask

  task automatic idle_inputs();
    clear = 1'b0;
    read_valid = '0;
    read_line = '0;
    write_valid = '0;
    write_line = '0;
    write_way = '0;
    for (int bank = 0; bank < NumBanks; bank++) write_state[bank] = LineI;
  endtask

  task automatic check_outputs();
    for (int bank = 0; bank < NumBanks; bank++) begin
      bit due;
      due = reads[bank].size() > 0 && reads[bank][0].due == cycle;
      if (read_valid_out[bank] !== due) begin
        fail($sformatf("bank %0d read_valid_o %b, expected %b", bank, read_valid_out[bank], due));
      end
      if (due) begin
        expect_t item = reads[bank].pop_front();
        for (int way = 0; way < Ways; way++) begin
          if (read_tags[bank][way] !== item.tags[way] || read_states[bank][way] !== item.states[way]) begin
            fail($sformatf(
                 "bank %0d line %h way %0d: tag %h state %s, expected %h %s",
                 bank,
                 item.line,
                 way,
                 read_tags[bank][way],
                 read_states[bank][way].name(),
                 item.tags[way],
                 item.states[way].name()
                 ));
          end
        end
        reads_checked++;
      end
    end
    if (clear_busy !== (busy_left != 0))
      fail($sformatf("clear_busy_o %b, expected %b", clear_busy, busy_left != 0));
    if (clear_done !== done_due)
      fail($sformatf("clear_done_o %b, expected %b", clear_done, done_due));
  endtask

  function automatic line_addr_t pick_line(int unsigned bank, bit narrow);
    line_addr_t line;
    if (narrow) begin
      line = line_addr_t'($urandom % 6) * Cfg.l2_sets + 2 * ($urandom % 2) + bank;
    end else begin
      line = {$urandom, $urandom};
      line[0] = 1'(bank);
    end
    return line;
  endfunction

  task automatic drive(bit narrow, int unsigned read_percent, int unsigned write_percent);
    for (int bank = 0; bank < NumBanks; bank++) begin
      read_valid[bank]  = ($urandom % 100) < read_percent;
      read_line[bank]   = pick_line(bank, narrow);

      // Writes go in only while the buffer has room
      write_valid[bank] = write_ready[bank] && ($urandom % 100) < write_percent;
      write_line[bank]  = pick_line(bank, narrow);
      write_way[bank]   = $urandom;
      write_state[bank] = line_state_e'($urandom);
    end
    clear = ($urandom % 2500) == 0;
  endtask

  task automatic sample ();
    for (int bank = 0; bank < NumBanks; bank++) begin
      bit expected_ready;
      expected_ready = busy_left == 0 && buffered[bank] < BufferDepth;
      if (write_ready[bank] !== expected_ready) begin
        fail($sformatf(
             "bank %0d write_ready_o %b, expected %b", bank, write_ready[bank], expected_ready));
      end
      if (busy_left == 0 && !expected_ready) full_cycles++;
      if (read_valid[bank]) begin
        expect_t item;
        int unsigned set = bank_set(read_line[bank]);
        item.due  = cycle + 1;
        item.line = read_line[bank];
        for (int way = 0; way < Ways; way++) begin
          item.tags[way]   = model_tag[bank][set][way];
          item.states[way] = model_state[bank][set][way];
        end
        if (cycle - last_write[bank][set] < 6) recent_reads++;
        reads[bank].push_back(item);
      end
    end
    for (int bank = 0; bank < NumBanks; bank++) begin
      if (write_valid[bank]) begin
        int unsigned set = bank_set(write_line[bank]);
        model_tag[bank][set][write_way[bank]] = tag_of(write_line[bank]);
        model_state[bank][set][write_way[bank]] = write_state[bank];
        last_write[bank][set] = cycle;
      end

      // Buffered writes drain one a cycle while the bank is not read
      if (busy_left == 0 && !read_valid[bank] && buffered[bank] != 0) buffered[bank]--;
      if (write_valid[bank]) buffered[bank]++;
    end
    done_due = busy_left == 1;
    if (busy_left != 0) busy_left--;
    if (clear) begin
      clears++;
      wipe();
    end
  endtask

  task automatic apply_reset(int unsigned length);
    resets++;
    rst_n = 1'b0;
    idle_inputs();
    for (int bank = 0; bank < NumBanks; bank++) reads[bank].delete();
    repeat (length) begin
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
      if (read_valid_out !== '0 || write_ready !== '0 || clear_busy !== 1'b1) begin
        fail("ports open or walk not pending in reset");
      end
    end
    wipe();
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned cycles;
    int unsigned reset_at;
    bit narrow;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    done_o = 1'b0;
    errors_o = 0;
    cycle = 0;
    errors = 0;
    idle_inputs();
    rst_n = 1'b0;
    reset_at = cycles / 3 + $urandom % (cycles / 3);
    for (int bank = 0; bank < NumBanks; bank++) begin
      for (int set = 0; set < BankSets; set++) last_write[bank][set] = 0;
    end

    @(negedge clk_i);
    apply_reset(2);

    for (int unsigned step = 0; step < cycles; step++) begin
      if (step % 300 == 0) narrow = ($urandom % 4) != 0;
      if (step == reset_at || ($urandom % 5000) == 0) begin
        // Reads in the first cycle out of reset see an empty directory
        apply_reset(1 + $urandom % 3);
        check_outputs();
        drive(narrow, 100, 100);
        clear = 1'b0;
      end else begin
        check_outputs();
        case ((step / 700) % 3)
          0: drive(narrow, 33, 60);
          1: drive(narrow, 95, 90);
          default: drive(narrow, 10, 30);
        endcase
      end
      #1;
      sample ();
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
    end

    idle_inputs();
    repeat (4) begin
      check_outputs();
      #1;
      sample ();
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
    end
    if (reads_checked < 1000 || recent_reads < 200 || full_cycles < 100 || clears < 2) begin
      fail($sformatf(
           "too little checked: %0d reads, %0d soon after a write, %0d full cycles, %0d clears",
           reads_checked,
           recent_reads,
           full_cycles,
           clears
           ));
    end
    $display(
        "dual_tags[%0d sets x %0d ways]: %0d reads, %0d soon after a write, %0d buffer-full cycles, %0d clears, %0d resets, %0d errors",
        Cfg.l2_sets, Ways, reads_checked, recent_reads, full_cycles, clears, resets, errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
