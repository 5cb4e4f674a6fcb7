// Types shared by the L2 pipeline and its tables
package lnc_l2_pkg;

  // Outcome of a core request's pass through the pipeline
  typedef enum logic [1:0] {
    OutcomeRespond = 2'd0,
    OutcomePark    = 2'd1,
    OutcomeRetry   = 2'd2,
    OutcomeMiss    = 2'd3
  } outcome_e;

  // Pipeline operations
  typedef enum logic [2:0] {
    OpNone    = 3'd0,
    OpSnoop   = 3'd1,
    OpRelease = 3'd2,
    OpFill    = 3'd3,
    OpCore    = 3'd4,
    OpScan    = 3'd5,
    OpWalk    = 3'd6
  } op_e;

  // Source of the line that the data stage hands on
  typedef enum logic [1:0] {
    DataNone    = 2'd0,
    DataArray   = 2'd1,
    DataRelease = 2'd2,
    DataFill    = 2'd3
  } data_sel_e;

  localparam int unsigned ReplySlotWidth = 2;

  // Work that the data stage finishes
  typedef struct packed {
    logic                      resp;
    lnc_pkg::core_response_t   rsp;
    lnc_pkg::line_addr_t       rsp_line;
    logic                      answer;
    logic                      reply;
    logic [ReplySlotWidth-1:0] reply_slot;
    logic                      reply_dirty;
    logic                      evict;
    lnc_pkg::line_addr_t       evict_line;
    logic                      evict_notice;
    logic                      evict_keep_shared;
    data_sel_e                 data_sel;
    logic                      amo;
    lnc_node_pkg::amo_req_t    amo_req;
    lnc_node_pkg::way_t        amo_way;
    logic                      forward_now;
    logic                      forward_calc;
  } late_t;

  // Atomic in flight whose result is not in the data array yet
  typedef struct packed {
    logic                valid;
    logic                joinable;
    lnc_pkg::line_addr_t line;
  } amo_busy_t;

  // A snoop command for the line is pending in one of the places given
  function automatic logic snoop_pending(lnc_pkg::line_addr_t line, logic [3:0] valid,
                                         lnc_pkg::line_addr_t [3:0] lines);
    logic result;
    result = 1'b0;
    for (int source = 0; source < 4; source++) begin
      if (valid[source] && lines[source] == line) result = 1'b1;
    end
    return result;
  endfunction

endpackage
