// Random test of the home state cache against a reference of every line's bits
module tb_lnc_home_state_env #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter int unsigned HomeIndex = 0,
    parameter int unsigned NumFills = 4,
    parameter int unsigned MaxPins = 4,
    parameter int unsigned Holds = 4,
    parameter int unsigned UpdateWindow = 2,
    parameter int unsigned UpdateQueueDepth = 2,
    parameter int unsigned TagBase = 0
);

  import lnc_pkg::*;

  // Geometry, worked out here from the specification rather than taken from the design
  localparam int unsigned HomeBits = (Cfg.num_homes > 1) ? 1 : 0;
  localparam int unsigned NumEntries = 1 << (Cfg.mem_bytes_log2 - 6 - HomeBits - 7);
  localparam int unsigned CacheEntries = Cfg.state_cache_entries;
  localparam int unsigned MissLimit = 40;
  // Reads of an entry before the fill installs it with every line unknown
  // (both bits set), from the Home state cache document
  localparam int unsigned ReadAttempts = 4;

  typedef logic [255:0] row_t;

  // Clock and reset
  logic clk;
  logic rst_n = 1'b0;

  initial begin
    clk = 1'b0;
    forever #5 clk = !clk;
  end

  // Design under test
  logic lookup_valid;
  line_addr_t lookup_line;
  logic result_valid;
  logic result_hit;
  logic result_dirty;
  logic result_cached;
  logic result_pinned;
  logic update_valid;
  line_addr_t update_line;
  logic update_dirty;
  logic update_cached;
  logic lookup_urgent;
  logic [MaxPins-1:0] pin_valid;
  line_addr_t [MaxPins-1:0] pin_line;
  logic [Holds-1:0] hold_valid;
  line_addr_t [Holds-1:0] hold_line;
  logic mem_cmd_valid;
  logic mem_cmd_ready;
  mem_cmd_t mem_cmd;
  logic mem_done_valid;
  mem_done_t mem_done;
  logic init_done;
  logic fill_error;
  logic write_error;
  addr_t error_addr;

  lnc_home_state #(
      .Cfg             (Cfg),
      .mem_cmd_t       (mem_cmd_t),
      .mem_done_t      (mem_done_t),
      .HomeIndex       (HomeIndex),
      .NumFills        (NumFills),
      .MaxPins         (MaxPins),
      .Holds           (Holds),
      .UpdateWindow    (UpdateWindow),
      .UpdateQueueDepth(UpdateQueueDepth),
      .TagBase         (TagBase)
  ) u_dut (
      .clk_i           (clk),
      .rst_ni          (rst_n),
      .lookup_valid_i  (lookup_valid),
      .lookup_line_i   (lookup_line),
      .lookup_urgent_i (lookup_urgent),
      .result_valid_o  (result_valid),
      .result_hit_o    (result_hit),
      .result_dirty_o  (result_dirty),
      .result_cached_o (result_cached),
      .result_pinned_o (result_pinned),
      .update_valid_i  (update_valid),
      .update_line_i   (update_line),
      .update_dirty_i  (update_dirty),
      .update_cached_i (update_cached),
      .pin_valid_i     (pin_valid),
      .pin_line_i      (pin_line),
      .hold_valid_i    (hold_valid),
      .hold_line_i     (hold_line),
      .mem_cmd_valid_o (mem_cmd_valid),
      .mem_cmd_ready_i (mem_cmd_ready),
      .mem_cmd_o       (mem_cmd),
      .mem_done_valid_i(mem_done_valid),
      .mem_done_i      (mem_done),
      .init_done_o     (init_done),
      .fill_error_o    (fill_error),
      .write_error_o   (write_error),
      .error_addr_o    (error_addr)
  );

  // Settings from plusargs
  int unsigned traffic_cycles;
  int unsigned num_resets;
  int unsigned error_permille;
  int unsigned ready_percent;
  int unsigned max_latency;
  int unsigned lookup_percent;
  int unsigned update_percent;
  int unsigned pin_permille;
  int unsigned hold_permille;
  int unsigned urgent_percent;
  bit stuck_set;
  bit stuck_set_done;
  bit last_pinned;
  int unsigned phase_cycles;
  int unsigned sweep_lines;
  int unsigned dead_count;
  bit dead_case_done;
  bit revive;
  bit merge_case;
  bit merge_case_done;

  // Address mapping of the specification
  function automatic line_addr_t line_of(int unsigned entry, int unsigned offset);
    longint unsigned local_line;
    local_line = longint'(entry) * 128 + longint'(offset);
    if (HomeBits == 1) begin
      return line_addr_t'(((local_line >> 1) << 2) | (longint'(HomeIndex) << 1) | (local_line & 1));
    end
    return line_addr_t'(local_line);
  endfunction

  function automatic int unsigned entry_of_line(line_addr_t line);
    longint unsigned local_line;
    if (HomeBits == 1) begin
      local_line = ((longint'(line) >> 2) << 1) | (longint'(line) & 1);
    end else begin
      local_line = longint'(line);
    end
    return int'(local_line >> 7);
  endfunction

  function automatic int unsigned set_of_entry(int unsigned entry);
    return entry % (CacheEntries / 2);
  endfunction

  function automatic longint unsigned region_base();
    return (64'(1) << Cfg.mem_bytes_log2) - (64'(1) << (Cfg.mem_bytes_log2 - 8));
  endfunction

  function automatic longint unsigned entry_address(int unsigned entry);
    if (HomeBits == 1) begin
      return region_base() + ((longint'(entry) >> 2) << 8) + (longint'(HomeIndex) << 7) +
             ((longint'(entry) & 3) << 5);
    end
    return region_base() + (longint'(entry) << 5);
  endfunction

  // Inverse mapping; returns -1 for an address that is not one of this home's entries
  function automatic int address_entry(longint unsigned address);
    longint unsigned offset;
    if (address < region_base() || address >= (64'(1) << Cfg.mem_bytes_log2)) return -1;
    offset = address - region_base();
    if ((offset & 31) != 0) return -1;
    if (HomeBits == 1) begin
      if (((offset >> 7) & 1) != longint'(HomeIndex)) return -1;
      return int'(((offset >> 8) << 2) | ((offset >> 5) & 3));
    end
    return int'(offset >> 5);
  endfunction

  function automatic bit line_usable(line_addr_t line);
    longint unsigned address;
    address = longint'(line) << 6;
    return address < region_base();
  endfunction

  // Reference bits of every line, with lines whose state memory lost, and
  // entries whose fill read failed and must be read again
  bit [1:0] ref_bits[longint unsigned];
  bit unknown_line[longint unsigned];
  bit reread_owed[int unsigned];
  // Failed reads of the fill under way, entries given up after the last
  // attempt, and entries whose every read fails
  int unsigned failed_run[int unsigned];
  bit given_up[int unsigned];
  bit dead[int unsigned];
  int unsigned reads_of[int unsigned];
  longint unsigned urgent_cycle[int unsigned];
  // Lines of given-up entries that an update made known again, entries
  // updated since their fill, and the merge of such an entry when it is
  // evicted with unknown lines: reads seen, reads failed and whether one read
  // came back good. Victims stay in evicting until their write-back completes.
  bit revived[longint unsigned];
  bit modified[int unsigned];
  int unsigned merge_reads_of[int unsigned];
  int unsigned merge_failures[int unsigned];
  bit merge_good[int unsigned];
  bit evicting[int unsigned];
  int unsigned merged_writes[int unsigned];
  int unsigned writes_of[int unsigned];
  int unsigned merge_reads_before_write[int unsigned];
  int unsigned missed_while_busy[int unsigned];
  int unsigned fill_reports_at[longint unsigned];
  int unsigned reports_at_write[int unsigned];
  int done_read_entry;

  function automatic bit [1:0] ref_of(line_addr_t line);
    return ref_bits.exists(longint'(line)) ? ref_bits[longint'(line)] : 2'b00;
  endfunction

  function automatic bit is_unknown(line_addr_t line);
    return unknown_line.exists(longint'(line));
  endfunction

  task automatic mark_entry_unknown(int unsigned entry);
    for (int unsigned offset = 0; offset < 128; offset++) begin
      unknown_line[longint'(line_of(entry, offset))] = 1'b1;
    end
  endtask

  // Memory model of the state region
  row_t memory[int unsigned];

  typedef struct {
    bit write;
    bit merge;
    tag_t tag;
    int unsigned entry;
    row_t data;
    logic [31:0] mask;
    longint unsigned due;
  } pending_t;

  pending_t pending[$];
  bit init_written[int unsigned];
  int unsigned init_writes;

  function automatic row_t memory_read(int unsigned entry);
    if (!memory.exists(entry)) begin
      memory[entry] = {
        $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom, $urandom
      };
    end
    return memory[entry];
  endfunction

  // Bits of a row that a byte mask writes
  function automatic row_t mask_bits(logic [31:0] mask);
    row_t bits;
    for (int b = 0; b < 32; b++) bits[8*b+:8] = {8{mask[b]}};
    return bits;
  endfunction

  // A line of a given-up entry shows both bits set until an update revives it
  function automatic bit shows_unknown(line_addr_t line);
    return given_up.exists(entry_of_line(line)) && !revived.exists(longint'(line));
  endfunction

  // A lookup must miss while its entry has a fill read in flight, and while
  // the entry leaves the cache as a victim, from its first merge read or its
  // write-back until the write completes
  function automatic bit must_miss_now(line_addr_t line);
    int unsigned entry;
    entry = entry_of_line(line);
    if (evicting.exists(entry)) return 1'b1;
    if (done_read_entry == int'(entry)) return 1'b1;
    foreach (pending[i]) begin
      if (!pending[i].write && !pending[i].merge && pending[i].entry == entry) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Lookups in flight, indexed by issue cycle
  typedef struct {
    bit valid;
    line_addr_t line;
    bit [1:0] expected;
    bit unknown;
    bit given_up;
    bit during_init;
    bit first_after_init;
    bit must_miss;
  } issued_t;

  issued_t issued[$];

  // Hits that updates may refer to
  typedef struct {
    int unsigned entry;
    longint unsigned cycle;
  } shown_hit_t;

  shown_hit_t shown_hits[$];

  // Pins
  typedef struct {
    bit valid;
    line_addr_t line;
    longint unsigned since;
    bit seen_present;
  } pin_slot_t;

  pin_slot_t pins [MaxPins];
  pin_slot_t holds[  Holds];

  // Error reports expected in the next cycle
  typedef struct {
    bit valid;
    bit fill;
    longint unsigned address;
  } error_report_t;

  error_report_t expected_report;

  // Liveness in the hot phase
  int unsigned miss_run[longint unsigned];
  bit hot_phase;
  int unsigned hot_base;
  int unsigned hot_count;
  longint unsigned phase_start;

  // Statistics
  longint unsigned cycle;
  longint unsigned lookups;
  longint unsigned hits;
  longint unsigned updates_issued;
  longint unsigned fills;
  longint unsigned writebacks;
  longint unsigned read_errors;
  longint unsigned write_errors;
  longint unsigned rereads;
  longint unsigned pinned_evictions;
  longint unsigned give_ups;
  longint unsigned unknown_hits;
  longint unsigned checked_bits;
  longint unsigned init_lookups;
  longint unsigned merge_reads;
  longint unsigned merge_read_errors;
  longint unsigned merged_good;
  longint unsigned merged_failed;
  longint unsigned revived_updates;
  int unsigned resets_done;
  bit traffic_on;
  bit first_after_reset;
  bit first_after_init;
  bit init_seen;

  int unsigned failures;

  task automatic fail(string message);
    failures++;
    $error("%s", message);
  endtask

  task automatic clear_inputs();
    lookup_valid = 1'b0;
    lookup_line = '0;
    lookup_urgent = 1'b0;
    update_valid = 1'b0;
    update_line = '0;
    update_dirty = 1'b0;
    update_cached = 1'b0;
    pin_valid = '0;
    pin_line = '0;
    hold_valid = '0;
    hold_line = '0;
    mem_cmd_ready = 1'b0;
    mem_done_valid = 1'b0;
    mem_done = '0;
  endtask

  // Everything the design forgets at reset
  task automatic reset_model();
    ref_bits.delete();
    unknown_line.delete();
    reread_owed.delete();
    failed_run.delete();
    given_up.delete();
    reads_of.delete();
    urgent_cycle.delete();
    revived.delete();
    modified.delete();
    merge_reads_of.delete();
    merge_failures.delete();
    merge_good.delete();
    evicting.delete();
    merged_writes.delete();
    writes_of.delete();
    merge_reads_before_write.delete();
    missed_while_busy.delete();
    fill_reports_at.delete();
    reports_at_write.delete();
    done_read_entry = -1;
    memory.delete();
    pending.delete();
    init_written.delete();
    init_writes = 0;
    issued.delete();
    shown_hits.delete();
    miss_run.delete();
    for (int k = 0; k < MaxPins; k++) begin
      pins[k] = '{valid: 1'b0, line: '0, since: 0, seen_present: 1'b0};
    end
    for (int k = 0; k < Holds; k++) begin
      holds[k] = '{valid: 1'b0, line: '0, since: 0, seen_present: 1'b0};
    end
    expected_report = '{valid: 1'b0, fill: 1'b0, address: 0};
    init_seen = 1'b0;
  endtask

  // Choice of lines
  function automatic line_addr_t pick_line();
    int unsigned entry;
    line_addr_t  line;
    do begin
      if (hot_phase) begin
        entry = (hot_base + $urandom_range(0, hot_count - 1)) % NumEntries;
      end else begin
        entry = $urandom_range(0, NumEntries - 1);
      end
      line = line_of(entry, $urandom_range(0, 127));
    end while (!line_usable(
        line
    ));
    return line;
  endfunction

  // Result check, one cycle at a time
  task automatic check_result();
    issued_t lookup;
    if (issued.size() < 2) begin
      if (result_valid !== 1'b0) fail("result without a lookup two cycles earlier");
      return;
    end
    lookup = issued.pop_front();
    if (result_valid !== lookup.valid) begin
      fail($sformatf("result_valid %b for a lookup valid %b", result_valid, lookup.valid));
      return;
    end
    if (!lookup.valid) return;
    lookups++;
    if (result_hit === 1'b1) begin
      hits++;
      if (lookup.during_init)
        fail($sformatf("hit for line %h looked up during initialization", lookup.line));
      if (lookup.first_after_init)
        fail($sformatf("hit for line %h in the first cycle after initialization", lookup.line));
      if (lookup.must_miss) begin
        fail($sformatf("hit for line %h while its entry was being read or written back",
                       lookup.line));
      end
      if (lookup.given_up) begin
        unknown_hits++;
        if ({result_dirty, result_cached} !== 2'b11) begin
          fail($sformatf(
               "line %h of an entry given up shows dirty %b cached %b, not both set",
               lookup.line,
               result_dirty,
               result_cached
               ));
        end
      end else if (!lookup.unknown) begin
        checked_bits++;
        if ({result_dirty, result_cached} !== lookup.expected) begin
          fail($sformatf(
               "line %h: dirty %b cached %b, reference %b %b",
               lookup.line,
               result_dirty,
               result_cached,
               lookup.expected[1],
               lookup.expected[0]
               ));
        end
      end
      if (reread_owed.exists(entry_of_line(lookup.line))) begin
        fail($sformatf(
             "hit for line %h, whose entry's fill read failed and was not read again", lookup.line
             ));
      end
      shown_hits.push_back('{entry: entry_of_line(lookup.line), cycle: cycle});
      for (int k = 0; k < MaxPins; k++) begin
        if (pins[k].valid && entry_of_line(
                pins[k].line
            ) == entry_of_line(
                lookup.line
            ) && pins[k].since + 2 <= cycle) begin
          pins[k].seen_present = 1'b1;
        end
      end
      for (int k = 0; k < Holds; k++) begin
        if (holds[k].valid && entry_of_line(
                holds[k].line
            ) == entry_of_line(
                lookup.line
            ) && holds[k].since + 2 <= cycle) begin
          holds[k].seen_present = 1'b1;
        end
      end
      miss_run[longint'(entry_of_line(lookup.line))] = 0;
    end else if (result_hit === 1'b0) begin
      if (result_dirty !== 1'b0 || result_cached !== 1'b0) fail("bits shown with a miss");
      if (lookup.must_miss) begin
        if (!missed_while_busy.exists(entry_of_line(lookup.line)))
          missed_while_busy[entry_of_line(lookup.line)] = 0;
        missed_while_busy[entry_of_line(lookup.line)]++;
      end
      if (hot_phase && !lookup.during_init && cycle > phase_start + 400 &&
          !dead.exists(entry_of_line(lookup.line))) begin
        longint unsigned key;
        key = longint'(entry_of_line(lookup.line));
        if (!miss_run.exists(key)) miss_run[key] = 0;
        miss_run[key]++;
        if (miss_run[key] > MissLimit) begin
          fail($sformatf(
               "entry %0d missed %0d times in a row with a working set the cache holds",
               key,
               miss_run[key]
               ));
          miss_run[key] = 0;
        end
      end
    end else begin
      fail("result_hit unknown");
    end
  endtask

  // An update, with its effect on the reference
  task automatic drive_update(line_addr_t line, bit [1:0] bits);
    int unsigned entry;
    entry = entry_of_line(line);
    update_valid = 1'b1;
    update_line = line;
    {update_dirty, update_cached} = bits;
    ref_bits[longint'(line)] = bits;
    unknown_line.delete(longint'(line));
    if (given_up.exists(entry)) begin
      revived[longint'(line)] = 1'b1;
      revived_updates++;
    end
    modified[entry] = 1'b1;
    updates_issued++;
  endtask

  task automatic forget_revived(int unsigned entry);
    for (int unsigned offset = 0; offset < 128; offset++) begin
      revived.delete(longint'(line_of(entry, offset)));
    end
    modified.delete(entry);
  endtask

  // Bits of a line as the cache holds them
  function automatic bit [1:0] cached_bits(line_addr_t line);
    return shows_unknown(line) ? 2'b11 : ref_of(line);
  endfunction

  function automatic bit holds_unknown(int unsigned entry);
    for (int unsigned offset = 0; offset < 128; offset++) begin
      if (cached_bits(line_of(entry, offset)) == 2'b11) return 1'b1;
    end
    return 1'b0;
  endfunction

  // Write-back of an evicted entry, which must have been updated since its
  // fill. Known lines carry the cache's bits. Unknown ones carry memory's bits
  // after a good merge read. After ReadAttempts failed ones only the bytes
  // that hold a known line are written, and an unknown line among them is
  // written with both bits set. The reference then follows memory.
  task automatic check_written_row(int unsigned entry, row_t data, logic [31:0] mask);
    row_t expected;
    row_t stored;
    logic [31:0] expected_mask;
    bit any_unknown;
    if (!modified.exists(entry)) begin
      fail($sformatf("write-back of entry %0d, which was not updated since its fill%s", entry,
                     given_up.exists(entry) ? " and was given up" : ""));
      return;
    end
    any_unknown = 1'b0;
    stored = memory_read(entry);
    for (int unsigned offset = 0; offset < 128; offset++) begin
      line_addr_t line;
      line = line_of(entry, offset);
      expected[2*offset+:2] = cached_bits(line);
      if (expected[2*offset+:2] == 2'b11) begin
        any_unknown = 1'b1;
        expected[2*offset+:2] = merge_good.exists(entry) ? stored[2*offset+:2] : 2'b11;
      end
    end
    if (any_unknown) begin
      if (!merge_good.exists(entry) && (!merge_failures.exists(entry) ||
                                        merge_failures[entry] != ReadAttempts)) begin
        fail($sformatf("write-back of entry %0d after %0d failed merge reads and no good one",
                       entry, merge_failures.exists(entry) ? merge_failures[entry] : 0));
      end
    end else if (merge_reads_of.exists(entry)) begin
      fail($sformatf("entry %0d merged with every line known", entry));
    end
    expected_mask = '1;
    if (any_unknown && !merge_good.exists(entry)) begin
      for (int b = 0; b < 32; b++) begin
        expected_mask[b] = 1'b0;
        for (int unsigned offset = 4 * b; offset < 4 * b + 4; offset++) begin
          if (expected[2*offset+:2] != 2'b11) expected_mask[b] = 1'b1;
        end
      end
    end
    if (mask !== expected_mask) begin
      fail($sformatf("write-back of entry %0d with byte enables %h, model %h", entry, mask,
                     expected_mask));
    end
    for (int unsigned offset = 0; offset < 128; offset++) begin
      if (!expected_mask[offset/4]) begin
        expected[2*offset+:2] = stored[2*offset+:2];
      end else if (data[2*offset+:2] !== expected[2*offset+:2]) begin
        fail($sformatf("write-back of entry %0d: line %h written %b, model %b", entry,
                       line_of(entry, offset), data[2*offset+:2], expected[2*offset+:2]));
      end
    end
    merge_reads_before_write[entry] = merge_reads_of.exists(entry) ? merge_reads_of[entry] : 0;
    if (merge_good.exists(entry)) merged_good++;
    else if (any_unknown) merged_failed++;
    if (any_unknown) begin
      if (!merged_writes.exists(entry)) merged_writes[entry] = 0;
      merged_writes[entry]++;
    end else begin
      if (!writes_of.exists(entry)) writes_of[entry] = 0;
      writes_of[entry]++;
    end
    for (int unsigned offset = 0; offset < 128; offset++) begin
      line_addr_t line;
      line = line_of(entry, offset);
      ref_bits[longint'(line)] = expected[2*offset+:2];
      unknown_line.delete(longint'(line));
    end
    forget_revived(entry);
    modified.delete(entry);
    given_up.delete(entry);
    merge_reads_of.delete(entry);
    merge_failures.delete(entry);
    merge_good.delete(entry);
  endtask

  // Memory side: take a command, then maybe complete one
  task automatic memory_cycle();
    mem_cmd_ready = ($urandom_range(0, 99) < ready_percent);
    if (mem_cmd_valid === 1'b1 && mem_cmd_ready) begin
      int entry;
      bit merge_read;
      entry = address_entry(longint'(mem_cmd.addr));
      merge_read = 1'b0;
      if (mem_cmd.state_entry !== 1'b1) fail("command without state_entry");
      if (entry < 0) begin
        fail($sformatf(
             "command address %h is not one of home %0d's entries", mem_cmd.addr, HomeIndex));
      end else begin
        foreach (pending[i]) begin
          if (pending[i].tag == mem_cmd.tag && pending[i].write == mem_cmd.write) begin
            fail($sformatf("tag %0d reused while outstanding", mem_cmd.tag));
          end
          if (pending[i].entry == entry) begin
            fail($sformatf(
                 "command for entry %0d overlaps an outstanding one (write %b then %b)",
                 entry,
                 pending[i].write,
                 mem_cmd.write
                 ));
          end
        end
        if (!init_done) begin
          if (!mem_cmd.write) fail($sformatf("read of entry %0d during initialization", entry));
          if (mem_cmd.data[255:0] !== '0)
            fail($sformatf("initialization write of entry %0d is not zero", entry));
          if (mem_cmd.mask[31:0] !== '1)
            fail($sformatf("initialization write of entry %0d without byte enables", entry));
          if (init_written.exists(entry)) fail($sformatf("entry %0d zeroed twice", entry));
          init_written[entry] = 1'b1;
          init_writes++;
        end else if (mem_cmd.write) begin
          writebacks++;
          evicting[entry] = 1'b1;
          reports_at_write[entry] = fill_reports_at.exists(entry_address(entry)) ?
              fill_reports_at[entry_address(entry)] : 0;
          check_written_row(entry, mem_cmd.data[255:0], mem_cmd.mask[31:0]);
        end else if (modified.exists(entry)) begin
          merge_reads++;
          merge_read = 1'b1;
          evicting[entry] = 1'b1;
          if (!holds_unknown(entry))
            fail($sformatf("merge read of entry %0d, which holds no unknown line", entry));
          if (merge_good.exists(entry))
            fail($sformatf("read of entry %0d after its merge read came back good", entry));
          if (!merge_reads_of.exists(entry)) merge_reads_of[entry] = 0;
          merge_reads_of[entry]++;
          if (merge_reads_of[entry] > ReadAttempts) begin
            fail($sformatf("victim entry %0d read %0d times for its merge", entry,
                           merge_reads_of[entry]));
          end
        end else begin
          fills++;
          if (!reads_of.exists(entry)) reads_of[entry] = 0;
          reads_of[entry]++;
          if (reread_owed.exists(entry)) begin
            rereads++;
            reread_owed.delete(entry);
          end
          // Only an urgent lookup of the same set may evict a pinned entry
          for (int k = 0; k < MaxPins; k++) begin
            if (pins[k].valid && pins[k].seen_present && entry_of_line(pins[k].line) == entry) begin
              if (urgent_cycle.exists(
                      set_of_entry(entry)
                  ) && urgent_cycle[set_of_entry(
                      entry
                  )] >= pins[k].since) begin
                pinned_evictions++;
                pins[k].seen_present = 1'b0;
              end else begin
                fail($sformatf("entry %0d refilled while pinned, so it was evicted", entry));
              end
            end
          end
          for (int k = 0; k < Holds; k++) begin
            if (holds[k].valid && holds[k].seen_present && entry_of_line(
                    holds[k].line
                ) == entry) begin
              fail($sformatf("entry %0d refilled while held, so it was evicted", entry));
            end
          end
        end
        pending.push_back('{write: mem_cmd.write, tag: mem_cmd.tag, entry: entry,
                          merge: merge_read,
                          data: mem_cmd.data[255:0],
                          mask: mem_cmd.mask[31:0],
                          due: cycle + longint'($urandom_range(1, max_latency))});
      end
    end

    // One completion, any of those due, in any order
    mem_done_valid = 1'b0;
    mem_done = '0;
    expected_report.valid = 1'b0;
    done_read_entry = -1;
    if (pending.size() > 0 && $urandom_range(0, 3) != 0) begin
      int due[$];
      int pick;
      pending_t item;
      bit error;
      foreach (pending[i]) begin
        if (pending[i].due <= cycle) due.push_back(i);
      end
      if (due.size() > 0) begin
        pick = due[$urandom_range(0, due.size()-1)];
        item = pending[pick];
        pending.delete(pick);
        error = ($urandom_range(0, 999) < error_permille) ||
            (!item.write && dead.exists(item.entry));
        mem_done_valid = 1'b1;
        mem_done.write = item.write;
        mem_done.tag = item.tag;
        mem_done.error = error;
        if (item.write) begin
          evicting.delete(item.entry);
          if (error) begin
            write_errors++;
            mark_entry_unknown(item.entry);
            expected_report = '{valid: 1'b1, fill: 1'b0, address: entry_address(item.entry)};
          end else begin
            memory[item.entry] = (memory_read(item.entry) & ~mask_bits(item.mask)) |
                (item.data & mask_bits(item.mask));
          end
        end else if (item.merge) begin
          mem_done.data = line_data_t'(memory_read(item.entry));
          if (error) begin
            mem_done.data = line_data_t'({8{$urandom}});
            read_errors++;
            merge_read_errors++;
            expected_report = '{valid: 1'b1, fill: 1'b1, address: entry_address(item.entry)};
            if (!merge_failures.exists(item.entry)) merge_failures[item.entry] = 0;
            merge_failures[item.entry]++;
          end else begin
            merge_good[item.entry] = 1'b1;
          end
        end else begin
          row_t data;
          done_read_entry = int'(item.entry);
          modified.delete(item.entry);
          data = memory_read(item.entry);
          mem_done.data = line_data_t'(data);
          if (error) mem_done.data = line_data_t'({8{$urandom}});
          // A failed read leaves the reference as it was, and the entry
          // must be read again before any of its lines hits
          if (error) begin
            read_errors++;
            reread_owed[item.entry] = 1'b1;
            expected_report = '{valid: 1'b1, fill: 1'b1, address: entry_address(item.entry)};
            if (!failed_run.exists(item.entry)) failed_run[item.entry] = 0;
            failed_run[item.entry]++;
            if (failed_run[item.entry] == ReadAttempts) begin
              give_ups++;
              failed_run.delete(item.entry);
              reread_owed.delete(item.entry);
              given_up[item.entry] = 1'b1;
              forget_revived(item.entry);
            end
          end else begin
            failed_run.delete(item.entry);
            given_up.delete(item.entry);
            // Lines whose state memory lost read back as memory holds them
            for (int unsigned offset = 0; offset < 128; offset++) begin
              line_addr_t line;
              line = line_of(item.entry, offset);
              if (is_unknown(line)) begin
                ref_bits[longint'(line)] = data[2*offset+:2];
                unknown_line.delete(longint'(line));
              end else if (data[2*offset+:2] != ref_of(line)) begin
                fail($sformatf(
                     "fill of entry %0d: memory holds %b for line %h, reference %b",
                     item.entry,
                     data[2*offset+:2],
                     line,
                     ref_of(
                         line
                     )
                     ));
              end
            end
          end
        end
      end
    end
  endtask

  // Error reports come one cycle after the completion that caused them
  error_report_t report_due;

  task automatic check_reports();
    if (report_due.valid) begin
      if (fill_error !== report_due.fill || write_error !== !report_due.fill) begin
        fail($sformatf(
             "error report fill %b write %b, expected fill %b",
             fill_error,
             write_error,
             report_due.fill
             ));
      end else if (longint'(error_addr) != report_due.address) begin
        fail($sformatf("error address %h, expected %h", error_addr, report_due.address));
      end else if (report_due.fill) begin
        if (!fill_reports_at.exists(report_due.address)) fill_reports_at[report_due.address] = 0;
        fill_reports_at[report_due.address]++;
      end
    end else if (fill_error !== 1'b0 || write_error !== 1'b0) begin
      fail("error report without an error completion");
    end
  endtask

  // Stimulus for one cycle
  task automatic drive_cycle();
    update_valid  = 1'b0;
    lookup_valid  = 1'b0;
    lookup_urgent = 1'b0;

    // Drop hits older than the update window
    while (shown_hits.size() > 0 && shown_hits[0].cycle + longint'(UpdateWindow) <= cycle) begin
      void'(shown_hits.pop_front());
    end

    // Update a line of an entry that was shown hit recently
    if (traffic_on && shown_hits.size() > 0 && $urandom_range(0, 99) < update_percent) begin
      shown_hit_t choice;
      line_addr_t line;
      choice = shown_hits[$urandom_range(0, shown_hits.size()-1)];
      line   = line_of(choice.entry, $urandom_range(0, 127));
      if (line_usable(line) && (revive || !given_up.exists(choice.entry))) begin
        drive_update(line, 2'($urandom_range(0, 2)));
      end
    end

    // Pins come and go; the hot phase starts with none
    if (traffic_on && $urandom_range(0, 999) < pin_permille) begin
      int unsigned pick;
      pick = $urandom_range(0, MaxPins - 1);
      for (int k = 0; k < MaxPins; k++) begin
        if (k == int'(pick)) begin
          if (pins[k].valid) begin
            pins[k].valid = 1'b0;
          end else begin
            pins[k] = '{valid: 1'b1, line: pick_line(), since: cycle, seen_present: 1'b0};
          end
        end
      end
    end
    if (traffic_on && $urandom_range(0, 999) < hold_permille) begin
      int unsigned pick;
      pick = $urandom_range(0, Holds - 1);
      if (holds[pick].valid) begin
        holds[pick].valid = 1'b0;
      end else begin
        holds[pick] = '{valid: 1'b1, line: pick_line(), since: cycle, seen_present: 1'b0};
      end
    end
    drive_pins();

    // Lookup
    if (first_after_reset || first_after_init || (traffic_on && $urandom_range(
            0, 99
        ) < lookup_percent)) begin
      lookup_valid  = 1'b1;
      lookup_line   = pick_line();
      lookup_urgent = $urandom_range(0, 99) < urgent_percent;
      if (lookup_urgent) note_urgent(lookup_line);
    end
    issued.push_back('{valid: lookup_valid, line: lookup_line, expected: ref_of(lookup_line),
                     unknown: is_unknown(lookup_line), given_up: shows_unknown(lookup_line),
                     during_init: !init_done, first_after_init: first_after_init,
                     must_miss: lookup_valid && must_miss_now(lookup_line)});
    if (lookup_valid && !init_done) init_lookups++;
    first_after_reset = 1'b0;
    first_after_init  = 1'b0;
    if (!lookup_valid) lookup_line = line_addr_t'($urandom);
  endtask

  task automatic drive_pins();
    for (int k = 0; k < MaxPins; k++) begin
      pin_valid[k] = pins[k].valid;
      pin_line[k]  = pins[k].valid ? pins[k].line : line_addr_t'($urandom);
    end
    if (!pin_valid[0]) pin_line[0] = 'x;
    for (int k = 0; k < Holds; k++) begin
      hold_valid[k] = holds[k].valid;
      hold_line[k]  = holds[k].valid ? holds[k].line : line_addr_t'($urandom);
    end
  endtask

  function automatic void note_urgent(line_addr_t line);
    urgent_cycle[set_of_entry(entry_of_line(line))] = cycle;
  endfunction

  // Phases: a thrashing working set, then one the cache can hold
  task automatic next_phase();
    hot_phase   = !hot_phase;
    phase_start = cycle;
    miss_run.delete();
    if (hot_phase) begin
      hot_base  = $urandom_range(0, NumEntries - 1);
      hot_count = CacheEntries / 4;
      for (int k = 0; k < MaxPins; k++) pins[k].valid = 1'b0;
      for (int k = 0; k < Holds; k++) holds[k].valid = 1'b0;
    end
  endtask

  // Initialization checks when init_done first rises
  task automatic check_init();
    if (init_writes != NumEntries) begin
      fail($sformatf("initialization wrote %0d entries, the region has %0d", init_writes, NumEntries
           ));
    end
    if (pending.size() != 0)
      fail($sformatf("initialization ended with %0d writes outstanding", pending.size()));
  endtask

  // Reset in the middle of traffic
  task automatic apply_reset(int unsigned length);
    rst_n = 1'b0;
    clear_inputs();
    reset_model();
    report_due  = expected_report;
    phase_start = cycle;
    repeat (length) @(negedge clk);
    rst_n = 1'b1;
    first_after_reset = 1'b1;
    resets_done++;
  endtask

  // One cycle of the whole environment
  task automatic step();
    @(negedge clk);
    cycle++;
    check_result();
    check_reports();
    if (init_done === 1'b1 && !init_seen) begin
      init_seen = 1'b1;
      first_after_init = 1'b1;
      phase_start = cycle;
      check_init();
    end
    memory_cycle();
    report_due = expected_report;
    drive_cycle();
  endtask

  // Initialization must end within a bound that allows one write at a time
  task automatic wait_init();
    longint unsigned start;
    longint unsigned limit;
    int unsigned per_entry;
    start = cycle;
    per_entry = max_latency + 100 / ready_percent + 4;
    limit = longint'(NumEntries) * longint'(per_entry) + 2000;
    while (init_done !== 1'b1) begin
      step();
      if (cycle - start > limit) begin
        fail($sformatf("initialization still running after %0d cycles", limit));
        break;
      end
    end
  endtask

  // Look up every chosen line until it hits, checking the bits
  task automatic sweep(int unsigned count);
    int unsigned done_lines;
    traffic_on = 1'b0;
    done_lines = 0;
    while (done_lines < count) begin
      line_addr_t  line;
      int unsigned tries;
      line  = pick_line();
      tries = 0;
      forever begin
        step();
        lookup_valid = 1'b1;
        lookup_line = line;
        lookup_urgent = 1'b0;
        issued[$] = '{
            valid: 1'b1,
            line: line,
            expected: ref_of(line),
            unknown: is_unknown(line),
            given_up: shows_unknown(line),
            during_init: 1'b0,
            first_after_init: 1'b0,
            must_miss: must_miss_now(line)
        };
        repeat (2) step();
        if (result_valid === 1'b1 && result_hit === 1'b1) break;
        tries++;
        if (tries > 400) begin
          fail($sformatf("line %h never hit in the final sweep", line));
          break;
        end
      end
      done_lines++;
    end
  endtask

  // One lookup of a chosen line, with its result two cycles later
  task automatic look_up(line_addr_t line, bit urgent, output bit hit);
    step();
    lookup_valid  = 1'b1;
    lookup_line   = line;
    lookup_urgent = urgent;
    if (urgent) note_urgent(line);
    issued[$] = '{
        valid: 1'b1,
        line: line,
        expected: ref_of(line),
        unknown: is_unknown(line),
        given_up: shows_unknown(line),
        during_init: 1'b0,
        first_after_init: 1'b0,
        must_miss: must_miss_now(line)
    };
    repeat (2) step();
    hit = result_valid === 1'b1 && result_hit === 1'b1;
    last_pinned = result_valid === 1'b1 && result_pinned === 1'b1;
  endtask

  // A present entry can miss once when an install or a forced update
  // writes its set in the cycle of the lookup
  task automatic present_soon(line_addr_t line, string what);
    bit hit;
    for (int unsigned tries = 0; tries < 4; tries++) begin
      look_up(line, 1'b0, hit);
      if (hit) return;
    end
    fail($sformatf("%s missed four times", what));
  endtask

  task automatic look_up_until_hit(line_addr_t line, bit urgent, string what);
    bit hit;
    for (int unsigned tries = 0; tries < 400; tries++) begin
      look_up(line, urgent, hit);
      if (hit) return;
    end
    fail($sformatf("%s: line %h never hit", what, line));
  endtask

  // Both ways of a set pinned: plain lookups of a third entry must not fill
  // it, and urgent ones must. Then a held entry must survive misses of two
  // other entries of its set.
  task automatic stuck_set_case();
    int unsigned set;
    int unsigned sets;
    line_addr_t a, b, c, d;
    int unsigned reads_before;
    int unsigned pinned_misses;
    bit hit;
    traffic_on = 1'b0;
    pinned_misses = 0;
    sets = CacheEntries / 2;
    set = $urandom_range(0, sets - 1);
    if (NumEntries < 4 * sets) begin
      fail("stuck_set: the memory has fewer than four entries a set");
      return;
    end
    a = line_of(set, 1);
    b = line_of(set + sets, 2);
    c = line_of(set + 2 * sets, 3);
    d = line_of(set + 3 * sets, 4);

    // Drop the pins and holds of the traffic so far, let the fill of the
    // first lookup after initialization land, then bring both entries in
    for (int k = 0; k < MaxPins; k++) pins[k].valid = 1'b0;
    for (int k = 0; k < Holds; k++) holds[k].valid = 1'b0;
    repeat (max_latency * 4 + 50) step();
    for (int unsigned round = 0; round < 20; round++) begin
      bit hit_b;
      look_up_until_hit(a, 1'b0, "stuck_set");
      look_up_until_hit(b, 1'b0, "stuck_set");
      look_up(a, 1'b0, hit);
      look_up(b, 1'b0, hit_b);
      if (hit && hit_b) break;
    end
    pins[0] = '{valid: 1'b1, line: a, since: cycle, seen_present: 1'b0};
    pins[1] = '{valid: 1'b1, line: b, since: cycle, seen_present: 1'b0};
    drive_pins();
    repeat (3) step();
    present_soon(a, "stuck_set: pinned entry of line a");
    present_soon(b, "stuck_set: pinned entry of line b");

    // Plain lookups find no victim
    reads_before = reads_of.exists(entry_of_line(c)) ? reads_of[entry_of_line(c)] : 0;
    for (int k = 0; k < 40; k++) begin
      look_up(c, 1'b0, hit);
      if (hit) fail("stuck_set: a third entry hit while both ways were pinned");
      if (last_pinned) pinned_misses++;
      repeat ($urandom_range(0, 6)) step();
    end
    if ((reads_of.exists(entry_of_line(c)) ? reads_of[entry_of_line(c)] : 0) != reads_before)
      fail("stuck_set: a third entry was read while both ways were pinned");
    if (pinned_misses == 0) fail("stuck_set: no miss behind two pins was reported as pinned");

    // Urgent lookups fill past a pin
    look_up_until_hit(c, 1'b1, "stuck_set urgent");
    if (pinned_evictions == 0) begin
      look_up(a, 1'b0, hit);
      if (hit) begin
        look_up(b, 1'b0, hit);
        if (hit) fail("stuck_set: both pinned entries hit after an urgent fill of a third");
      end
    end

    // A held entry stays while two other entries of its set come and go
    pins[0].valid = 1'b0;
    pins[1].valid = 1'b0;
    holds[0] = '{valid: 1'b1, line: c, since: cycle, seen_present: 1'b0};
    drive_pins();
    repeat (3) step();
    look_up_until_hit(c, 1'b0, "stuck_set held");
    reads_before = reads_of[entry_of_line(c)];
    look_up_until_hit(d, 1'b0, "stuck_set held");
    look_up_until_hit(a, 1'b0, "stuck_set held");
    look_up(c, 1'b0, hit);
    if (!hit || reads_of[entry_of_line(c)] != reads_before)
      fail("stuck_set: the held entry was evicted by misses of its set");
    holds[0].valid = 1'b0;
    drive_pins();
    stuck_set_done = 1'b1;
  endtask

  // Look a line up until it hits, for at most the given number of cycles
  task automatic hit_within(line_addr_t line, longint unsigned limit, string what);
    longint unsigned start;
    bit hit;
    start = cycle;
    forever begin
      look_up(line, 1'b0, hit);
      if (hit) return;
      if (cycle - start > limit) begin
        fail($sformatf("%s: line %h did not hit within %0d cycles", what, line, limit));
        return;
      end
    end
  endtask

  // An entry that has not been read since reset is not in the cache
  function automatic int unsigned unread_entry(int unsigned avoid[$]);
    int unsigned entry;
    bit taken;
    do begin
      entry = $urandom_range(0, NumEntries - 1);
      taken = 0;
      foreach (avoid[i]) if (avoid[i] == entry) taken = 1;
    end while (taken || reads_of.exists(entry) || !line_usable(line_of(entry, 127)));
    return entry;
  endfunction

  // Entries whose every read fails hold every fill slot for their first
  // reads. One more entry must still fill once they give up, each of them
  // must then hit with every line unknown after exactly ReadAttempts reads,
  // and none may be written back.
  task automatic dead_entries_case();
    int unsigned picked[$];
    int unsigned other;
    longint unsigned limit;
    bit hit;
    traffic_on = 1'b0;
    for (int k = 0; k < MaxPins; k++) pins[k].valid = 1'b0;
    for (int k = 0; k < Holds; k++) holds[k].valid = 1'b0;
    drive_pins();
    repeat (max_latency * 4 + 50) step();
    limit = longint'(ReadAttempts) * longint'(max_latency + 100 / ready_percent + 20) + 100;

    while (picked.size() < dead_count) picked.push_back(unread_entry(picked));
    other = unread_entry(picked);
    foreach (picked[i]) dead[picked[i]] = 1'b1;
    foreach (picked[i]) begin
      look_up(line_of(picked[i], i), 1'b0, hit);
      if (hit) fail($sformatf("dead entries: entry %0d hit before it was read", picked[i]));
    end
    hit_within(line_of(other, 5), limit, "dead entries: entry beyond the fill slots");
    foreach (picked[i]) begin
      hit_within(line_of(picked[i], 9), limit, "dead entries: entry whose reads all fail");
      if (!reads_of.exists(picked[i]) || reads_of[picked[i]] != ReadAttempts) begin
        fail($sformatf(
             "dead entries: entry %0d was read %0d times before it hit, expected %0d",
             picked[i],
             reads_of.exists(picked[i]) ? reads_of[picked[i]] : 0,
             ReadAttempts
             ));
      end
    end
    dead_case_done = 1'b1;
  endtask

  // Three unread entries of one set, every line of them usable
  task automatic pick_set(output int unsigned victim, output int unsigned first,
                          output int unsigned second);
    int unsigned sets;
    sets = CacheEntries / 2;
    for (int unsigned tries = 0; tries < 1000; tries++) begin
      victim = $urandom_range(0, NumEntries - 1);
      first  = victim + sets;
      second = victim + 2 * sets;
      if (second < NumEntries && !reads_of.exists(victim) && !reads_of.exists(first) &&
          !reads_of.exists(second) && !dead.exists(victim) && line_usable(line_of(second, 127)))
        return;
    end
    fail("merge case: no set with three unread entries");
  endtask

  function automatic int unsigned count_of(int unsigned counts[int unsigned], int unsigned key);
    return counts.exists(key) ? counts[key] : 0;
  endfunction

  // Both other entries of the set present at once, so the victim has left
  task automatic push_out(int unsigned victim, int unsigned first, int unsigned second,
                          bit watch);
    bit hit;
    for (int unsigned round = 0; round < 20; round++) begin
      look_up_until_hit(line_of(first, 7), 1'b0, "merge case: first entry of the set");
      // Look the new entry and the victim up while the victim merges and
      // the new entry fills
      if (watch) begin
        for (int unsigned tries = 0; tries < 400; tries++) begin
          look_up(line_of(second, 8), 1'b0, hit);
          if (hit) break;
          look_up(line_of(victim, 9), 1'b0, hit);
        end
      end
      look_up_until_hit(line_of(second, 8), 1'b0, "merge case: second entry of the set");
      look_up(line_of(first, 7), 1'b0, hit);
      if (hit) return;
    end
    fail($sformatf("merge case: entry %0d never left the cache", victim));
  endtask

  // Give an entry up, maybe update some of its lines, and evict it. Each
  // written line is checked by the memory side against the model, with
  // the merge reads good or, with merge_fails, failing every time.
  task automatic merge_one(bit update, bit merge_fails, bit watch);
    int unsigned victim, first, second;
    int unsigned writes_before, reports_before, reports_merged, reads_before;
    longint unsigned limit, start;
    line_addr_t updated[$];
    row_t stored;
    pick_set(victim, first, second);
    limit = 2 * longint'(ReadAttempts) * longint'(max_latency + 100 / ready_percent + 20) + 200;

    // Given up after ReadAttempts failed reads
    dead[victim] = 1'b1;
    hit_within(line_of(victim, 3), limit, "merge case: entry whose reads fail");
    if (!given_up.exists(victim))
      fail($sformatf("merge case: entry %0d hit but was not given up", victim));
    if (!merge_fails) dead.delete(victim);

    // Memory holds bits other than zero for the entry, as earlier
    // write-backs would leave them
    stored = '0;
    for (int unsigned offset = 0; offset < 128; offset++) begin
      stored[2*offset+:2] = 2'($urandom_range(0, 2));
      ref_bits[longint'(line_of(victim, offset))] = stored[2*offset+:2];
    end
    memory[victim] = stored;

    // Updates of three lines, each right after a hit of the entry, to bits
    // that memory does not hold
    if (update) begin
      for (int unsigned k = 0; k < 3; k++) begin
        line_addr_t line;
        bit [1:0] bits;
        line = line_of(victim, 3 + 40 * k);
        bits = 2'((stored[2*(3+40*k)+:2] + 1) % 3);
        look_up_until_hit(line, 1'b0, "merge case: given-up entry before its update");
        drive_update(line, bits);
        step();
        updated.push_back(line);
      end
    end

    writes_before  = count_of(merged_writes, victim) + count_of(writes_of, victim);
    reports_before = fill_reports_at.exists(entry_address(victim)) ?
        fill_reports_at[entry_address(victim)] : 0;
    reports_at_write.delete(victim);
    push_out(victim, first, second, watch);

    // Write-back done, or none at all for an entry with no update
    start = cycle;
    while (evicting.exists(victim) && cycle - start < limit) step();
    repeat (max_latency + 10) step();
    // Watched lookups may fill the victim again once it is written, so its
    // merge reports are those counted when the write-back was taken
    reports_merged = reports_at_write.exists(victim) ? reports_at_write[victim] : reports_before;
    if (evicting.exists(victim))
      fail($sformatf("merge case: write-back of entry %0d still open", victim));
    if (!update) begin
      if (count_of(merged_writes, victim) + count_of(writes_of, victim) != writes_before)
        fail($sformatf("merge case: given-up entry %0d with no update was written back", victim));
      if (count_of(merge_reads_of, victim) != 0)
        fail($sformatf("merge case: given-up entry %0d with no update was read to merge", victim));
    end else begin
      if (count_of(merged_writes, victim) != 1)
        fail($sformatf("merge case: entry %0d written back %0d times, expected once", victim,
                       count_of(merged_writes, victim)));
      if (merge_fails && count_of(merge_reads_before_write, victim) != ReadAttempts)
        fail($sformatf("merge case: %0d merge reads of entry %0d, expected %0d",
                       count_of(merge_reads_before_write, victim), victim, ReadAttempts));
      if (!merge_fails && count_of(merge_reads_before_write, victim) != 1)
        fail($sformatf("merge case: %0d merge reads of entry %0d, expected one good one",
                       count_of(merge_reads_before_write, victim), victim));
      if (reports_merged - reports_before != (merge_fails ? ReadAttempts : 0))
        fail($sformatf("merge case: %0d read-error reports for entry %0d during its merge",
                       reports_merged - reports_before, victim));
    end
    if (watch) begin
      if (count_of(missed_while_busy, victim) == 0)
        fail($sformatf("merge case: no lookup of entry %0d during its eviction", victim));
      if (count_of(missed_while_busy, second) == 0)
        fail($sformatf("merge case: no lookup of entry %0d during its fill", second));
    end

    // Read again, the entry shows the row the model expects: updated lines
    // with their update, the others with memory's bits or, after a failed
    // merge, both bits set
    dead.delete(victim);
    reads_before = count_of(reads_of, victim);
    look_up_until_hit(line_of(victim, 5), 1'b0, "merge case: entry read again");
    if (count_of(reads_of, victim) != reads_before + 1)
      fail($sformatf("merge case: entry %0d read %0d times to come back", victim,
                     count_of(reads_of, victim) - reads_before));
    foreach (updated[k]) present_soon(updated[k], "merge case: updated line");
    for (int unsigned offset = 0; offset < 128; offset += 17) begin
      present_soon(line_of(victim, offset), "merge case: line of the entry read again");
    end
  endtask

  task automatic merge_cases();
    traffic_on = 1'b0;
    for (int k = 0; k < MaxPins; k++) pins[k].valid = 1'b0;
    for (int k = 0; k < Holds; k++) holds[k].valid = 1'b0;
    drive_pins();
    repeat (max_latency * 4 + 50) step();
    merge_one(1'b1, 1'b0, 1'b0);
    merge_one(1'b1, 1'b1, 1'b0);
    merge_one(1'b0, 1'b0, 1'b0);
    merge_one(1'b1, 1'b0, 1'b1);
    merge_one(1'b1, 1'b1, 1'b1);
    if (merged_good < 2 || merged_failed < 2)
      fail($sformatf("merge case: %0d good and %0d failed merges, expected two of each",
                     merged_good, merged_failed));
    merge_case_done = 1'b1;
  endtask

  initial begin
    if (!$value$plusargs("cycles=%d", traffic_cycles)) traffic_cycles = 20000;
    if (!$value$plusargs("resets=%d", num_resets)) num_resets = 0;
    if (!$value$plusargs("errors=%d", error_permille)) error_permille = 0;
    if (!$value$plusargs("ready=%d", ready_percent)) ready_percent = 80;
    if (!$value$plusargs("latency=%d", max_latency)) max_latency = 30;
    if (!$value$plusargs("lookups=%d", lookup_percent)) lookup_percent = 70;
    if (!$value$plusargs("updates=%d", update_percent)) update_percent = 40;
    if (!$value$plusargs("pins=%d", pin_permille)) pin_permille = 5;
    if (!$value$plusargs("holds=%d", hold_permille)) hold_permille = 0;
    if (!$value$plusargs("urgent=%d", urgent_percent)) urgent_percent = 0;
    stuck_set = $test$plusargs("stuck_set");
    stuck_set_done = 1'b0;
    if (!$value$plusargs("phase=%d", phase_cycles)) phase_cycles = 3000;
    if (!$value$plusargs("sweep=%d", sweep_lines)) sweep_lines = 300;
    if (!$value$plusargs("dead=%d", dead_count)) dead_count = 0;
    dead_case_done = 1'b0;
    revive = $test$plusargs("revive");
    merge_case = $test$plusargs("merge_case");
    merge_case_done = 1'b0;

    clear_inputs();
    reset_model();
    cycle = 0;
    failures = 0;
    traffic_on = 1'b0;
    hot_phase = 1'b1;
    first_after_reset = 1'b0;
    first_after_init = 1'b0;
    report_due = '{valid: 1'b0, fill: 1'b0, address: 0};
    next_phase();

    // Power-on reset, then a lookup in the first cycle out of reset
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    first_after_reset = 1'b1;
    traffic_on = 1'b1;
    wait_init();
    if (stuck_set) begin
      stuck_set_case();
      traffic_on = 1'b1;
    end
    if (dead_count > 0) begin
      dead_entries_case();
      traffic_on = 1'b1;
    end
    if (merge_case) begin
      merge_cases();
      traffic_on = 1'b1;
    end

    // Traffic with resets at random points, some of them during initialization
    begin
      longint unsigned reset_at[$];
      for (int unsigned r = 0; r < num_resets; r++) begin
        reset_at.push_back(cycle + longint'($urandom_range(1, traffic_cycles)));
      end
      reset_at.sort();
      for (longint unsigned c = 0; c < longint'(traffic_cycles); c++) begin
        step();
        if (cycle - phase_start >= longint'(phase_cycles)) next_phase();
        if (reset_at.size() > 0 && cycle >= reset_at[0]) begin
          void'(reset_at.pop_front());
          apply_reset($urandom_range(1, 5));
        end
      end
      wait_init();
    end

    // Settle: no new traffic, let the memory drain, then sweep the cache
    traffic_on = 1'b0;
    hot_phase  = 1'b0;
    for (int k = 0; k < MaxPins; k++) pins[k].valid = 1'b0;
    for (int k = 0; k < Holds; k++) holds[k].valid = 1'b0;
    repeat (max_latency * 4 + 50) step();
    sweep(sweep_lines);
    repeat (max_latency * 4 + 50) step();
    if (pending.size() != 0)
      fail($sformatf("%0d memory commands still outstanding at the end", pending.size()));

    $display("lookups %0d, hits %0d, bits checked %0d, updates %0d, fills %0d, write-backs %0d",
             lookups, hits, checked_bits, updates_issued, fills, writebacks);
    $display("read errors %0d, write errors %0d, resets %0d, lookups during initialization %0d",
             read_errors, write_errors, resets_done, init_lookups);
    $display(
        "entries read again after a failed read %0d, pinned entries evicted by urgent lookups %0d",
        rereads, pinned_evictions);
    $display("entries given up %0d, hits of unknown lines %0d", give_ups, unknown_hits);
    $display("updates of given-up entries %0d, merge reads %0d (%0d failed), merges %0d good %0d failed",
             revived_updates, merge_reads, merge_read_errors, merged_good, merged_failed);
    if (read_errors > 0 && rereads == 0) fail("no entry was read again after a failed read");
    if (stuck_set && !stuck_set_done) fail("the stuck-set case did not run");
    if (dead_count > 0 && !dead_case_done) fail("the dead-entry case did not run");
    if (dead_count > 0 && unknown_hits == 0) fail("no line of a given-up entry hit");
    if (merge_case && !merge_case_done) fail("the merge case did not run");
    if (revive && merged_good + merged_failed == 0) fail("no given-up entry was merged");
    if (checked_bits == 0 || fills == 0) fail("the test checked nothing");
    if (num_resets > 0 && resets_done == 0) fail("no reset was applied");
    if (traffic_cycles >= 10000 && writebacks == 0) fail("no write-back took place");
    if (error_permille > 0 && read_errors + write_errors == 0) fail("no error was injected");
    if (failures == 0) begin
      $display("TEST PASSED");
    end else begin
      $fatal(1, "%0d checks failed", failures);
    end
    $finish;
  end

  initial begin
    int unsigned watchdog_cycles;
    if (!$value$plusargs("watchdog=%d", watchdog_cycles)) watchdog_cycles = 2_000_000;
    repeat (watchdog_cycles) @(posedge clk);
    $fatal(1, "watchdog: %0d cycles", watchdog_cycles);
  end

endmodule
