// AXI4 link between a master and a slave, with protocol checks
interface lnc_axi_if (
    input logic clk_i,
    input logic rst_ni
);
  import lnc_pkg::*;
  import lnc_tb_pkg::*;

  axi_req_t req;
  axi_rsp_t rsp;

  // Name used in messages
  string name = "axi";

  wire aw_fire = req.aw_valid && rsp.aw_ready;
  wire w_fire = req.w_valid && rsp.w_ready;
  wire ar_fire = req.ar_valid && rsp.ar_ready;
  wire b_fire = rsp.b_valid && req.b_ready;
  wire r_fire = rsp.r_valid && req.r_ready;

  // Burst shape rules for one address channel
  function automatic bit ax_legal(axi_ax_t ax);
    int unsigned bytes;
    int unsigned total;
    addr_t last;
    bytes = axi_bytes(ax.size);
    total = bytes * (int'(ax.len) + 1);
    if (bytes > AxiStrbWidth) return 1'b0;
    case (ax.burst)
      AxiBurstFixed: if (ax.len > 15) return 1'b0;
      AxiBurstWrap: begin
        if (!(ax.len inside {8'd1, 8'd3, 8'd7, 8'd15})) return 1'b0;
        if ((ax.addr & addr_t'(bytes - 1)) != 0) return 1'b0;
      end
      AxiBurstIncr: begin
        last = (ax.addr & ~addr_t'(bytes - 1)) + addr_t'(total) - 1;
        if ((last >> 12) != (ax.addr >> 12)) return 1'b0;
      end
      default: return 1'b0;
    endcase
    if (ax.lock) begin
      if (total > 128 || (total & (total - 1)) != 0) return 1'b0;
      if ((ax.addr & addr_t'(total - 1)) != 0) return 1'b0;
      if (ax.burst == AxiBurstFixed && ax.len > 0) return 1'b0;
    end
    return 1'b1;
  endfunction

  // Handshake stability
  property p_hold(logic valid, logic ready, logic [1023:0] payload);
    @(posedge clk_i) disable iff (!rst_ni) valid && !ready |=> valid && $stable(
        payload
    );
  endproperty

  a_aw_hold :
  assert property (p_hold(req.aw_valid, rsp.aw_ready, 1024'(req.aw)))
  else $error("%s: AW changed or dropped before it was accepted", name);
  a_w_hold :
  assert property (p_hold(req.w_valid, rsp.w_ready, 1024'(req.w)))
  else $error("%s: W changed or dropped before it was accepted", name);
  a_ar_hold :
  assert property (p_hold(req.ar_valid, rsp.ar_ready, 1024'(req.ar)))
  else $error("%s: AR changed or dropped before it was accepted", name);
  a_b_hold :
  assert property (p_hold(rsp.b_valid, req.b_ready, 1024'(rsp.b)))
  else $error("%s: B changed or dropped before it was accepted", name);
  a_r_hold :
  assert property (p_hold(rsp.r_valid, req.r_ready, 1024'(rsp.r)))
  else $error("%s: R changed or dropped before it was accepted", name);

  // Legal bursts
  a_aw_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req.aw_valid |-> ax_legal(req.aw))
  else
    $error(
        "%s: illegal write burst addr 0x%010h len %0d size %0d %s lock %0d",
        name,
        req.aw.addr,
        req.aw.len,
        req.aw.size,
        axi_burst_name(
            req.aw.burst
        ),
        req.aw.lock
    );
  a_ar_legal :
  assert property (@(posedge clk_i) disable iff (!rst_ni) req.ar_valid |-> ax_legal(req.ar))
  else
    $error(
        "%s: illegal read burst addr 0x%010h len %0d size %0d %s lock %0d",
        name,
        req.ar.addr,
        req.ar.len,
        req.ar.size,
        axi_burst_name(
            req.ar.burst
        ),
        req.ar.lock
    );

  // No valid and no known-unknown control while in reset or after it
  lnc_tb_reset_settle #(
      .Edges(1)
  ) u_reset_settle (
      .clk_i (clk_i),
      .rst_ni(rst_ni)
  );

  a_reset_quiet :
  assert property (@(posedge clk_i)
                                  !rst_ni && u_reset_settle.settled |-> !req.aw_valid && !req.w_valid && !req.ar_valid &&
                                  !rsp.b_valid && !rsp.r_valid)
  else $error("%s: valid asserted during reset", name);
  a_known :
  assert property (@(posedge clk_i) disable iff (!rst_ni) !$isunknown(
      {
        req.aw_valid,
        req.w_valid,
        req.ar_valid,
        req.b_ready,
        req.r_ready,
        rsp.aw_ready,
        rsp.w_ready,
        rsp.ar_ready,
        rsp.b_valid,
        rsp.r_valid
      }
  ))
  else $error("%s: unknown valid or ready", name);

  // Beat counting: WLAST on the last beat of each burst, responses only
  // for transactions that exist, RLAST on the last read beat of each ID
  localparam int unsigned NumAxiIds = 1 << AxiIdWidth;

  int unsigned aw_lens[$];
  int unsigned w_bursts[$];
  int unsigned w_count;
  int unsigned writes_done[NumAxiIds];
  int unsigned reads_open[NumAxiIds][$];
  int unsigned r_count[NumAxiIds];
  axi_id_t aw_ids[$];
  int unsigned w_lasts;

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_lens.delete();
      w_bursts.delete();
      w_count = 0;
      aw_ids.delete();
      w_lasts = 0;
      for (int i = 0; i < NumAxiIds; i++) begin
        writes_done[i] = 0;
        reads_open[i].delete();
        r_count[i] = 0;
      end
    end else begin
      if (b_fire) begin
        if (writes_done[rsp.b.id] == 0)
          $error("%s: B for ID %0d with no write outstanding", name, rsp.b.id);
        else writes_done[rsp.b.id]--;
      end
      if (aw_fire) aw_lens.push_back(int'(req.aw.len) + 1);
      if (w_fire) begin
        w_count++;
        if (req.w.last) begin
          w_bursts.push_back(w_count);
          w_count = 0;
        end
      end
      // The ID of a burst is known once its AW is in, so match in order
      while (aw_lens.size() > 0 && w_bursts.size() > 0) begin
        if (aw_lens[0] != w_bursts[0]) begin
          $error("%s: write burst of %0d beats ended with WLAST after %0d", name, aw_lens[0],
                 w_bursts[0]);
        end
        void'(aw_lens.pop_front());
        void'(w_bursts.pop_front());
      end
      if (aw_lens.size() > 0 && w_count > aw_lens[0]) begin
        $error("%s: write burst of %0d beats has no WLAST by beat %0d", name, aw_lens[0], w_count);
      end
      if (r_fire) begin
        if (reads_open[rsp.r.id].size() == 0) begin
          $error("%s: R beat for ID %0d with no read outstanding", name, rsp.r.id);
        end else begin
          r_count[rsp.r.id]++;
          if (rsp.r.last != (r_count[rsp.r.id] == reads_open[rsp.r.id][0])) begin
            $error("%s: RLAST %0d on beat %0d of a %0d-beat read, ID %0d", name, rsp.r.last,
                   r_count[rsp.r.id], reads_open[rsp.r.id][0], rsp.r.id);
          end
          if (rsp.r.last || r_count[rsp.r.id] >= reads_open[rsp.r.id][0]) begin
            void'(reads_open[rsp.r.id].pop_front());
            r_count[rsp.r.id] = 0;
          end
        end
      end
      if (ar_fire) reads_open[req.ar.id].push_back(int'(req.ar.len) + 1);

      // A write may be answered once its AW and its last W are both in
      if (aw_fire) aw_ids.push_back(req.aw.id);
      if (w_fire && req.w.last) w_lasts++;
      while (aw_ids.size() > 0 && w_lasts > 0) begin
        writes_done[aw_ids[0]]++;
        void'(aw_ids.pop_front());
        w_lasts--;
      end
    end
  end

endinterface
