// Core-side L2 tag array with tree pseudo-LRU. Every way has its own
// one-port RAM, so a lookup reads one set across all ways and a write touches
// only the RAM of its way. A lookup reads the RAMs in the cycle it is
// accepted, compares and picks the victim in the next cycle, and registers
// the result for the cycle after that. Writes take priority over lookups,
// and a walk that writes every way invalid runs after reset and on request.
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
  input  logic                                                  lookup_touch_i,
  input  logic                 [    Ways-1:0]                   lookup_exclude_i,
  // Lookup result
  output logic                                                  result_valid_o,
  output lnc_pkg::line_addr_t                                   result_line_o,
  output logic                                                  result_hit_o,
  output logic                 [WayWidth-1:0]                   result_hit_way_o,
  output lnc_pkg::line_state_e                                  result_hit_state_o,
  output logic                                                  result_victim_valid_o,
  output logic                 [WayWidth-1:0]                   result_victim_way_o,
  output logic                 [    Ways-1:0][LineTagWidth-1:0] result_tags_o,
  output lnc_pkg::line_state_e [    Ways-1:0]                   result_states_o,
  output logic                 [    Ways-1:0]                   result_l1_o,
  // Write of one way
  input  logic                                                  write_valid_i,
  output logic                                                  write_ready_o,
  input  lnc_pkg::line_addr_t                                   write_line_i,
  input  logic                 [WayWidth-1:0]                   write_way_i,
  input  lnc_pkg::line_state_e                                  write_state_i,
  input  logic                                                  write_l1_i,
  input  logic                                                  write_touch_i
);

  import lnc_pkg::*;

  typedef logic [SetWidth-1:0] set_t;
  typedef logic [LineTagWidth-1:0] line_tag_t;
  typedef logic [WayWidth-1:0] way_t;

  typedef struct packed {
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

  // Request arbitration
  logic lookup_fire;
  logic write_fire;

  assign write_ready_o = !clear_busy_q;
  assign lookup_ready_o = !clear_busy_q && !write_valid_i;
  assign write_fire = write_valid_i && write_ready_o;
  assign lookup_fire = lookup_valid_i && lookup_ready_o;

  // Way RAMs
  set_t lookup_set;
  set_t write_set;
  line_tag_t write_tag;
  entry_t write_entry;
  entry_t [Ways-1:0] read_entries;
  set_t ram_set;

  assign lookup_set  = lookup_line_i[SetWidth-1:0];
  assign write_set   = write_line_i[SetWidth-1:0];
  assign write_tag   = write_line_i[LineAddrWidth-1:SetWidth];
  assign write_entry = '{l1: write_l1_i, state: write_state_i, tag: write_tag};

  always_comb begin
    if (clear_busy_q) begin
      ram_set = clear_set_q;
    end else if (write_fire) begin
      ram_set = write_set;
    end else begin
      ram_set = lookup_set;
    end
  end

  for (genvar way = 0; way < Ways; way++) begin : g_ways
    logic ram_request;
    logic ram_write;

    assign ram_write   = clear_busy_q || (write_fire && write_way_i == way_t'(way));
    assign ram_request = ram_write || lookup_fire;

    lnc_sram_1p #(
      .Depth(Sets),
      .Width(EntryWidth)
    ) u_ram (
      .clk_i  (clk_i),
      .rst_ni (rst_ni),
      .req_i  (ram_request),
      .write_i(ram_write),
      .addr_i (ram_set),
      .wdata_i(clear_busy_q ? entry_t'('0) : write_entry),
      .wmask_i(1'b1),
      .rdata_o(read_entries[way])
    );
  end

  // Compare stage
  logic compare_valid_q;
  line_addr_t compare_line_q;
  logic compare_touch_q;
  logic [Ways-1:0] compare_exclude_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      compare_valid_q <= 1'b0;
      compare_touch_q <= 1'b0;
    end else begin
      compare_valid_q <= lookup_fire;
      compare_touch_q <= lookup_fire && lookup_touch_i;
    end
  end

  always_ff @(posedge clk_i) begin
    if (lookup_fire) begin
      compare_line_q <= lookup_line_i;
      compare_exclude_q <= lookup_exclude_i;
    end
  end

  set_t compare_set;
  line_tag_t compare_tag;
  logic [Ways-1:0] hit_ways;
  logic [Ways-1:0] free_ways;
  way_t hit_way;
  logic hit;

  assign compare_set = compare_line_q[SetWidth-1:0];
  assign compare_tag = compare_line_q[LineAddrWidth-1:SetWidth];

  for (genvar way = 0; way < Ways; way++) begin : g_compare
    assign free_ways[way] = read_entries[way].state == LineI;
    assign hit_ways[way]  = !free_ways[way] && read_entries[way].tag == compare_tag;
  end

  always_comb begin
    hit_way = '0;
    for (int way = 0; way < Ways; way++) begin
      if (hit_ways[way]) begin
        hit_way = way_t'(way);
      end
    end
  end

  assign hit = hit_ways != '0;

  // Replacement state
  logic victim_valid;
  way_t victim_way;

  lnc_l2_plru #(
    .Cfg(Cfg)
  ) u_plru (
    .clk_i           (clk_i),
    .rst_ni          (rst_ni),
    .clear_i         (clear_busy_q),
    .victim_set_i    (compare_set),
    .victim_free_i   (free_ways),
    .victim_exclude_i(compare_exclude_q),
    .victim_valid_o  (victim_valid),
    .victim_way_o    (victim_way),
    .early_touch_i   (compare_valid_q && compare_touch_q && hit),
    .early_set_i     (compare_set),
    .early_way_i     (hit_way),
    .late_touch_i    (write_fire && write_touch_i),
    .late_set_i      (write_set),
    .late_way_i      (write_way_i)
  );

  // Result registers
  logic result_valid_q;
  line_addr_t result_line_q;
  logic result_hit_q;
  way_t result_hit_way_q;
  line_state_e result_hit_state_q;
  logic result_victim_valid_q;
  way_t result_victim_way_q;
  entry_t [Ways-1:0] result_entries_q;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      result_valid_q <= 1'b0;
      result_hit_q <= 1'b0;
      result_hit_way_q <= '0;
      result_hit_state_q <= LineI;
      result_victim_valid_q <= 1'b0;
      result_victim_way_q <= '0;
    end else begin
      result_valid_q <= compare_valid_q;
      if (compare_valid_q) begin
        result_hit_q <= hit;
        result_hit_way_q <= hit_way;
        result_hit_state_q <= hit ? read_entries[hit_way].state : LineI;
        result_victim_valid_q <= victim_valid;
        result_victim_way_q <= victim_way;
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (compare_valid_q) begin
      result_line_q <= compare_line_q;
      result_entries_q <= read_entries;
    end
  end

  assign result_valid_o = result_valid_q;
  assign result_line_o = result_line_q;
  assign result_hit_o = result_hit_q;
  assign result_hit_way_o = result_hit_way_q;
  assign result_hit_state_o = result_hit_state_q;
  assign result_victim_valid_o = result_victim_valid_q;
  assign result_victim_way_o = result_victim_way_q;

  for (genvar way = 0; way < Ways; way++) begin : g_result
    assign result_tags_o[way] = result_entries_q[way].tag;
    assign result_states_o[way] = result_entries_q[way].state;
    assign result_l1_o[way] = result_entries_q[way].l1;
  end

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Sets >= 2 && (1 << SetWidth) == Sets && Ways >= 2 && (1 << WayWidth) == Ways)
    else $fatal(1, "lnc_l2_tags: sets and ways must be powers of two, at least two");
  end

  // A set never holds one line twice
  assert property (@(posedge clk_i) disable iff (!rst_ni) compare_valid_q |-> $onehot0(hit_ways))
  else $error("lnc_l2_tags: line %h hits ways %b", compare_line_q, hit_ways);

  // The victim is never excluded, and a free eligible way goes first
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   compare_valid_q && victim_valid |-> !compare_exclude_q[victim_way]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   compare_valid_q && victim_valid && (free_ways & ~compare_exclude_q) != '0 |->
                   free_ways[victim_way]);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   compare_valid_q |-> victim_valid == (compare_exclude_q != '1));

  // Requests held until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   lookup_valid_i && !lookup_ready_o |=> lookup_valid_i && $stable(
      {lookup_line_i, lookup_touch_i, lookup_exclude_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   write_valid_i && !write_ready_o |=> write_valid_i && $stable(
      {write_line_i, write_way_i, write_state_i, write_l1_i, write_touch_i}
  ));

  // Nothing accepted during the walk, and one RAM access per cycle
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   clear_busy_q |-> !lookup_fire && !write_fire);
  assert property (@(posedge clk_i) disable iff (!rst_ni) !(lookup_fire && write_fire));

  // Control known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {clear_i, lookup_valid_i, write_valid_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) lookup_valid_i |-> !$isunknown(
      {lookup_line_i, lookup_touch_i, lookup_exclude_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) write_valid_i |-> !$isunknown(
      {write_line_i, write_way_i, write_state_i, write_l1_i, write_touch_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) compare_valid_q |-> !$isunknown(
      read_entries
  ))
  else $error("lnc_l2_tags: set %0d read unknown", compare_set);
`endif

endmodule
