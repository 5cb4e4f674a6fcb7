// Register map of the register block
package lnc_regs_pkg;

  localparam int unsigned DataWidth = 32;
  localparam int unsigned StrbWidth = DataWidth / 8;
  localparam int unsigned WordOffsetWidth = 2;
  localparam int unsigned NumWords = 256;
  localparam int unsigned WordIndexWidth = $clog2(NumWords);

  typedef logic [DataWidth-1:0] word_t;
  typedef logic [StrbWidth-1:0] strb_t;
  typedef logic [WordIndexWidth-1:0] word_index_t;

  // Identification
  localparam word_t IdValue = 32'h4C4E_4352;
  localparam word_t VersionValue = 32'h0001_0001;

  // Control and status words (byte offset / 4)
  localparam int unsigned IdWord = 0;
  localparam int unsigned VersionWord = 1;
  localparam int unsigned BuildWord = 2;
  localparam int unsigned ConfigWord = 4;
  localparam int unsigned FillTimeoutWord = 5;
  localparam int unsigned CounterControlWord = 6;
  localparam int unsigned HomeInitWord = 7;
  localparam int unsigned ErrorStatusWord = 8;
  localparam int unsigned ErrorIrqEnableWord = 9;
  localparam int unsigned ParityRecordWord = 10;
  localparam int unsigned HomeErrorAddrWord = 12;
  localparam int unsigned PowerRequestWord = 16;
  localparam int unsigned PowerStatusWord = 17;
  localparam int unsigned PowerStateWord = 18;
  localparam int unsigned PowerEventWord = 19;
  localparam int unsigned PowerIrqEnableWord = 20;

  // BUILD fields
  localparam int unsigned BuildNodesLsb = 0;
  localparam int unsigned BuildHomesLsb = 4;
  localparam int unsigned BuildFramesLsb = 8;
  localparam int unsigned BuildIoPresentBit = 12;

  // CONFIG fields
  localparam int unsigned ConfigRetryLimitLsb = 0;
  localparam int unsigned ConfigResvWindowLsb = 8;
  localparam int unsigned ConfigFilterEnableBit = 16;
  localparam int unsigned FillTimeoutWidth = 16;

  // COUNTER_CONTROL fields
  localparam int unsigned CounterEnableBit = 0;
  localparam int unsigned CounterClearBit = 1;

  // ERROR_STATUS and ERROR_IRQ_ENABLE fields
  localparam int unsigned ErrorParityBit = 0;
  localparam int unsigned ErrorFillTimeoutBit = 1;
  localparam int unsigned ErrorBadResponseBit = 2;
  localparam int unsigned ErrorUnmatchedBlockBit = 3;
  localparam int unsigned ErrorHomeReadLsb = 4;
  localparam int unsigned ErrorHomeWriteLsb = 4 + lnc_pkg::MaxHomes;
  localparam int unsigned ErrorDmaDecodeBit = 4 + 2 * lnc_pkg::MaxHomes;
  localparam int unsigned ErrorDmaSlaveBit = ErrorDmaDecodeBit + 1;
  localparam int unsigned NumErrorBits = ErrorDmaSlaveBit + 1;

  typedef logic [NumErrorBits-1:0] error_bits_t;

  // HOME_ERROR_ADDR_HI fields
  localparam int unsigned ErrorAddrHighWidth = lnc_pkg::AddrWidth - DataWidth;
  localparam int unsigned ErrorAddrWriteBit = 16;

  // POWER_REQUEST fields
  localparam int unsigned PowerDownLsb = 0;
  localparam int unsigned PowerResetLsb = 8;

  // POWER_STATUS fields, one byte lane per status bit
  localparam int unsigned PowerDrainedLsb = 0;
  localparam int unsigned PowerFlushedLsb = 8;
  localparam int unsigned PowerWindowsClosedLsb = 16;
  localparam int unsigned PowerColdDoneLsb = 24;

  // POWER_STATE holds one four-bit field per node
  localparam int unsigned PowerStateStride = 4;

  // POWER_EVENT and POWER_IRQ_ENABLE fields
  localparam int unsigned PowerOffLsb = 0;
  localparam int unsigned PowerOnLsb = 8;

  // Counter slots (word index minus CounterBaseWord)
  localparam int unsigned CounterBaseWord = 32;
  localparam int unsigned NumSlots = NumWords - CounterBaseWord;
  localparam int unsigned SlotIndexWidth = $clog2(NumSlots);
  localparam int unsigned StepWidth = 4;

  typedef logic [SlotIndexWidth-1:0] slot_index_t;
  typedef logic [StepWidth-1:0] step_t;

  localparam int unsigned ParityErrorsSlot = 0;
  localparam int unsigned FillTimeoutsSlot = 1;
  localparam int unsigned BadResponsesSlot = 2;
  localparam int unsigned UnmatchedBlocksSlot = 3;

  localparam int unsigned ProbeSlotsSlot = 16;
  localparam int unsigned ProbeBusySlot = 17;
  localparam int unsigned NoticeBusySlot = 18;
  localparam int unsigned BlockSlotsSlot = 19;
  localparam int unsigned BlockBusySlot = 20;
  localparam int unsigned GrantChangesSlot = 21;
  localparam int unsigned BlockGrantChangesSlot = 22;

  localparam int unsigned DmaReadLinesSlot = 24;
  localparam int unsigned DmaWriteLinesSlot = 25;

  localparam int unsigned HomeNacksSlot = 28;

  localparam int unsigned NodeSlotBase = 32;
  localparam int unsigned NodeSlotStride = 8;

  typedef enum int unsigned {
    NodeProbesSeen    = 0,
    NodeBankReads     = 1,
    NodeNacksSent     = 2,
    NodeNacksReceived = 3,
    NodeReissues      = 4,
    NodeMaxReissues   = 5,
    NodeCompletions   = 6,
    NodeC2cFills      = 7
  } node_counter_e;

  localparam int unsigned HomeSlotBase = 96;
  localparam int unsigned HomeSlotStride = 16;

  typedef enum int unsigned {
    HomeReads          = 0,
    HomeWriteBacks     = 1,
    HomeNotices        = 2,
    HomeDmaWrites      = 3,
    HomeStateHits      = 4,
    HomeStateMisses    = 5,
    HomeNacksStateMiss = 6,
    HomeNacksBusy      = 7,
    HomeNacksFull      = 8,
    HomeNacksInit      = 9
  } home_counter_e;

  localparam int unsigned NumHomeCounters = 10;

  // Occupancy summed over every stop, and on the link leaving each home
  localparam int unsigned StopProbeSlotsSlot = 128;
  localparam int unsigned StopProbeBusySlot = 129;
  localparam int unsigned StopNoticeBusySlot = 130;
  localparam int unsigned HomeLinkSlotBase = 132;

  localparam int unsigned AtomicSlotBase = 160;
  localparam int unsigned AtomicSlotStride = 4;

  typedef enum int unsigned {
    NodeAmos        = 0,
    NodeScSuccesses = 1,
    NodeScFailures  = 2,
    NodeResvNacks   = 3
  } atomic_counter_e;

  typedef enum logic [1:0] {
    SlotAbsent,
    SlotCount,
    SlotMax
  } slot_kind_e;

  function automatic int unsigned node_slot(int unsigned node, node_counter_e counter);
    return NodeSlotBase + NodeSlotStride * node + int'(counter);
  endfunction

  function automatic int unsigned home_slot(int unsigned home, home_counter_e counter);
    return HomeSlotBase + HomeSlotStride * home + int'(counter);
  endfunction

  function automatic int unsigned home_link_slots_slot(int unsigned home);
    return HomeLinkSlotBase + 2 * home;
  endfunction

  function automatic int unsigned home_link_busy_slot(int unsigned home);
    return HomeLinkSlotBase + 2 * home + 1;
  endfunction

  function automatic int unsigned atomic_slot(int unsigned node, atomic_counter_e counter);
    return AtomicSlotBase + AtomicSlotStride * node + int'(counter);
  endfunction

  function automatic int unsigned home_error_addr_low_word(int unsigned home);
    return HomeErrorAddrWord + 2 * home;
  endfunction

  // The functions below read only some fields of the configuration.
  // verilator lint_off UNUSEDSIGNAL

  // Which counter slots exist in a build
  function automatic slot_kind_e slot_kind(lnc_pkg::cfg_t cfg, int unsigned slot);
    if (slot <= UnmatchedBlocksSlot) return SlotCount;
    if (slot >= ProbeSlotsSlot && slot <= BlockGrantChangesSlot) return SlotCount;
    if (slot == DmaReadLinesSlot || slot == DmaWriteLinesSlot) begin
      return cfg.io_present ? SlotCount : SlotAbsent;
    end
    if (slot >= HomeNacksSlot && slot < HomeNacksSlot + cfg.num_homes) return SlotCount;
    if (slot >= NodeSlotBase && slot < NodeSlotBase + NodeSlotStride * cfg.num_nodes) begin
      return ((slot - NodeSlotBase) % NodeSlotStride == int'(NodeMaxReissues)) ? SlotMax : SlotCount;
    end
    if (slot >= HomeSlotBase && slot < HomeSlotBase + HomeSlotStride * cfg.num_homes) begin
      return ((slot - HomeSlotBase) % HomeSlotStride < NumHomeCounters) ? SlotCount : SlotAbsent;
    end
    if (slot >= StopProbeSlotsSlot && slot <= StopNoticeBusySlot) return SlotCount;
    if (slot >= HomeLinkSlotBase && slot < HomeLinkSlotBase + 2 * cfg.num_homes) return SlotCount;
    if (slot >= AtomicSlotBase && slot < AtomicSlotBase + AtomicSlotStride * cfg.num_nodes) begin
      return SlotCount;
    end
    return SlotAbsent;
  endfunction

  // Address decode tables, built at elaboration
  function automatic logic [NumWords-1:0] mapped_words(lnc_pkg::cfg_t cfg);
    logic [NumWords-1:0] mapped;
    mapped = '0;
    mapped[IdWord] = 1'b1;
    mapped[VersionWord] = 1'b1;
    mapped[BuildWord] = 1'b1;
    mapped[ConfigWord] = 1'b1;
    mapped[FillTimeoutWord] = 1'b1;
    mapped[CounterControlWord] = 1'b1;
    mapped[HomeInitWord] = 1'b1;
    mapped[ErrorStatusWord] = 1'b1;
    mapped[ErrorIrqEnableWord] = 1'b1;
    mapped[ParityRecordWord] = 1'b1;
    for (int unsigned home = 0; home < cfg.num_homes; home++) begin
      mapped[home_error_addr_low_word(home)]   = 1'b1;
      mapped[home_error_addr_low_word(home)+1] = 1'b1;
    end
    mapped[PowerRequestWord] = 1'b1;
    mapped[PowerStatusWord] = 1'b1;
    mapped[PowerStateWord] = 1'b1;
    mapped[PowerEventWord] = 1'b1;
    mapped[PowerIrqEnableWord] = 1'b1;
    for (int unsigned slot = 0; slot < NumSlots; slot++) begin
      mapped[CounterBaseWord+slot] = slot_kind(cfg, slot) != SlotAbsent;
    end
    return mapped;
  endfunction

  function automatic logic [NumWords-1:0] read_only_words(lnc_pkg::cfg_t cfg);
    logic [NumWords-1:0] read_only;
    read_only = '0;
    read_only[IdWord] = 1'b1;
    read_only[VersionWord] = 1'b1;
    read_only[BuildWord] = 1'b1;
    read_only[HomeInitWord] = 1'b1;
    read_only[ParityRecordWord] = 1'b1;
    for (int unsigned home = 0; home < cfg.num_homes; home++) begin
      read_only[home_error_addr_low_word(home)]   = 1'b1;
      read_only[home_error_addr_low_word(home)+1] = 1'b1;
    end
    read_only[PowerStatusWord] = 1'b1;
    read_only[PowerStateWord]  = 1'b1;
    return read_only;
  endfunction

  // Ring position of a home's stop, whose outgoing link the home counters watch
  function automatic int unsigned home_position(lnc_pkg::cfg_t cfg, int unsigned home);
    for (int unsigned position = 0; position < lnc_pkg::num_stops(cfg); position++) begin
      if (lnc_pkg::stop_at_position(cfg, position) == lnc_pkg::home_stop_id(home)) begin
        return position;
      end
    end
    return 0;
  endfunction

  function automatic int unsigned node_position(lnc_pkg::cfg_t cfg, int unsigned node);
    for (int unsigned position = 0; position < lnc_pkg::num_stops(cfg); position++) begin
      if (lnc_pkg::stop_at_position(cfg, position) == lnc_pkg::stop_id_t'(node)) begin
        return position;
      end
    end
    return 0;
  endfunction

  // verilator lint_on UNUSEDSIGNAL

  // Byte-lane write merge
  function automatic word_t merge_bytes(word_t current, word_t wdata, strb_t strb);
    word_t merged;
    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      merged[8*lane+:8] = strb[lane] ? wdata[8*lane+:8] : current[8*lane+:8];
    end
    return merged;
  endfunction

  function automatic word_t strb_mask(strb_t strb);
    word_t mask;
    for (int unsigned lane = 0; lane < StrbWidth; lane++) begin
      mask[8*lane+:8] = {8{strb[lane]}};
    end
    return mask;
  endfunction

endpackage
