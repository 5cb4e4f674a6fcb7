// Random test of lnc_wb_buffer at one configuration against an entry table
module tb_lnc_wb_buffer_case #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
) (
    input  logic        clk_i,
    output logic        done_o,
    output int unsigned errors_o
);

  import lnc_pkg::*;

  localparam int unsigned Entries = Cfg.wb_entries;
  localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1;
  localparam int unsigned NumLookups = 2;

  logic rst_n;
  logic alloc_valid;
  logic alloc_ready;
  line_addr_t alloc_line;
  line_data_t alloc_data;
  logic [EntryWidth-1:0] alloc_entry;
  line_addr_t [NumLookups-1:0] lookup_line;
  logic [NumLookups-1:0] lookup_hit;
  logic [NumLookups-1:0][EntryWidth-1:0] lookup_entry;
  logic [EntryWidth-1:0] read_entry;
  line_addr_t read_line;
  line_data_t read_data;
  logic free_valid;
  logic [EntryWidth-1:0] free_entry;
  logic [Entries-1:0] valid;

  lnc_wb_buffer #(
      .Cfg(Cfg)
  ) u_dut (
      .clk_i         (clk_i),
      .rst_ni        (rst_n),
      .alloc_valid_i (alloc_valid),
      .alloc_ready_o (alloc_ready),
      .alloc_line_i  (alloc_line),
      .alloc_data_i  (alloc_data),
      .alloc_entry_o (alloc_entry),
      .lookup_line_i (lookup_line),
      .lookup_hit_o  (lookup_hit),
      .lookup_entry_o(lookup_entry),
      .read_entry_i  (read_entry),
      .read_line_o   (read_line),
      .read_data_o   (read_data),
      .free_valid_i  (free_valid),
      .free_entry_i  (free_entry),
      .valid_o       (valid)
  );

  // Reference entries
  bit model_valid[Entries];
  line_addr_t model_line[Entries];
  line_data_t model_data[Entries];
  bit alloc_held;

  int unsigned cycle;
  int unsigned errors;
  int unsigned allocations;
  int unsigned lookup_hits;
  int unsigned lookup_misses;
  int unsigned reads_checked;
  int unsigned full_cycles;
  int unsigned resets;

  task automatic fail(string message);
    errors++;
    $error("wb_buffer[%0d entries] cycle %0d: %s", Entries, cycle, message);
  endtask

  function automatic line_data_t random_line();
    line_data_t line;
    for (int piece = 0; piece < LineWidth / 32; piece++) line[piece*32+:32] = $urandom;
    return line;
  endfunction

  function automatic int find(line_addr_t line);
    for (int entry = 0; entry < Entries; entry++) begin
      if (model_valid[entry] && model_line[entry] == line) return entry;
    end
    return -1;
  endfunction

  function automatic line_addr_t pick_line();
    return ($urandom % 4 == 0) ? line_addr_t'({$urandom, $urandom}) : line_addr_t'($urandom % 12);
  endfunction

  task automatic idle_inputs();
    alloc_valid = 1'b0;
    alloc_line  = '0;
    alloc_data  = '0;
    lookup_line = '0;
    read_entry  = '0;
    free_valid  = 1'b0;
    free_entry  = '0;
  endtask

  task automatic drive(int unsigned alloc_percent, int unsigned free_percent);
    if (!alloc_held) begin
      line_addr_t line;
      // A line already held is never offered again
      do line = pick_line(); while (find(line) >= 0);
      alloc_valid = ($urandom % 100) < alloc_percent;
      alloc_line  = line;
      alloc_data  = random_line();
    end
    for (int port = 0; port < NumLookups; port++) begin
      int entry = $urandom % Entries;
      lookup_line[port] = ($urandom % 2 && model_valid[entry]) ? model_line[entry] : pick_line();
    end
    read_entry = $urandom % Entries;
    free_entry = $urandom % Entries;
    free_valid = model_valid[free_entry] && ($urandom % 100) < free_percent;
  endtask

  // Everything is combinational from the entry flops, checked before the edge
  task automatic sample ();
    int lowest_free = -1;
    bit full = 1;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!model_valid[entry]) begin
        lowest_free = entry;
        full = 0;
      end
      if (valid[entry] !== model_valid[entry])
        fail($sformatf("valid_o[%0d] %b", entry, valid[entry]));
    end
    if (alloc_ready !== !full) fail($sformatf("alloc_ready_o %b, expected %b", alloc_ready, !full));
    if (!full && alloc_entry !== EntryWidth'(lowest_free)) begin
      fail($sformatf("alloc_entry_o %0d, expected %0d", alloc_entry, lowest_free));
    end
    if (full) full_cycles++;
    for (int port = 0; port < NumLookups; port++) begin
      int entry = find(lookup_line[port]);
      if (lookup_hit[port] !== (entry >= 0) ||
          (entry >= 0 && lookup_entry[port] !== EntryWidth'(entry))) begin
        fail($sformatf(
             "lookup %0d of line %h: hit %b entry %0d, expected entry %0d",
             port,
             lookup_line[port],
             lookup_hit[port],
             lookup_entry[port],
             entry
             ));
      end
      if (entry >= 0) lookup_hits++;
      else lookup_misses++;
    end
    if (model_valid[read_entry]) begin
      if (read_line !== model_line[read_entry] || read_data !== model_data[read_entry]) begin
        fail($sformatf(
             "entry %0d read %h, expected line %h", read_entry, read_line, model_line[read_entry]));
      end
      reads_checked++;
    end

    alloc_held = alloc_valid && !alloc_ready;
    if (free_valid) model_valid[free_entry] = 0;
    if (alloc_valid && !full) begin
      model_valid[lowest_free] = 1;
      model_line[lowest_free]  = alloc_line;
      model_data[lowest_free]  = alloc_data;
      allocations++;
    end
  endtask

  task automatic apply_reset(int unsigned length);
    resets++;
    rst_n = 1'b0;
    idle_inputs();
    alloc_held = 0;
    for (int entry = 0; entry < Entries; entry++) model_valid[entry] = 0;
    repeat (length) begin
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
      if (valid !== '0) fail("entries held in reset");
    end
    rst_n = 1'b1;
  endtask

  initial begin
    int unsigned cycles;
    int unsigned reset_at;

    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    done_o = 1'b0;
    errors_o = 0;
    cycle = 0;
    errors = 0;
    idle_inputs();
    rst_n = 1'b0;
    reset_at = cycles / 3 + $urandom % (cycles / 3);

    @(negedge clk_i);
    apply_reset(2);

    for (int unsigned step = 0; step < cycles; step++) begin
      if (step == reset_at || ($urandom % 3000) == 0) begin
        // An allocation in the first cycle out of reset
        apply_reset(1 + $urandom % 3);
        drive(100, 0);
      end else begin
        case ((step / 500) % 3)
          0: drive(50, 30);
          1: drive(90, 10);
          default: drive(20, 60);
        endcase
      end
      #1;
      sample ();
      @(posedge clk_i);
      cycle++;
      @(negedge clk_i);
    end

    if (allocations < 1000 || lookup_hits < 1000 || lookup_misses < 1000 || full_cycles < 500) begin
      fail($sformatf(
           "too little checked: %0d allocations, %0d hits, %0d misses, %0d full cycles",
           allocations,
           lookup_hits,
           lookup_misses,
           full_cycles
           ));
    end
    $display(
        "wb_buffer[%0d entries]: %0d allocations, %0d lookup hits, %0d misses, %0d entry reads, %0d full cycles, %0d resets, %0d errors",
        Entries, allocations, lookup_hits, lookup_misses, reads_checked, full_cycles, resets,
        errors);
    errors_o = errors;
    done_o   = 1'b1;
  end

endmodule
