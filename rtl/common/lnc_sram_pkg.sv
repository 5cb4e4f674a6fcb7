// RAM wrapper sizing and the ASAP7 fakeram shapes
package lnc_sram_pkg;

  // Arrays up to this size stay in flops
  localparam int unsigned FlopLimitBits = 4096;

  localparam int unsigned NumMacros1p = 9;
  localparam int unsigned NumMacros1r1w = 3;

  // One-port fakeram7 shapes. Area is the footprint with a 2 um placement
  // halo on every side, in thousandths of a square micron, so that a few
  // large macros win over many small ones of the same bit area.
  function automatic int unsigned macro_1p_depth(int unsigned index);
    case (index)
      0, 1, 2, 3: return 64;
      4: return 128;
      5, 6, 7: return 256;
      default: return 2048;
    endcase
  endfunction

  function automatic int unsigned macro_1p_width(int unsigned index);
    case (index)
      0: return 21;
      1: return 25;
      2: return 28;
      3: return 256;
      4: return 64;
      5: return 32;
      6: return 34;
      7: return 256;
      default: return 39;
    endcase
  endfunction

  function automatic longint unsigned macro_1p_area(int unsigned index);
    case (index)
      0: return 144552;
      1: return 171100;
      2: return 186300;
      3: return 1892300;
      4: return 530432;
      5: return 568560;
      6: return 594780;
      7: return 3278000;
      default: return 4150698;
    endcase
  endfunction

  // Two-port fakeregfile shapes
  function automatic int unsigned macro_1r1w_depth(int unsigned index);
    case (index)
      0: return 32;
      1: return 64;
      default: return 128;
    endcase
  endfunction

  function automatic int unsigned macro_1r1w_width(int unsigned index);
    case (index)
      0: return 46;
      default: return 64;
    endcase
  endfunction

  function automatic longint unsigned macro_1r1w_area(int unsigned index);
    case (index)
      0: return 209664;
      1: return 395520;
      default: return 464736;
    endcase
  endfunction

  function automatic int unsigned ceil_div(int unsigned value, int unsigned divisor);
    return (value + divisor - 1) / divisor;
  endfunction

  function automatic logic use_macros(int unsigned depth, int unsigned width);
    return longint'(depth) * longint'(width) > longint'(FlopLimitBits);
  endfunction

  // Smallest tiled area wins, then the fewest tiles
  function automatic int unsigned best_macro_1p(int unsigned depth, int unsigned width);
    int unsigned best;
    longint unsigned best_area;
    longint unsigned best_tiles;
    best = 0;
    best_area = '1;
    best_tiles = '1;
    for (int unsigned i = 0; i < NumMacros1p; i++) begin
      longint unsigned tiles;
      longint unsigned area;
      tiles = longint'(ceil_div(depth, macro_1p_depth(i))) * ceil_div(width, macro_1p_width(i));
      area  = tiles * macro_1p_area(i);
      if (area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = i;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  function automatic int unsigned best_macro_1r1w(int unsigned depth, int unsigned width);
    int unsigned best;
    longint unsigned best_area;
    longint unsigned best_tiles;
    best = 0;
    best_area = '1;
    best_tiles = '1;
    for (int unsigned i = 0; i < NumMacros1r1w; i++) begin
      longint unsigned tiles;
      longint unsigned area;
      tiles = longint'(ceil_div(depth, macro_1r1w_depth(i))) * ceil_div(width, macro_1r1w_width(i));
      area = tiles * macro_1r1w_area(i);
      if (area < best_area || (area == best_area && tiles < best_tiles)) begin
        best = i;
        best_area = area;
        best_tiles = tiles;
      end
    end
    return best;
  endfunction

  // Width of one macro column, the write-mask granularity on macros
  function automatic int unsigned column_width_1p(int unsigned depth, int unsigned width);
    return use_macros(depth, width) ? macro_1p_width(best_macro_1p(depth, width)) : 1;
  endfunction

endpackage
