// AXI4 slave memory model with random latency, backpressure, reordering
// across IDs, read interleaving and injected SLVERR. Writes take effect when
// their B response is accepted and reads sample memory at their first beat,
// so a port that breaks the hazard rule is seen in the data.
module tb_axi_mem_slave #(
    parameter type axi_req_t = lnc_pkg::axi_req_t,
    parameter type axi_rsp_t = lnc_pkg::axi_rsp_t
) (
    input  logic     clk_i,
    input  logic     rst_ni,
    input  axi_req_t axi_req_i,
    output axi_rsp_t axi_rsp_o
);

  import lnc_pkg::*;
  import tb_mem_port_pkg::*;

  typedef struct {
    axi_id_t     id;
    addr_t       addr;
    int unsigned beats;
    int unsigned ready_cycle;
    logic [1:0]  resp[2];
    beat_t       data[2];
    logic [31:0] strb[2];
    int unsigned sent;
    bit          sampled;
  } burst_t;

  typedef struct {
    beat_t       data;
    logic [31:0] strb;
    logic        last;
  } w_beat_t;

  // Settings from plusargs
  int unsigned ready_percent;
  int unsigned response_percent;
  int unsigned latency_max;
  int unsigned slverr_permille;
  bit interleave;

  // State
  beat_t memory[beat_addr_t];
  burst_t aw_queue[$];
  w_beat_t w_queue[$];
  burst_t write_pending[$];
  burst_t read_pending[$];
  int unsigned cycle;
  int unsigned outstanding;
  int unsigned max_outstanding;
  int unsigned read_current;
  logic [1:0] injected_resp[2][2**lnc_pkg::AxiIdWidth];
  int unsigned errors;
  int unsigned slverr_count;
  int unsigned decerr_count;
  int unsigned reordered;
  int unsigned interleaved;
  int unsigned last_read_id;
  bit last_read_open;

  initial begin
    if (!$value$plusargs("ready_percent=%d", ready_percent)) ready_percent = 70;
    if (!$value$plusargs("response_percent=%d", response_percent)) response_percent = 80;
    if (!$value$plusargs("latency_max=%d", latency_max)) latency_max = 20;
    if (!$value$plusargs("slverr_permille=%d", slverr_permille)) slverr_permille = 0;
    interleave = !$test$plusargs("no_interleave");
    max_outstanding = 0;
    errors = 0;
    slverr_count = 0;
    decerr_count = 0;
    reordered = 0;
    interleaved = 0;
  end

  function automatic beat_t read_beat(beat_addr_t beat_addr);
    return memory.exists(beat_addr) ? memory[beat_addr] : initial_beat(beat_addr);
  endfunction

  function automatic logic [1:0] pick_resp(addr_t addr);
    if (decode_hole(addr)) return AxiRespDecerr;
    if ($urandom_range(999) < slverr_permille) return AxiRespSlverr;
    return AxiRespOkay;
  endfunction

  // A response may go once its latency has passed and no older burst of its ID waits
  function automatic bit eligible(ref burst_t queue[$], input int unsigned index);
    if (queue[index].ready_cycle > cycle) return 1'b0;
    for (int older = 0; older < index; older++) begin
      if (queue[older].id == queue[index].id) return 1'b0;
    end
    return 1'b1;
  endfunction

  function automatic int pick(ref burst_t queue[$]);
    int candidates[$];
    for (int index = 0; index < queue.size(); index++) begin
      if (eligible(queue, index)) candidates.push_back(index);
    end
    if (candidates.size() == 0) return -1;
    return candidates[$urandom_range(candidates.size()-1)];
  endfunction

  always @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      aw_queue.delete();
      w_queue.delete();
      write_pending.delete();
      read_pending.delete();
      outstanding = 0;
      last_read_open = 1'b0;
      axi_rsp_o <= '0;
    end else begin
      burst_t burst;
      int index;
      cycle++;

      // Address and data handshakes seen at this edge
      if (axi_req_i.aw_valid && axi_rsp_o.aw_ready) begin
        burst = '{default: '0};
        burst.id = axi_req_i.aw.id;
        burst.addr = axi_req_i.aw.addr;
        burst.beats = int'(axi_req_i.aw.len) + 1;
        burst.resp[0] = pick_resp(burst.addr);
        injected_resp[1][burst.id] = burst.resp[0];
        aw_queue.push_back(burst);
        outstanding++;
        if (axi_req_i.aw.size != 3'd5 || axi_req_i.aw.burst != AxiBurstIncr) begin
          errors++;
          $error("slave: AW size %0d burst %0d", axi_req_i.aw.size, axi_req_i.aw.burst);
        end
      end
      if (axi_req_i.w_valid && axi_rsp_o.w_ready) begin
        w_queue.push_back('{data: axi_req_i.w.data, strb: axi_req_i.w.strb,
                          last: axi_req_i.w.last});
      end
      if (axi_req_i.ar_valid && axi_rsp_o.ar_ready) begin
        burst = '{default: '0};
        burst.id = axi_req_i.ar.id;
        burst.addr = axi_req_i.ar.addr;
        burst.beats = int'(axi_req_i.ar.len) + 1;
        burst.ready_cycle = cycle + $urandom_range(latency_max);
        burst.resp[0] = pick_resp(burst.addr);
        burst.resp[1] = (burst.beats > 1) ? pick_resp(burst.addr) : AxiRespOkay;
        injected_resp[0][burst.id] = burst.resp[0] | burst.resp[1];
        read_pending.push_back(burst);
        outstanding++;
        if (axi_req_i.ar.size != 3'd5 || axi_req_i.ar.burst != AxiBurstIncr) begin
          errors++;
          $error("slave: AR size %0d burst %0d", axi_req_i.ar.size, axi_req_i.ar.burst);
        end
      end
      if (outstanding > max_outstanding) max_outstanding = outstanding;

      // Response handshakes seen at this edge
      if (axi_rsp_o.b_valid && axi_req_i.b_ready) begin
        index = -1;
        foreach (write_pending[i]) begin
          if (index < 0 && write_pending[i].id == axi_rsp_o.b.id) index = i;
        end
        burst = write_pending[index];
        if (burst.resp[0] != AxiRespDecerr) begin
          for (int beat = 0; beat < burst.beats; beat++) begin
            beat_addr_t beat_addr;
            beat_t merged;
            beat_addr = beat_addr_t'(burst.addr >> 5) + beat_addr_t'(beat);
            merged = read_beat(beat_addr);
            for (int byte_index = 0; byte_index < 32; byte_index++) begin
              if (burst.strb[beat][byte_index]) begin
                merged[byte_index*8+:8] = burst.data[beat][byte_index*8+:8];
              end
            end
            memory[beat_addr] = merged;
          end
        end
        if (index != 0) reordered++;
        write_pending.delete(index);
        outstanding--;
        axi_rsp_o.b_valid <= 1'b0;
      end
      if (axi_rsp_o.r_valid && axi_req_i.r_ready) begin
        index = int'(read_current);
        read_pending[index].sent++;
        last_read_id   = int'(read_pending[index].id);
        last_read_open = (read_pending[index].sent < read_pending[index].beats);
        if (read_pending[index].sent == read_pending[index].beats) begin
          if (index != 0) reordered++;
          read_pending.delete(index);
          outstanding--;
        end
        axi_rsp_o.r_valid <= 1'b0;
      end

      // Pair W beats with their AW in order
      while (aw_queue.size() > 0 && w_queue.size() >= aw_queue[0].beats) begin
        burst = aw_queue.pop_front();
        for (int beat = 0; beat < burst.beats; beat++) begin
          w_beat_t w_beat;
          w_beat = w_queue.pop_front();
          burst.data[beat] = w_beat.data;
          burst.strb[beat] = w_beat.strb;
          if (w_beat.last != (beat == burst.beats - 1)) begin
            errors++;
            $error("slave: WLAST %0b on beat %0d of %0d", w_beat.last, beat, burst.beats);
          end
        end
        burst.ready_cycle = cycle + $urandom_range(latency_max);
        write_pending.push_back(burst);
      end

      // Next B, held until accepted
      if (!axi_rsp_o.b_valid || axi_req_i.b_ready) begin
        index = pick(write_pending);
        if (index >= 0 && $urandom_range(99) < response_percent) begin
          axi_rsp_o.b_valid <= 1'b1;
          axi_rsp_o.b.id <= write_pending[index].id;
          axi_rsp_o.b.resp <= write_pending[index].resp[0];
          if (write_pending[index].resp[0] == AxiRespSlverr) slverr_count++;
          if (write_pending[index].resp[0] == AxiRespDecerr) decerr_count++;
        end
      end

      // Next R beat, held until accepted; bursts of other IDs may interleave
      if (!axi_rsp_o.r_valid || axi_req_i.r_ready) begin
        if (last_read_open && !interleave) begin
          index = -1;
          foreach (read_pending[i]) begin
            if (index < 0 && read_pending[i].id == axi_id_t'(last_read_id)) index = i;
          end
        end else begin
          index = pick(read_pending);
        end
        if (index >= 0 && $urandom_range(99) < response_percent) begin
          if (!read_pending[index].sampled) begin
            for (int beat = 0; beat < read_pending[index].beats; beat++) begin
              read_pending[index].data[beat] = decode_hole(read_pending[index].addr) ? random_beat()
                  : read_beat(beat_addr_t'(read_pending[index].addr >> 5) + beat_addr_t'(beat));
            end
            read_pending[index].sampled = 1'b1;
          end
          if (last_read_open && read_pending[index].id != axi_id_t'(last_read_id)) interleaved++;
          read_current = index;
          axi_rsp_o.r_valid <= 1'b1;
          axi_rsp_o.r.id <= read_pending[index].id;
          axi_rsp_o.r.data <= read_pending[index].data[read_pending[index].sent];
          axi_rsp_o.r.resp <= read_pending[index].resp[read_pending[index].sent];
          axi_rsp_o.r.last <= (read_pending[index].sent + 1 == read_pending[index].beats);
          if (read_pending[index].resp[read_pending[index].sent] == AxiRespSlverr) slverr_count++;
          if (read_pending[index].resp[read_pending[index].sent] == AxiRespDecerr) decerr_count++;
        end
      end

      // Ready on the address and data channels, independent of valid
      axi_rsp_o.aw_ready <= ($urandom_range(99) < ready_percent);
      axi_rsp_o.w_ready  <= ($urandom_range(99) < ready_percent);
      axi_rsp_o.ar_ready <= ($urandom_range(99) < ready_percent);
    end
  end

  // Every response beat stays stable until accepted
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_o.b_valid && !axi_req_i.b_ready |=> $stable(
      axi_rsp_o.b
  ));
  assert property (@(posedge clk_i) disable iff (!rst_ni)
                   axi_rsp_o.r_valid && !axi_req_i.r_ready |=> $stable(
      axi_rsp_o.r
  ));

endmodule
