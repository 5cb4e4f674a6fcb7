// Two-port RAM wrapper against the behavioral array and a reference memory
module tb_lnc_sram_1r1w_case #(
    parameter int unsigned Depth = 64,
    parameter int unsigned Width = 32,
    parameter int unsigned LaneWidth = 8,
    parameter int unsigned Accesses = 3000
) (
    input  logic clk_i,
    output logic done_o
);

  localparam int unsigned AddrWidth = (Depth > 1) ? $clog2(Depth) : 1;
  localparam int unsigned NumLanes = Width / LaneWidth;
  localparam bit UseMacros = lnc_sram_pkg::use_macros(Depth, Width);

  logic rst_n;
  logic read;
  logic [AddrWidth-1:0] read_addr;
  logic [Width-1:0] read_data;
  logic [Width-1:0] model_read_data;
  logic write;
  logic [AddrWidth-1:0] write_addr;
  logic [Width-1:0] write_data;
  logic [NumLanes-1:0] write_mask;

  lnc_sram_1r1w #(
      .Depth    (Depth),
      .Width    (Width),
      .LaneWidth(LaneWidth)
  ) u_dut (
      .clk_i       (clk_i),
      .rst_ni      (rst_n),
      .read_i      (read),
      .read_addr_i (read_addr),
      .read_data_o (read_data),
      .write_i     (write),
      .write_addr_i(write_addr),
      .write_data_i(write_data),
      .write_mask_i(write_mask)
  );

  lnc_sram_1r1w_array #(
      .Depth    (Depth),
      .Width    (Width),
      .LaneWidth(LaneWidth)
  ) u_model (
      .clk_i       (clk_i),
      .read_i      (read),
      .read_addr_i (read_addr),
      .read_data_o (model_read_data),
      .write_i     (write),
      .write_addr_i(write_addr),
      .write_data_i(write_data),
      .write_mask_i(write_mask)
  );

  logic [Width-1:0] reference[Depth];
  logic [Width-1:0] expected;
  logic read_pending;
  int unsigned reads_checked;

  function automatic logic [Width-1:0] random_word();
    logic [Width-1:0] word;
    for (int i = 0; i < Width; i += 32) begin
      word = (word << 32) | Width'($urandom);
    end
    return word;
  endfunction

  function automatic logic [NumLanes-1:0] random_mask();
    logic [NumLanes-1:0] mask;
    for (int lane = 0; lane < NumLanes; lane++) begin
      mask[lane] = 1'($urandom);
    end
    return mask;
  endfunction

  function automatic logic [Width-1:0] lane_bits(logic [NumLanes-1:0] mask);
    logic [Width-1:0] bits;
    for (int b = 0; b < Width; b++) begin
      bits[b] = mask[b/LaneWidth];
    end
    return bits;
  endfunction

  function automatic logic [AddrWidth-1:0] random_addr();
    return ($urandom_range(3) == 0) ? AddrWidth'($urandom_range(3)) :
        AddrWidth'($urandom_range(Depth - 1));
  endfunction

  int unsigned errors;

  initial begin
    done_o = 1'b0;
    errors = 0;
  end

  // Fill every word, then random reads beside masked writes
  initial begin
    rst_n = 1'b1;
    #1 rst_n = 1'b0;
    read = 1'b0;
    read_addr = '0;
    write = 1'b0;
    write_addr = '0;
    write_data = '0;
    write_mask = '0;
    reads_checked = 0;
    read_pending = 1'b0;
    $display("sram_1r1w %0dx%0d lanes of %0d: %s, macro %0d", Depth, Width, LaneWidth,
             UseMacros ? "macros" : "flops", lnc_sram_pkg::best_macro_1r1w(Depth, Width));
    repeat (3) @(negedge clk_i);
    rst_n = 1'b1;
    for (int unsigned word = 0; word < Depth; word++) begin
      @(negedge clk_i);
      write = 1'b1;
      write_addr = AddrWidth'(word);
      write_data = random_word();
      write_mask = '1;
    end
    for (int unsigned access = 0; access < Accesses; access ++) begin
      @(negedge clk_i);
      read = ($urandom_range(4) != 0);
      read_addr = random_addr();
      write = 1'($urandom);
      write_addr = ($urandom_range(7) == 0) ? read_addr : random_addr();
      write_data = random_word();
      write_mask = ($urandom_range(3) == 0) ? '1 : random_mask();
    end
    @(negedge clk_i);
    read  = 1'b0;
    write = 1'b0;
    repeat (2) @(negedge clk_i);
    $display("sram_1r1w %0dx%0d: %0d reads checked", Depth, Width, reads_checked);
    if (reads_checked < Accesses / 2) begin
      errors++;
      $error("sram_1r1w %0dx%0d: only %0d reads checked", Depth, Width, reads_checked);
    end
    done_o = 1'b1;
  end

  // A read beside a write to the same word is undefined and not checked
  always @(posedge clk_i) begin
    if (read_pending) begin
      if (read_data !== expected) begin
        errors++;
        $error("sram_1r1w %0dx%0d: read %h, expected %h", Depth, Width, read_data, expected);
      end
      if (model_read_data !== expected) begin
        errors++;
        $error("sram_1r1w %0dx%0d: behavioral read %h, expected %h", Depth, Width, model_read_data,
               expected);
      end
      reads_checked++;
    end
    read_pending = 1'b0;
    if (rst_n && read && !(write && write_addr == read_addr)) begin
      expected = reference[read_addr];
      read_pending = 1'b1;
    end
    if (rst_n && write) begin
      reference[write_addr] = (reference[write_addr] & ~lane_bits(write_mask)) |
          (write_data & lane_bits(write_mask));
    end
  end

endmodule
