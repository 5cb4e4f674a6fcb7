// Counting presence filter of the snoop unit. Each set owns one RAM word of
// four-bit counters, one per hash of tag and set, and a second RAM holds a
// nonzero bit per counter, so probe reads use only the bit RAM, updates read
// only the counter RAM, and both are served every cycle. An update reads,
// modifies and writes over three cycles, and the two words last computed are
// bypassed to younger updates and reads of the same set.
module lnc_presence_filter #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned Sets = Cfg.l2_sets,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned CountersPerSet = Cfg.filter_counters / Cfg.l2_sets,
    localparam int unsigned HashWidth = $clog2(CountersPerSet),
    localparam int unsigned LineTagWidth = lnc_pkg::LineAddrWidth - SetWidth
) (
    input  logic                clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Zeroing walk
    input  logic                clear_i,
    output logic                clear_busy_o,
    output logic                clear_done_o,
    // Probe read, answer in the next cycle
    input  logic                read_valid_i,
    input  lnc_pkg::line_addr_t read_line_i,
    output logic                present_o,
    // Counter update for a fill or an eviction
    input  logic                update_valid_i,
    output logic                update_ready_o,
    input  lnc_pkg::line_addr_t update_line_i,
    input  logic                update_increment_i
);

  import lnc_pkg::*;

  localparam int unsigned CounterWidth = 4;
  localparam int unsigned FoldChunks = (LineTagWidth + HashWidth - 1) / HashWidth;

  typedef logic [SetWidth-1:0] word_addr_t;
  typedef logic [HashWidth-1:0] hash_t;
  typedef logic [CounterWidth-1:0] counter_t;
  typedef counter_t [CountersPerSet-1:0] counters_t;
  typedef logic [CountersPerSet-1:0] present_bits_t;

  localparam word_addr_t LastWord = word_addr_t'(Sets - 1);
  localparam counter_t MaxCount = counter_t'(Ways);

  // Line parity picks the half, so the even half is the lower address range.
  // The set is rotated rather than sliced so that a two-set half still builds.
  function automatic word_addr_t word_of(logic [SetWidth-1:0] set);
    return word_addr_t'({set, set} >> 1);
  endfunction

  function automatic hash_t rotate_left(hash_t value, int unsigned amount);
    hash_t rotated;
    for (int index = 0; index < HashWidth; index++) begin
      rotated[(index+amount)%HashWidth] = value[index];
    end
    return rotated;
  endfunction

  // Counter within the set. A plain XOR fold keeps two streams that walk the
  // sets in step on the same counters, so we take the fold of tag and set
  // through the permutation x(2x + 1) and add a second fold of rotated pieces.
  function automatic hash_t hash_of(logic [LineAddrWidth-1:0] line);
    logic [FoldChunks*HashWidth-1:0] padded;
    hash_t fold;
    hash_t spread;
    padded = (FoldChunks * HashWidth)'(line[LineAddrWidth-1:SetWidth]);
    fold   = hash_t'(line[SetWidth-1:0]);
    spread = '0;
    for (int chunk = 0; chunk < FoldChunks; chunk++) begin
      fold ^= padded[chunk*HashWidth+:HashWidth];
      if (chunk > 0) spread ^= rotate_left(padded[chunk*HashWidth+:HashWidth], chunk + 2);
    end
    return hash_t'(fold * ((fold << 1) | hash_t'(1))) ^ spread;
  endfunction

  function automatic present_bits_t present_bits(counters_t counters);
    present_bits_t bits;
    for (int lane = 0; lane < CountersPerSet; lane++) begin
      bits[lane] = counters[lane] != '0;
    end
    return bits;
  endfunction

  // Zeroing walk
  logic clear_busy_q;
  logic clear_done_q;
  word_addr_t clear_word_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_busy_q <= 1'b1;
      clear_done_q <= 1'b0;
      clear_word_q <= '0;
    end else if (clear_i) begin
      clear_busy_q <= 1'b1;
      clear_done_q <= 1'b0;
      clear_word_q <= '0;
    end else begin
      clear_done_q <= clear_busy_q && clear_word_q == LastWord;
      if (clear_busy_q) begin
        clear_word_q <= clear_word_q + 1'b1;
        if (clear_word_q == LastWord) begin
          clear_busy_q <= 1'b0;
        end
      end
    end
  end

  assign clear_busy_o = clear_busy_q;
  assign clear_done_o = clear_done_q;

  // Update pipeline: read, modify, write, and the last write kept for bypass
  logic update_fire;
  logic modify_valid_q;
  word_addr_t modify_word_q;
  hash_t modify_lane_q;
  logic modify_increment_q;
  logic write_valid_q;
  word_addr_t write_word_q;
  counters_t write_counters_q;
  logic written_valid_q;
  word_addr_t written_word_q;
  counters_t written_counters_q;

  assign update_ready_o = !clear_busy_q;
  assign update_fire = update_valid_i && update_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      modify_valid_q  <= 1'b0;
      write_valid_q   <= 1'b0;
      written_valid_q <= 1'b0;
    end else if (clear_busy_q) begin
      modify_valid_q  <= 1'b0;
      write_valid_q   <= 1'b0;
      written_valid_q <= 1'b0;
    end else begin
      modify_valid_q  <= update_fire;
      write_valid_q   <= modify_valid_q;
      written_valid_q <= write_valid_q;
    end
  end

  // Counter RAM, read by updates only
  counters_t ram_counters;
  logic ram_write;
  word_addr_t ram_write_word;
  counters_t ram_write_counters;

  assign ram_write = clear_busy_q || write_valid_q;
  assign ram_write_word = clear_busy_q ? clear_word_q : write_word_q;
  assign ram_write_counters = clear_busy_q ? '0 : write_counters_q;

  lnc_sram_1r1w #(
      .Depth(Sets),
      .Width($bits(counters_t))
  ) u_counter_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (update_fire),
      .read_addr_i (word_of(update_line_i[SetWidth-1:0])),
      .read_data_o (ram_counters),
      .write_i     (ram_write),
      .write_addr_i(ram_write_word),
      .write_data_i(ram_write_counters),
      .write_mask_i(1'b1)
  );

  // Modify stage
  counters_t base_counters;
  counters_t modified_counters;
  counter_t  old_count;

  always_comb begin
    if (write_valid_q && write_word_q == modify_word_q) begin
      base_counters = write_counters_q;
    end else if (written_valid_q && written_word_q == modify_word_q) begin
      base_counters = written_counters_q;
    end else begin
      base_counters = ram_counters;
    end
    old_count = base_counters[modify_lane_q];
    modified_counters = base_counters;
    modified_counters[modify_lane_q] = modify_increment_q ? old_count + 1'b1 : old_count - 1'b1;
  end

  always_ff @(posedge clk_i) begin
    if (update_fire) begin
      modify_word_q <= word_of(update_line_i[SetWidth-1:0]);
      modify_lane_q <= hash_of(update_line_i);
      modify_increment_q <= update_increment_i;
    end
    if (modify_valid_q) begin
      write_word_q <= modify_word_q;
      write_counters_q <= modified_counters;
    end
    if (write_valid_q) begin
      written_word_q <= write_word_q;
      written_counters_q <= write_counters_q;
    end
  end

  // Present-bit RAM, read by probes only
  present_bits_t ram_present;

  lnc_sram_1r1w #(
      .Depth(Sets),
      .Width(CountersPerSet)
  ) u_present_ram (
      .clk_i       (clk_i),
      .rst_ni      (rst_ni),
      .read_i      (read_valid_i),
      .read_addr_i (word_of(read_line_i[SetWidth-1:0])),
      .read_data_o (ram_present),
      .write_i     (ram_write),
      .write_addr_i(ram_write_word),
      .write_data_i(present_bits(ram_write_counters)),
      .write_mask_i(1'b1)
  );

  // Probe answer
  logic read_cleared_q;
  word_addr_t read_word_q;
  hash_t read_lane_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      read_cleared_q <= 1'b0;
    end else if (read_valid_i) begin
      read_cleared_q <= clear_busy_q;
    end
  end

  always_ff @(posedge clk_i) begin
    if (read_valid_i) begin
      read_word_q <= word_of(read_line_i[SetWidth-1:0]);
      read_lane_q <= hash_of(read_line_i);
    end
  end

  // The word written in the read cycle comes back unknown from the RAM, and the
  // word being written now is newer still, so both are taken from the pipeline.
  always_comb begin
    if (read_cleared_q) begin
      present_o = 1'b0;
    end else if (write_valid_q && write_word_q == read_word_q) begin
      present_o = write_counters_q[read_lane_q] != '0;
    end else if (written_valid_q && written_word_q == read_word_q) begin
      present_o = written_counters_q[read_lane_q] != '0;
    end else begin
      present_o = ram_present[read_lane_q];
    end
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Sets >= 2 && (1 << SetWidth) == Sets)
    else $fatal(1, "lnc_presence_filter: sets must be a power of two, at least two");
    assert (HashWidth >= 1 && CountersPerSet * Sets == Cfg.filter_counters &&
            (1 << HashWidth) == CountersPerSet)
    else $fatal(1, "lnc_presence_filter: counters must be a power-of-two multiple of the sets");
    assert (Ways < (1 << CounterWidth))
    else $fatal(1, "lnc_presence_filter: four-bit counters hold at most 15 ways");
  end

  // A counter stays within 0 to the number of ways
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   modify_valid_q && modify_increment_q |-> old_count < MaxCount)
  else
    $error("lnc_presence_filter: counter %0d of word %0d overflows", modify_lane_q, modify_word_q);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   modify_valid_q && !modify_increment_q |-> old_count != '0)
  else
    $error("lnc_presence_filter: counter %0d of word %0d underflows", modify_lane_q, modify_word_q);

  // Updates are offered only while the filter takes them
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_valid_i |-> update_ready_o)
  else $error("lnc_presence_filter: update offered during the zeroing walk");

  // Control known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, read_valid_i, update_valid_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) read_valid_i |-> !$isunknown(
      read_line_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) update_valid_i |-> !$isunknown(
      {update_line_i, update_increment_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) $past(
      read_valid_i
  ) |-> !$isunknown(
      present_o
  ));
`endif

endmodule
