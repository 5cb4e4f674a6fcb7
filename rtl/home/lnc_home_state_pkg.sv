// Geometry of the home state cache and the state region
package lnc_home_state_pkg;

  // One entry holds two bits for each of 128 lines, one 32-byte beat
  localparam int unsigned EntryLinesLog2 = 7;
  localparam int unsigned EntryLines = 1 << EntryLinesLog2;
  localparam int unsigned EntryRowWidth = 2 * EntryLines;
  localparam int unsigned EntryBytesLog2 = 5;
  localparam int unsigned Ways = 2;

  typedef logic [EntryRowWidth-1:0] entry_row_t;

  // Each helper reads only some fields of the configuration.
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned home_bits(lnc_pkg::cfg_t cfg);
    return (cfg.num_homes > 1) ? 1 : 0;
  endfunction

  // Lines of memory that one home keeps state for
  function automatic int unsigned local_line_width(lnc_pkg::cfg_t cfg);
    return cfg.mem_bytes_log2 - lnc_pkg::LineOffsetWidth - home_bits(cfg);
  endfunction

  function automatic int unsigned entry_width(lnc_pkg::cfg_t cfg);
    return local_line_width(cfg) - EntryLinesLog2;
  endfunction

  function automatic int unsigned set_width(lnc_pkg::cfg_t cfg);
    return $clog2(cfg.state_cache_entries / Ways);
  endfunction

  function automatic bit geometry_valid(lnc_pkg::cfg_t cfg);
    return cfg.state_cache_entries >= 2 * Ways &&
           (cfg.state_cache_entries & (cfg.state_cache_entries - 1)) == 0 &&
           cfg.num_homes >= 1 && cfg.num_homes <= 2 &&
           entry_width(cfg) >= 2 && entry_width(cfg) > set_width(cfg);
  endfunction

  // Line number within the home: drop line address bit 1 when two homes share memory
  function automatic lnc_pkg::line_addr_t local_line(lnc_pkg::cfg_t cfg, lnc_pkg::line_addr_t line);
    lnc_pkg::line_addr_t in_memory;
    in_memory = line & ((lnc_pkg::line_addr_t'(1) << (local_line_width(cfg) + home_bits(cfg))) - 1);
    if (home_bits(cfg) == 1) begin
      return ((in_memory >> 2) << 1) | (in_memory & 1);
    end
    return in_memory;
  endfunction

  // Entry e of home h sits in the state region with address bit 7 (line
  // address bit 1) equal to h, so that only the home's own memory controller
  // sees it. Entry bits 1:0 fill address bits 6:5 and the rest go above bit 7.
  function automatic lnc_pkg::addr_t entry_addr(lnc_pkg::cfg_t cfg, int unsigned home,
                                                lnc_pkg::line_addr_t entry);
    logic [63:0] offset;
    if (home_bits(cfg) == 1) begin
      offset = (64'(entry >> 2) << (EntryBytesLog2 + 3)) |
               (64'(home & 1) << (EntryBytesLog2 + 2)) |
               (64'(entry & 3) << EntryBytesLog2);
    end else begin
      offset = 64'(entry) << EntryBytesLog2;
    end
    return lnc_pkg::addr_t'(64'(lnc_pkg::state_region_base(cfg)) | offset);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

endpackage
