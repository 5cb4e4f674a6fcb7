// Lancelet-CRI node-internal interfaces
package lnc_node_pkg;

  import lnc_pkg::*;

  localparam int unsigned MaxMshrs = 8;
  localparam int unsigned MshrIndexWidth = 3;
  localparam int unsigned WayWidth = 3;

  typedef logic [MshrIndexWidth-1:0] mshr_index_t;
  typedef logic [WayWidth-1:0] way_t;

  // Phase of one MSHR as the snoop unit sees it
  typedef enum logic [2:0] {
    MshrIdle     = 3'd0,
    MshrQueued   = 3'd1,
    MshrInFlight = 3'd2,
    MshrWon      = 3'd3,
    MshrFilling  = 3'd4,
    MshrHeld     = 3'd5
  } mshr_phase_e;

  typedef struct packed {
    logic        valid;
    line_addr_t  line;
    msg_e        msg;
    mshr_phase_e phase;
    logic        exclusive;
    logic        escalated;
  } mshr_view_t;

  // L2 to request engine: a miss, primary or secondary
  typedef struct packed {
    msg_e                       msg;
    line_addr_t                 line;
    core_id_t                   id;
    core_op_e                   op;
    amo_op_e                    amo;
    logic                       double_word;
    logic [WordWidth-1:0]       data;
    logic [LineOffsetWidth-1:0] offset;
  } miss_req_t;

  // Request engine to L2: data or permission to install and answer
  typedef struct packed {
    mshr_index_t mshr;
    line_addr_t  line;
    line_state_e state;
    logic        grant;
    logic        error;
    line_data_t  data;
  } fill_t;

  // L2 to request engine: the fill is installed and every waiting access answered
  typedef struct packed {mshr_index_t mshr;} fill_done_t;

  // Snoop unit to L2: change the core-side copy of a line
  typedef enum logic [1:0] {
    SnoopInvalidate = 2'd0,
    SnoopShare      = 2'd1,
    SnoopFetch      = 2'd2,
    SnoopGiveUp     = 2'd3
  } snoop_action_e;

  typedef struct packed {
    snoop_action_e action;
    line_addr_t    line;
    way_t          way;
    logic          need_data;
  } snoop_cmd_t;

  // L2 to snoop unit: line data after any L1 recall
  typedef struct packed {
    line_addr_t line;
    logic       dirty;
    line_data_t data;
  } snoop_data_t;

  // L2 to snoop unit: a line whose fill of M or grant the core has not taken
  // yet, one entry for the data stage, one for the response stage and one
  // for each place of the response queue
  localparam int unsigned CoreRspDepth = 4;
  localparam int unsigned OwedEntries = CoreRspDepth + 2;

  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } owed_entry_t;

  typedef owed_entry_t [OwedEntries-1:0] owed_t;

  // L2 to snoop unit: dual-tag and presence-filter update
  typedef enum logic [1:0] {
    DirFill  = 2'd0,
    DirEvict = 2'd1,
    DirState = 2'd2
  } dir_op_e;

  typedef struct packed {
    dir_op_e     op;
    line_addr_t  line;
    way_t        way;
    line_state_e state;
  } dir_update_t;

  // Snoop unit to request engine: an invalidating probe to a line passed
  typedef struct packed {
    line_addr_t line;
    msg_e       msg;
    stop_id_t   source;
    logic       nacked;
  } probe_seen_t;

  // Snoop unit to L2: a line whose owner decision is between t+2 and the
  // moment its command (or its nack) reaches the L2. Core requests to the
  // line park until the lock drops. One entry per half, a level.
  typedef struct packed {
    logic       valid;
    line_addr_t line;
  } snoop_lock_t;

  // L2 pipeline to the atomics unit: one read-modify-write on a line the
  // node owns, with the line's current data
  localparam int unsigned AmoLatency = 2;

  typedef struct packed {
    core_op_e                   op;
    amo_op_e                    amo;
    logic                       double_word;
    logic [LineOffsetWidth-1:0] offset;
    logic [WordWidth-1:0]       operand;
    line_addr_t                 line;
  } amo_req_t;

  // Atomics unit to L2 pipeline, AmoLatency cycles later. write is low for
  // LR and for a failed SC, so the line is left as it was.
  typedef struct packed {
    logic                 write;
    logic                 sc_fail;
    logic [WordWidth-1:0] old;
    line_data_t           data;
  } amo_rsp_t;

  // Atomics unit to snoop unit and L2: the LR reservation. window is high
  // while probes from other stops to the line are nacked.
  typedef struct packed {
    logic       valid;
    logic       window;
    line_addr_t line;
  } reservation_t;

  // Round-robin pick over the MSHRs: the first candidate at or above the
  // pointer, else the first of all
  function automatic mshr_index_t mshr_rotate_pick(logic [MaxMshrs-1:0] candidates,
                                                   mshr_index_t pointer);
    logic [MaxMshrs-1:0] upper;
    mshr_index_t pick;
    pick = '0;
    for (int i = 0; i < MaxMshrs; i++) begin
      upper[i] = candidates[i] && mshr_index_t'(i) >= pointer;
    end
    for (int i = MaxMshrs - 1; i >= 0; i--) begin
      if (candidates[i]) pick = mshr_index_t'(i);
    end
    for (int i = MaxMshrs - 1; i >= 0; i--) begin
      if (upper[i]) pick = mshr_index_t'(i);
    end
    return pick;
  endfunction

  // Natural alignment of an AMO, LR or SC
  // verilator lint_off UNUSEDSIGNAL
  function automatic logic amo_misaligned(addr_t addr, logic double_word);
    return double_word ? (addr[2:0] != 3'd0) : (addr[1:0] != 2'd0);
  endfunction
  // verilator lint_on UNUSEDSIGNAL

  // Any node unit to the node's ring port: one block to send
  typedef struct packed {slot_hdr_t hdr;} block_send_t;

endpackage
