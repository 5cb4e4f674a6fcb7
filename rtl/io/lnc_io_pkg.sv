// I/O bridge: line operations between the AXI front end and the ring side
package lnc_io_pkg;

  typedef lnc_pkg::tag_t slot_index_t;

  // Front end to ring side
  typedef struct packed {
    slot_index_t         slot;
    logic                write;
    lnc_pkg::line_addr_t line;
    lnc_pkg::line_mask_t mask;
    lnc_pkg::axi_id_t    id;
  } line_op_t;

  // Ring side to front end
  typedef struct packed {
    slot_index_t         slot;
    logic                error;
    lnc_pkg::line_data_t data;
  } line_done_t;

  // Write buffer read port, one cycle after the read
  typedef struct packed {
    lnc_pkg::line_data_t data;
    lnc_pkg::line_mask_t mask;
  } line_write_t;

  // Front end internals

  // Burst sizes and counts
  localparam int unsigned BeatCountWidth = 9;
  localparam int unsigned LineCountWidth = 8;
  localparam int unsigned WrapLineWidth = 3;

  typedef logic [BeatCountWidth-1:0] beat_count_t;
  typedef logic [LineCountWidth-1:0] line_count_t;
  typedef logic [lnc_pkg::LineOffsetWidth-1:0] line_offset_t;

  // One decoded AXI burst
  typedef struct packed {
    lnc_pkg::axi_id_t         id;
    logic [1:0]               resp;
    beat_count_t              beats;
    logic [2:0]               size;
    line_offset_t             offset;
    line_offset_t             wrap_mask;
    logic                     single_run;
    lnc_pkg::line_addr_t      line;
    line_count_t              lines;
    logic                     wrap_lines;
    logic [WrapLineWidth-1:0] line_mask;
    logic                     revisit;
  } burst_t;

  // A run of read beats that fall in one line, or a whole error burst
  typedef struct packed {
    slot_index_t      slot;
    lnc_pkg::axi_id_t id;
    logic [1:0]       resp;
    beat_count_t      beats;
    logic [2:0]       size;
    line_offset_t     offset;
    line_offset_t     wrap_mask;
    logic             last;
    logic             free;
  } read_run_t;

  // Lowest byte offset past the beat container that holds the offset
  function automatic logic [lnc_pkg::LineOffsetWidth:0] next_container(line_offset_t offset,
                                                                       logic [2:0] size);
    line_offset_t size_mask;
    size_mask = line_offset_t'((7'd1 << size) - 7'd1);
    return {1'b0, offset & ~size_mask} + (7'd1 << size);
  endfunction

  // Offset of the next beat, wrapping inside wrap_mask
  function automatic line_offset_t next_offset(line_offset_t offset, logic [2:0] size,
                                               line_offset_t wrap_mask);
    line_offset_t container_end;
    container_end = line_offset_t'(next_container(offset, size));
    return (offset & ~wrap_mask) | (container_end & wrap_mask);
  endfunction

  // Next line of a burst: plain increment, or wrap inside an aligned group of lines
  function automatic lnc_pkg::line_addr_t next_line(lnc_pkg::line_addr_t line, logic wrap_lines,
                                                    logic [WrapLineWidth-1:0] line_mask);
    lnc_pkg::line_addr_t                     incremented;
    logic                [WrapLineWidth-1:0] low;
    incremented = line + 1'b1;
    low = (line[WrapLineWidth-1:0] & ~line_mask) | (incremented[WrapLineWidth-1:0] & line_mask);
    return wrap_lines ? {line[lnc_pkg::LineAddrWidth-1:WrapLineWidth], low} : incremented;
  endfunction

endpackage
