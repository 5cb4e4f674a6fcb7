// Memory-port unit test: a home-side driver and scoreboard against the AXI
// slave model. The scoreboard applies every write in command order, so each
// read must return the data of the writes accepted before it.
module tb_lnc_mem_port #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
);

  import lnc_pkg::*;
  import tb_mem_port_pkg::*;
  localparam int unsigned NumTags = 1 << TagWidth;
  localparam int unsigned InitCommands = 16;
  localparam int unsigned StallLimit = 5000;
  localparam addr_t HotBase = addr_t'(40'h00_0004_0000);
  localparam addr_t DataBase = addr_t'(40'h00_0010_0000);
  localparam addr_t HoleBase = addr_t'(40'h80_0000_0000);

  typedef struct {
    logic         write;
    logic         state_entry;
    addr_t        addr;
    logic [511:0] data;
    logic [63:0]  known;
    logic         decode_error;
  } expected_t;

  logic clk = 1'b0;
  logic rst_n;
  logic init;
  logic cmd_valid;
  logic cmd_ready;
  mem_cmd_t cmd;
  logic done_valid;
  mem_done_t done;
  axi_req_t axi_req;
  axi_rsp_t axi_rsp;

  always #5 clk = !clk;

  lnc_mem_port #(
      .Cfg       (Cfg),
      .axi_req_t (axi_req_t),
      .axi_rsp_t (axi_rsp_t),
      .mem_cmd_t (mem_cmd_t),
      .mem_done_t(mem_done_t)
  ) u_dut (
      .clk_i       (clk),
      .rst_ni      (rst_n),
      .init_i      (init),
      .cmd_valid_i (cmd_valid),
      .cmd_ready_o (cmd_ready),
      .cmd_i       (cmd),
      .done_valid_o(done_valid),
      .done_o      (done),
      .axi_req_o   (axi_req),
      .axi_rsp_i   (axi_rsp)
  );

  tb_axi_mem_slave #(
      .axi_req_t(axi_req_t),
      .axi_rsp_t(axi_rsp_t)
  ) u_slave (
      .clk_i    (clk),
      .rst_ni   (rst_n),
      .axi_req_i(axi_req),
      .axi_rsp_o(axi_rsp)
  );

  // Settings from plusargs
  int unsigned commands;
  int unsigned cmd_percent;
  int unsigned hot_percent;
  int unsigned state_percent;
  int unsigned decerr_percent;
  int unsigned partial_percent;
  int unsigned reuse_percent;
  int unsigned resets;
  int unsigned watchdog_cycles;
  bit expect_full;

  // Scoreboard state
  beat_t model[beat_addr_t];
  bit unknown[beat_addr_t];
  expected_t pending[NumTags][$];
  int unsigned accepted;
  int unsigned completed;
  int unsigned reads_checked;
  int unsigned raw_cases;
  int unsigned war_cases;
  int unsigned error_completions;
  int unsigned reuse_count;
  int unsigned first_cycle_commands;
  int unsigned resets_done;
  int unsigned init_remaining;
  int unsigned cycles;
  int unsigned stall_cycles;
  int unsigned reset_at[$];
  int unsigned errors;
  int unsigned lost;
  int unsigned cycles_since_reset;
  bit stopping;
  bit held_from_reset;

  function automatic int unsigned pending_total();
    int unsigned total;
    total = 0;
    for (int tag = 0; tag < NumTags; tag++) total += pending[tag].size();
    return total;
  endfunction

  function automatic beat_t model_beat(beat_addr_t beat_addr);
    return model.exists(beat_addr) ? model[beat_addr] : initial_beat(beat_addr);
  endfunction

  function automatic bit beat_known(beat_addr_t beat_addr);
    return !unknown.exists(beat_addr);
  endfunction

  function automatic int unsigned command_beats(mem_cmd_t command);
    return command.state_entry ? 1 : 2;
  endfunction

  function automatic beat_addr_t first_beat(mem_cmd_t command);
    return beat_addr_t'(command.addr >> 5);
  endfunction

  // Random command; hot lines and a small state window make hazards common
  function automatic mem_cmd_t random_command();
    mem_cmd_t command;
    int unsigned choice;
    command = '0;
    command.write = 1'($urandom);
    choice = $urandom_range(99);
    if (choice < state_percent) begin
      command.state_entry = 1'b1;
      command.addr = state_region_base(Cfg) + addr_t'($urandom_range(63) * 32);
    end else if (choice < state_percent + decerr_percent) begin
      command.addr = HoleBase + addr_t'($urandom_range(255) * 64);
    end else if (choice < state_percent + decerr_percent + hot_percent) begin
      command.addr = HotBase + addr_t'($urandom_range(3) * 64);
    end else begin
      command.addr = DataBase + addr_t'($urandom_range(1023) * 64);
    end
    for (int half = 0; half < 2; half++) command.data[half*256+:256] = random_beat();
    if (command.state_entry) command.data[511:256] = '0;
    if ($urandom_range(99) < partial_percent) begin
      command.mask = {$urandom, $urandom};
    end else begin
      command.mask = '1;
    end
    if (command.state_entry) command.mask[63:32] = '0;
    return command;
  endfunction

  function automatic mem_cmd_t init_command(int unsigned index);
    mem_cmd_t command;
    command = '0;
    command.write = 1'b1;
    command.state_entry = 1'b1;
    command.addr = state_region_base(Cfg) + addr_t'(index * 32);
    command.mask[31:0] = '1;
    return command;
  endfunction

  // A free tag, or now and then a busy one that the port must hold back
  function automatic int pick_tag();
    int free_tags[$];
    for (int tag = 0; tag < NumTags; tag++) begin
      if (pending[tag].size() == 0) free_tags.push_back(tag);
    end
    if ($urandom_range(99) < reuse_percent || free_tags.size() == 0) begin
      reuse_count++;
      return $urandom_range(NumTags - 1);
    end
    return free_tags[$urandom_range(free_tags.size()-1)];
  endfunction

  function automatic mem_cmd_t next_command();
    mem_cmd_t command;
    if (init_remaining > 0) begin
      command = init_command(InitCommands - init_remaining);
      init_remaining--;
    end else begin
      command = random_command();
    end
    command.tag = tag_t'(pick_tag());
    return command;
  endfunction

  // Record an accepted command and apply writes to the model
  task automatic accept(mem_cmd_t command);
    expected_t  entry;
    beat_addr_t beat_addr;
    entry.write = command.write;
    entry.state_entry = command.state_entry;
    entry.addr = command.addr;
    entry.decode_error = decode_hole(command.addr);
    entry.data = '0;
    entry.known = '0;
    for (int tag = 0; tag < NumTags; tag++) begin
      foreach (pending[tag][i]) begin
        if (pending[tag][i].addr[AddrWidth-1:LineOffsetWidth] ==
            command.addr[AddrWidth-1:LineOffsetWidth]) begin
          if (pending[tag][i].write && !command.write) raw_cases++;
          if (!pending[tag][i].write && command.write) war_cases++;
        end
      end
    end
    for (int beat = 0; beat < command_beats(command); beat++) begin
      beat_addr = first_beat(command) + beat_addr_t'(beat);
      if (command.write) begin
        beat_t merged;
        merged = model_beat(beat_addr);
        for (int byte_index = 0; byte_index < 32; byte_index++) begin
          if (command.mask[beat*32+byte_index]) begin
            merged[byte_index*8+:8] = command.data[beat*256+byte_index*8+:8];
          end
        end
        if (!entry.decode_error) begin
          model[beat_addr] = merged;
          if (command.mask[beat*32+:32] == '1) unknown.delete(beat_addr);
        end
      end else begin
        entry.data[beat*256+:256] = model_beat(beat_addr);
        entry.known[beat*32+:32]  = beat_known(beat_addr) ? '1 : '0;
      end
    end
    pending[command.tag].push_back(entry);
    accepted++;
  endtask

  task automatic check_done();
    expected_t entry;
    logic expected_error;
    logic [1:0] injected;
    if (pending[done.tag].size() == 0) begin
      errors++;
      $error("completion for tag %0d with nothing outstanding", done.tag);
      return;
    end
    entry = pending[done.tag].pop_front();
    completed++;
    injected = u_slave.injected_resp[entry.write][done.tag];
    expected_error = entry.decode_error || injected[1];
    if (done.write != entry.write) begin
      errors++;
      $error("tag %0d: completion write %0b, expected %0b", done.tag, done.write, entry.write);
    end
    if (done.error != expected_error) begin
      errors++;
      $error("tag %0d at %h: error %0b, expected %0b", done.tag, entry.addr, done.error,
             expected_error);
    end
    if (done.error) error_completions++;
    if (!entry.write && !expected_error) begin
      for (int bit_index = 0; bit_index < 512; bit_index++) begin
        if (entry.state_entry && bit_index >= 256) begin
          if (done.data[bit_index] !== 1'b0) begin
            errors++;
            $error("tag %0d: state entry read has upper data", done.tag);
            break;
          end
        end else if (entry.known[bit_index/8] && done.data[bit_index] !== entry.data[bit_index]) begin
          errors++;
          $error("tag %0d at %h: read data %h, expected %h", done.tag, entry.addr, done.data,
                 entry.data);
          break;
        end
      end
      reads_checked++;
    end
  endtask

  // Lose every pending command; writes in flight leave their beats unknown
  task automatic drop_pending();
    for (int tag = 0; tag < NumTags; tag++) begin
      foreach (pending[tag][i]) begin
        if (pending[tag][i].write && !pending[tag][i].decode_error) begin
          int unsigned beats;
          beats = pending[tag][i].state_entry ? 1 : 2;
          for (int beat = 0; beat < beats; beat++) begin
            unknown[beat_addr_t'(pending[tag][i].addr>>5)+beat_addr_t'(beat)] = 1'b1;
          end
        end
      end
      lost += pending[tag].size();
      pending[tag].delete();
    end
  endtask

  initial begin
    if (!$value$plusargs("commands=%d", commands)) commands = 4000;
    if (!$value$plusargs("cmd_percent=%d", cmd_percent)) cmd_percent = 80;
    if (!$value$plusargs("hot_percent=%d", hot_percent)) hot_percent = 30;
    if (!$value$plusargs("state_percent=%d", state_percent)) state_percent = 15;
    if (!$value$plusargs("decerr_percent=%d", decerr_percent)) decerr_percent = 3;
    if (!$value$plusargs("partial_percent=%d", partial_percent)) partial_percent = 30;
    if (!$value$plusargs("reuse_percent=%d", reuse_percent)) reuse_percent = 3;
    if (!$value$plusargs("resets=%d", resets)) resets = 0;
    if (!$value$plusargs("watchdog_cycles=%d", watchdog_cycles)) watchdog_cycles = 400000;
    expect_full = $test$plusargs("expect_full");
    for (int i = 0; i < resets; i++) begin
      reset_at.push_back((i + 1) * commands / (resets + 1) + $urandom_range(30));
    end
  end

  // Reset at the start and in mid-traffic
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    repeat (3) @(negedge clk);
    rst_n = 1'b1;
    forever begin
      @(negedge clk);
      if (reset_at.size() > 0 && accepted >= reset_at[0]) begin
        void'(reset_at.pop_front());
        rst_n = 1'b0;
        resets_done++;
        repeat ($urandom_range(4, 1)) @(negedge clk);
        rst_n = 1'b1;
      end
    end
  end

  // Driver and scoreboard. The first command of each run is presented
  // during reset, so it is valid in the first cycle after reset.
  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drop_pending();
      init_remaining = InitCommands;
      cmd <= next_command();
      cmd_valid <= 1'b1;
      init <= 1'b1;
      held_from_reset = 1'b1;
      cycles_since_reset = 0;
      stall_cycles = 0;
    end else begin
      cycles++;
      cycles_since_reset++;
      if (done_valid) begin
        check_done();
        stall_cycles = 0;
      end else if (pending_total() > 0) begin
        stall_cycles++;
        if (stall_cycles > StallLimit) begin
          $fatal(1, "no completion for %0d cycles with %0d commands pending", StallLimit,
                 pending_total());
        end
      end
      if (u_slave.outstanding > Cfg.mem_outstanding) begin
        errors++;
        $error("%0d transactions outstanding at the slave", u_slave.outstanding);
      end
      if (cmd_valid && cmd_ready) begin
        if (held_from_reset) begin
          if (cycles_since_reset > 2) begin
            errors++;
            $error("command held from reset accepted after %0d cycles", cycles_since_reset);
          end
          first_cycle_commands++;
          held_from_reset = 1'b0;
        end
        accept(cmd);
        if (accepted >= commands) stopping = 1'b1;
      end
      if (!cmd_valid || cmd_ready) begin
        if (!stopping && (init_remaining > 0 || $urandom_range(99) < cmd_percent)) begin
          init <= (init_remaining > 0);
          cmd <= next_command();
          cmd_valid <= 1'b1;
        end else begin
          cmd_valid <= 1'b0;
          init <= 1'b0;
        end
      end
    end
  end

  // Drain, then report
  initial begin
    stopping = 1'b0;
    first_cycle_commands = 0;
    lost = 0;
    errors = 0;
    do @(posedge clk); while (!(stopping && pending_total() == 0));
    repeat (20) @(posedge clk);
    if (u_slave.outstanding != 0) begin
      errors++;
      $error("slave still holds %0d transactions", u_slave.outstanding);
    end
    if (completed + lost != accepted) begin
      errors++;
      $error("%0d completed and %0d lost in resets, of %0d accepted", completed, lost, accepted);
    end
    if (reads_checked == 0) begin
      errors++;
      $error("no read data was checked");
    end
    if (first_cycle_commands != resets_done + 1) begin
      errors++;
      $error("%0d commands presented in the first cycle after reset were accepted, expected %0d",
             first_cycle_commands, resets_done + 1);
    end
    if (resets_done != resets) begin
      errors++;
      $error("%0d of %0d resets done", resets_done, resets);
    end
    if (expect_full && u_slave.max_outstanding != Cfg.mem_outstanding) begin
      errors++;
      $error("at most %0d transactions outstanding, expected %0d", u_slave.max_outstanding,
             Cfg.mem_outstanding);
    end
    $display("commands %0d accepted, %0d completed, %0d reads checked, %0d error completions",
             accepted, completed, reads_checked, error_completions);
    $display("hazards: %0d read after write, %0d write after read; %0d busy-tag reuses", raw_cases,
             war_cases, reuse_count);
    $display(
        "slave: %0d reordered, %0d interleaved, %0d SLVERR and %0d DECERR beats, max %0d outstanding",
        u_slave.reordered, u_slave.interleaved, u_slave.slverr_count, u_slave.decerr_count,
        u_slave.max_outstanding);
    $display("resets %0d, first-cycle commands %0d", resets_done, first_cycle_commands);
    if (errors + u_slave.errors != 0) begin
      $fatal(1, "%0d checks failed", errors + u_slave.errors);
    end
    $display("TEST PASSED");
    $finish;
  end

  initial begin
    wait (rst_n === 1'b1);
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", watchdog_cycles);
  end

endmodule
