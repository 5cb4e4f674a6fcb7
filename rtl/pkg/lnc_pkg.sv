// Lancelet-CRI shared definitions
package lnc_pkg;

  // Fixed widths
  localparam int unsigned AddrWidth = 40;
  localparam int unsigned LineBytes = 64;
  localparam int unsigned LineOffsetWidth = 6;
  localparam int unsigned LineAddrWidth = AddrWidth - LineOffsetWidth;
  localparam int unsigned LineWidth = LineBytes * 8;
  localparam int unsigned WordWidth = 64;

  // Stop numbering
  localparam int unsigned MaxNodes = 8;
  localparam int unsigned MaxHomes = 2;
  localparam int unsigned StopIdWidth = 4;
  localparam int unsigned NumStopIds = 1 << StopIdWidth;
  localparam int unsigned HomeStopBase = MaxNodes;
  localparam int unsigned IoStopId = MaxNodes + MaxHomes;
  localparam int unsigned MaxFrames = 8;
  localparam int unsigned FrameWidth = 3;

  // Transaction tags cover 8 MSHRs, 16 home trackers and 16 bridge slots
  localparam int unsigned TagWidth = 4;
  localparam int unsigned RetryCountWidth = 5;

  typedef logic [StopIdWidth-1:0] stop_id_t;
  typedef logic [TagWidth-1:0] tag_t;
  typedef logic [FrameWidth-1:0] frame_t;
  typedef logic [AddrWidth-1:0] addr_t;
  typedef logic [LineAddrWidth-1:0] line_addr_t;
  typedef logic [LineWidth-1:0] line_data_t;
  typedef logic [LineBytes-1:0] line_mask_t;
  typedef logic [NumStopIds-1:0] stop_mask_t;

  // Build configuration
  typedef struct packed {
    int unsigned num_nodes;
    int unsigned num_homes;
    bit          io_present;
    int unsigned num_frames;
    int unsigned mem_bytes_log2;
    int unsigned l2_sets;
    int unsigned l2_ways;
    int unsigned num_mshrs;
    int unsigned wb_entries;
    int unsigned filter_counters;
    int unsigned home_trackers;
    int unsigned state_cache_entries;
    int unsigned mem_outstanding;
    int unsigned bridge_inflight;
    int unsigned retry_limit_reset;
    int unsigned fill_timeout_reset;
    int unsigned resv_window_reset;
    int unsigned reply_entries;
    int unsigned request_timer_width;
    int unsigned home_reply_buffers;
    int unsigned home_block_entries;
    int unsigned home_state_fills;
  } cfg_t;

  localparam cfg_t DefaultCfg = '{
    num_nodes: 8,
    num_homes: 2,
    io_present: 1'b1,
    num_frames: 8,
    mem_bytes_log2: 32,
    l2_sets: 256,
    l2_ways: 8,
    num_mshrs: 8,
    wb_entries: 4,
    filter_counters: 16384,
    home_trackers: 80,
    state_cache_entries: 512,
    mem_outstanding: 16,
    bridge_inflight: 16,
    retry_limit_reset: 6,
    fill_timeout_reset: 4096,
    resv_window_reset: 32,
    reply_entries: 2,
    request_timer_width: 16,
    home_reply_buffers: 8,
    home_block_entries: 4,
    home_state_fills: 4
  };

  // Place-and-route size: L2 reduced to 16 KiB
  localparam cfg_t LayoutCfg = '{
    num_nodes: 8,
    num_homes: 2,
    io_present: 1'b1,
    num_frames: 8,
    mem_bytes_log2: 32,
    l2_sets: 32,
    l2_ways: 8,
    num_mshrs: 8,
    wb_entries: 4,
    filter_counters: 2048,
    home_trackers: 80,
    state_cache_entries: 512,
    mem_outstanding: 16,
    bridge_inflight: 16,
    retry_limit_reset: 6,
    fill_timeout_reset: 4096,
    resv_window_reset: 32,
    reply_entries: 2,
    request_timer_width: 16,
    home_reply_buffers: 8,
    home_block_entries: 4,
    home_state_fills: 4
  };

  // Proof size: three nodes, one home, four frames, small memory
  localparam cfg_t FormalCfg = '{
    num_nodes: 3,
    num_homes: 1,
    io_present: 1'b1,
    num_frames: 4,
    mem_bytes_log2: 16,
    l2_sets: 4,
    l2_ways: 2,
    num_mshrs: 2,
    wb_entries: 2,
    filter_counters: 16,
    home_trackers: 8,
    state_cache_entries: 4,
    mem_outstanding: 4,
    bridge_inflight: 2,
    retry_limit_reset: 2,
    fill_timeout_reset: 512,
    resv_window_reset: 8,
    reply_entries: 2,
    request_timer_width: 16,
    home_reply_buffers: 8,
    home_block_entries: 4,
    home_state_fills: 4
  };

  // Ring geometry
  // Each helper reads only some fields of the configuration.
  // verilator lint_off UNUSEDSIGNAL
  function automatic int unsigned num_stops(cfg_t cfg);
    return cfg.num_nodes + cfg.num_homes + (cfg.io_present ? 1 : 0);
  endfunction

  function automatic int unsigned ring_stages(cfg_t cfg);
    return 3 * cfg.num_frames;
  endfunction

  function automatic int signed ring_padding(cfg_t cfg);
    return int'(3 * cfg.num_frames) - int'(2 * num_stops(cfg));
  endfunction

  function automatic bit cfg_valid(cfg_t cfg);
    return cfg.num_nodes >= 1 && cfg.num_nodes <= MaxNodes &&
           cfg.num_homes >= 1 && cfg.num_homes <= MaxHomes &&
           cfg.num_frames >= 2 && cfg.num_frames <= MaxFrames &&
           ring_padding(cfg) >= 1 &&
           cfg.num_mshrs <= (1 << TagWidth) &&
           cfg.mem_outstanding <= (1 << TagWidth) &&
           cfg.bridge_inflight <= (1 << TagWidth) &&
           cfg.mem_bytes_log2 <= AddrWidth &&
           cfg.reply_entries >= 1 && cfg.reply_entries <= 2 &&
           cfg.request_timer_width <= 16 &&
           cfg.fill_timeout_reset < (1 << cfg.request_timer_width) &&
           3 * cfg.num_frames + 2 < (1 << cfg.request_timer_width) &&
           cfg.home_reply_buffers >= 1 && cfg.home_block_entries >= 1 &&
           cfg.home_state_fills >= 1 &&
           cfg.home_reply_buffers + cfg.home_state_fills + 4 <= (1 << TagWidth);
  endfunction

  function automatic stop_id_t home_stop_id(int unsigned home);
    return stop_id_t'(HomeStopBase + home);
  endfunction

  // Ring order after the master: I/O stop, home 0, first half of the
  // nodes, home 1, second half. Position 0 is the stop next to the master.
  function automatic stop_id_t stop_at_position(cfg_t cfg, int unsigned position);
    int unsigned first_half;
    int unsigned index;
    first_half = (cfg.num_homes > 1) ? (cfg.num_nodes + 1) / 2 : cfg.num_nodes;
    index = position;
    if (cfg.io_present) begin
      if (index == 0) return stop_id_t'(IoStopId);
      index = index - 1;
    end
    if (index == 0) return home_stop_id(0);
    index = index - 1;
    if (index < first_half) return stop_id_t'(index);
    index = index - first_half;
    if (cfg.num_homes > 1) begin
      if (index == 0) return home_stop_id(1);
      index = index - 1;
    end
    return stop_id_t'(first_half + index);
  endfunction

  // Line placement: probe parity and home selection
  function automatic logic line_parity(line_addr_t line);
    return line[0];
  endfunction

  function automatic int unsigned line_home(cfg_t cfg, line_addr_t line);
    return (cfg.num_homes > 1) ? int'(line[1]) : 0;
  endfunction

  // The state region is the top 1/256 of memory and is never cached
  function automatic addr_t state_region_base(cfg_t cfg);
    return addr_t'((64'(1) << cfg.mem_bytes_log2) - (64'(1) << (cfg.mem_bytes_log2 - 8)));
  endfunction

  function automatic logic in_memory(cfg_t cfg, addr_t addr);
    return (64'(addr) >> cfg.mem_bytes_log2) == 0;
  endfunction

  function automatic logic in_state_region(cfg_t cfg, addr_t addr);
    return in_memory(cfg, addr) && addr >= state_region_base(cfg);
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Slot header
  typedef enum logic [1:0] {
    SlotProbeEven = 2'd0,
    SlotProbeOdd  = 2'd1,
    SlotBlock     = 2'd2,
    SlotPad       = 2'd3
  } slot_kind_e;

  typedef enum logic [3:0] {
    MsgReadShared   = 4'd0,
    MsgReadUnique   = 4'd1,
    MsgUpgrade      = 4'd2,
    MsgReadOnce     = 4'd3,
    MsgWriteFull    = 4'd4,
    MsgWritePartial = 4'd5,
    MsgCleanLine    = 4'd6,
    MsgFlushLine    = 4'd7,
    MsgEvictNotice  = 4'd8,
    MsgDataReply    = 4'd9,
    MsgWriteBack    = 4'd10,
    MsgDmaWrite     = 4'd11
  } msg_e;

  typedef struct packed {
    logic ack;
    logic nack;
    logic exclusive;
    logic data_follows;
  } probe_resp_t;

  localparam probe_resp_t RespNone = '{ack: 1'b0, nack: 1'b0, exclusive: 1'b0, data_follows: 1'b0};

  // Fields of probe slots and block slots share one layout; each unit
  // reads only the group that belongs to the slot's kind.
  typedef struct packed {
    slot_kind_e  kind;
    frame_t      frame;
    logic        ring_ready;
    logic        valid;
    msg_e        msg;
    line_addr_t  line;
    stop_id_t    source;
    tag_t        tag;
    // probe slots
    probe_resp_t resp;
    logic        escalated;
    logic        reserved;
    stop_id_t    reserved_for;
    // block slots
    stop_id_t    dest;
    logic        update_home;
    logic        dirty;
    logic        keep_shared;
    logic        exclusive;
    logic        requester_taken;
    logic        home_taken;
    logic        error;
    line_mask_t  byte_mask;
    // every slot
    stop_mask_t  starving;
    stop_mask_t  block_starving;
    logic        parity;
  } slot_hdr_t;

  typedef struct packed {
    slot_hdr_t  hdr;
    line_data_t data;
  } slot_t;

  localparam int unsigned SlotHdrWidth = $bits(slot_hdr_t);

  // Even parity over every header bit but the parity bit itself
  function automatic logic hdr_parity(slot_hdr_t hdr);
    slot_hdr_t masked;
    masked = hdr;
    masked.parity = 1'b0;
    return ^masked;
  endfunction

  function automatic logic hdr_parity_ok(slot_hdr_t hdr);
    return hdr_parity(hdr) == hdr.parity;
  endfunction

  function automatic logic is_probe_kind(slot_kind_e kind);
    return kind == SlotProbeEven || kind == SlotProbeOdd;
  endfunction

  function automatic logic is_invalidating(msg_e msg);
    return msg inside {MsgReadUnique, MsgUpgrade, MsgWriteFull, MsgWritePartial, MsgFlushLine};
  endfunction

  // Agent to stop, acting on the slot shown in the stop's first stage
  typedef struct packed {
    logic        remove;
    logic        insert;
    slot_hdr_t   insert_hdr;
    logic        resp_write;
    probe_resp_t resp;
    logic        starving;
    logic        block_starving;
  } stop_cmd_t;

  localparam stop_cmd_t StopCmdIdle = '0;

  // Stop to agent
  typedef struct packed {
    logic      valid;
    logic      parity_ok;
    slot_hdr_t hdr;
  } stop_view_t;

  // Core port payloads
  typedef enum logic [2:0] {
    CoreReadShared       = 3'd0,
    CoreReadUnique       = 3'd1,
    CoreUpgrade          = 3'd2,
    CoreCleanLine        = 3'd3,
    CoreFlushLine        = 3'd4,
    CoreAmo              = 3'd5,
    CoreLoadReserved     = 3'd6,
    CoreStoreConditional = 3'd7
  } core_op_e;

  // RISC-V AMO funct5 encodings
  typedef enum logic [4:0] {
    AmoAdd  = 5'b00000,
    AmoSwap = 5'b00001,
    AmoXor  = 5'b00100,
    AmoOr   = 5'b01000,
    AmoAnd  = 5'b01100,
    AmoMin  = 5'b10000,
    AmoMax  = 5'b10100,
    AmoMinu = 5'b11000,
    AmoMaxu = 5'b11100
  } amo_op_e;

  typedef enum logic [1:0] {
    LineI = 2'd0,
    LineS = 2'd1,
    LineE = 2'd2,
    LineM = 2'd3
  } line_state_e;

  typedef enum logic [1:0] {
    RspFill  = 2'd0,
    RspGrant = 2'd1,
    RspDone  = 2'd2,
    RspError = 2'd3
  } core_rsp_kind_e;

  typedef enum logic [1:0] {
    RecallInvalidate = 2'd0,
    RecallShare      = 2'd1,
    RecallFetch      = 2'd2
  } recall_kind_e;

  typedef enum logic [1:0] {
    ReleaseAck       = 2'd0,
    ReleaseData      = 2'd1,
    ReleaseWriteBack = 2'd2,
    ReleaseEvict     = 2'd3
  } release_kind_e;

  localparam int unsigned CoreIdWidth = 4;
  typedef logic [CoreIdWidth-1:0] core_id_t;

  typedef struct packed {
    core_op_e           op;
    core_id_t           id;
    addr_t              addr;
    amo_op_e            amo;
    logic               double_word;
    logic               aq;
    logic               rl;
    logic [WordWidth-1:0] data;
  } core_request_t;

  typedef struct packed {
    core_id_t       id;
    core_rsp_kind_e kind;
    line_state_e    state;
    logic           sc_fail;
    line_data_t     data;
  } core_response_t;

  typedef struct packed {
    recall_kind_e kind;
    line_addr_t   line;
  } core_recall_t;

  typedef struct packed {
    release_kind_e kind;
    line_addr_t    line;
    logic          dirty;
    line_data_t    data;
  } core_release_t;

  // Core port, request side (core to node) and response side
  typedef struct packed {
    logic          req_valid;
    core_request_t req;
    logic          rel_valid;
    core_release_t rel;
    logic          rsp_ready;
    logic          rcl_ready;
  } core_req_t;

  typedef struct packed {
    logic           req_ready;
    logic           rel_ready;
    logic           rsp_valid;
    core_response_t rsp;
    logic           rcl_valid;
    core_recall_t   rcl;
  } core_rsp_t;

  // AXI4, 256-bit data
  localparam int unsigned AxiDataWidth = 256;
  localparam int unsigned AxiStrbWidth = AxiDataWidth / 8;
  localparam int unsigned AxiIdWidth = 4;

  typedef logic [AxiIdWidth-1:0] axi_id_t;
  typedef logic [AxiDataWidth-1:0] axi_data_t;
  typedef logic [AxiStrbWidth-1:0] axi_strb_t;

  localparam logic [1:0] AxiBurstFixed = 2'b00;
  localparam logic [1:0] AxiBurstIncr = 2'b01;
  localparam logic [1:0] AxiBurstWrap = 2'b10;
  localparam logic [1:0] AxiRespOkay = 2'b00;
  localparam logic [1:0] AxiRespExokay = 2'b01;
  localparam logic [1:0] AxiRespSlverr = 2'b10;
  localparam logic [1:0] AxiRespDecerr = 2'b11;

  typedef struct packed {
    axi_id_t    id;
    addr_t      addr;
    logic [7:0] len;
    logic [2:0] size;
    logic [1:0] burst;
    logic       lock;
    logic [3:0] cache;
    logic [2:0] prot;
    logic [3:0] qos;
  } axi_ax_t;

  typedef struct packed {
    axi_data_t data;
    axi_strb_t strb;
    logic      last;
  } axi_w_t;

  typedef struct packed {
    axi_id_t    id;
    logic [1:0] resp;
  } axi_b_t;

  typedef struct packed {
    axi_id_t    id;
    axi_data_t  data;
    logic [1:0] resp;
    logic       last;
  } axi_r_t;

  typedef struct packed {
    logic    aw_valid;
    axi_ax_t aw;
    logic    w_valid;
    axi_w_t  w;
    logic    b_ready;
    logic    ar_valid;
    axi_ax_t ar;
    logic    r_ready;
  } axi_req_t;

  typedef struct packed {
    logic   aw_ready;
    logic   w_ready;
    logic   b_valid;
    axi_b_t b;
    logic   ar_ready;
    logic   r_valid;
    axi_r_t r;
  } axi_rsp_t;

  // APB4
  localparam int unsigned ApbAddrWidth = 12;

  typedef struct packed {
    logic [ApbAddrWidth-1:0] paddr;
    logic                    psel;
    logic                    penable;
    logic                    pwrite;
    logic [31:0]             pwdata;
    logic [3:0]              pstrb;
    logic [2:0]              pprot;
  } apb_req_t;

  typedef struct packed {
    logic        pready;
    logic [31:0] prdata;
    logic        pslverr;
  } apb_rsp_t;

  // Home to memory port: one line (two beats) or one state entry (one beat)
  typedef struct packed {
    logic       write;
    logic       state_entry;
    tag_t       tag;
    addr_t      addr;
    line_data_t data;
    line_mask_t mask;
  } mem_cmd_t;

  typedef struct packed {
    logic       write;
    tag_t       tag;
    logic       error;
    line_data_t data;
  } mem_done_t;

  // Run-time settings from the register block
  typedef struct packed {
    logic [RetryCountWidth-1:0] retry_limit;
    logic [15:0]                fill_timeout;
    logic [7:0]                 resv_window;
    logic                       filter_enable;
  } rt_cfg_t;

  // Event pulses for the counters
  typedef struct packed {
    logic                       probe_seen;
    logic                       bank_read;
    logic                       nack_sent;
    logic                       nack_received;
    logic                       reissue;
    logic                       done;
    logic [RetryCountWidth-1:0] done_reissues;
    logic                       c2c_fill;
    logic                       fill_timeout;
    logic                       bad_response;
    logic                       unmatched_block;
    logic                       amo_done;
    logic                       sc_success;
    logic                       sc_failure;
    logic                       resv_nack;
  } node_events_t;

  typedef struct packed {
    logic   probe_slot;
    logic   probe_busy;
    logic   notice_busy;
    logic   block_slot;
    logic   block_busy;
    logic   parity_error;
    frame_t parity_frame;
    logic   grant_change;
    logic   block_grant_change;
  } ring_events_t;

  // Occupancy of the slot leaving a stop, after the agent's command
  typedef struct packed {
    logic probe_slot;
    logic probe_busy;
    logic notice_busy;
    logic block_slot;
    logic block_busy;
    logic unmatched_block;
  } stop_events_t;

  typedef struct packed {
    logic  init_done;
    logic  nack_sent;
    logic  read_error;
    logic  write_error;
    addr_t error_addr;
    logic  unmatched_block;
    logic  read_line;
    logic  write_back;
    logic  notice;
    logic  dma_write;
    logic  state_hit;
    logic  state_miss;
    logic  nack_state_miss;
    logic  nack_busy;
    logic  nack_full;
    logic  nack_init;
  } home_events_t;

  typedef struct packed {
    logic read_line;
    logic write_line;
    logic decode_error;
    logic slave_error;
    logic unmatched_block;
  } bridge_events_t;

  // Power manager to a node and its stop. drain closes the core request
  // channel, flush starts the L2 walk, cold_init clears the tags and filter.
  typedef struct packed {
    logic drain;
    logic flush;
    logic bypass;
    logic clock_enable;
    logic reset_n;
    logic cold_init;
  } node_power_ctrl_t;

  // drained: no core request in the node, every MSHR idle and the send queue
  // empty; flushed: the walk has left no E or M line in the L2 and the send
  // queue is empty
  typedef struct packed {
    logic drained;
    logic flushed;
    logic windows_closed;
    logic cold_done;
  } node_power_status_t;

endpackage
