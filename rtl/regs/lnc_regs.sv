// APB4 register block: configuration, error status and interrupt, power
// requests, status and events, and the event counter bank. Every APB transfer takes one wait
// state. The request is captured at the end of the setup cycle, decoded and
// committed in the first access cycle, and answered from registers in the
// second, so the read mux runs from flops to flops.
module lnc_regs #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type apb_req_t = lnc_pkg::apb_req_t,
    parameter type apb_rsp_t = lnc_pkg::apb_rsp_t
) (
    input logic clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input logic rst_ni,
    // verilator lint_on SYNCASYNCNET
    input apb_req_t apb_req_i,
    output apb_rsp_t apb_rsp_o,
    input lnc_pkg::node_events_t node_events_i[Cfg.num_nodes],
    input lnc_pkg::ring_events_t ring_events_i,
    input lnc_pkg::stop_events_t stop_events_i[lnc_pkg::num_stops(Cfg)],
    input lnc_pkg::home_events_t home_events_i[Cfg.num_homes],
    input lnc_pkg::bridge_events_t bridge_events_i,
    input lnc_power_pkg::power_report_t power_report_i[Cfg.num_nodes],
    output logic [Cfg.num_nodes-1:0] node_power_down_o,
    output logic [Cfg.num_nodes-1:0] node_reset_o,
    output lnc_pkg::rt_cfg_t rt_cfg_o,
    output logic irq_o
);

  import lnc_regs_pkg::*;

  localparam int unsigned NumNodes = Cfg.num_nodes;
  localparam int unsigned NumHomes = Cfg.num_homes;
  localparam int unsigned NumStops = lnc_pkg::num_stops(Cfg);
  localparam int unsigned AddrWidth = lnc_pkg::ApbAddrWidth;
  localparam int unsigned RetryWidth = lnc_pkg::RetryCountWidth;
  localparam int unsigned WindowWidth = 8;
  localparam logic [NumWords-1:0] Mapped = mapped_words(Cfg);
  localparam logic [NumWords-1:0] ReadOnly = read_only_words(Cfg);

  localparam word_t BuildValue = word_t'(
      (Cfg.num_nodes << BuildNodesLsb) | (Cfg.num_homes << BuildHomesLsb) |
      (Cfg.num_frames << BuildFramesLsb) | ((Cfg.io_present ? 1 : 0) << BuildIoPresentBit));

  // Build checks
  if (!lnc_pkg::cfg_valid(Cfg)) begin : gen_bad_cfg
    $error("lnc_regs: invalid configuration");
  end
  if (Cfg.retry_limit_reset >= (1 << RetryWidth) ||
      Cfg.fill_timeout_reset >= (1 << FillTimeoutWidth) ||
      Cfg.resv_window_reset >= (1 << WindowWidth)) begin : gen_bad_reset
    $error("lnc_regs: a configuration reset value does not fit its field");
  end

  // Event and status input registers
  lnc_pkg::node_events_t        node_events_q   [NumNodes];
  lnc_pkg::ring_events_t        ring_events_q;
  lnc_pkg::stop_events_t        stop_events_q   [NumStops];
  lnc_pkg::home_events_t        home_events_q   [NumHomes];
  lnc_pkg::bridge_events_t      bridge_events_q;
  lnc_power_pkg::power_report_t power_report_q  [NumNodes];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      for (int unsigned node = 0; node < NumNodes; node++) begin
        node_events_q[node]  <= '0;
        power_report_q[node] <= '0;
      end
      for (int unsigned position = 0; position < NumStops; position++) begin
        stop_events_q[position] <= '0;
      end
      for (int unsigned home = 0; home < NumHomes; home++) begin
        home_events_q[home] <= '0;
      end
      ring_events_q   <= '0;
      bridge_events_q <= '0;
    end else begin
      node_events_q   <= node_events_i;
      power_report_q  <= power_report_i;
      stop_events_q   <= stop_events_i;
      home_events_q   <= home_events_i;
      ring_events_q   <= ring_events_i;
      bridge_events_q <= Cfg.io_present ? bridge_events_i : '0;
    end
  end

  // APB request capture
  logic                  access_q;
  logic  [AddrWidth-1:0] addr_q;
  logic                  write_q;
  word_t                 wdata_q;
  strb_t                 strb_q;
  logic                  ready_q;
  logic                  slverr_q;
  word_t                 rdata_q;
  logic                  start;

  // The edge that ends the synchronized reset still holds the flops in
  // reset, so a request seen there is taken at the next edge
  assign start = rst_ni && apb_req_i.psel && !access_q && !ready_q;

  // Address decode
  word_index_t word;
  logic        in_window;
  logic        decode_error;
  logic        commit;

  assign word = addr_q[WordOffsetWidth+:WordIndexWidth];
  assign in_window = addr_q[AddrWidth-1:WordOffsetWidth+WordIndexWidth] == '0 &&
      addr_q[WordOffsetWidth-1:0] == '0;
  assign decode_error = !(in_window && Mapped[word]) || (write_q && ReadOnly[word]);
  assign commit = access_q && write_q && !decode_error;

  // Counter targets, decoded from PADDR at capture
  // The counter bank sees only registered flags and the slot number, which
  // keeps the address decode off the paths into its many counters.
  word_index_t start_word;
  logic        start_writable;
  logic        counter_hit_q;
  logic        control_hit_q;
  slot_index_t counter_slot_q;

  assign start_word = apb_req_i.paddr[WordOffsetWidth+:WordIndexWidth];
  assign start_writable =
      apb_req_i.paddr[AddrWidth-1:WordOffsetWidth+WordIndexWidth] == '0 &&
      apb_req_i.paddr[WordOffsetWidth-1:0] == '0 && Mapped[start_word] && !ReadOnly[start_word];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      counter_hit_q  <= 1'b0;
      control_hit_q  <= 1'b0;
      counter_slot_q <= '0;
    end else if (start) begin
      counter_hit_q  <= start_writable && start_word >= word_index_t'(CounterBaseWord);
      control_hit_q  <= start_writable && start_word == word_index_t'(CounterControlWord);
      counter_slot_q <= slot_index_t'(start_word - word_index_t'(CounterBaseWord));
    end
  end

  // Write strobes
  logic config_write;
  logic fill_timeout_write;
  logic counter_control_write;
  logic error_status_write;
  logic irq_enable_write;
  logic power_write;
  logic power_event_write;
  logic power_irq_enable_write;
  logic counter_write;

  assign config_write = commit && word == word_index_t'(ConfigWord);
  assign fill_timeout_write = commit && word == word_index_t'(FillTimeoutWord);
  assign counter_control_write = access_q && write_q && control_hit_q && strb_q[0];
  assign error_status_write = commit && word == word_index_t'(ErrorStatusWord);
  assign irq_enable_write = commit && word == word_index_t'(ErrorIrqEnableWord);
  assign power_write = commit && word == word_index_t'(PowerRequestWord);
  assign power_event_write = commit && word == word_index_t'(PowerEventWord);
  assign power_irq_enable_write = commit && word == word_index_t'(PowerIrqEnableWord);
  assign counter_write = access_q && write_q && counter_hit_q && strb_q != '0;

  // Configuration
  logic  [      RetryWidth-1:0] retry_limit_q;
  logic  [     WindowWidth-1:0] resv_window_q;
  logic                         filter_enable_q;
  logic  [FillTimeoutWidth-1:0] fill_timeout_q;
  word_t                        config_word;
  word_t                        config_written;

  always_comb begin
    config_word = '0;
    config_word[ConfigRetryLimitLsb+:RetryWidth] = retry_limit_q;
    config_word[ConfigResvWindowLsb+:WindowWidth] = resv_window_q;
    config_word[ConfigFilterEnableBit] = filter_enable_q;
  end

  assign config_written = merge_bytes(config_word, wdata_q, strb_q);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      retry_limit_q   <= RetryWidth'(Cfg.retry_limit_reset);
      resv_window_q   <= WindowWidth'(Cfg.resv_window_reset);
      filter_enable_q <= 1'b1;
      fill_timeout_q  <= FillTimeoutWidth'(Cfg.fill_timeout_reset);
    end else begin
      if (config_write) begin
        retry_limit_q   <= RetryWidth'(config_written >> ConfigRetryLimitLsb);
        resv_window_q   <= WindowWidth'(config_written >> ConfigResvWindowLsb);
        filter_enable_q <= config_written[ConfigFilterEnableBit];
      end
      if (fill_timeout_write) begin
        fill_timeout_q <= FillTimeoutWidth'(merge_bytes(word_t'(fill_timeout_q), wdata_q, strb_q));
      end
    end
  end

  always_comb begin
    rt_cfg_o = '0;
    rt_cfg_o.retry_limit = retry_limit_q;
    rt_cfg_o.fill_timeout = fill_timeout_q;
    rt_cfg_o.resv_window = resv_window_q;
    rt_cfg_o.filter_enable = filter_enable_q;
  end

  // Counter control
  logic count_enable_q;
  logic counter_clear;

  assign counter_clear = counter_control_write && wdata_q[CounterClearBit];

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      count_enable_q <= 1'b1;
    end else if (counter_control_write) begin
      count_enable_q <= wdata_q[CounterEnableBit];
    end
  end

  // Home initialization
  logic [NumHomes-1:0] home_init_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      home_init_q <= '0;
    end else begin
      for (int unsigned home = 0; home < NumHomes; home++) begin
        if (home_events_q[home].init_done) begin
          home_init_q[home] <= 1'b1;
        end
      end
    end
  end

  // Error status
  error_bits_t error_set;
  error_bits_t error_clear;
  error_bits_t error_status_q;
  error_bits_t error_open;
  error_bits_t error_irq_enable_q;

  always_comb begin
    error_set = '0;
    error_set[ErrorParityBit] = ring_events_q.parity_error;
    for (int unsigned node = 0; node < NumNodes; node++) begin
      error_set[ErrorFillTimeoutBit] |= node_events_q[node].fill_timeout;
      error_set[ErrorBadResponseBit] |= node_events_q[node].bad_response;
      error_set[ErrorUnmatchedBlockBit] |= node_events_q[node].unmatched_block;
    end
    for (int unsigned home = 0; home < NumHomes; home++) begin
      error_set[ErrorUnmatchedBlockBit] |= home_events_q[home].unmatched_block;
      error_set[ErrorHomeReadLsb+home]  = home_events_q[home].read_error;
      error_set[ErrorHomeWriteLsb+home] = home_events_q[home].write_error;
    end
    error_set[ErrorUnmatchedBlockBit] |= bridge_events_q.unmatched_block;
    for (int unsigned position = 0; position < NumStops; position++) begin
      error_set[ErrorUnmatchedBlockBit] |= stop_events_q[position].unmatched_block;
    end
    error_set[ErrorDmaDecodeBit] = bridge_events_q.decode_error;
    error_set[ErrorDmaSlaveBit]  = bridge_events_q.slave_error;
  end

  assign error_clear = error_status_write ? error_bits_t'(wdata_q & strb_mask(strb_q)) : '0;

  // A bit is open when it will be clear after this cycle's write, so the
  // records always describe the first error since software last cleared it.
  assign error_open  = ~(error_status_q & ~error_clear);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      error_status_q <= '0;
      error_irq_enable_q <= '0;
    end else begin
      error_status_q <= (error_status_q & ~error_clear) | error_set;
      if (irq_enable_write) begin
        error_irq_enable_q <=
            NumErrorBits'(merge_bytes(word_t'(error_irq_enable_q), wdata_q, strb_q));
      end
    end
  end

  // Error records
  logic           [lnc_pkg::FrameWidth-1:0] parity_frame_q;
  lnc_pkg::addr_t                           error_addr_q   [NumHomes];
  logic           [           NumHomes-1:0] error_write_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      parity_frame_q <= '0;
      error_write_q  <= '0;
      for (int unsigned home = 0; home < NumHomes; home++) begin
        error_addr_q[home] <= '0;
      end
    end else begin
      if (error_set[ErrorParityBit] && error_open[ErrorParityBit]) begin
        parity_frame_q <= ring_events_q.parity_frame;
      end
      for (int unsigned home = 0; home < NumHomes; home++) begin
        if ((home_events_q[home].read_error || home_events_q[home].write_error) &&
            error_open[ErrorHomeReadLsb+home] && error_open[ErrorHomeWriteLsb+home]) begin
          error_addr_q[home]  <= home_events_q[home].error_addr;
          error_write_q[home] <= home_events_q[home].write_error;
        end
      end
    end
  end

  // Power requests. A reset request is a pulse, so its field reads as zero.
  logic  [NumNodes-1:0] power_down_q;
  logic  [NumNodes-1:0] node_reset_q;
  word_t                power_request_word;
  logic  [NumNodes-1:0] down_written;

  always_comb begin
    power_request_word = '0;
    power_request_word[PowerDownLsb+:NumNodes] = power_down_q;
  end

  assign down_written = NumNodes'(merge_bytes(power_request_word, wdata_q, strb_q) >> PowerDownLsb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      power_down_q <= '0;
      node_reset_q <= '0;
    end else begin
      if (power_write) begin
        power_down_q <= down_written;
      end
      node_reset_q <= power_write ?
          (wdata_q[PowerResetLsb+:NumNodes] & {NumNodes{strb_q[PowerResetLsb/8]}}) : '0;
    end
  end

  assign node_power_down_o = power_down_q;
  assign node_reset_o = node_reset_q;

  // Power events and their interrupt enables
  logic  [NumNodes-1:0] off_event_set;
  logic  [NumNodes-1:0] on_event_set;
  logic  [NumNodes-1:0] off_event_clear;
  logic  [NumNodes-1:0] on_event_clear;
  logic  [NumNodes-1:0] off_event_q;
  logic  [NumNodes-1:0] on_event_q;
  logic  [NumNodes-1:0] off_irq_enable_q;
  logic  [NumNodes-1:0] on_irq_enable_q;
  word_t                power_event_word;
  word_t                power_irq_enable_word;
  word_t                power_event_clear;
  word_t                power_irq_enable_merged;
  logic  [NumNodes-1:0] off_irq_enable_written;
  logic  [NumNodes-1:0] on_irq_enable_written;

  always_comb begin
    for (int unsigned node = 0; node < NumNodes; node++) begin
      off_event_set[node] = power_report_q[node].off_done;
      on_event_set[node]  = power_report_q[node].on_done;
    end
    power_event_word = '0;
    power_event_word[PowerOffLsb+:NumNodes] = off_event_q;
    power_event_word[PowerOnLsb+:NumNodes] = on_event_q;
    power_irq_enable_word = '0;
    power_irq_enable_word[PowerOffLsb+:NumNodes] = off_irq_enable_q;
    power_irq_enable_word[PowerOnLsb+:NumNodes] = on_irq_enable_q;
  end

  assign power_event_clear = power_event_write ? (wdata_q & strb_mask(strb_q)) : '0;
  assign off_event_clear = power_event_clear[PowerOffLsb+:NumNodes];
  assign on_event_clear = power_event_clear[PowerOnLsb+:NumNodes];
  assign power_irq_enable_merged = merge_bytes(power_irq_enable_word, wdata_q, strb_q);
  assign off_irq_enable_written = NumNodes'(power_irq_enable_merged >> PowerOffLsb);
  assign on_irq_enable_written = NumNodes'(power_irq_enable_merged >> PowerOnLsb);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      off_event_q      <= '0;
      on_event_q       <= '0;
      off_irq_enable_q <= '0;
      on_irq_enable_q  <= '0;
    end else begin
      off_event_q <= (off_event_q & ~off_event_clear) | off_event_set;
      on_event_q  <= (on_event_q & ~on_event_clear) | on_event_set;
      if (power_irq_enable_write) begin
        off_irq_enable_q <= off_irq_enable_written;
        on_irq_enable_q  <= on_irq_enable_written;
      end
    end
  end

  // Interrupt
  logic irq_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      irq_q <= 1'b0;
    end else begin
      irq_q <= |(error_status_q & error_irq_enable_q) || |(off_event_q & off_irq_enable_q) ||
          |(on_event_q & on_irq_enable_q);
    end
  end

  assign irq_o = irq_q;

  // Counter bank
  word_t counter_value[NumSlots];

  lnc_regs_counters #(
      .Cfg(Cfg)
  ) i_counters (
      .clk_i          (clk_i),
      .rst_ni         (rst_ni),
      .node_events_i  (node_events_q),
      .ring_events_i  (ring_events_q),
      .stop_events_i  (stop_events_q),
      .home_events_i  (home_events_q),
      .bridge_events_i(bridge_events_q),
      .enable_i       (count_enable_q),
      .clear_i        (counter_clear),
      .write_i        (counter_write),
      .write_slot_i   (counter_slot_q),
      .write_data_i   (wdata_q),
      .write_strb_i   (strb_q),
      .value_o        (counter_value)
  );

  // Read mux
  word_t read_word[NumWords];

  always_comb begin
    for (int unsigned index = 0; index < NumWords; index++) begin
      read_word[index] = '0;
    end

    read_word[IdWord] = IdValue;
    read_word[VersionWord] = VersionValue;
    read_word[BuildWord] = BuildValue;
    read_word[ConfigWord] = config_word;
    read_word[FillTimeoutWord] = word_t'(fill_timeout_q);
    read_word[CounterControlWord][CounterEnableBit] = count_enable_q;
    read_word[HomeInitWord] = word_t'(home_init_q);
    read_word[ErrorStatusWord] = word_t'(error_status_q);
    read_word[ErrorIrqEnableWord] = word_t'(error_irq_enable_q);
    read_word[ParityRecordWord] = word_t'(parity_frame_q);
    for (int unsigned home = 0; home < NumHomes; home++) begin
      read_word[home_error_addr_low_word(home)] = error_addr_q[home][DataWidth-1:0];
      read_word[home_error_addr_low_word(home)+1][ErrorAddrHighWidth-1:0] =
          error_addr_q[home][lnc_pkg::AddrWidth-1:DataWidth];
      read_word[home_error_addr_low_word(home)+1][ErrorAddrWriteBit] = error_write_q[home];
    end
    read_word[PowerRequestWord] = power_request_word;
    for (int unsigned node = 0; node < NumNodes; node++) begin
      read_word[PowerStatusWord][PowerDrainedLsb+node] = power_report_q[node].drained;
      read_word[PowerStatusWord][PowerFlushedLsb+node] = power_report_q[node].flushed;
      read_word[PowerStatusWord][PowerWindowsClosedLsb+node] = power_report_q[node].windows_closed;
      read_word[PowerStatusWord][PowerColdDoneLsb+node] = power_report_q[node].cold_done;
      read_word[PowerStateWord][PowerStateStride*node+:PowerStateStride] =
          PowerStateStride'(power_report_q[node].state);
    end
    read_word[PowerEventWord] = power_event_word;
    read_word[PowerIrqEnableWord] = power_irq_enable_word;

    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      read_word[CounterBaseWord+slot] = counter_value[slot];
    end
  end

  // APB response
  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      access_q <= 1'b0;
      addr_q   <= '0;
      write_q  <= 1'b0;
      wdata_q  <= '0;
      strb_q   <= '0;
      ready_q  <= 1'b0;
      slverr_q <= 1'b0;
      rdata_q  <= '0;
    end else begin
      access_q <= start;
      if (start) begin
        addr_q  <= apb_req_i.paddr;
        write_q <= apb_req_i.pwrite;
        wdata_q <= apb_req_i.pwdata;
        strb_q  <= apb_req_i.pstrb;
      end
      ready_q  <= access_q;
      slverr_q <= access_q && decode_error;
      if (access_q) begin
        rdata_q <= (write_q || decode_error) ? '0 : read_word[word];
      end
    end
  end

  always_comb begin
    apb_rsp_o = '0;
    apb_rsp_o.pready = ready_q;
    apb_rsp_o.prdata = rdata_q;
    apb_rsp_o.pslverr = slverr_q;
  end

  // Protection bits are accepted and ignored
  logic unused_pprot;
  assign unused_pprot = ^apb_req_i.pprot;

`ifndef SYNTHESIS
  // verilog_format: off
  // Master side of APB4: setup is followed by access, and the access is held
  // until PREADY
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && !apb_req_i.penable |=> apb_req_i.psel && apb_req_i.penable);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_req_i.psel && apb_req_i.penable && !apb_rsp_o.pready |=>
      apb_req_i.psel && apb_req_i.penable && $stable(apb_req_i.paddr) &&
      $stable(apb_req_i.pwrite) &&
      (!apb_req_i.pwrite || ($stable(apb_req_i.pwdata) && $stable(apb_req_i.pstrb))));

  // Slave side: one wait state, PREADY for one cycle, PSLVERR only with PREADY
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |=> !apb_rsp_o.pready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) start |=> ##1 apb_rsp_o.pready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pready |=> !apb_rsp_o.pready);
  assert property (@(posedge clk_i) disable iff (!rst_ni) apb_rsp_o.pslverr |-> apb_rsp_o.pready);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    apb_rsp_o.pready |-> apb_req_i.psel && apb_req_i.penable);

  // Status bits leave only through a write of ones, and initialization is sticky
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($past(error_status_q) & ~$past(error_clear) & ~error_status_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($past(home_init_q) & ~home_init_q) == '0);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    ($past(power_event_word) & ~$past(power_event_clear) & ~power_event_word) == '0);

  // The early counter decode agrees with the full one
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    counter_write == (commit && word >= word_index_t'(CounterBaseWord) && strb_q != '0));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    counter_control_write == (commit && word == word_index_t'(CounterControlWord) && strb_q[0]));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    counter_write |-> counter_slot_q == slot_index_t'(word - word_index_t'(CounterBaseWord)));

  // A reset request is a single-cycle pulse
  assert property (@(posedge clk_i) disable iff (!rst_ni) node_reset_o != '0 |=> node_reset_o == '0);

  // Outputs known out of reset
  assert property (@(posedge clk_i) disable iff (!rst_ni)
    !$isunknown({apb_rsp_o, irq_o, node_power_down_o, node_reset_o, rt_cfg_o}));
  // verilog_format: on
`endif

endmodule
