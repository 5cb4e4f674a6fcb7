// Testbench definitions shared by the models and tests
package lnc_tb_pkg;
  import lnc_pkg::*;

  // Agent numbers used in reports: cores keep their node number
  localparam int DmaAgent = 100;
  localparam int MemoryAgent = 200;

  localparam int unsigned CoreIds = 1 << CoreIdWidth;

  // Test configurations: the product with a smaller memory, so that the
  // homes zero their state regions in 1,024 writes each instead of 262,144
  function automatic cfg_t with_memory(cfg_t cfg, int unsigned mem_bytes_log2);
    cfg_t result;
    result = cfg;
    result.mem_bytes_log2 = mem_bytes_log2;
    return result;
  endfunction

  localparam cfg_t TestCfg = with_memory(DefaultCfg, 24);

  // Initial memory contents
  // Every address that was never written reads as a hash of its word
  // address, so a fill that returns the wrong line is caught at once.
  function automatic logic [63:0] initial_word(addr_t addr);
    logic [63:0] x;
    x = 64'(addr >> 3) * 64'h9e37_79b9_7f4a_7c15;
    x = x ^ (x >> 29);
    x = x * 64'hbf58_476d_1ce4_e5b9;
    x = x ^ (x >> 32);
    return x;
  endfunction

  function automatic line_data_t initial_line(line_addr_t line);
    line_data_t value;
    for (int w = 0; w < LineBytes / 8; w++) begin
      value[w*64+:64] = initial_word(addr_t'({line, 6'(w * 8)}));
    end
    return value;
  endfunction

  function automatic axi_data_t initial_beat(addr_t addr);
    axi_data_t value;
    addr_t base;
    base = addr & ~addr_t'(AxiStrbWidth - 1);
    for (int w = 0; w < AxiStrbWidth / 8; w++) begin
      value[w*64+:64] = initial_word(base + addr_t'(w * 8));
    end
    return value;
  endfunction

  // Address and byte helpers
  function automatic line_addr_t line_of(addr_t addr);
    return addr[AddrWidth-1:LineOffsetWidth];
  endfunction

  function automatic int unsigned offset_of(addr_t addr);
    return int'(addr[LineOffsetWidth-1:0]);
  endfunction

  function automatic addr_t addr_of(line_addr_t line);
    return {line, {LineOffsetWidth{1'b0}}};
  endfunction

  function automatic line_data_t merge_bytes(line_data_t base, line_data_t data, line_mask_t mask);
    line_data_t result;
    result = base;
    for (int b = 0; b < LineBytes; b++) begin
      if (mask[b]) result[b*8+:8] = data[b*8+:8];
    end
    return result;
  endfunction

  function automatic line_mask_t size_mask(int unsigned offset, int unsigned size);
    line_mask_t mask;
    mask = '0;
    for (int b = 0; b < int'(size); b++) mask[offset+b] = 1'b1;
    return mask;
  endfunction

  function automatic bit same_bytes(line_data_t a, line_data_t b, line_mask_t mask);
    for (int i = 0; i < LineBytes; i++) begin
      if (mask[i] && a[i*8+:8] !== b[i*8+:8]) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Place a value of size bytes at a byte offset of a line
  function automatic line_data_t place_word(int unsigned offset, int unsigned size,
                                            logic [63:0] value);
    line_data_t result;
    result = '0;
    for (int b = 0; b < int'(size); b++) result[(offset+b)*8+:8] = value[b*8+:8];
    return result;
  endfunction

  function automatic logic [63:0] take_word(line_data_t line, int unsigned offset,
                                            int unsigned size);
    logic [63:0] result;
    result = '0;
    for (int b = 0; b < int'(size); b++) result[b*8+:8] = line[(offset+b)*8+:8];
    return result;
  endfunction

  // RISC-V AMO arithmetic on 32 or 64 bits
  function automatic logic [63:0] amo_result(amo_op_e op, logic [63:0] old, logic [63:0] operand,
                                             bit double_word);
    logic [63:0] a;
    logic [63:0] b;
    logic [63:0] result;
    if (double_word) begin
      a = old;
      b = operand;
    end else begin
      a = {{32{old[31]}}, old[31:0]};
      b = {{32{operand[31]}}, operand[31:0]};
    end
    case (op)
      AmoAdd:  result = a + b;
      AmoSwap: result = b;
      AmoXor:  result = a ^ b;
      AmoOr:   result = a | b;
      AmoAnd:  result = a & b;
      AmoMin:  result = ($signed(a) < $signed(b)) ? a : b;
      AmoMax:  result = ($signed(a) > $signed(b)) ? a : b;
      AmoMinu: result = (double_word ? (a < b) : (a[31:0] < b[31:0])) ? a : b;
      AmoMaxu: result = (double_word ? (a > b) : (a[31:0] > b[31:0])) ? a : b;
      default: result = b;
    endcase
    if (!double_word) result[63:32] = '0;
    return result;
  endfunction

  function automatic logic [63:0] request_word(logic [63:0] data, bit double_word);
    return double_word ? data : {32'h0, data[31:0]};
  endfunction

  // AMO old values, LR values and SC results travel in data[63:0], sign-extended
  // for word operations; a word is compared on its low half and the upper
  // half is checked separately by response_sign_ok
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic [63:0] response_word(line_data_t data, bit double_word);
    return request_word(data[63:0], double_word);
  endfunction

  function automatic bit response_sign_ok(line_data_t data, bit double_word);
    return double_word || data[63:32] == {32{data[31]}};
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Port-level names for reports
  function automatic string core_op_name(core_op_e op);
    case (op)
      CoreReadShared:       return "ReadShared";
      CoreReadUnique:       return "ReadUnique";
      CoreUpgrade:          return "Upgrade";
      CoreCleanLine:        return "CleanLine";
      CoreFlushLine:        return "FlushLine";
      CoreAmo:              return "AMO";
      CoreLoadReserved:     return "LR";
      CoreStoreConditional: return "SC";
      default:              return "unknown";
    endcase
  endfunction

  function automatic string state_name(line_state_e state);
    case (state)
      LineI:   return "I";
      LineS:   return "S";
      LineE:   return "E";
      LineM:   return "M";
      default: return "?";
    endcase
  endfunction

  function automatic string agent_name(int agent);
    if (agent == DmaAgent) return "dma";
    if (agent == MemoryAgent) return "memory";
    return $sformatf("core%0d", agent);
  endfunction

  function automatic bit has_text(string text, string part);
    if (part.len() == 0) return 1'b1;
    for (int i = 0; i + part.len() <= text.len(); i++) begin
      if (text.substr(i, i + part.len() - 1) == part) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Random helpers
  function automatic bit chance(int unsigned percent);
    return ($urandom % 100) < percent;
  endfunction

  function automatic int unsigned pick(int unsigned low, int unsigned high);
    if (high <= low) return low;
    return low + ($urandom % (high - low + 1));
  endfunction

  function automatic line_data_t random_line();
    line_data_t value;
    for (int w = 0; w < LineBytes / 4; w++) value[w*32+:32] = $urandom;
    return value;
  endfunction

  function automatic logic [63:0] random_word();
    return {$urandom, $urandom};
  endfunction

  // AXI4 burst arithmetic: address and byte lanes of beat n
  function automatic int unsigned axi_bytes(logic [2:0] size);
    return 1 << size;
  endfunction

  function automatic addr_t axi_beat_addr(axi_ax_t ax, int unsigned beat);
    addr_t bytes;
    addr_t aligned;
    addr_t total;
    addr_t boundary;
    addr_t addr;
    bytes   = addr_t'(axi_bytes(ax.size));
    aligned = ax.addr & ~(bytes - 1);
    if (ax.burst == AxiBurstFixed || beat == 0) return ax.addr;
    addr = aligned + addr_t'(beat) * bytes;
    if (ax.burst == AxiBurstWrap) begin
      total = bytes * addr_t'(ax.len + 1);
      boundary = ax.addr & ~(total - 1);
      if (addr >= boundary + total) addr = addr - total;
    end
    return addr;
  endfunction

  // Byte lanes of a beat on the 256-bit bus as a strobe-shaped mask
  function automatic axi_strb_t axi_beat_lanes(axi_ax_t ax, int unsigned beat);
    addr_t addr;
    addr_t bytes;
    int unsigned low;
    int unsigned high;
    axi_strb_t lanes;
    addr  = axi_beat_addr(ax, beat);
    bytes = addr_t'(axi_bytes(ax.size));
    low   = int'(addr % AxiStrbWidth);
    high  = int'(((addr & ~(bytes - 1)) + bytes - 1) % AxiStrbWidth);
    lanes = '0;
    for (int unsigned b = low; b <= high; b++) lanes[b] = 1'b1;
    return lanes;
  endfunction

  // Address of a beat's lane 0
  function automatic addr_t axi_lane_base(axi_ax_t ax, int unsigned beat);
    return axi_beat_addr(ax, beat) & ~addr_t'(AxiStrbWidth - 1);
  endfunction

  function automatic string axi_burst_name(logic [1:0] burst);
    case (burst)
      AxiBurstFixed: return "FIXED";
      AxiBurstIncr:  return "INCR";
      AxiBurstWrap:  return "WRAP";
      default:       return "reserved";
    endcase
  endfunction

  // Ready/valid backpressure: a channel is ready in percent of cycles
  class lnc_backpressure;
    int unsigned ready_percent;
    int unsigned max_stall;
    int unsigned stalled;

    function new(int unsigned percent = 100, int unsigned stall_limit = 16);
      ready_percent = percent;
      max_stall = stall_limit;
      stalled = 0;
    endfunction

    // Bounded stall so that a channel never starves a test
    function bit ready();
      if (ready_percent >= 100 || stalled >= max_stall || chance(ready_percent)) begin
        stalled = 0;
        return 1'b1;
      end
      stalled++;
      return 1'b0;
    endfunction
  endclass

endpackage
