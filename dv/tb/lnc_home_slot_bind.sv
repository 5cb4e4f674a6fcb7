// Block slots that leave a home empty while it owes a reply, by cause
// verilator lint_off DECLFILENAME
// One package per testbench file, holding the file's classes.
package lnc_home_slot_pkg;
  import lnc_pkg::*;

  class lnc_home_slot_stats;
    // While the ring figures are measured, per home
    static longint slots[MaxHomes];
    static longint empty[MaxHomes];
    static longint owed[MaxHomes];
    static longint reserved[MaxHomes];
    static longint not_ready[MaxHomes];
    static longint other[MaxHomes];
    // Reserved slots lost, by the stop holding the block grant
    static longint reserved_for[MaxHomes][NumStopIds];
    static bit present[MaxHomes];
    // Block slots reserved for a stop as they reach it: used for a block of
    // its own, passed on empty, or still holding an older block
    static longint holder_used[NumStopIds];
    static longint holder_unused[NumStopIds];
    static longint holder_busy[NumStopIds];

    static function void clear();
      for (int h = 0; h < MaxHomes; h++) begin
        slots[h] = 0;
        empty[h] = 0;
        owed[h] = 0;
        reserved[h] = 0;
        not_ready[h] = 0;
        other[h] = 0;
        for (int s = 0; s < NumStopIds; s++) reserved_for[h][s] = 0;
      end
      for (int s = 0; s < NumStopIds; s++) begin
        holder_used[s]   = 0;
        holder_unused[s] = 0;
        holder_busy[s]   = 0;
      end
    endfunction

    static function void print(string test);
      for (int h = 0; h < MaxHomes; h++) begin
        string holders;
        if (!present[h]) continue;
        holders = "";
        for (int s = 0; s < NumStopIds; s++) begin
          if (reserved_for[h][s] != 0)
            holders = {holders, $sformatf(" %0d:%0d", s, reserved_for[h][s])};
        end
        $display(
            "%s: home %0d: %0d block slots left, %0d empty, %0d of them while a reply was owed: reserved for the block-grant holder %0d, reply not ready %0d, other %0d",
            test, h, slots[h], empty[h], owed[h], reserved[h], not_ready[h], other[h]);
        $display("%s: home %0d: reserved slots lost by holder (stop:slots)%s", test, h,
                 holders == "" ? " none" : holders);
      end
      for (int s = 0; s < NumStopIds; s++) begin
        if (holder_used[s] + holder_unused[s] + holder_busy[s] == 0) continue;
        $display(
            "%s: stop %0d: reserved block slots reaching it: %0d used, %0d passed on empty, %0d busy",
            test, s, holder_used[s], holder_unused[s], holder_busy[s]);
      end
    endfunction
  endclass
endpackage
// verilator lint_on DECLFILENAME

// Bound into every home. A block slot leaves the home empty when it passes
// without a block, or with one the home removes, and the home inserts
// nothing. The home owes a reply from the ack of a read until its DataReply
// is inserted.
module lnc_home_slot_monitor #(
    parameter int unsigned       HomeIndex = 0,
    parameter lnc_pkg::stop_id_t StopId    = '0
) (
    input logic                clk_i,
    input logic                rst_ni,
    input lnc_pkg::stop_view_t view_i,
    input lnc_pkg::stop_cmd_t  cmd_i,
    input logic                staged_i,
    input logic                pending_i
);
  import lnc_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_home_slot_pkg::*;

  bit measuring_q = 1'b0;

  initial lnc_home_slot_stats::present[HomeIndex] = 1'b1;

  always @(posedge clk_i) begin
    if (lnc_ring_stats::measuring && !measuring_q) lnc_home_slot_stats::clear();
    measuring_q <= lnc_ring_stats::measuring;
    if (rst_ni && lnc_ring_stats::measuring && view_i.valid && view_i.hdr.kind == SlotBlock) begin
      lnc_home_slot_stats::slots[HomeIndex]++;
      if ((!view_i.hdr.valid || cmd_i.remove) && !cmd_i.insert) begin
        lnc_home_slot_stats::empty[HomeIndex]++;
        if (pending_i) begin
          lnc_home_slot_stats::owed[HomeIndex]++;
          if (!staged_i) begin
            lnc_home_slot_stats::not_ready[HomeIndex]++;
          end else if (view_i.hdr.reserved && view_i.hdr.reserved_for != StopId) begin
            lnc_home_slot_stats::reserved[HomeIndex]++;
            lnc_home_slot_stats::reserved_for[HomeIndex][view_i.hdr.reserved_for]++;
          end else begin
            lnc_home_slot_stats::other[HomeIndex]++;
          end
        end
      end
    end
  end

endmodule

bind lnc_home lnc_home_slot_monitor #(
    .HomeIndex(HomeIndex),
    .StopId   (StopId)
) u_slot_monitor (
    .clk_i    (clk_i),
    .rst_ni   (rst_ni),
    .view_i   (view_i),
    .cmd_i    (cmd_o),
    .staged_i (staged),
    .pending_i(reply_pending)
);

// Bound into every ring stop: what the stop does with its reserved block slots
module lnc_block_grant_monitor #(
    parameter lnc_pkg::stop_id_t StopId = '0
) (
    input logic               clk_i,
    input logic               rst_ni,
    input logic               act_i,
    input lnc_pkg::slot_hdr_t hdr_i,
    input logic               room_i,
    input logic               insert_i
);
  import lnc_pkg::*;
  import lnc_ring_monitor_pkg::*;
  import lnc_home_slot_pkg::*;

  always @(posedge clk_i) begin
    if (rst_ni && lnc_ring_stats::measuring && act_i && hdr_i.kind == SlotBlock &&
        hdr_i.reserved && hdr_i.reserved_for == StopId) begin
      if (insert_i) lnc_home_slot_stats::holder_used[StopId]++;
      else if (room_i) lnc_home_slot_stats::holder_unused[StopId]++;
      else lnc_home_slot_stats::holder_busy[StopId]++;
    end
  end

endmodule

bind lnc_ring_stop lnc_block_grant_monitor #(
    .StopId(StopId)
) u_block_grant_monitor (
    .clk_i   (clk_i),
    .rst_ni  (rst_ni),
    .act_i   (act),
    .hdr_i   (hdr1_q),
    .room_i  (room),
    .insert_i(insert_go)
);
