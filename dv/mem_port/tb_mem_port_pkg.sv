// Memory-port testbench: address map and initial memory contents
package tb_mem_port_pkg;

  localparam int unsigned BeatAddrWidth = lnc_pkg::AddrWidth - 5;
  typedef logic [BeatAddrWidth-1:0] beat_addr_t;
  typedef logic [255:0] beat_t;

  // Addresses with bit 39 set are outside memory and decode to DECERR
  function automatic logic decode_hole(lnc_pkg::addr_t addr);
    return addr[lnc_pkg::AddrWidth-1];
  endfunction

  // Never-written beats read as a fixed hash of their address
  function automatic beat_t initial_beat(beat_addr_t beat_addr);
    beat_t value;
    logic [63:0] mix;
    mix = 64'(beat_addr) * 64'h9E37_79B9_7F4A_7C15 + 64'h0123_4567_89AB_CDEF;
    for (int word = 0; word < 4; word++) begin
      mix = mix ^ (mix >> 29);
      mix = mix * 64'hBF58_476D_1CE4_E5B9;
      value[word*64+:64] = mix;
    end
    return value;
  endfunction

  function automatic logic [255:0] random_beat();
    logic [255:0] value;
    for (int word = 0; word < 8; word++) begin
      value[word*32+:32] = $urandom;
    end
    return value;
  endfunction

endpackage
