// Register block testbench: APB4 master, random event streams and a cycle model of the register map

// Bus tasks return data and status that many callers leave to the model to check.
// verilator lint_off UNUSEDSIGNAL
module lnc_regs_tb #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg
);

  import lnc_pkg::*;

  localparam int unsigned NumNodes = Cfg.num_nodes;
  localparam int unsigned NumHomes = Cfg.num_homes;
  localparam int unsigned NumStops = num_stops(Cfg);
  localparam longint unsigned CounterMax = 64'hFFFF_FFFF;
  localparam int unsigned NoOffset = 32'hFFFF_FFFF;

  // Header values, looked up by macro name
  import "DPI-C" function int lnc_header(
    input string key,
    input int index,
    output int value
  );

  function automatic int unsigned hdr(string key, int index = 0);
    // verilator no_inline_task
    int value;
    if (lnc_header(key, index, value) == 0) $fatal(1, "register header has no %s", key);
    return int'(value);
  endfunction

  function automatic int unsigned put(int unsigned value, string field);
    // verilator no_inline_task
    return (value << hdr({field, "_SHIFT"})) & hdr({field, "_MASK"});
  endfunction

  function automatic int unsigned get(int unsigned word, string field);
    // verilator no_inline_task
    return (word & hdr({field, "_MASK"})) >> hdr({field, "_SHIFT"});
  endfunction

  function automatic int unsigned lanes(logic [3:0] strb);
    int unsigned mask;
    mask = 0;
    for (int lane = 0; lane < 4; lane++) begin
      if (strb[lane]) mask |= 32'hFF << (8 * lane);
    end
    return mask;
  endfunction

  function automatic int unsigned merge(int unsigned current, int unsigned data, logic [3:0] strb);
    return (current & ~lanes(strb)) | (data & lanes(strb));
  endfunction

  function automatic bit chance(int unsigned percent);
    return $urandom_range(0, 999) < percent * 10;
  endfunction

  // Clock, reset and the device under test
  logic clk;
  logic rst_n;

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  apb_req_t                                    apb_req;
  apb_rsp_t                                    apb_rsp;
  node_events_t                                node_events   [NumNodes];
  ring_events_t                                ring_events;
  stop_events_t                                stop_events   [NumStops];
  home_events_t                                home_events   [NumHomes];
  bridge_events_t                              bridge_events;
  lnc_power_pkg::power_report_t                power_report  [NumNodes];
  logic                         [NumNodes-1:0] power_down;
  logic                         [NumNodes-1:0] node_reset;
  rt_cfg_t                                     rt_cfg;
  logic                                        irq;

  lnc_regs #(
      .Cfg      (Cfg),
      .apb_req_t(apb_req_t),
      .apb_rsp_t(apb_rsp_t)
  ) i_dut (
      .clk_i            (clk),
      .rst_ni           (rst_n),
      .apb_req_i        (apb_req),
      .apb_rsp_o        (apb_rsp),
      .node_events_i    (node_events),
      .ring_events_i    (ring_events),
      .stop_events_i    (stop_events),
      .home_events_i    (home_events),
      .bridge_events_i  (bridge_events),
      .power_report_i   (power_report),
      .node_power_down_o(power_down),
      .node_reset_o     (node_reset),
      .rt_cfg_o         (rt_cfg),
      .irq_o            (irq)
  );

  // Knobs
  string       test_name = "random";
  int unsigned event_pct = 30;
  int unsigned error_pct = 1;
  int unsigned power_pct = 5;
  int unsigned operations = 2000;
  int unsigned resets = 20;
  int unsigned max_cycles = 400000;
  bit          random_events = 1'b0;

  // Statistics, also used to reject a run that exercised nothing
  int unsigned errors;
  int unsigned reads_checked;
  int unsigned nonzero_counter_reads;
  int unsigned saturated_reads;
  int unsigned slverr_seen;
  int unsigned irq_cycles;
  int unsigned commits;
  int unsigned clears_seen;
  int unsigned set_clear_overlaps;
  int unsigned max_updates;
  int unsigned resets_done;
  int unsigned node_reset_pulses;
  int unsigned reset_accesses;
  int unsigned first_accesses;
  int unsigned held_accesses;
  bit          saturated_seen        [int unsigned];

  function automatic void fail(string message);
    errors++;
    $error("%s", message);
    if (errors >= 20) $fatal(1, "too many errors");
  endfunction

  // Register map, built from the header
  typedef enum int {
    RegId,
    RegVersion,
    RegBuild,
    RegConfig,
    RegFillTimeout,
    RegCounterControl,
    RegHomeInit,
    RegErrorStatus,
    RegErrorIrqEnable,
    RegParityRecord,
    RegErrorAddrLow,
    RegErrorAddrHigh,
    RegPowerRequest,
    RegPowerStatus,
    RegPowerState,
    RegPowerEvent,
    RegPowerIrqEnable,
    RegCounter,
    RegMax
  } reg_kind_e;

  typedef enum int {
    SrcNone,
    SrcParityErrors,
    SrcFillTimeouts,
    SrcBadResponses,
    SrcUnmatchedBlocks,
    SrcProbeSlots,
    SrcProbeBusy,
    SrcNoticeBusy,
    SrcBlockSlots,
    SrcBlockBusy,
    SrcGrantChanges,
    SrcDmaReadLines,
    SrcDmaWriteLines,
    SrcHomeNacks,
    SrcProbesSeen,
    SrcBankReads,
    SrcNacksSent,
    SrcNacksReceived,
    SrcReissues,
    SrcMaxReissues,
    SrcCompletions,
    SrcC2cFills,
    SrcBlockGrantChanges,
    SrcHomeReads,
    SrcHomeWriteBacks,
    SrcHomeNotices,
    SrcHomeDmaWrites,
    SrcStateHits,
    SrcStateMisses,
    SrcNacksStateMiss,
    SrcNacksBusy,
    SrcNacksFull,
    SrcNacksInit,
    SrcStopProbeSlots,
    SrcStopProbeBusy,
    SrcStopNoticeBusy,
    SrcLinkBlockSlots,
    SrcLinkBlockBusy,
    SrcAmos,
    SrcScSuccesses,
    SrcScFailures,
    SrcResvNacks
  } source_e;

  typedef struct packed {
    reg_kind_e kind;
    source_e   source;
    int        unit;
  } reg_desc_t;

  reg_desc_t   reg_map                [int unsigned];
  int unsigned counter_offsets        [       $];
  int unsigned readable_offsets       [       $];

  // Header fields used every cycle
  int unsigned error_parity;
  int unsigned error_fill_timeout;
  int unsigned error_bad_response;
  int unsigned error_unmatched;
  int unsigned error_home_read_shift;
  int unsigned error_home_write_shift;
  int unsigned error_dma_decode;
  int unsigned error_dma_slave;
  int unsigned error_all;
  int unsigned power_drained_shift;
  int unsigned power_flushed_shift;
  int unsigned power_windows_shift;
  int unsigned power_cold_shift;
  int unsigned power_off_shift;
  int unsigned power_on_shift;
  int unsigned power_event_all;
  int unsigned link_position          [NumHomes];
  int unsigned expected_build;
  int unsigned config_reset;

  function automatic void add_reg(int unsigned offset, reg_kind_e kind, source_e source = SrcNone,
                                  int unit = 0);
    if (reg_map.exists(offset)) $fatal(1, "offset %03h appears twice in the header", offset);
    if (offset % 4 != 0 || offset >= hdr("WINDOW_BYTES")) begin
      $fatal(1, "offset %03h is outside the window or unaligned", offset);
    end
    reg_map[offset] = '{kind: kind, source: source, unit: unit};
    readable_offsets.push_back(offset);
    if (kind == RegCounter || kind == RegMax) counter_offsets.push_back(offset);
  endfunction

  function automatic void build_map();
    add_reg(hdr("ID"), RegId);
    add_reg(hdr("VERSION"), RegVersion);
    add_reg(hdr("BUILD"), RegBuild);
    add_reg(hdr("CONFIG"), RegConfig);
    add_reg(hdr("FILL_TIMEOUT"), RegFillTimeout);
    add_reg(hdr("COUNTER_CONTROL"), RegCounterControl);
    add_reg(hdr("HOME_INIT"), RegHomeInit);
    add_reg(hdr("ERROR_STATUS"), RegErrorStatus);
    add_reg(hdr("ERROR_IRQ_ENABLE"), RegErrorIrqEnable);
    add_reg(hdr("PARITY_RECORD"), RegParityRecord);
    for (int home = 0; home < NumHomes; home++) begin
      add_reg(hdr("HOME_ERROR_ADDR_LO", home), RegErrorAddrLow, SrcNone, home);
      add_reg(hdr("HOME_ERROR_ADDR_HI", home), RegErrorAddrHigh, SrcNone, home);
    end
    add_reg(hdr("POWER_REQUEST"), RegPowerRequest);
    add_reg(hdr("POWER_STATUS"), RegPowerStatus);
    add_reg(hdr("POWER_STATE"), RegPowerState);
    add_reg(hdr("POWER_EVENT"), RegPowerEvent);
    add_reg(hdr("POWER_IRQ_ENABLE"), RegPowerIrqEnable);

    add_reg(hdr("PARITY_ERRORS"), RegCounter, SrcParityErrors);
    add_reg(hdr("FILL_TIMEOUTS"), RegCounter, SrcFillTimeouts);
    add_reg(hdr("BAD_RESPONSES"), RegCounter, SrcBadResponses);
    add_reg(hdr("UNMATCHED_BLOCKS"), RegCounter, SrcUnmatchedBlocks);
    add_reg(hdr("PROBE_SLOTS"), RegCounter, SrcProbeSlots);
    add_reg(hdr("PROBE_BUSY"), RegCounter, SrcProbeBusy);
    add_reg(hdr("NOTICE_BUSY"), RegCounter, SrcNoticeBusy);
    add_reg(hdr("BLOCK_SLOTS"), RegCounter, SrcBlockSlots);
    add_reg(hdr("BLOCK_BUSY"), RegCounter, SrcBlockBusy);
    add_reg(hdr("GRANT_CHANGES"), RegCounter, SrcGrantChanges);
    add_reg(hdr("BLOCK_GRANT_CHANGES"), RegCounter, SrcBlockGrantChanges);
    add_reg(hdr("STOP_PROBE_SLOTS"), RegCounter, SrcStopProbeSlots);
    add_reg(hdr("STOP_PROBE_BUSY"), RegCounter, SrcStopProbeBusy);
    add_reg(hdr("STOP_NOTICE_BUSY"), RegCounter, SrcStopNoticeBusy);
    if (Cfg.io_present) begin
      add_reg(hdr("DMA_READ_LINES"), RegCounter, SrcDmaReadLines);
      add_reg(hdr("DMA_WRITE_LINES"), RegCounter, SrcDmaWriteLines);
    end
    for (int home = 0; home < NumHomes; home++) begin
      add_reg(hdr("HOME_NACKS", home), RegCounter, SrcHomeNacks, home);
      add_reg(hdr("HOME_READS", home), RegCounter, SrcHomeReads, home);
      add_reg(hdr("HOME_WRITE_BACKS", home), RegCounter, SrcHomeWriteBacks, home);
      add_reg(hdr("HOME_NOTICES", home), RegCounter, SrcHomeNotices, home);
      add_reg(hdr("HOME_DMA_WRITES", home), RegCounter, SrcHomeDmaWrites, home);
      add_reg(hdr("HOME_STATE_HITS", home), RegCounter, SrcStateHits, home);
      add_reg(hdr("HOME_STATE_MISSES", home), RegCounter, SrcStateMisses, home);
      add_reg(hdr("HOME_NACKS_STATE_MISS", home), RegCounter, SrcNacksStateMiss, home);
      add_reg(hdr("HOME_NACKS_BUSY", home), RegCounter, SrcNacksBusy, home);
      add_reg(hdr("HOME_NACKS_FULL", home), RegCounter, SrcNacksFull, home);
      add_reg(hdr("HOME_NACKS_INIT", home), RegCounter, SrcNacksInit, home);
      add_reg(hdr("HOME_LINK_BLOCK_SLOTS", home), RegCounter, SrcLinkBlockSlots, home);
      add_reg(hdr("HOME_LINK_BLOCK_BUSY", home), RegCounter, SrcLinkBlockBusy, home);
    end
    for (int node = 0; node < NumNodes; node++) begin
      add_reg(hdr("NODE_PROBES_SEEN", node), RegCounter, SrcProbesSeen, node);
      add_reg(hdr("NODE_BANK_READS", node), RegCounter, SrcBankReads, node);
      add_reg(hdr("NODE_NACKS_SENT", node), RegCounter, SrcNacksSent, node);
      add_reg(hdr("NODE_NACKS_RECEIVED", node), RegCounter, SrcNacksReceived, node);
      add_reg(hdr("NODE_REISSUES", node), RegCounter, SrcReissues, node);
      add_reg(hdr("NODE_MAX_REISSUES", node), RegMax, SrcMaxReissues, node);
      add_reg(hdr("NODE_COMPLETIONS", node), RegCounter, SrcCompletions, node);
      add_reg(hdr("NODE_C2C_FILLS", node), RegCounter, SrcC2cFills, node);
      add_reg(hdr("NODE_AMOS", node), RegCounter, SrcAmos, node);
      add_reg(hdr("NODE_SC_SUCCESSES", node), RegCounter, SrcScSuccesses, node);
      add_reg(hdr("NODE_SC_FAILURES", node), RegCounter, SrcScFailures, node);
      add_reg(hdr("NODE_RESV_NACKS", node), RegCounter, SrcResvNacks, node);
    end

    // The link a home's counters watch leaves the home's stop, whose place
    // is given by the ring order of the specification
    for (int home = 0; home < NumHomes; home++) begin
      link_position[home] = NumStops;
      for (int position = 0; position < NumStops; position++) begin
        if (stop_at_position(Cfg, position) == stop_id_t'(HomeStopBase + home)) begin
          link_position[home] = position;
        end
      end
      if (link_position[home] == NumStops) $fatal(1, "home %0d has no stop", home);
    end

    error_parity = hdr("ERROR_PARITY_MASK");
    error_fill_timeout = hdr("ERROR_FILL_TIMEOUT_MASK");
    error_bad_response = hdr("ERROR_BAD_RESPONSE_MASK");
    error_unmatched = hdr("ERROR_UNMATCHED_BLOCK_MASK");
    error_home_read_shift = hdr("ERROR_HOME_READ_SHIFT");
    error_home_write_shift = hdr("ERROR_HOME_WRITE_SHIFT");
    error_dma_decode = hdr("ERROR_DMA_DECODE_MASK");
    error_dma_slave = hdr("ERROR_DMA_SLAVE_MASK");
    error_all = hdr("ERROR_ALL_MASK");
    power_drained_shift = hdr("POWER_STATUS_DRAINED_SHIFT");
    power_flushed_shift = hdr("POWER_STATUS_FLUSHED_SHIFT");
    power_windows_shift = hdr("POWER_STATUS_WINDOWS_CLOSED_SHIFT");
    power_cold_shift = hdr("POWER_STATUS_COLD_DONE_SHIFT");
    power_off_shift = hdr("POWER_EVENT_OFF_SHIFT");
    power_on_shift = hdr("POWER_EVENT_ON_SHIFT");
    power_event_all = (((1 << NumNodes) - 1) << power_off_shift) |
        (((1 << NumNodes) - 1) << power_on_shift);

    expected_build = put(Cfg.num_nodes, "BUILD_NODES") | put(Cfg.num_homes, "BUILD_HOMES") |
        put(Cfg.num_frames, "BUILD_FRAMES") | put(Cfg.io_present ? 1 : 0, "BUILD_IO_PRESENT");
    config_reset = put(Cfg.retry_limit_reset, "CONFIG_RETRY_LIMIT") |
        put(Cfg.resv_window_reset, "CONFIG_RESV_WINDOW") | put(1, "CONFIG_FILTER_ENABLE");

    // The header's reset values describe the default build
    if (Cfg == DefaultCfg) begin
      if (expected_build != hdr("BUILD_RESET"))
        fail("BUILD_RESET disagrees with the default build");
      if (config_reset != hdr("CONFIG_RESET"))
        fail("CONFIG_RESET disagrees with the default build");
      if (Cfg.fill_timeout_reset != hdr("FILL_TIMEOUT_RESET")) begin
        fail("FILL_TIMEOUT_RESET disagrees with the default build");
      end
    end
  endfunction

  function automatic bit read_only(reg_kind_e kind);
    return kind inside {RegId, RegVersion, RegBuild, RegHomeInit, RegParityRecord, RegErrorAddrLow,
                        RegErrorAddrHigh, RegPowerStatus, RegPowerState};
  endfunction

  // Model state
  int unsigned                        m_retry_limit;
  int unsigned                        m_resv_window;
  int unsigned                        m_filter_enable;
  int unsigned                        m_fill_timeout;
  bit                                 m_count_enable;
  int unsigned                        m_home_init;
  int unsigned                        m_status;
  int unsigned                        m_irq_enable;
  int unsigned                        m_parity_frame;
  longint unsigned                    m_error_addr       [NumHomes];
  bit                                 m_error_write      [NumHomes];
  int unsigned                        m_power_down;
  int unsigned                        m_power_status;
  int unsigned                        m_power_state;
  int unsigned                        m_power_event;
  int unsigned                        m_power_irq_enable;
  int unsigned                        m_node_reset;
  longint unsigned                    m_count            [int unsigned];
  bit                                 m_irq;

  // Inputs of the previous cycle, which the block registers before use
  node_events_t                       p_node             [NumNodes];
  ring_events_t                       p_ring;
  stop_events_t                       p_stop             [NumStops];
  lnc_power_pkg::power_report_t       p_report           [NumNodes];
  home_events_t                       p_home             [NumHomes];
  bridge_events_t                     p_bridge;

  // APB model: idle, waiting, responding
  int                                 m_apb_state;
  bit                                 m_apb_write;
  int unsigned                        m_apb_addr;
  int unsigned                        m_apb_wdata;
  logic                         [3:0] m_apb_strb;
  bit                                 m_apb_error;
  int unsigned                        m_apb_rdata;

  function automatic void model_reset();
    m_retry_limit = Cfg.retry_limit_reset;
    m_resv_window = Cfg.resv_window_reset;
    m_filter_enable = 1;
    m_fill_timeout = Cfg.fill_timeout_reset;
    m_count_enable = get(hdr("COUNTER_CONTROL_RESET"), "COUNTER_CONTROL_ENABLE") != 0;
    m_home_init = 0;
    m_status = 0;
    m_irq_enable = 0;
    m_parity_frame = 0;
    for (int home = 0; home < NumHomes; home++) begin
      m_error_addr[home]  = 0;
      m_error_write[home] = 0;
    end
    m_power_down = 0;
    m_power_status = 0;
    m_power_state = 0;
    m_power_event = 0;
    m_power_irq_enable = 0;
    m_node_reset = 0;
    foreach (counter_offsets[index]) m_count[counter_offsets[index]] = 0;
    m_irq = 0;
    for (int node = 0; node < NumNodes; node++) p_node[node] = '0;
    for (int home = 0; home < NumHomes; home++) p_home[home] = '0;
    for (int position = 0; position < NumStops; position++) p_stop[position] = '0;
    for (int node = 0; node < NumNodes; node++) p_report[node] = '0;
    p_ring = '0;
    p_bridge = '0;
    m_apb_state = 0;
  endfunction

  function automatic bit model_read(int unsigned addr, output int unsigned value);
    value = 0;
    if (!reg_map.exists(addr)) return 1'b0;
    case (reg_map[addr].kind)
      RegId: value = hdr("ID_RESET");
      RegVersion: value = hdr("VERSION_RESET");
      RegBuild: value = expected_build;
      RegConfig: begin
        value = put(m_retry_limit, "CONFIG_RETRY_LIMIT") |
            put(m_resv_window, "CONFIG_RESV_WINDOW") | put(m_filter_enable, "CONFIG_FILTER_ENABLE");
      end
      RegFillTimeout: value = put(m_fill_timeout, "FILL_TIMEOUT_CYCLES");
      RegCounterControl: value = put(32'(m_count_enable), "COUNTER_CONTROL_ENABLE");
      RegHomeInit: value = put(m_home_init, "HOME_INIT_DONE");
      RegErrorStatus: value = m_status;
      RegErrorIrqEnable: value = m_irq_enable;
      RegParityRecord: value = put(m_parity_frame, "PARITY_RECORD_FRAME");
      RegErrorAddrLow: value = m_error_addr[reg_map[addr].unit][31:0];
      RegErrorAddrHigh: begin
        value = put(32'(m_error_addr[reg_map[addr].unit] >> 32), "HOME_ERROR_ADDR_HI_ADDR") |
            put(32'(m_error_write[reg_map[addr].unit]), "HOME_ERROR_ADDR_HI_WRITE");
      end
      RegPowerRequest: value = put(m_power_down, "POWER_REQUEST_DOWN");
      RegPowerStatus: value = m_power_status;
      RegPowerState: value = m_power_state;
      RegPowerEvent: value = m_power_event;
      RegPowerIrqEnable: value = m_power_irq_enable;
      RegCounter, RegMax: value = m_count[addr][31:0];
      default: value = 0;
    endcase
    return 1'b1;
  endfunction

  function automatic bit write_error(int unsigned addr);
    return !reg_map.exists(addr) || read_only(reg_map[addr].kind);
  endfunction

  function automatic int unsigned increment(source_e source, int unit);
    int unsigned total;
    total = 0;
    case (source)
      SrcParityErrors: total = 32'(p_ring.parity_error);
      SrcFillTimeouts:
      for (int node = 0; node < NumNodes; node++) total += 32'(p_node[node].fill_timeout);
      SrcBadResponses:
      for (int node = 0; node < NumNodes; node++) total += 32'(p_node[node].bad_response);
      SrcUnmatchedBlocks: begin
        for (int node = 0; node < NumNodes; node++) total += 32'(p_node[node].unmatched_block);
        for (int position = 0; position < NumStops; position++)
        total += 32'(p_stop[position].unmatched_block);
        for (int home = 0; home < NumHomes; home++) total += 32'(p_home[home].unmatched_block);
        if (Cfg.io_present) total += 32'(p_bridge.unmatched_block);
      end
      SrcProbeSlots: total = 32'(p_ring.probe_slot);
      SrcProbeBusy: total = 32'(p_ring.probe_busy);
      SrcNoticeBusy: total = 32'(p_ring.notice_busy);
      SrcBlockSlots: total = 32'(p_ring.block_slot);
      SrcBlockBusy: total = 32'(p_ring.block_busy);
      SrcGrantChanges: total = 32'(p_ring.grant_change);
      SrcDmaReadLines: total = 32'(p_bridge.read_line);
      SrcDmaWriteLines: total = 32'(p_bridge.write_line);
      SrcHomeNacks: total = 32'(p_home[unit].nack_sent);
      SrcProbesSeen: total = 32'(p_node[unit].probe_seen);
      SrcBankReads: total = 32'(p_node[unit].bank_read);
      SrcNacksSent: total = 32'(p_node[unit].nack_sent);
      SrcNacksReceived: total = 32'(p_node[unit].nack_received);
      SrcReissues: total = 32'(p_node[unit].reissue);
      SrcCompletions: total = 32'(p_node[unit].done);
      SrcC2cFills: total = 32'(p_node[unit].c2c_fill);
      SrcBlockGrantChanges: total = 32'(p_ring.block_grant_change);
      SrcHomeReads: total = 32'(p_home[unit].read_line);
      SrcHomeWriteBacks: total = 32'(p_home[unit].write_back);
      SrcHomeNotices: total = 32'(p_home[unit].notice);
      SrcHomeDmaWrites: total = 32'(p_home[unit].dma_write);
      SrcStateHits: total = 32'(p_home[unit].state_hit);
      SrcStateMisses: total = 32'(p_home[unit].state_miss);
      SrcNacksStateMiss: total = 32'(p_home[unit].nack_state_miss);
      SrcNacksBusy: total = 32'(p_home[unit].nack_busy);
      SrcNacksFull: total = 32'(p_home[unit].nack_full);
      SrcNacksInit: total = 32'(p_home[unit].nack_init);
      SrcStopProbeSlots:
      for (int position = 0; position < NumStops; position++)
      total += 32'(p_stop[position].probe_slot);
      SrcStopProbeBusy:
      for (int position = 0; position < NumStops; position++)
      total += 32'(p_stop[position].probe_busy);
      SrcStopNoticeBusy:
      for (int position = 0; position < NumStops; position++)
      total += 32'(p_stop[position].notice_busy);
      SrcLinkBlockSlots: total = 32'(p_stop[link_position[unit]].block_slot);
      SrcLinkBlockBusy: total = 32'(p_stop[link_position[unit]].block_busy);
      SrcAmos: total = 32'(p_node[unit].amo_done);
      SrcScSuccesses: total = 32'(p_node[unit].sc_success);
      SrcScFailures: total = 32'(p_node[unit].sc_failure);
      SrcResvNacks: total = 32'(p_node[unit].resv_nack);
      default: total = 0;
    endcase
    return total;
  endfunction

  function automatic int unsigned error_set();
    int unsigned set;
    set = 0;
    if (p_ring.parity_error) set |= error_parity;
    for (int node = 0; node < NumNodes; node++) begin
      if (p_node[node].fill_timeout) set |= error_fill_timeout;
      if (p_node[node].bad_response) set |= error_bad_response;
      if (p_node[node].unmatched_block) set |= error_unmatched;
    end
    for (int position = 0; position < NumStops; position++) begin
      if (p_stop[position].unmatched_block) set |= error_unmatched;
    end
    for (int home = 0; home < NumHomes; home++) begin
      if (p_home[home].unmatched_block) set |= error_unmatched;
      if (p_home[home].read_error) set |= 1 << (error_home_read_shift + home);
      if (p_home[home].write_error) set |= 1 << (error_home_write_shift + home);
    end
    if (Cfg.io_present) begin
      if (p_bridge.unmatched_block) set |= error_unmatched;
      if (p_bridge.decode_error) set |= error_dma_decode;
      if (p_bridge.slave_error) set |= error_dma_slave;
    end
    return set;
  endfunction

  // One clock edge of the model. A committed write replaces the event of the
  // same edge in the register it targets.
  function automatic void model_step(bit commit);
    int unsigned status_before;
    int unsigned enable_before;
    int unsigned power_event_before;
    int unsigned power_enable_before;
    int unsigned power_event_clear;
    bit          counting;
    int unsigned clear_bits;
    bit          clear_all;
    int unsigned written;
    int unsigned set;
    int unsigned open;
    int unsigned current;
    reg_desc_t   desc;

    status_before = m_status;
    enable_before = m_irq_enable;
    power_event_before = m_power_event;
    power_enable_before = m_power_irq_enable;
    power_event_clear = 0;
    m_node_reset = 0;
    counting = m_count_enable;
    clear_bits = 0;
    clear_all = 0;
    written = NoOffset;

    if (commit) begin
      commits++;
      desc = reg_map[m_apb_addr];
      void'(model_read(m_apb_addr, current));
      current = merge(current, m_apb_wdata, m_apb_strb);
      case (desc.kind)
        RegConfig: begin
          m_retry_limit   = get(current, "CONFIG_RETRY_LIMIT");
          m_resv_window   = get(current, "CONFIG_RESV_WINDOW");
          m_filter_enable = get(current, "CONFIG_FILTER_ENABLE");
        end
        RegFillTimeout: m_fill_timeout = get(current, "FILL_TIMEOUT_CYCLES");
        RegCounterControl: begin
          m_count_enable = get(current, "COUNTER_CONTROL_ENABLE") != 0;
          clear_all = (m_apb_wdata & lanes(m_apb_strb) & hdr("COUNTER_CONTROL_CLEAR_MASK")) != 0;
        end
        RegErrorStatus: clear_bits = m_apb_wdata & lanes(m_apb_strb) & error_all;
        RegErrorIrqEnable: m_irq_enable = current & error_all;
        RegPowerRequest: begin
          m_power_down = get(current, "POWER_REQUEST_DOWN") & ((1 << NumNodes) - 1);
          m_node_reset = get(m_apb_wdata & lanes(m_apb_strb), "POWER_REQUEST_NODE_RESET") &
              ((1 << NumNodes) - 1);
        end
        RegPowerEvent: power_event_clear = m_apb_wdata & lanes(m_apb_strb) & power_event_all;
        RegPowerIrqEnable: m_power_irq_enable = current & power_event_all;
        RegCounter: begin
          m_count[m_apb_addr] = 64'(current);
          if (m_apb_strb != 0) written = m_apb_addr;
        end
        RegMax: begin
          m_count[m_apb_addr] = 64'(current & hdr("NODE_MAX_REISSUES_MASK"));
          if (m_apb_strb != 0) written = m_apb_addr;
        end
        default: fail($sformatf("model committed a write to read-only offset %03h", m_apb_addr));
      endcase
    end

    // Interrupt from the state before the edge
    m_irq = (status_before & enable_before) != 0 || (power_event_before & power_enable_before) != 0;

    // Power events, set by the registered completion pulses
    m_power_event = power_event_before & ~power_event_clear;
    for (int node = 0; node < NumNodes; node++) begin
      if (p_report[node].off_done) m_power_event |= 1 << (power_off_shift + node);
      if (p_report[node].on_done) m_power_event |= 1 << (power_on_shift + node);
    end

    // Status bits and first-error records
    set  = error_set();
    open = ~(status_before & ~clear_bits);
    if ((set & clear_bits & status_before) != 0) set_clear_overlaps++;
    if ((clear_bits & status_before) != 0) clears_seen++;
    if (p_ring.parity_error && (open & error_parity) != 0)
      m_parity_frame = 32'(p_ring.parity_frame);
    for (int home = 0; home < NumHomes; home++) begin
      if ((p_home[home].read_error || p_home[home].write_error) &&
          open[error_home_read_shift+home] && open[error_home_write_shift+home]) begin
        m_error_addr[home]  = 64'(p_home[home].error_addr);
        m_error_write[home] = p_home[home].write_error;
      end
      if (p_home[home].init_done) m_home_init |= 1 << home;
    end
    m_status = (status_before & ~clear_bits) | set;

    // Counters
    foreach (counter_offsets[index]) begin
      int unsigned offset;
      offset = counter_offsets[index];
      desc   = reg_map[offset];
      if (clear_all) begin
        m_count[offset] = 0;
      end else if (offset != written && counting) begin
        if (desc.kind == RegMax) begin
          if (p_node[desc.unit].done && 64'(p_node[desc.unit].done_reissues) > m_count[offset]) begin
            m_count[offset] = 64'(p_node[desc.unit].done_reissues);
            max_updates++;
          end
        end else begin
          m_count[offset] += 64'(increment(desc.source, desc.unit));
          if (m_count[offset] > CounterMax) m_count[offset] = CounterMax;
        end
      end
    end

    // Power status and states follow their inputs one edge later
    m_power_status = 0;
    m_power_state  = 0;
    for (int node = 0; node < NumNodes; node++) begin
      m_power_status |= 32'(power_report[node].drained) << (power_drained_shift + node);
      m_power_status |= 32'(power_report[node].flushed) << (power_flushed_shift + node);
      m_power_status |= 32'(power_report[node].windows_closed) << (power_windows_shift + node);
      m_power_status |= 32'(power_report[node].cold_done) << (power_cold_shift + node);
      m_power_state |= (32'(power_report[node].state) << hdr(
          "POWER_STATE_SHIFT", node
      )) & hdr(
          "POWER_STATE_MASK", node
      );
    end
  endfunction

  // Outputs against the model, every cycle
  function automatic void check_outputs();
    bit exp_ready;
    bit counter_read;
    string what;
    exp_ready = m_apb_state == 2;
    if ($isunknown({apb_rsp, irq, power_down, node_reset, rt_cfg})) begin
      fail("an output of the block is unknown");
      return;
    end
    if (apb_rsp.pready != exp_ready) begin
      fail($sformatf("PREADY is %0b, expected %0b", apb_rsp.pready, exp_ready));
    end
    if (!exp_ready && apb_rsp.pslverr) fail("PSLVERR outside the response cycle");
    if (exp_ready && apb_rsp.pready) begin
      reads_checked++;
      what = m_apb_write ? "write" : "read";
      if (apb_rsp.pslverr != m_apb_error) begin
        fail($sformatf(
             "PSLVERR %0b, expected %0b, %s %03h", apb_rsp.pslverr, m_apb_error, what, m_apb_addr));
      end
      if (apb_rsp.prdata != m_apb_rdata) begin
        fail($sformatf(
             "PRDATA %08h, expected %08h, %s %03h", apb_rsp.prdata, m_apb_rdata, what, m_apb_addr));
      end
      if (apb_rsp.pslverr) slverr_seen++;
      counter_read = !m_apb_write && reg_map.exists(m_apb_addr);
      if (counter_read) counter_read = reg_map[m_apb_addr].kind inside {RegCounter, RegMax};
      if (counter_read) begin
        if (m_apb_rdata != 0) nonzero_counter_reads++;
        if (64'(m_apb_rdata) == CounterMax) begin
          saturated_reads++;
          saturated_seen[m_apb_addr] = 1'b1;
        end
      end
    end
    if (irq != m_irq) fail($sformatf("irq_o is %0b, expected %0b", irq, m_irq));
    if (irq) irq_cycles++;
    if (power_down != NumNodes'(m_power_down)) begin
      fail($sformatf("power-down request %0h, expected %0h", power_down, m_power_down));
    end
    if (node_reset != NumNodes'(m_node_reset)) begin
      fail($sformatf("node reset request %0h, expected %0h", node_reset, m_node_reset));
    end
    if (node_reset != '0) node_reset_pulses++;
    if (rt_cfg.retry_limit != m_retry_limit[RetryCountWidth-1:0] ||
        rt_cfg.fill_timeout != m_fill_timeout[15:0] || rt_cfg.resv_window != m_resv_window[7:0] ||
        rt_cfg.filter_enable != m_filter_enable[0]) begin
      fail($sformatf("rt_cfg_o %p differs from the model", rt_cfg));
    end
  endfunction

  // The model runs at the falling edge, between the driver's updates
  initial
    forever begin
      @(negedge clk);
      if (!rst_n) begin
        model_reset();
        check_outputs();
      end else begin
        check_outputs();
        model_step(m_apb_state == 1 && m_apb_write && !m_apb_error);
        case (m_apb_state)
          0: begin
            if (apb_req.psel) begin
              m_apb_state = 1;
              m_apb_write = apb_req.pwrite;
              m_apb_addr  = 32'(apb_req.paddr);
              m_apb_wdata = apb_req.pwdata;
              m_apb_strb  = apb_req.pstrb;
              m_apb_rdata = 0;
              if (m_apb_write) begin
                m_apb_error = write_error(m_apb_addr);
              end else begin
                m_apb_error = !model_read(m_apb_addr, m_apb_rdata);
              end
            end
          end
          1: m_apb_state = 2;
          default: m_apb_state = 0;
        endcase
        p_node   = node_events;
        p_ring   = ring_events;
        p_stop   = stop_events;
        p_report = power_report;
        p_home   = home_events;
        p_bridge = bridge_events;
      end
    end

  // Event streams, driven just after the rising edge
  function automatic void quiet_events();
    for (int node = 0; node < NumNodes; node++) node_events[node] = '0;
    for (int home = 0; home < NumHomes; home++) begin
      home_events[home] = '0;
      home_events[home].error_addr = {8'($urandom), 32'($urandom)};
    end
    ring_events = '0;
    ring_events.parity_frame = frame_t'($urandom);
    for (int position = 0; position < NumStops; position++) stop_events[position] = '0;
    for (int node = 0; node < NumNodes; node++) begin
      power_report[node].off_done = 1'b0;
      power_report[node].on_done  = 1'b0;
    end
    bridge_events = '0;
  endfunction

  // Power manager report: a state of the specification and its progress bits
  function automatic void random_report(int node);
    power_report[node].state = lnc_power_pkg::power_state_e'($urandom_range(0, 4));
    power_report[node].drained = 1'($urandom);
    power_report[node].flushed = 1'($urandom);
    power_report[node].windows_closed = 1'($urandom);
    power_report[node].cold_done = 1'($urandom);
  endfunction

  function automatic void random_event_cycle();
    for (int node = 0; node < NumNodes; node++) begin
      node_events[node].probe_seen = chance(event_pct);
      node_events[node].bank_read = chance(event_pct);
      node_events[node].nack_sent = chance(event_pct);
      node_events[node].nack_received = chance(event_pct);
      node_events[node].reissue = chance(event_pct);
      node_events[node].done = chance(event_pct);
      node_events[node].done_reissues = RetryCountWidth'($urandom);
      node_events[node].c2c_fill = chance(event_pct);
      node_events[node].fill_timeout = chance(error_pct);
      node_events[node].bad_response = chance(error_pct);
      node_events[node].unmatched_block = chance(error_pct);
      node_events[node].amo_done = chance(event_pct);
      node_events[node].sc_success = chance(event_pct);
      node_events[node].sc_failure = chance(event_pct);
      node_events[node].resv_nack = chance(event_pct);
      power_report[node].off_done = chance(error_pct);
      power_report[node].on_done = chance(error_pct);
    end
    for (int position = 0; position < NumStops; position++) begin
      stop_events[position].probe_slot = chance(event_pct);
      stop_events[position].probe_busy = chance(event_pct);
      stop_events[position].notice_busy = chance(event_pct);
      stop_events[position].block_slot = chance(event_pct);
      stop_events[position].block_busy = chance(event_pct);
      // Only a node's stop goes into bypass, and then its node is silent
      stop_events[position].unmatched_block = 1'b0;
      if (int'(stop_at_position(
              Cfg, position
          )) < NumNodes && !node_events[int'(stop_at_position(
              Cfg, position
          ))].unmatched_block)
        stop_events[position].unmatched_block = chance(error_pct);
    end
    ring_events.probe_slot = chance(event_pct);
    ring_events.probe_busy = chance(event_pct);
    ring_events.notice_busy = chance(event_pct);
    ring_events.block_slot = chance(event_pct);
    ring_events.block_busy = chance(event_pct);
    ring_events.parity_error = chance(error_pct);
    ring_events.parity_frame = frame_t'($urandom);
    ring_events.grant_change = chance(event_pct);
    ring_events.block_grant_change = chance(event_pct);
    for (int home = 0; home < NumHomes; home++) begin
      home_events[home].init_done = chance(error_pct);
      home_events[home].nack_sent = chance(event_pct);
      home_events[home].read_error = chance(error_pct);
      home_events[home].write_error = chance(error_pct);
      home_events[home].error_addr = {8'($urandom), 32'($urandom)};
      home_events[home].unmatched_block = chance(error_pct);
      home_events[home].read_line = chance(event_pct);
      home_events[home].write_back = chance(event_pct);
      home_events[home].notice = chance(event_pct);
      home_events[home].dma_write = chance(event_pct);
      home_events[home].state_hit = chance(event_pct);
      home_events[home].state_miss = chance(event_pct);
      home_events[home].nack_state_miss = chance(event_pct);
      home_events[home].nack_busy = chance(event_pct);
      home_events[home].nack_full = chance(event_pct);
      home_events[home].nack_init = chance(event_pct);
    end
    bridge_events.read_line = chance(event_pct);
    bridge_events.write_line = chance(event_pct);
    bridge_events.decode_error = chance(error_pct);
    bridge_events.slave_error = chance(error_pct);
    bridge_events.unmatched_block = chance(error_pct);
  endfunction

  initial
    forever begin
      @(posedge clk);
      #1;
      if (random_events) begin
        random_event_cycle();
      end else begin
        quiet_events();
      end
      for (int node = 0; node < NumNodes; node++) begin
        if (chance(power_pct)) random_report(node);
      end
    end

  // Watchdog
  initial begin
    void'($value$plusargs("max_cycles=%d", max_cycles));
    repeat (max_cycles) @(posedge clk);
    $fatal(1, "watchdog: no end after %0d cycles", max_cycles);
  end

  // APB4 master. One driver process runs every access, so the access
  // sequence is compiled once. Requests are posted just after a rising edge,
  // and the driver answers just after a rising edge with the bus idle, or
  // already in the next setup phase when the caller posts again at once.
  function automatic void bus_idle();
    apb_req.psel = 1'b0;
    apb_req.penable = 1'b0;
    apb_req.paddr = ApbAddrWidth'($urandom);
    apb_req.pwrite = 1'($urandom);
    apb_req.pwdata = $urandom;
    apb_req.pstrb = 4'($urandom);
    apb_req.pprot = 3'($urandom);
  endfunction

  int unsigned       bus_posted;
  int unsigned       bus_served;
  bit                bus_write;
  int unsigned       bus_addr;
  int unsigned       bus_wdata;
  logic        [3:0] bus_strb;
  int unsigned       bus_rdata;
  bit                bus_error;
  event              bus_done;

  initial
    forever begin
      int unsigned waited;
      bit completed;
      wait (bus_posted != bus_served);

      // Setup phase
      apb_req.psel = 1'b1;
      apb_req.penable = 1'b0;
      apb_req.paddr = ApbAddrWidth'(bus_addr);
      apb_req.pwrite = bus_write;
      apb_req.pwdata = bus_write ? bus_wdata : $urandom;
      apb_req.pstrb = bus_write ? bus_strb : 4'b0;
      apb_req.pprot = 3'($urandom);
      bus_rdata = 0;
      bus_error = 1'b0;
      completed = 1'b0;
      @(posedge clk);
      #1;

      // Access phase until PREADY, abandoned on reset
      apb_req.penable = 1'b1;
      waited = 0;
      while (!completed && rst_n && waited < 16) begin
        @(negedge clk);
        if (rst_n && apb_rsp.pready) begin
          completed = 1'b1;
          bus_rdata = apb_rsp.prdata;
          bus_error = apb_rsp.pslverr;
        end
        waited++;
      end
      if (completed) begin
        @(posedge clk);
        #1;
        bus_idle();
      end else if (rst_n) begin
        fail($sformatf("no PREADY for offset %03h", bus_addr));
      end
      bus_served++;
      ->bus_done;
    end

  task automatic apb_access(input bit write, input int unsigned addr, input int unsigned wdata,
                            input logic [3:0] strb, output int unsigned rdata, output bit error);
    bus_write = write;
    bus_addr  = addr;
    bus_wdata = wdata;
    bus_strb  = strb;
    bus_posted++;
    @(bus_done);
    rdata = bus_rdata;
    error = bus_error;
  endtask

  task automatic apb_read(input int unsigned addr, output int unsigned data, output bit error);
    apb_access(1'b0, addr, 0, 4'b0, data, error);
  endtask

  task automatic apb_write(input int unsigned addr, input int unsigned data, input logic [3:0] strb,
                           output bit error);
    int unsigned unused;
    apb_access(1'b1, addr, data, strb, unused, error);
  endtask

  task automatic idle(int unsigned cycles);
    repeat (cycles) @(posedge clk);
    #1;
  endtask

  task automatic random_gap();
    if (chance(50)) idle($urandom_range(1, 3));
  endtask

  // Directed checks, written against the header alone
  task automatic expect_read(int unsigned addr, int unsigned expected, string what);
    int unsigned data;
    bit error;
    apb_read(addr, data, error);
    if (error) fail($sformatf("%s: read of %03h failed", what, addr));
    else if (data != expected)
      fail($sformatf("%s: read %08h, expected %08h", what, data, expected));
  endtask

  task automatic expect_write(int unsigned addr, int unsigned data, logic [3:0] strb,
                              bit expect_error, string what);
    bit error;
    apb_write(addr, data, strb, error);
    if (error != expect_error) begin
      fail($sformatf("%s: PSLVERR %0b on write to %03h", what, error, addr));
    end
  endtask

  // Events injected by directed checks land just after the random stream's update
  task automatic inject(input int unsigned kind, input int unsigned unit, input int unsigned value);
    @(posedge clk);
    #2;
    case (kind)
      0: begin
        ring_events.parity_error = 1'b1;
        ring_events.parity_frame = frame_t'(value);
      end
      1: node_events[unit].fill_timeout = 1'b1;
      2: node_events[unit].bad_response = 1'b1;
      3: node_events[unit].unmatched_block = 1'b1;
      4: begin
        home_events[unit].read_error = 1'b1;
        home_events[unit].error_addr = {8'(value >> 24), value * 32'd17};
      end
      5: begin
        home_events[unit].write_error = 1'b1;
        home_events[unit].error_addr  = {8'(value >> 24), value * 32'd17};
      end
      6: bridge_events.decode_error = 1'b1;
      7: bridge_events.slave_error = 1'b1;
      8: home_events[unit].init_done = 1'b1;
      9: begin
        node_events[unit].done = 1'b1;
        node_events[unit].done_reissues = RetryCountWidth'(value);
      end
      10: node_events[unit].probe_seen = 1'b1;
      11: power_report[unit].off_done = 1'b1;
      12: power_report[unit].on_done = 1'b1;
      default: fail("unknown injection");
    endcase
    @(posedge clk);
    #1;
  endtask

  task automatic sweep();
    int unsigned data;
    bit error;
    for (int unsigned addr = 0; addr < hdr("WINDOW_BYTES"); addr += 4) begin
      apb_read(addr, data, error);
      if (error == reg_map.exists(addr)) begin
        fail($sformatf("sweep: PSLVERR %0b at %03h", error, addr));
      end
    end
  endtask

  task automatic check_reset_values();
    expect_read(hdr("ID"), hdr("ID_RESET"), "ID");
    expect_read(hdr("VERSION"), hdr("VERSION_RESET"), "VERSION");
    expect_read(hdr("BUILD"), expected_build, "BUILD");
    expect_read(hdr("CONFIG"), config_reset, "CONFIG");
    expect_read(hdr("FILL_TIMEOUT"), Cfg.fill_timeout_reset, "FILL_TIMEOUT");
    expect_read(hdr("COUNTER_CONTROL"), hdr("COUNTER_CONTROL_RESET"), "COUNTER_CONTROL");
    expect_read(hdr("HOME_INIT"), hdr("HOME_INIT_RESET"), "HOME_INIT");
    expect_read(hdr("ERROR_STATUS"), hdr("ERROR_STATUS_RESET"), "ERROR_STATUS");
    expect_read(hdr("ERROR_IRQ_ENABLE"), hdr("ERROR_IRQ_ENABLE_RESET"), "ERROR_IRQ_ENABLE");
    expect_read(hdr("PARITY_RECORD"), hdr("PARITY_RECORD_RESET"), "PARITY_RECORD");
    for (int home = 0; home < NumHomes; home++) begin
      expect_read(hdr("HOME_ERROR_ADDR_LO", home), hdr("HOME_ERROR_ADDR_RESET"),
                  "HOME_ERROR_ADDR_LO");
      expect_read(hdr("HOME_ERROR_ADDR_HI", home), hdr("HOME_ERROR_ADDR_RESET"),
                  "HOME_ERROR_ADDR_HI");
    end
    expect_read(hdr("POWER_REQUEST"), hdr("POWER_REQUEST_RESET"), "POWER_REQUEST");
    expect_read(hdr("POWER_EVENT"), hdr("POWER_EVENT_RESET"), "POWER_EVENT");
    expect_read(hdr("POWER_IRQ_ENABLE"), hdr("POWER_IRQ_ENABLE_RESET"), "POWER_IRQ_ENABLE");
    foreach (counter_offsets[index]) expect_read(counter_offsets[index], 0, "counter reset");
  endtask

  function automatic int unsigned random_offset(bit counters_only);
    if (counters_only) return counter_offsets[$urandom_range(0, counter_offsets.size()-1)];
    return readable_offsets[$urandom_range(0, readable_offsets.size()-1)];
  endfunction

  bit near_max_values = 1'b0;

  function automatic int unsigned random_value();
    int unsigned pick;
    if (near_max_values) return 32'hFFFF_FFFF - $urandom_range(0, 64);
    pick = $urandom_range(0, 4);
    case (pick)
      0: return 0;
      1: return 32'hFFFF_FFFF;
      2: return 32'hFFFF_FFFF - $urandom_range(0, 64);
      default: return $urandom;
    endcase
  endfunction

  // Directed part: reset values, access rules, status, records, interrupt
  task automatic directed_checks();
    int unsigned data;
    int unsigned saved;
    int unsigned home_read;
    int unsigned fields;
    int unsigned enable_and_clear;
    bit error;

    enable_and_clear = hdr("COUNTER_CONTROL_ENABLE_MASK") | hdr("COUNTER_CONTROL_CLEAR_MASK");
    check_reset_values();
    sweep();

    // Unaligned and out-of-map reads and writes
    for (int unsigned offset = 1; offset < 4; offset++) begin
      apb_read(hdr("ID") + offset, data, error);
      if (!error) fail("unaligned read accepted");
      expect_write(hdr("CONFIG") + offset, 32'h0, 4'hF, 1'b1, "unaligned write");
    end
    expect_write(hdr("WINDOW_BYTES") - 4, 32'hFFFF_FFFF, 4'hF, 1'b1, "write at window end");
    expect_write(32'h00C, 32'hFFFF_FFFF, 4'hF, 1'b1, "write to a hole");

    // Read-only registers refuse writes and keep their value
    expect_write(hdr("ID"), 32'h0, 4'hF, 1'b1, "ID");
    expect_write(hdr("VERSION"), 32'h0, 4'hF, 1'b1, "VERSION");
    expect_write(hdr("BUILD"), 32'h0, 4'hF, 1'b1, "BUILD");
    expect_write(hdr("HOME_INIT"), 32'hFFFF_FFFF, 4'hF, 1'b1, "HOME_INIT");
    expect_write(hdr("PARITY_RECORD"), 32'hFFFF_FFFF, 4'hF, 1'b1, "PARITY_RECORD");
    expect_write(hdr("POWER_STATUS"), 32'hFFFF_FFFF, 4'hF, 1'b1, "POWER_STATUS");
    expect_write(hdr("POWER_STATE"), 32'hFFFF_FFFF, 4'hF, 1'b1, "POWER_STATE");
    for (int home = 0; home < NumHomes; home++) begin
      expect_write(hdr("HOME_ERROR_ADDR_LO", home), 32'hFFFF_FFFF, 4'hF, 1'b1,
                   "HOME_ERROR_ADDR_LO");
      expect_write(hdr("HOME_ERROR_ADDR_HI", home), 32'hFFFF_FFFF, 4'hF, 1'b1,
                   "HOME_ERROR_ADDR_HI");
    end
    expect_read(hdr("ID"), hdr("ID_RESET"), "ID after write");

    // Byte strobes on every writable register, checked by the model
    foreach (readable_offsets[index]) begin
      int unsigned offset;
      offset = readable_offsets[index];
      if (read_only(reg_map[offset].kind) || reg_map[offset].kind == RegErrorStatus) continue;
      for (int round = 0; round < 6; round++) begin
        logic [3:0] strb;
        strb = (round == 0) ? 4'hF : (round == 1) ? 4'h0 : 4'($urandom);
        data = $urandom;
        if (offset == hdr("COUNTER_CONTROL")) data &= ~hdr("COUNTER_CONTROL_CLEAR_MASK");
        expect_write(offset, data, strb, 1'b0, "strobed write");
        apb_read(offset, data, error);
      end
    end
    saved = put(32'h15, "CONFIG_RETRY_LIMIT") | put(32'hA5, "CONFIG_RESV_WINDOW");
    expect_write(hdr("CONFIG"), saved, 4'hF, 1'b0, "CONFIG");
    expect_write(hdr("CONFIG"), 32'h1234_5678, 4'b0101, 1'b0, "CONFIG strobes");
    fields = hdr("CONFIG_RETRY_LIMIT_MASK") | hdr("CONFIG_RESV_WINDOW_MASK") |
        hdr("CONFIG_FILTER_ENABLE_MASK");
    expect_read(hdr("CONFIG"), merge(saved, 32'h1234_5678, 4'b0101) & fields, "CONFIG strobes");
    expect_write(hdr("CONFIG"), config_reset, 4'hF, 1'b0, "CONFIG restore");
    expect_write(hdr("COUNTER_CONTROL"), hdr("COUNTER_CONTROL_ENABLE_MASK"), 4'hF, 1'b0, "enable");

    // Each error source sets its bit, raises the interrupt when enabled and
    // leaves on a write of one
    for (int unsigned kind = 0; kind < 8; kind++) begin
      for (int unit = 0; unit < ((kind >= 4 && kind <= 5) ? NumHomes : 1); unit++) begin
        expect_write(hdr("ERROR_IRQ_ENABLE"), (kind % 2 == 0) ? error_all : 0, 4'hF, 1'b0,
                     "enable");
        inject(kind, (kind >= 1 && kind <= 3) ? $urandom_range(0, NumNodes - 1) : unit,
               32'h0100_0000 + kind);
        idle(3);
        apb_read(hdr("ERROR_STATUS"), data, error);
        if ((kind < 6 || Cfg.io_present) && data == 0)
          fail($sformatf("error source %0d set nothing", kind));
        expect_write(hdr("ERROR_STATUS"), 32'h0, 4'hF, 1'b0, "status zero write");
        expect_write(hdr("ERROR_STATUS"), data, 4'hF, 1'b0, "status clear");
        expect_read(hdr("ERROR_STATUS"), 0, "status after clear");
      end
    end

    // Write of ones only through enabled byte lanes
    inject(0, 0, 5);
    inject(6, 0, 0);
    idle(2);
    apb_read(hdr("ERROR_STATUS"), saved, error);
    expect_write(hdr("ERROR_STATUS"), 32'hFFFF_FFFF, 4'b0001, 1'b0, "lane 0 clear");
    apb_read(hdr("ERROR_STATUS"), data, error);
    if (Cfg.io_present && (data & error_dma_decode) == 0)
      fail("lane 1 bit cleared by lane 0 write");
    if ((data & error_parity) != 0) fail("lane 0 bit not cleared");
    expect_write(hdr("ERROR_STATUS"), 32'hFFFF_FFFF, 4'b0010, 1'b0, "lane 1 clear");
    expect_read(hdr("ERROR_STATUS"), 0, "status after lane clears");

    // First-error records
    expect_write(hdr("ERROR_STATUS"), error_all, 4'hF, 1'b0, "clear all");
    inject(0, 0, 5);
    inject(0, 0, 3);
    idle(2);
    expect_read(hdr("PARITY_RECORD"), put(5, "PARITY_RECORD_FRAME"), "first parity frame kept");
    expect_write(hdr("ERROR_STATUS"), error_parity, 4'hF, 1'b0, "parity clear");
    inject(0, 0, 6);
    idle(2);
    expect_read(hdr("PARITY_RECORD"), put(6, "PARITY_RECORD_FRAME"), "parity frame after clear");
    for (int home = 0; home < NumHomes; home++) begin
      inject(4, home, 32'h7700_0000 + home);
      inject(5, home, 32'h3300_0000 + home);
      idle(2);
      home_read = 32'h7700_0000 + home;
      expect_read(hdr("HOME_ERROR_ADDR_LO", home), home_read * 17, "first home error address");
      expect_read(hdr("HOME_ERROR_ADDR_HI", home), put(home_read >> 24, "HOME_ERROR_ADDR_HI_ADDR"),
                  "first home error kind");
      expect_write(hdr("ERROR_STATUS"), 1 << (error_home_read_shift + home), 4'hF, 1'b0,
                   "read clear");
      inject(5, home, 32'h1100_0000);
      idle(2);
      expect_read(hdr("HOME_ERROR_ADDR_LO", home), home_read * 17, "record held by write bit");
      expect_write(hdr("ERROR_STATUS"), error_all, 4'hF, 1'b0, "clear all");
      inject(5, home, 32'h2200_0000);
      idle(2);
      data = put(32'h22, "HOME_ERROR_ADDR_HI_ADDR") | put(1, "HOME_ERROR_ADDR_HI_WRITE");
      expect_read(hdr("HOME_ERROR_ADDR_HI", home), data, "write error record");
    end
    expect_write(hdr("ERROR_STATUS"), error_all, 4'hF, 1'b0, "clear all");

    // A clear and a new error of the same bit meet at one edge
    for (int delay = 0; delay < 5; delay++) begin
      inject(0, 0, 1);
      idle(2);
      fork
        begin
          idle(delay);
          expect_write(hdr("ERROR_STATUS"), error_parity, 4'hF, 1'b0, "racing clear");
        end
        inject(0, 0, 7);
      join
      idle(3);
      apb_read(hdr("ERROR_STATUS"), data, error);
      apb_read(hdr("PARITY_RECORD"), data, error);
      expect_write(hdr("ERROR_STATUS"), error_all, 4'hF, 1'b0, "clear all");
    end

    // Home initialization is sticky
    for (int home = 0; home < NumHomes; home++) begin
      inject(8, home, 0);
      idle(2);
      expect_read(hdr("HOME_INIT"), (1 << (home + 1)) - 1, "home initialization");
    end

    // Largest reissue count and counter enable
    expect_write(hdr("COUNTER_CONTROL"), enable_and_clear, 4'hF, 1'b0, "clear counters");
    foreach (counter_offsets[index]) expect_read(counter_offsets[index], 0, "counter after clear");
    for (int node = 0; node < NumNodes; node++) begin
      inject(9, node, 3);
      inject(9, node, 7);
      inject(9, node, 5);
      idle(2);
      expect_read(hdr("NODE_MAX_REISSUES", node), 7, "largest reissue count");
      expect_read(hdr("NODE_COMPLETIONS", node), 3, "completions");
    end
    expect_write(hdr("COUNTER_CONTROL"), 0, 4'hF, 1'b0, "disable counters");
    inject(10, 0, 0);
    inject(9, 0, 30);
    idle(2);
    expect_read(hdr("NODE_PROBES_SEEN", 0), 0, "disabled counter");
    expect_read(hdr("NODE_MAX_REISSUES", 0), 7, "disabled maximum");
    expect_write(hdr("COUNTER_CONTROL"), hdr("COUNTER_CONTROL_ENABLE_MASK"), 4'hF, 1'b0, "enable");
    inject(10, 0, 0);
    idle(2);
    expect_read(hdr("NODE_PROBES_SEEN", 0), 1, "enabled counter");

    // Saturation from a preloaded value
    expect_write(hdr("NODE_PROBES_SEEN", 0), 32'hFFFF_FFFE, 4'hF, 1'b0, "preload");
    inject(10, 0, 0);
    inject(10, 0, 0);
    inject(10, 0, 0);
    idle(2);
    expect_read(hdr("NODE_PROBES_SEEN", 0), hdr("COUNTER_MAX"), "saturated counter");

    // The clear bit acts only through byte lane 0
    expect_write(hdr("COUNTER_CONTROL"), enable_and_clear, 4'b1110, 1'b0, "clear without lane 0");
    expect_read(hdr("NODE_PROBES_SEEN", 0), hdr("COUNTER_MAX"), "counter after masked clear");

    // Power requests reach the output, which the model checks every cycle
    expect_write(hdr("POWER_REQUEST"), 32'hFFFF_FFFF, 4'hF, 1'b0, "power down all");
    idle(2);
    if (power_down != {NumNodes{1'b1}}) fail("power-down request not driven");
    expect_write(hdr("POWER_REQUEST"), 32'h0, 4'hF, 1'b0, "power up all");
    apb_read(hdr("POWER_STATUS"), data, error);

    // Node reset requests are pulses, only through byte lane 1, and read as zero
    for (int node = 0; node < NumNodes; node++) begin
      int unsigned pulses;
      pulses = node_reset_pulses;
      data   = put(1 << node, "POWER_REQUEST_NODE_RESET") | put(1 << node, "POWER_REQUEST_DOWN");
      expect_write(hdr("POWER_REQUEST"), data, 4'hF, 1'b0, "node reset");
      expect_read(hdr("POWER_REQUEST"), put(1 << node, "POWER_REQUEST_DOWN"), "node reset read");
      if (node_reset_pulses != pulses + 1) fail("node reset request not pulsed once");
      expect_write(hdr("POWER_REQUEST"), data, 4'b1101, 1'b0, "node reset without lane 1");
      if (node_reset_pulses != pulses + 1) fail("node reset request pulsed without its lane");
    end
    expect_write(hdr("POWER_REQUEST"), 32'h0, 4'hF, 1'b0, "power up all");

    // State and progress of every node, from the power manager's report
    for (int round = 0; round < 4; round++) begin
      int unsigned expected_state;
      int unsigned expected_status;
      expected_state  = 0;
      expected_status = 0;
      for (int node = 0; node < NumNodes; node++) begin
        random_report(node);
        expected_state |= 32'(power_report[node].state) << hdr("POWER_STATE_SHIFT", node);
        expected_status |= put(
            32'(power_report[node].drained) << node, "POWER_STATUS_DRAINED"
        ) | put(
            32'(power_report[node].flushed) << node, "POWER_STATUS_FLUSHED"
        ) | put(
            32'(power_report[node].windows_closed) << node, "POWER_STATUS_WINDOWS_CLOSED"
        ) | put(
            32'(power_report[node].cold_done) << node, "POWER_STATUS_COLD_DONE"
        );
      end
      idle(2);
      expect_read(hdr("POWER_STATE"), expected_state, "POWER_STATE");
      expect_read(hdr("POWER_STATUS"), expected_status, "POWER_STATUS");
    end

    // Completion events: sticky, cleared by a write of one, interrupt when enabled
    expect_write(hdr("POWER_IRQ_ENABLE"), power_event_all, 4'hF, 1'b0, "power interrupt enable");
    for (int node = 0; node < NumNodes; node++) begin
      for (int on = 0; on < 2; on++) begin
        int unsigned bit_mask;
        bit_mask = 1 << ((on ? power_on_shift : power_off_shift) + node);
        inject(on ? 12 : 11, node, 0);
        idle(3);
        if (!irq) fail("completion event raised no interrupt");
        expect_read(hdr("POWER_EVENT"), bit_mask, "POWER_EVENT");
        expect_write(hdr("POWER_EVENT"), ~bit_mask, 4'hF, 1'b0, "POWER_EVENT other bits");
        expect_read(hdr("POWER_EVENT"), bit_mask, "POWER_EVENT kept");
        expect_write(hdr("POWER_EVENT"), bit_mask, 4'hF, 1'b0, "POWER_EVENT clear");
        expect_read(hdr("POWER_EVENT"), 0, "POWER_EVENT after clear");
      end
    end
    inject(11, 0, 0);
    expect_write(hdr("POWER_IRQ_ENABLE"), 0, 4'hF, 1'b0, "power interrupt disable");
    idle(3);
    if (irq) fail("interrupt from a disabled completion event");
    expect_write(hdr("POWER_EVENT"), power_event_all, 4'hF, 1'b0, "POWER_EVENT clear all");
  endtask

  // Random traffic
  bit stop_traffic;
  bit traffic_running;
  bit allow_clear = 1'b1;

  task automatic random_op(int unsigned write_pct);
    int unsigned pick;
    int unsigned data;
    bit error;
    pick = $urandom_range(0, 99);
    if (!chance(write_pct)) begin
      if (pick < 60) apb_read(random_offset(1'b1), data, error);
      else if (pick < 90) apb_read(random_offset(1'b0), data, error);
      else apb_read($urandom_range(0, hdr("WINDOW_BYTES") - 1), data, error);
    end else begin
      if (pick < 40) begin
        apb_write(random_offset(1'b1), random_value(), 4'($urandom), error);
      end else if (pick < 60) begin
        apb_write(hdr("ERROR_STATUS"), $urandom, 4'($urandom), error);
      end else if (pick < 65) begin
        apb_write(hdr("ERROR_IRQ_ENABLE"), $urandom, 4'($urandom), error);
      end else if (pick < 70) begin
        data = chance(80) ? hdr("COUNTER_CONTROL_ENABLE_MASK") : 0;
        if (allow_clear && chance(20)) data |= hdr("COUNTER_CONTROL_CLEAR_MASK");
        apb_write(hdr("COUNTER_CONTROL"), data, chance(80) ? 4'hF : 4'($urandom), error);
      end else if (pick < 80) begin
        apb_write(chance(50) ? hdr("CONFIG") : hdr("FILL_TIMEOUT"), $urandom, 4'($urandom), error);
      end else if (pick < 83) begin
        apb_write(hdr("POWER_REQUEST"), $urandom, 4'($urandom), error);
      end else if (pick < 85) begin
        apb_write(chance(50) ? hdr("POWER_EVENT") : hdr("POWER_IRQ_ENABLE"), $urandom, 4'($urandom),
                  error);
      end else if (pick < 93) begin
        apb_write(random_offset(1'b0), random_value(), 4'($urandom), error);
      end else begin
        apb_write($urandom_range(0, hdr("WINDOW_BYTES") - 1), $urandom, 4'($urandom), error);
      end
    end
    if (!stop_traffic) random_gap();
  endtask

  task automatic traffic(int unsigned count, int unsigned write_pct);
    for (int unsigned op = 0; op < count; op++) random_op(write_pct);
  endtask

  // Reset in the middle of traffic, then an access in the first cycle after it
  task automatic reset_in_traffic(int unsigned write_pct);
    int unsigned data;
    bit error;
    bit quiet;
    bit held;
    int unsigned waited;
    int unsigned pick;
    quiet = chance(20);
    stop_traffic = 1'b0;
    traffic_running = 1'b1;
    fork
      begin
        while (!stop_traffic) random_op(write_pct);
        traffic_running = 1'b0;
      end
    join_none
    repeat ($urandom_range(3, 120)) @(posedge clk);
    // Anywhere in the cycle but on the falling edge, where the model runs
    pick = $urandom_range(0, 5);
    case (pick)
      0: #2;
      1: #3;
      2: #4;
      3: #6;
      4: #7;
      default: #8;
    endcase
    rst_n = 1'b0;
    stop_traffic = 1'b1;
    wait (!traffic_running);

    // An access attempted while reset is held must see PREADY low
    held = chance(50);
    @(posedge clk);
    #1;
    apb_req.psel = 1'b1;
    apb_req.penable = 1'b0;
    apb_req.paddr = ApbAddrWidth'(random_offset(1'b0));
    apb_req.pwrite = !quiet && chance(50);
    apb_req.pwdata = random_value();
    apb_req.pstrb = apb_req.pwrite ? 4'($urandom) : 4'b0;
    @(posedge clk);
    #1;
    apb_req.penable = 1'b1;
    pick = $urandom_range(1, 4);
    repeat (pick) begin
      @(negedge clk);
      reset_accesses++;
      if (apb_rsp.pready) fail("PREADY high during reset");
    end

    // A quiet round stops the event streams so that the reset values can be
    // read back directly
    if (quiet) random_events = 1'b0;
    @(posedge clk);
    #1;
    rst_n = 1'b1;
    resets_done++;
    first_accesses++;

    if (held) begin
      // The master keeps its access phase across the end of reset, as one
      // whose own reset is separate would, and the block completes it
      held_accesses++;
      waited = 0;
      do begin
        @(negedge clk);
        waited++;
      end while (!apb_rsp.pready && waited < 8);
      if (!apb_rsp.pready) fail("access held across reset not completed");
      @(posedge clk);
      #1;
      bus_idle();
    end else if (quiet || chance(50)) begin
      apb_read(random_offset(1'b0), data, error);
    end else begin
      apb_write(random_offset(1'b1), random_value(), 4'hF, error);
    end
    if (quiet) begin
      check_reset_values();
      random_events = 1'b1;
    end
  endtask

  initial begin
    int unsigned write_pct;

    void'($value$plusargs("test=%s", test_name));
    void'($value$plusargs("event_pct=%d", event_pct));
    void'($value$plusargs("error_pct=%d", error_pct));
    void'($value$plusargs("operations=%d", operations));
    void'($value$plusargs("resets=%d", resets));

    rst_n = 1'b0;
    build_map();
    model_reset();
    bus_idle();
    quiet_events();
    for (int node = 0; node < NumNodes; node++) power_report[node] = '0;
    power_pct = 0;
    write_pct = 25;

    repeat (3) @(posedge clk);
    #1;
    rst_n = 1'b1;

    case (test_name)
      "basic": begin
        directed_checks();
      end
      "counters": begin
        random_events = 1'b1;
        power_pct = 5;
        traffic(operations, write_pct);
      end
      "saturate": begin
        random_events = 1'b1;
        allow_clear = 1'b0;
        near_max_values = 1'b1;
        event_pct = 90;
        if (!$test$plusargs("error_pct")) error_pct = 20;
        foreach (counter_offsets[index]) begin
          int unsigned preload;
          bit error;
          preload = 32'hFFFF_FFFF - $urandom_range(0, 300);
          apb_write(counter_offsets[index], preload, 4'hF, error);
        end
        traffic(operations, 5);
      end
      "reset": begin
        random_events = 1'b1;
        power_pct = 5;
        for (int unsigned round = 0; round < resets; round++) reset_in_traffic(write_pct);
      end
      "random": begin
        directed_checks();
        random_events = 1'b1;
        power_pct = 5;
        for (int unsigned round = 0; round < resets; round++) begin
          traffic(operations / (resets + 1), write_pct);
          reset_in_traffic(write_pct);
        end
        traffic(operations / (resets + 1), write_pct);
      end
      default: $fatal(1, "unknown test %s", test_name);
    endcase

    // Quiet end: let the streams stop and read everything once more
    random_events = 1'b0;
    idle(3);
    sweep();
    idle(3);

    $display("reads %0d, nonzero counter reads %0d, saturated reads %0d, PSLVERR %0d",
             reads_checked, nonzero_counter_reads, saturated_reads, slverr_seen);
    $display("irq cycles %0d, commits %0d, clears %0d, set-clear overlaps %0d, max updates %0d",
             irq_cycles, commits, clears_seen, set_clear_overlaps, max_updates);
    $display("resets %0d, accesses in reset %0d, first-cycle accesses %0d, held across reset %0d",
             resets_done, reset_accesses, first_accesses, held_accesses);

    // The run must have exercised what its name says
    if (reads_checked < 1000) fail("too few responses checked");
    if (slverr_seen == 0) fail("no PSLVERR seen");
    case (test_name)
      "basic", "random": begin
        if (irq_cycles == 0) fail("interrupt never raised");
        if (set_clear_overlaps == 0) fail("no clear met a new error at one edge");
        if (max_updates == 0) fail("largest reissue count never updated");
        if (saturated_reads == 0) fail("no saturated counter read");
        if (node_reset_pulses == 0) fail("no node reset request seen");
      end
      "counters": if (nonzero_counter_reads < operations / 4) fail("too few nonzero counter reads");
      "saturate": begin
        foreach (counter_offsets[index]) begin
          int unsigned offset;
          offset = counter_offsets[index];
          if (reg_map[offset].kind == RegCounter && !saturated_seen.exists(offset)) begin
            fail($sformatf("counter at %03h never read saturated", offset));
          end
        end
      end
      "reset": begin
        if (first_accesses != resets || reset_accesses == 0 || held_accesses == 0) begin
          fail("reset rounds incomplete");
        end
      end
      default: ;
    endcase

    if (errors == 0) $display("TEST PASSED");
    else $fatal(1, "%0d errors", errors);
    $finish;
  end

endmodule
// verilator lint_on UNUSEDSIGNAL
