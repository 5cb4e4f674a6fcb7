// DMA front-end testbench: address map, initial memory and the AXI burst model
package tb_io_axi_pkg;

  import lnc_pkg::*;

  localparam int unsigned BusBytes = 32;
  localparam int unsigned NumIds = 1 << AxiIdWidth;

  typedef logic [255:0] beat_t;
  typedef logic [31:0] lanes_t;
  typedef longint unsigned address_t;

  // Memory is [0, 2^log2), and the state region is its top 1/256
  function automatic bit map_in_memory(int unsigned memory_log2, address_t address);
    return address < (64'd1 << memory_log2);
  endfunction

  function automatic bit map_in_state(int unsigned memory_log2, address_t address);
    return map_in_memory(memory_log2, address) &&
        address >= (64'd1 << memory_log2) - (64'd1 << (memory_log2 - 8));
  endfunction

  function automatic address_t state_base(int unsigned memory_log2);
    return (64'd1 << memory_log2) - (64'd1 << (memory_log2 - 8));
  endfunction

  // Never-written lines read as a fixed hash of their address
  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t value;
    logic [63:0] mix;
    mix = 64'(line) * 64'h9E37_79B9_7F4A_7C15 + 64'h0F1E_2D3C_4B5A_6978;
    for (int word = 0; word < 8; word++) begin
      mix = mix ^ (mix >> 31);
      mix = mix * 64'hBF58_476D_1CE4_E5B9;
      value[word*64+:64] = mix;
    end
    return value;
  endfunction

  // Lines that the ring model fails every operation on
  function automatic bit poisoned(int unsigned permille, line_addr_t line);
    logic [63:0] mix;
    mix = (64'(line) ^ 64'h5555_AAAA_3333_CCCC) * 64'hD6E8_FEB8_6659_FD93;
    mix = mix ^ (mix >> 29);
    return permille != 0 && (mix % 1000) < 64'(permille);
  endfunction

  function automatic beat_t random_beat();
    beat_t value;
    for (int word = 0; word < 8; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

  // One burst as the AXI4 rules define it: the address and byte lanes of
  // every beat, the lines touched, and what the slave must answer.
  class tb_burst;
    int unsigned serial;
    bit write;
    axi_ax_t ax;
    int unsigned memory_log2;
    int unsigned poison_permille;

    logic [1:0] expected_resp;
    bit unsupported;
    bit decode_error;
    bit poison_any;
    address_t beat_address[$];
    int unsigned lower_lane[$];
    int unsigned upper_lane[$];
    line_addr_t lines[$];
    line_mask_t write_mask[line_addr_t];

    // Write beats
    beat_t wdata[$];
    lanes_t wstrb[$];

    // Expected read data, the lanes to check, and lines a racing write makes unpredictable
    beat_t rdata[$];
    lanes_t rcheck[$];
    bit skip_line[line_addr_t];
    int unsigned beats_seen;

    // Line operations seen for this burst. A read claims one completion of
    // its ID and line when the first beat of that line leaves
    bit line_issued[line_addr_t];
    bit line_done[line_addr_t];
    bit line_claimed[line_addr_t];
    int unsigned ops_issued;
    int unsigned ops_done;

    function new(int unsigned number, bit is_write, axi_ax_t request, int unsigned log2_bytes,
                 int unsigned permille);
      serial = number;
      write = is_write;
      ax = request;
      memory_log2 = log2_bytes;
      poison_permille = permille;
      this.beats_seen = 0;
      this.ops_issued = 0;
      this.ops_done = 0;
      compute();
    endfunction

    function int unsigned beats();
      return int'(ax.len) + 1;
    endfunction

    // Beat addresses and lanes, following the AXI4 burst address formulas
    function void compute();
      address_t start;
      address_t number_bytes;
      address_t aligned;
      address_t total;
      address_t wrap_boundary;
      bit legal_wrap;
      start = address_t'(ax.addr);
      number_bytes = 64'd1 << ax.size;
      aligned = (start / number_bytes) * number_bytes;
      total = number_bytes * beats();
      wrap_boundary = (start / total) * total;
      legal_wrap = ax.len inside {8'd1, 8'd3, 8'd7, 8'd15} && start == aligned;
      unsupported = ax.burst == AxiBurstFixed || ax.burst == 2'b11 || ax.size > 3'd5 ||
                    (ax.burst == AxiBurstWrap && !legal_wrap);
      decode_error = 1'b0;
      poison_any = 1'b0;
      if (unsupported) begin
        expected_resp = AxiRespSlverr;
        return;
      end
      for (int n = 1; n <= beats(); n++) begin
        address_t   address;
        address_t   lower;
        address_t   upper;
        line_addr_t line;
        if (n == 1) begin
          address = start;
        end else begin
          address = aligned + 64'(n - 1) * number_bytes;
          if (ax.burst == AxiBurstWrap && address >= wrap_boundary + total) begin
            address = address - total;
          end
        end
        lower = address % 64'(BusBytes);
        if (n == 1) begin
          upper = aligned + (number_bytes - 1) - (start / 64'(BusBytes)) * 64'(BusBytes);
        end else begin
          upper = lower + number_bytes - 1;
        end
        beat_address.push_back(address);
        lower_lane.push_back(int'(lower));
        upper_lane.push_back(int'(upper));
        line = line_addr_t'(address >> LineOffsetWidth);
        if (address >= (64'd1 << AddrWidth) || !map_in_memory(
                memory_log2, address
            ) || map_in_state(
                memory_log2, address
            )) begin
          decode_error = 1'b1;
        end
        if (!write_mask.exists(line)) begin
          write_mask[line] = '0;
          lines.push_back(line);
          if (poisoned(poison_permille, line)) poison_any = 1'b1;
        end
      end
      if (decode_error) begin
        expected_resp = AxiRespDecerr;
      end else if (poison_any) begin
        expected_resp = AxiRespSlverr;
      end else begin
        expected_resp = AxiRespOkay;
      end
    endfunction

    function lanes_t active_lanes(int unsigned beat);
      lanes_t lanes;
      lanes = '0;
      for (int lane = lower_lane[beat]; lane <= int'(upper_lane[beat]); lane++) lanes[lane] = 1'b1;
      return lanes;
    endfunction

    function line_addr_t beat_line(int unsigned beat);
      return line_addr_t'(beat_address[beat] >> LineOffsetWidth);
    endfunction

    // Write data: random bytes, strobes on the active lanes, some dropped.
    // Stray strobes on inactive lanes break the AXI rules and must be ignored.
    function void make_write_data(int unsigned partial_percent, int unsigned stray_percent);
      for (int beat = 0; beat < beats(); beat++) begin
        lanes_t strobes;
        wdata.push_back(random_beat());
        if (unsupported) begin
          wstrb.push_back(lanes_t'($urandom));
          continue;
        end
        strobes = active_lanes(beat);
        if ($urandom_range(99) < partial_percent) strobes &= $urandom;
        write_mask[beat_line(beat)][int'(beat_address[beat][5])*32+:32] |= strobes;
        if ($urandom_range(99) < stray_percent) strobes |= ~active_lanes(beat) & $urandom;
        wstrb.push_back(strobes);
      end
    endfunction

    function bit is_ok();
      return !unsupported && !decode_error;
    endfunction
  endclass

endpackage
