// Core-side L2 tag array. One set of all ways is read per cycle from a
// one-read, one-write RAM, and one way is written per cycle. A read comes
// back in the next cycle with every write accepted since it was issued laid
// over it, and with the tag compare done, and is registered for the cycle
// after that. A walk that writes every way invalid runs after reset and on
// request.
module lnc_l2_tags #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    localparam int unsigned Sets = Cfg.l2_sets,
    localparam int unsigned Ways = Cfg.l2_ways,
    localparam int unsigned SetWidth = $clog2(Sets),
    localparam int unsigned WayWidth = $clog2(Ways),
    localparam int unsigned LineTagWidth = lnc_pkg::LineAddrWidth - SetWidth
) (
    input  logic                                                  clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                                  rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Invalidate walk
    input  logic                                                  clear_i,
    output logic                                                  clear_busy_o,
    output logic                                                  clear_done_o,
    // Lookup
    input  logic                                                  lookup_valid_i,
    output logic                                                  lookup_ready_o,
    input  lnc_pkg::line_addr_t                                   lookup_line_i,
    // Lookup result, two cycles after the lookup
    output logic                                                  result_valid_o,
    output lnc_pkg::line_addr_t                                   result_line_o,
    output logic                                                  result_hit_o,
    output logic                 [WayWidth-1:0]                   result_hit_way_o,
    output lnc_pkg::line_state_e                                  result_hit_state_o,
    output logic                 [    Ways-1:0]                   result_match_o,
    output logic                 [    Ways-1:0][LineTagWidth-1:0] result_tags_o,
    output lnc_pkg::line_state_e [    Ways-1:0]                   result_states_o,
    output logic                 [    Ways-1:0]                   result_l1_o,
    output logic                 [    Ways-1:0]                   result_l1_dirty_o,
    output logic                 [    Ways-1:0]                   result_epoch_o,
    // Write of one way
    input  logic                                                  write_valid_i,
    output logic                                                  write_ready_o,
    input  lnc_pkg::line_addr_t                                   write_line_i,
    input  logic                 [WayWidth-1:0]                   write_way_i,
    input  lnc_pkg::line_state_e                                  write_state_i,
    input  logic                                                  write_l1_i,
    input  logic                                                  write_l1_dirty_i,
    input  logic                                                  write_epoch_i
);

  import lnc_pkg::*;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [LineTagWidth-1:0] line_tag_t;
  typedef logic [WayWidth-1:0] way_t;

  // l1 marks a line the L1 holds; a line in state I with l1 set still owes
  // the L1 a recall, and epoch counts that recall for the fill barrier
  typedef struct packed {
    logic        epoch;
    logic        l1_dirty;
    logic        l1;
    line_state_e state;
    line_tag_t   tag;
  } entry_t;

  localparam int unsigned EntryWidth = $bits(entry_t);
  localparam set_t LastSet = set_t'(Sets - 1);

  // Invalidate walk
  logic clear_busy_q;
  logic clear_done_q;
  set_t clear_set_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      clear_busy_q <= 1'b1;
      clear_done_q <= 1'b0;
      clear_set_q  <= '0;
    end else if (clear_i) begin
      clear_busy_q <= 1'b1;
      clear_done_q <= 1'b0;
      clear_set_q  <= '0;
    end else begin
      clear_done_q <= clear_busy_q && clear_set_q == LastSet;
      if (clear_busy_q) begin
        clear_set_q <= clear_set_q + 1'b1;
        if (clear_set_q == LastSet) begin
          clear_busy_q <= 1'b0;
        end
      end
    end
  end

  assign clear_busy_o = clear_busy_q;
  assign clear_done_o = clear_done_q;

  logic lookup_fire;
  logic write_fire;

  assign lookup_ready_o = !clear_busy_q;
  assign write_ready_o = !clear_busy_q;
  assign lookup_fire = lookup_valid_i && lookup_ready_o;
  assign write_fire = write_valid_i && write_ready_o;

  // One RAM per way, so that a write leaves the other ways of a read intact
  set_t write_set;
  entry_t write_entry;
  entry_t [Ways-1:0] ram_rdata;

  assign write_set = write_line_i[SetWidth-1:0];
  assign write_entry = '{
          epoch: write_epoch_i,
          l1_dirty: write_l1_dirty_i,
          l1: write_l1_i,
          state: write_state_i,
          tag: write_line_i[LineAddrWidth-1:SetWidth]
      };

  for (genvar way = 0; way < Ways; way++) begin : g_ways
    lnc_sram_1r1w #(
        .Depth(Sets),
        .Width(EntryWidth)
    ) u_ram (
        .clk_i       (clk_i),
        .rst_ni      (rst_ni),
        .read_i      (lookup_fire),
        .read_addr_i (lookup_line_i[SetWidth-1:0]),
        .read_data_o (ram_rdata[way]),
        .write_i     (clear_busy_q || (write_fire && write_way_i == way_t'(way))),
        .write_addr_i(clear_busy_q ? clear_set_q : write_set),
        .write_data_i(clear_busy_q ? '0 : write_entry),
        .write_mask_i(1'b1)
    );
  end

  // Compare stage with the writes that the RAM read missed
  logic compare_valid_q;
  line_addr_t compare_line_q;
  logic last_write_q;
  set_t last_write_set_q;
  way_t last_write_way_q;
  entry_t last_write_entry_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      last_write_q <= 1'b0;
    end else begin
      compare_valid_q <= lookup_fire;
      last_write_q <= write_fire;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_fire) begin
      compare_line_q <= lookup_line_i;
    end
    if (write_fire) begin
      last_write_set_q   <= write_set;
      last_write_way_q   <= write_way_i;
      last_write_entry_q <= write_entry;
    end
  end

  set_t compare_set;
  line_tag_t compare_tag;
  entry_t [Ways-1:0] base_entries;
  entry_t [Ways-1:0] entries;
  logic [Ways-1:0] base_match;
  logic [Ways-1:0] base_hit;
  logic [Ways-1:0] write_here;
  logic [Ways-1:0] match_ways;
  logic [Ways-1:0] hit_ways;
  logic write_match;
  logic write_hit;
  way_t hit_way;

  assign compare_set = compare_line_q[SetWidth-1:0];
  assign compare_tag = compare_line_q[LineAddrWidth-1:SetWidth];

  // The write of this cycle comes late from the compare stage's decisions,
  // so its match is formed beside the array's and picked last
  assign write_match = write_entry.tag == compare_tag &&
      (write_entry.state != LineI || write_entry.l1);
  assign write_hit = write_match && write_entry.state != LineI;

  // The last write is compared beside the array, and its match is picked
  // after the compare, which keeps the set compare off the tag compare
  logic [Ways-1:0] last_here;
  logic [Ways-1:0] ram_match;
  logic [Ways-1:0] ram_hit;
  logic last_match;
  logic last_hit;

  assign last_match = last_write_entry_q.tag == compare_tag &&
      (last_write_entry_q.state != LineI || last_write_entry_q.l1);
  assign last_hit = last_match && last_write_entry_q.state != LineI;

  for (genvar way = 0; way < Ways; way++) begin : g_compare
    assign last_here[way] = last_write_q && last_write_set_q == compare_set &&
        last_write_way_q == way_t'(way);
    assign base_entries[way] = last_here[way] ? last_write_entry_q : ram_rdata[way];
    assign ram_match[way] = ram_rdata[way].tag == compare_tag &&
        (ram_rdata[way].state != LineI || ram_rdata[way].l1);
    assign ram_hit[way] = ram_match[way] && ram_rdata[way].state != LineI;
    assign base_match[way] = last_here[way] ? last_match : ram_match[way];
    assign base_hit[way] = last_here[way] ? last_hit : ram_hit[way];
    assign write_here[way] = write_set == compare_set && write_way_i == way_t'(way);
    assign entries[way] = (write_fire && write_here[way]) ? write_entry : base_entries[way];
    assign match_ways[way] = (write_fire && write_here[way]) ? write_match : base_match[way];
    assign hit_ways[way] = (write_fire && write_here[way]) ? write_hit : base_hit[way];
  end

  // A set holds a line in one way at most, so the write of this cycle can
  // only add its own way or take away the one way that the array gave. The
  // way found in the array is encoded before the late write arrives.
  logic base_any;
  way_t base_way;
  logic overlay;
  logic base_lost;
  logic write_adds;
  logic hit_any;

  always_comb begin
    base_way = '0;
    for (int way = 0; way < Ways; way++) begin
      if (base_hit[way]) begin
        base_way = way_t'(way);
      end
    end
  end

  assign base_any = base_hit != '0;
  assign overlay = write_fire && write_set == compare_set;
  assign base_lost = overlay && base_way == write_way_i;
  assign write_adds = overlay && write_hit;
  assign hit_any = write_adds || (base_any && !base_lost);
  assign hit_way = write_adds ? write_way_i : (base_lost ? '0 : base_way);

  // Result registers
  logic result_valid_q;
  line_addr_t result_line_q;
  logic result_hit_q;
  way_t result_hit_way_q;
  logic [Ways-1:0] result_match_q;
  entry_t [Ways-1:0] result_entries_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_hit_q <= 1'b0;
      result_hit_way_q <= '0;
      result_match_q <= '0;
    end else begin
      result_valid_q <= compare_valid_q;
      if (compare_valid_q) begin
        result_hit_q <= hit_any;
        result_hit_way_q <= hit_way;
        result_match_q <= match_ways;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_valid_q) begin
      result_line_q <= compare_line_q;
      result_entries_q <= entries;
    end
  end

  for (genvar way = 0; way < Ways; way++) begin : g_result
    assign result_tags_o[way] = result_entries_q[way].tag;
    assign result_states_o[way] = result_entries_q[way].state;
    assign result_l1_o[way] = result_entries_q[way].l1;
    assign result_l1_dirty_o[way] = result_entries_q[way].l1_dirty;
    assign result_epoch_o[way] = result_entries_q[way].epoch;
  end

  assign result_valid_o = result_valid_q;
  assign result_line_o = result_line_q;
  assign result_hit_o = result_hit_q;
  assign result_hit_way_o = result_hit_way_q;
  assign result_hit_state_o = result_hit_q ? result_entries_q[result_hit_way_q].state : LineI;
  assign result_match_o = result_match_q;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Sets >= 2 && (1 << SetWidth) == Sets && Ways >= 2 && (1 << WayWidth) == Ways)
    else $fatal(1, "lnc_l2_tags: sets and ways must be powers of two, at least two");
  end

  // A set never holds one line twice
  assert property (@(posedge clk_i) disable iff (!rst_ni) compare_valid_q |-> $onehot0(hit_ways))
  else $error("lnc_l2_tags: line %h hits ways %b", compare_line_q, hit_ways);

  assert property (@(posedge clk_i) disable iff (!rst_ni) compare_valid_q |-> $onehot0(base_hit))
  else $error("lnc_l2_tags: line %h read from ways %b", compare_line_q, base_hit);

  // The encoded hit stands for the hit vector
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   compare_valid_q |-> hit_any == (hit_ways != '0) &&
                   (!hit_any || hit_ways[hit_way]));

  // Nothing accepted during the walk
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_busy_q |-> !lookup_fire && !write_fire);

  // Control known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, lookup_valid_i, write_valid_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> !$isunknown(
      lookup_line_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_i |-> !$isunknown(
      {write_line_i, write_way_i, write_state_i, write_l1_i, write_l1_dirty_i, write_epoch_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) compare_valid_q |-> !$isunknown(entries))
  else $error("lnc_l2_tags: set %0d read unknown", compare_set);
`endif

endmodule
