// Behavioural stand-in for lnc_cluster with the same ports
//
// One engine serves one request at a time, core or DMA, against a
// directory of the states it granted. It recalls the other holders before
// every grant, keeps line data of its own and writes every change through
// to the home memories. It exists only to run the top-level testbench
// before the design does.
//
// At its ports it follows the interface specification: rst_ni is
// synchronized and the logic leaves reset two edges after it rises; the
// ring stamp (3 x num_frames cycles) is followed by each home zeroing its
// state region, one 32-byte write per 128 lines of its memory, and core
// and DMA ready stay low until every home is done. ReadShared is filled S,
// ReadUnique filled M, Upgrade granted (or filled M when the copy is gone),
// the L1 is never given E. AMO, LR and SC are done on the engine's own copy
// after every L1 copy is recalled, and end in Error only when misaligned or
// outside memory.
module lnc_tb_ideal_cluster #(
    parameter lnc_pkg::cfg_t Cfg = lnc_pkg::DefaultCfg,
    parameter type core_req_t = lnc_pkg::core_req_t,
    parameter type core_rsp_t = lnc_pkg::core_rsp_t,
    parameter type axi_req_t = lnc_pkg::axi_req_t,
    parameter type axi_rsp_t = lnc_pkg::axi_rsp_t,
    parameter type apb_req_t = lnc_pkg::apb_req_t,
    parameter type apb_rsp_t = lnc_pkg::apb_rsp_t
) (
    input  logic      clk_i,
    input  logic      rst_ni,
    input  core_req_t core_req_i[Cfg.num_nodes],
    output core_rsp_t core_rsp_o[Cfg.num_nodes],
    output axi_req_t  mem_req_o [Cfg.num_homes],
    input  axi_rsp_t  mem_rsp_i [Cfg.num_homes],
    input  axi_req_t  dma_req_i,
    output axi_rsp_t  dma_rsp_o,
    input  apb_req_t  apb_req_i,
    output apb_rsp_t  apb_rsp_o,
    output logic      irq_o
);
  import lnc_pkg::*;
  import lnc_tb_pkg::*;

  localparam int unsigned Nodes = Cfg.num_nodes;
  localparam int unsigned Homes = Cfg.num_homes;
  // State-region writes of each home: one per 128 lines of its memory
  localparam longint InitWrites = (longint'(1) << (Cfg.mem_bytes_log2 - LineOffsetWidth - 7)) / Homes;

  // Directory and line data
  line_state_e dir[line_addr_t][Nodes];
  line_data_t lines[line_addr_t];
  bit dirty[line_addr_t];
  core_release_t answers[Nodes][$];
  bit ready;

  // LR reservations, lost to any other agent's write of the line
  bit reserved[Nodes];
  line_addr_t reserved_line[Nodes];

  function automatic void drop_reservations(int node, line_addr_t line);
    for (int n = 0; n < Nodes; n++) if (n != node && reserved_line[n] == line) reserved[n] = 1'b0;
  endfunction

  // rst_ni is synchronized: the logic leaves reset two edges after it rises
  logic [1:0] reset_sync;
  logic rst_n;

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) reset_sync <= '0;
    else reset_sync <= {reset_sync[0], 1'b1};
  end

  assign rst_n = reset_sync[1];

  // The logic below enters reset with rst_ni at once, whatever the
  // synchronizer held before, and leaves it with rst_n

  // Homes that have zeroed their state region
  logic [Homes-1:0] home_done;

  // Planted faults that the testbench must catch: 1 leaves sharers of a
  // written line alone, 2 drops L1 write-back data, 3 serves reads without
  // recalling the owner, 4 lets every SC succeed
  int fault;
  initial if (!$value$plusargs("ideal_fault=%d", fault)) fault = 0;

  // Engine-driven outputs, merged with the ready signals of the taker processes
  core_rsp_t core_q[Nodes];
  logic release_ready[Nodes];
  axi_rsp_t dma_q;
  logic dma_aw_ready;
  logic dma_w_ready;
  logic dma_ar_ready;

  for (genvar n = 0; n < Nodes; n++) begin : g_core
    always_comb begin
      core_rsp_o[n] = core_q[n];
      core_rsp_o[n].rel_ready = release_ready[n];
    end
  end

  always_comb begin
    dma_rsp_o = dma_q;
    dma_rsp_o.aw_ready = dma_aw_ready;
    dma_rsp_o.w_ready = dma_w_ready;
    dma_rsp_o.ar_ready = dma_ar_ready;
  end

  assign irq_o = 1'b0;

  function automatic void touch(line_addr_t line);
    if (!dir.exists(line)) for (int n = 0; n < Nodes; n++) dir[line][n] = LineI;
  endfunction

  // Releases are taken every cycle; recall answers wait for the engine
  always @(posedge clk_i or negedge rst_ni or negedge rst_n) begin
    if (!rst_ni || !rst_n) begin
      for (int n = 0; n < Nodes; n++) begin
        release_ready[n] <= 1'b0;
        answers[n].delete();
      end
    end else begin
      for (int n = 0; n < Nodes; n++) begin
        release_ready[n] <= ready;
        if (core_req_i[n].rel_valid && release_ready[n]) begin
          core_release_t item;
          item = core_req_i[n].rel;
          touch(item.line);
          case (item.kind)
            ReleaseWriteBack, ReleaseEvict: begin
              if (item.kind == ReleaseWriteBack && fault != 2) begin
                lines[item.line] = item.data;
                dirty[item.line] = 1'b1;
              end
              dir[item.line][n] = LineI;
            end
            default: answers[n].push_back(item);
          endcase
        end
      end
    end
  end

  // Memory side

  task automatic memory_write(line_addr_t line);
    int home;
    home = line_home(Cfg, line);
    mem_req_o[home].aw_valid <= 1'b1;
    mem_req_o[home].aw <= '{
        id: '0,
        addr: addr_of(line),
        len: 8'd1,
        size: 3'd5,
        burst: AxiBurstIncr,
        lock: 1'b0,
        cache: 4'b0011,
        prot: 3'b000,
        qos: 4'h0
    };
    do @(posedge clk_i); while (!mem_rsp_i[home].aw_ready);
    mem_req_o[home].aw_valid <= 1'b0;
    for (int beat = 0; beat < 2; beat++) begin
      mem_req_o[home].w_valid <= 1'b1;
      mem_req_o[home].w <= '{data: lines[line][beat*256+:256], strb: '1, last: beat == 1};
      do @(posedge clk_i); while (!mem_rsp_i[home].w_ready);
    end
    mem_req_o[home].w_valid <= 1'b0;
    mem_req_o[home].b_ready <= 1'b1;
    do @(posedge clk_i); while (!mem_rsp_i[home].b_valid);
    mem_req_o[home].b_ready <= 1'b0;
    dirty[line] = 1'b0;
  endtask

  // A write-back may land while the read is out, and then it wins
  task automatic memory_read(line_addr_t line, output bit error);
    int home;
    line_data_t value;
    home  = line_home(Cfg, line);
    error = 1'b0;
    mem_req_o[home].ar_valid <= 1'b1;
    mem_req_o[home].ar <= '{
        id: '0,
        addr: addr_of(line),
        len: 8'd1,
        size: 3'd5,
        burst: AxiBurstIncr,
        lock: 1'b0,
        cache: 4'b0011,
        prot: 3'b000,
        qos: 4'h0
    };
    do @(posedge clk_i); while (!mem_rsp_i[home].ar_ready);
    mem_req_o[home].ar_valid <= 1'b0;
    mem_req_o[home].r_ready  <= 1'b1;
    for (int beat = 0; beat < 2; beat++) begin
      do @(posedge clk_i); while (!mem_rsp_i[home].r_valid);
      value[beat*256+:256] = mem_rsp_i[home].r.data;
      if (mem_rsp_i[home].r.resp != AxiRespOkay) error = 1'b1;
    end
    mem_req_o[home].r_ready <= 1'b0;
    if (!error && !lines.exists(line)) lines[line] = value;
  endtask

  // Line k of home h's share of the state region (the top 1/256 of memory)
  function automatic line_addr_t state_line(int home, longint index);
    line_addr_t base;
    base = line_of(state_region_base(Cfg));
    if (Homes == 1) return base + line_addr_t'(index);
    return base + line_addr_t'(((index >> 1) << 2) + (home << 1) + (index & 1));
  endfunction

  // Initialization: every home zeroes its state region through its memory
  // port, 32 bytes a write, with AW and W together and B taken every cycle
  task automatic init_homes();
    longint issued[Homes];
    longint acked[Homes];
    bit aw_pend[Homes];
    bit w_pend[Homes];
    bit all_done;
    for (int h = 0; h < Homes; h++) begin
      issued[h]  = 0;
      acked[h]   = 0;
      aw_pend[h] = 1'b0;
      w_pend[h]  = 1'b0;
      mem_req_o[h].b_ready <= 1'b1;
    end
    forever begin
      for (int h = 0; h < Homes; h++) begin
        if (!aw_pend[h] && !w_pend[h] && issued[h] < InitWrites) begin
          mem_req_o[h].aw_valid <= 1'b1;
          mem_req_o[h].aw <= '{
              id: '0,
              addr: addr_of(state_line(h, issued[h] >> 1)) + addr_t'((issued[h] & 1) * 32),
              len: 8'd0,
              size: 3'd5,
              burst: AxiBurstIncr,
              lock: 1'b0,
              cache: 4'b0011,
              prot: 3'b000,
              qos: 4'h0
          };
          mem_req_o[h].w_valid <= 1'b1;
          mem_req_o[h].w <= '{data: '0, strb: '1, last: 1'b1};
          aw_pend[h] = 1'b1;
          w_pend[h]  = 1'b1;
          issued[h]++;
        end else begin
          if (!aw_pend[h]) mem_req_o[h].aw_valid <= 1'b0;
          if (!w_pend[h]) mem_req_o[h].w_valid <= 1'b0;
        end
      end
      @(posedge clk_i);
      all_done = 1'b1;
      for (int h = 0; h < Homes; h++) begin
        if (aw_pend[h] && mem_rsp_i[h].aw_ready) aw_pend[h] = 1'b0;
        if (w_pend[h] && mem_rsp_i[h].w_ready) w_pend[h] = 1'b0;
        if (mem_rsp_i[h].b_valid) acked[h]++;
        if (acked[h] == InitWrites && !home_done[h]) begin
          home_done[h] <= 1'b1;
          mem_req_o[h].b_ready <= 1'b0;
        end
        if (acked[h] < InitWrites) all_done = 1'b0;
      end
      if (all_done) break;
    end
    for (int h = 0; h < Homes; h++) begin
      mem_req_o[h].aw_valid <= 1'b0;
      mem_req_o[h].w_valid  <= 1'b0;
    end
  endtask

  task automatic fetch(line_addr_t line, output bit error);
    error = 1'b0;
    if (!lines.exists(line)) memory_read(line, error);
  endtask

  // Recall one core and wait for its answer
  task automatic recall(int node, line_addr_t line, recall_kind_e kind);
    core_release_t item;
    core_q[node].rcl_valid <= 1'b1;
    core_q[node].rcl <= '{kind: kind, line: line};
    do @(posedge clk_i); while (!core_req_i[node].rcl_ready);
    core_q[node].rcl_valid <= 1'b0;
    while (answers[node].size() == 0) @(posedge clk_i);
    item = answers[node].pop_front();
    if (item.line != line) $error("ideal cluster: core%0d answered a recall of another line", node);
    if (item.kind == ReleaseData && item.dirty) begin
      lines[line] = item.data;
      dirty[line] = 1'b1;
    end
    case (kind)
      RecallInvalidate: dir[line][node] = LineI;
      RecallShare: if (dir[line][node] != LineI) dir[line][node] = LineS;
      default: ;
    endcase
  endtask

  task automatic recall_others(int node, line_addr_t line, recall_kind_e kind, bit owners_only);
    for (int n = 0; n < Nodes; n++) begin
      if (n == node || dir[line][n] == LineI) continue;
      if (owners_only && dir[line][n] == LineS) continue;
      recall(n, line, kind);
    end
  endtask

  // A core may keep several requests to one line open, so the fill of an
  // earlier one can reach its L1 after it sent this one. Its own copy is
  // recalled where the request needs the line back or its latest data.
  task automatic recall_own(int node, line_addr_t line, core_op_e op);
    if (dir[line][node] == LineI) return;
    case (op)
      CoreReadShared, CoreReadUnique, CoreUpgrade:
      if (dir[line][node] == LineM) recall(node, line, RecallShare);
      CoreCleanLine: recall(node, line, RecallShare);
      default: recall(node, line, RecallInvalidate);
    endcase
  endtask

  task automatic respond(int node, core_response_t value);
    core_q[node].rsp_valid <= 1'b1;
    core_q[node].rsp <= value;
    do @(posedge clk_i); while (!core_req_i[node].rsp_ready);
    core_q[node].rsp_valid <= 1'b0;
  endtask

  // Atomics on the engine's copy, with every L1 copy recalled first
  task automatic serve_atomic(int node, core_request_t request, core_response_t value);
    line_addr_t line;
    int unsigned size;
    int unsigned offset;
    logic [63:0] old;
    bit error;
    line   = line_of(request.addr);
    size   = request.double_word ? 8 : 4;
    offset = offset_of(request.addr);
    if (request.addr % size != 0 || !in_memory(
            Cfg, request.addr
        ) || in_state_region(
            Cfg, request.addr
        )) begin
      value.kind = RspError;
      respond(node, value);
      return;
    end
    recall_others(node, line, RecallInvalidate, 1'b0);
    recall_own(node, line, request.op);
    fetch(line, error);
    if (error) begin
      value.kind = RspError;
      respond(node, value);
      return;
    end
    old = take_word(lines[line], offset, size);
    value.data = '0;
    value.data[63:0] = request.double_word ? old : {{32{old[31]}}, old[31:0]};
    case (request.op)
      CoreAmo: begin
        lines[line] = merge_bytes(
            lines[line],
            place_word(
                offset,
                size,
                amo_result(
                    request.amo,
                    old,
                    request_word(
                        request.data, request.double_word
                    ),
                    request.double_word)
            ),
            size_mask(
                offset, size)
        );
        dirty[line] = 1'b1;
        drop_reservations(node, line);
      end
      CoreLoadReserved: begin
        reserved[node] = 1'b1;
        reserved_line[node] = line;
      end
      default: begin
        value.sc_fail = !(reserved[node] && reserved_line[node] == line) && fault != 4;
        value.data = '0;
        value.data[0] = value.sc_fail;
        if (!value.sc_fail) begin
          lines[line] = merge_bytes(lines[line], place_word(offset, size, request.data),
                                    size_mask(offset, size));
          dirty[line] = 1'b1;
          drop_reservations(node, line);
        end
        reserved[node] = 1'b0;
      end
    endcase
    if (dirty.exists(line) && dirty[line]) memory_write(line);
    respond(node, value);
  endtask

  // One core request from start to end
  task automatic serve_core(int node, core_request_t request);
    core_response_t value;
    line_addr_t line;
    bit error;
    line = line_of(request.addr);
    touch(line);
    value = '0;
    value.id = request.id;
    value.kind = RspDone;
    value.state = LineI;

    if (request.op inside {CoreAmo, CoreLoadReserved, CoreStoreConditional}) begin
      serve_atomic(node, request, value);
      return;
    end

    case (request.op)
      CoreReadShared: if (fault != 3) recall_others(node, line, RecallShare, 1'b1);
      CoreCleanLine: recall_others(node, line, RecallShare, 1'b1);
      default: recall_others(node, line, RecallInvalidate, fault == 1);
    endcase
    recall_own(node, line, request.op);
    fetch(line, error);
    if (error) begin
      value.kind = RspError;
      respond(node, value);
      return;
    end

    case (request.op)
      // The L1 is never given E, even when no other core holds the line
      CoreReadShared: begin
        value.kind = RspFill;
        value.state = LineS;
        value.data = lines[line];
        dir[line][node] = LineS;
      end
      CoreReadUnique, CoreUpgrade: begin
        drop_reservations(node, line);
        value.kind = (request.op == CoreUpgrade && dir[line][node] == LineS) ? RspGrant : RspFill;
        value.state = LineM;
        value.data = lines[line];
        dir[line][node] = LineM;
      end
      default: ;
    endcase
    if (dirty.exists(line) && dirty[line]) memory_write(line);
    respond(node, value);
  endtask

  // DMA slave: one burst at a time, each line made coherent first
  axi_ax_t dma_aw[$];
  axi_w_t  dma_w [$];
  axi_ax_t dma_ar[$];

  always @(posedge clk_i or negedge rst_ni or negedge rst_n) begin
    if (!rst_ni || !rst_n) begin
      dma_aw.delete();
      dma_w.delete();
      dma_ar.delete();
      dma_aw_ready <= 1'b0;
      dma_w_ready  <= 1'b0;
      dma_ar_ready <= 1'b0;
    end else begin
      if (dma_req_i.aw_valid && dma_aw_ready) dma_aw.push_back(dma_req_i.aw);
      if (dma_req_i.w_valid && dma_w_ready) dma_w.push_back(dma_req_i.w);
      if (dma_req_i.ar_valid && dma_ar_ready) dma_ar.push_back(dma_req_i.ar);
      dma_aw_ready <= ready && dma_aw.size() < 4;
      dma_w_ready  <= ready && dma_w.size() < 64;
      dma_ar_ready <= ready && dma_ar.size() < 4;
    end
  end

  // SLVERR for a burst the bridge does not take (FIXED, reserved type,
  // WRAP of an illegal length or alignment, beats above 32 bytes), which
  // wins over DECERR for any line outside memory or in a state region
  function automatic logic [1:0] dma_check(axi_ax_t ax);
    if (ax.burst inside {AxiBurstFixed, 2'b11} || ax.size > 3'd5) return AxiRespSlverr;
    if (ax.burst == AxiBurstWrap && (!(ax.len inside {8'd1, 8'd3, 8'd7, 8'd15}) ||
                                     (ax.addr & addr_t'(axi_bytes(
            ax.size
        ) - 1)) != 0)) begin
      return AxiRespSlverr;
    end
    for (int n = 0; n <= int'(ax.len); n++) begin
      addr_t addr;
      addr = axi_beat_addr(ax, n);
      if (!in_memory(Cfg, addr) || in_state_region(Cfg, addr)) return AxiRespDecerr;
    end
    return AxiRespOkay;
  endfunction

  // The bytes of one burst that fall in one line are written together
  task automatic serve_dma_write();
    axi_ax_t ax;
    axi_w_t beats[$];
    logic [1:0] resp;
    bit error;
    line_addr_t order[$];
    line_data_t data[line_addr_t];
    line_mask_t mask[line_addr_t];
    ax = dma_aw.pop_front();
    while (dma_w.size() <= int'(ax.len)) @(posedge clk_i);
    for (int n = 0; n <= int'(ax.len); n++) beats.push_back(dma_w.pop_front());
    resp = dma_check(ax);
    if (resp == AxiRespOkay) begin
      for (int n = 0; n <= int'(ax.len); n++) begin
        addr_t base;
        line_addr_t line;
        axi_strb_t strobes;
        int unsigned half;
        base = axi_lane_base(ax, n);
        line = line_of(base);
        half = offset_of(base) / AxiStrbWidth;
        strobes = beats[n].strb & axi_beat_lanes(ax, n);
        if (!data.exists(line)) begin
          order.push_back(line);
          data[line] = '0;
          mask[line] = '0;
        end
        for (int b = 0; b < AxiStrbWidth; b++) begin
          if (strobes[b]) begin
            data[line][(half*AxiStrbWidth+b)*8+:8] = beats[n].data[b*8+:8];
            mask[line][half*AxiStrbWidth+b] = 1'b1;
          end
        end
      end
      foreach (order[i]) begin
        line_addr_t line;
        line = order[i];
        touch(line);
        drop_reservations(-1, line);
        recall_others(-1, line, RecallInvalidate, 1'b0);
        fetch(line, error);
        if (error) begin
          resp = AxiRespSlverr;
        end else begin
          lines[line] = merge_bytes(lines[line], data[line], mask[line]);
          dirty[line] = 1'b1;
          memory_write(line);
        end
      end
    end
    dma_q.b_valid <= 1'b1;
    dma_q.b <= '{id: ax.id, resp: resp};
    do @(posedge clk_i); while (!dma_req_i.b_ready);
    dma_q.b_valid <= 1'b0;
  endtask

  // Every beat is gathered before the first is sent. Each cycle then
  // makes one nonblocking write to the R channel, because two writes to a
  // struct member in one time step did not keep the last value in one of
  // the simulators.
  task automatic serve_dma_read();
    axi_ax_t ax;
    logic [1:0] resp;
    bit error;
    axi_data_t data[$];
    logic [1:0] beat_resp[$];
    bit failed[line_addr_t];
    ax   = dma_ar.pop_front();
    resp = dma_check(ax);
    for (int n = 0; n <= int'(ax.len); n++) begin
      addr_t base;
      line_addr_t line;
      int unsigned half;
      base = axi_lane_base(ax, n);
      line = line_of(base);
      half = offset_of(base) / AxiStrbWidth;
      data.push_back('0);
      beat_resp.push_back(resp);
      if (resp == AxiRespOkay && failed.exists(line)) begin
        beat_resp[n] = AxiRespSlverr;
      end else if (resp == AxiRespOkay) begin
        touch(line);
        recall_others(-1, line, RecallFetch, 1'b1);
        fetch(line, error);
        if (error) begin
          beat_resp[n] = AxiRespSlverr;
          failed[line] = 1'b1;
        end else data[n] = lines[line][half*256+:256];
        if (dirty.exists(line) && dirty[line]) memory_write(line);
      end
    end
    for (int n = 0; n <= int'(ax.len); n++) begin
      dma_q.r_valid <= 1'b1;
      dma_q.r <= '{id: ax.id, data: data[n], resp: beat_resp[n], last: n == int'(ax.len)};
      do @(posedge clk_i); while (!dma_req_i.r_ready);
    end
    dma_q.r_valid <= 1'b0;
  endtask

  // Identification, initialization, error status, interrupt enable and
  // counter control only; every other offset answers PSLVERR
  logic [31:0] irq_enable;
  logic [31:0] counter_control;
  logic [Homes-1:0] home_init;

  function automatic bit apb_read(logic [ApbAddrWidth-1:0] addr, output logic [31:0] value);
    value = '0;
    case (addr)
      12'h000: value = 32'h4c4e_4352;
      12'h004: value = 32'h0001_0000;
      12'h018: value = counter_control;
      12'h01c: value = 32'(home_init);
      12'h020: value = '0;
      12'h024: value = irq_enable;
      12'h080, 12'h084, 12'h088, 12'h08c: value = '0;
      default: return 1'b0;
    endcase
    return 1'b1;
  endfunction

  // One wait state: the request is captured in the first cycle with PSEL
  // high and no transfer in progress (normally the setup cycle), a write
  // takes effect at the end of the first access cycle, and PREADY is high
  // in the second with the read value of the end of the setup cycle
  logic apb_busy;
  logic apb_access;
  logic apb_write;
  logic apb_known;
  logic [ApbAddrWidth-1:0] apb_addr;
  logic [31:0] apb_wdata;
  logic [31:0] apb_value;

  always @(posedge clk_i or negedge rst_ni or negedge rst_n) begin
    if (!rst_ni || !rst_n) begin
      apb_rsp_o <= '0;
      irq_enable <= '0;
      counter_control <= 32'h1;
      home_init <= '0;
      apb_busy <= 1'b0;
      apb_access <= 1'b0;
      apb_write <= 1'b0;
      apb_known <= 1'b0;
      apb_addr <= '0;
      apb_wdata <= '0;
      apb_value <= '0;
    end else begin
      logic [31:0] value;
      bit known;
      // The init_done event is registered before HOME_INIT shows it
      home_init <= home_done;
      apb_rsp_o.pready <= 1'b0;
      apb_rsp_o.pslverr <= 1'b0;
      apb_rsp_o.prdata <= '0;
      if (!apb_busy) begin
        if (apb_req_i.psel) begin
          known = apb_read(apb_req_i.paddr, value);
          if (apb_req_i.pwrite && !(apb_req_i.paddr inside {12'h018, 12'h024})) known = 1'b0;
          apb_busy   <= 1'b1;
          apb_access <= 1'b0;
          apb_write  <= apb_req_i.pwrite;
          apb_known  <= known;
          apb_addr   <= apb_req_i.paddr;
          apb_wdata  <= apb_req_i.pwdata;
          apb_value  <= value;
        end
      end else if (!apb_access) begin
        apb_access <= 1'b1;
        apb_rsp_o.pready <= 1'b1;
        apb_rsp_o.pslverr <= !apb_known;
        apb_rsp_o.prdata <= (apb_known && !apb_write) ? apb_value : '0;
        if (apb_write && apb_known) begin
          if (apb_addr == 12'h024) irq_enable <= apb_wdata;
          else counter_control <= {31'h0, apb_wdata[0]};
        end
      end else begin
        apb_busy   <= 1'b0;
        apb_access <= 1'b0;
      end
    end
  end

  // Engine
  int next_node;

  initial begin
    ready = 1'b0;
    home_done = '0;
    next_node = 0;
    for (int n = 0; n < Nodes; n++) core_q[n] = '0;
    for (int h = 0; h < Homes; h++) mem_req_o[h] = '0;
    dma_q = '0;
    forever begin
      @(posedge clk_i);
      if (!rst_n) begin
        ready = 1'b0;
        home_done <= '0;
        continue;
      end
      if (!ready) begin
        // The ring master stamps the ring in one loop, then the homes
        // zero their state regions; the ports open once all are done
        repeat (3 * Cfg.num_frames - 1) @(posedge clk_i);
        init_homes();
        ready = 1'b1;
        continue;
      end
      if (dma_aw.size() > 0) begin
        serve_dma_write();
      end else if (dma_ar.size() > 0) begin
        serve_dma_read();
      end else begin
        for (int i = 0; i < Nodes; i++) begin
          int node;
          node = (next_node + i) % Nodes;
          if (core_req_i[node].req_valid) begin
            core_request_t request;
            request = core_req_i[node].req;
            core_q[node].req_ready <= 1'b1;
            @(posedge clk_i);
            core_q[node].req_ready <= 1'b0;
            next_node = (node + 1) % Nodes;
            serve_core(node, request);
            break;
          end
        end
      end
    end
  end

endmodule
