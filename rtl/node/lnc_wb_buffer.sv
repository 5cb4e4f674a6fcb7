// Write-back buffer: evicted lines wait here, in flops, until their
// write-back or notice has left the node. An allocation takes the lowest free
// entry, and lookups compare every valid entry in parallel.
module lnc_wb_buffer #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter int unsigned NumLookups = 2,
    localparam int unsigned Entries = Cfg.wb_entries,
    localparam int unsigned EntryWidth = (Entries > 1) ? $clog2(Entries) : 1
) (
    input  logic                                                 clk_i,
    // Assertions sample the reset in disable iff
    // verilator lint_off SYNCASYNCNET
    input  logic                                                 rst_ni,
    // verilator lint_on SYNCASYNCNET
    // Allocation
    input  logic                                                 alloc_valid_i,
    output logic                                                 alloc_ready_o,
    input  lnc_pkg::line_addr_t                                  alloc_line_i,
    input  lnc_pkg::line_data_t                                  alloc_data_i,
    output logic                [EntryWidth-1:0]                 alloc_entry_o,
    // Lookups by line address
    input  lnc_pkg::line_addr_t [NumLookups-1:0]                 lookup_line_i,
    output logic                [NumLookups-1:0]                 lookup_hit_o,
    output logic                [NumLookups-1:0][EntryWidth-1:0] lookup_entry_o,
    // Entry read
    input  logic                [EntryWidth-1:0]                 read_entry_i,
    output lnc_pkg::line_addr_t                                  read_line_o,
    output lnc_pkg::line_data_t                                  read_data_o,
    // Release
    input  logic                                                 free_valid_i,
    input  logic                [EntryWidth-1:0]                 free_entry_i,
    // Occupancy
    output logic                [   Entries-1:0]                 valid_o
);

  import lnc_pkg::*;

  typedef logic [EntryWidth-1:0] entry_index_t;

  logic [Entries-1:0] valid_q;
  line_addr_t [Entries-1:0] line_q;
  line_data_t [Entries-1:0] data_q;
  logic alloc_fire;
  entry_index_t free_index;

  // Lowest free entry
  always_comb begin
    free_index = '0;
    for (int entry = Entries - 1; entry >= 0; entry--) begin
      if (!valid_q[entry]) begin
        free_index = entry_index_t'(entry);
      end
    end
  end

  assign alloc_ready_o = !(&valid_q);
  assign alloc_entry_o = free_index;
  assign alloc_fire = alloc_valid_i && alloc_ready_o;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      valid_q <= '0;
    end else begin
      for (int entry = 0; entry < Entries; entry++) begin
        if (alloc_fire && free_index == entry_index_t'(entry)) begin
          valid_q[entry] <= 1'b1;
        end else if (free_valid_i && free_entry_i == entry_index_t'(entry)) begin
          valid_q[entry] <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk_i) begin
    if (alloc_fire) begin
      line_q[free_index] <= alloc_line_i;
      data_q[free_index] <= alloc_data_i;
    end
  end

  // Lookups
  for (genvar port = 0; port < NumLookups; port++) begin : g_lookups
    logic [Entries-1:0] entry_hits;

    for (genvar entry = 0; entry < Entries; entry++) begin : g_compare
      assign entry_hits[entry] = valid_q[entry] && line_q[entry] == lookup_line_i[port];
    end

    always_comb begin
      lookup_entry_o[port] = '0;
      for (int entry = 0; entry < Entries; entry++) begin
        if (entry_hits[entry]) begin
          lookup_entry_o[port] = entry_index_t'(entry);
        end
      end
    end

    assign lookup_hit_o[port] = entry_hits != '0;
  end

  // Entry read
  assign read_line_o = line_q[read_entry_i];
  assign read_data_o = data_q[read_entry_i];
  assign valid_o = valid_q;

`ifndef SYNTHESIS
  // Assertions
  initial begin
    assert (Entries >= 1)
    else $fatal(1, "lnc_wb_buffer: at least one entry is needed");
  end

  logic [Entries-1:0] alloc_hits;

  for (genvar entry = 0; entry < Entries; entry++) begin : g_alloc_compare
    assign alloc_hits[entry] = valid_q[entry] && line_q[entry] == alloc_line_i;
  end

  // A line is held at most once
  for (genvar first = 0; first < Entries; first++) begin : g_unique
    for (genvar second = first + 1; second < Entries; second++) begin : g_pair
      assert property (@(posedge clk_i) disable iff (!rst_ni)
                       !(valid_q[first] && valid_q[second] && line_q[first] == line_q[second]))
      else $error("lnc_wb_buffer: entries %0d and %0d hold the same line", first, second);
    end
  end

  // No second copy of a buffered line, and only held entries are freed
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> alloc_hits == '0)
  else $error("lnc_wb_buffer: line %h allocated twice", alloc_line_i);
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   free_valid_i |-> 32'(free_entry_i) < Entries && valid_q[free_entry_i])
  else $error("lnc_wb_buffer: free of empty entry %0d", free_entry_i);

  // Allocation handshake
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   alloc_valid_i && !alloc_ready_o |=> alloc_valid_i && $stable(
      {alloc_line_i, alloc_data_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_fire |-> !valid_q[alloc_entry_o]);

  // Control known
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {alloc_valid_i, free_valid_i}
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) alloc_valid_i |-> !$isunknown(
      alloc_line_i
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni) free_valid_i |-> !$isunknown(
      free_entry_i
  ));
`endif

endmodule
