// Hand-written histories fed to the reference model, each with its verdict
module tb_selftest_ref_model;
  import lnc_pkg::*;
  import lnc_tb_pkg::*;
  import lnc_ref_model_pkg::*;

  localparam cfg_t Cfg = DefaultCfg;
  localparam addr_t LineBase = 40'h00_0004_0000;

  lnc_ref_model model;
  line_addr_t   line_a;
  line_data_t   initial_a;
  int unsigned  failures;
  int unsigned  scenarios;

  // Builders for port payloads

  function automatic core_request_t request(core_op_e op, int id, addr_t addr,
                                            logic [63:0] data = '0, amo_op_e amo = AmoAdd);
    core_request_t value;
    value = '0;
    value.op = op;
    value.id = core_id_t'(id);
    value.addr = addr;
    value.amo = amo;
    value.double_word = 1'b1;
    value.data = data;
    return value;
  endfunction

  function automatic core_response_t response(int id, core_rsp_kind_e kind, line_state_e state,
                                              line_data_t data = '0, bit sc_fail = 1'b0);
    core_response_t value;
    value.id = core_id_t'(id);
    value.kind = kind;
    value.state = state;
    value.sc_fail = sc_fail;
    value.data = data;
    return value;
  endfunction

  function automatic line_data_t with_word(line_data_t base, int unsigned offset,
                                           logic [63:0] word);
    return merge_bytes(base, place_word(offset, 8, word), size_mask(offset, 8));
  endfunction

  function automatic void wait_cycles(int unsigned count);
    repeat (count) model.tick();
  endfunction

  // Short forms of common port events

  function automatic void fill(int core, int id, core_op_e op, line_state_e state,
                               line_data_t data);
    model.core_request(core, request(op, id, LineBase));
    wait_cycles(3);
    model.core_response(core, response(id, RspFill, state, data), '0);
  endfunction

  function automatic void store(int core, int unsigned offset, logic [63:0] word);
    model.core_store(core, LineBase + addr_t'(offset), 8, word);
    wait_cycles(1);
  endfunction

  // Scenarios; each returns the text its violation must contain, or ""
  // when the history is legal

  // Cores in the order of their AMO responses, and the rank of each
  // response's old value in the store order
  localparam int AnswerOrder[8] = '{3, 0, 7, 1, 6, 2, 5, 4};
  localparam int OldRank[8] = '{2, 0, 5, 1, 7, 3, 6, 4};

  function automatic string scenario(int index, output string name);
    int answer_order[8];
    int old_rank[8];
    line_data_t after_x;
    line_data_t dma_data;
    lnc_ref_ticket ticket;
    lnc_ref_ticket reader;
    answer_order = AnswerOrder;
    old_rank = OldRank;
    after_x = with_word(initial_a, 0, 64'h1111_2222_3333_4444);
    dma_data = random_line();
    case (index)
      0: begin
        name = "two readers share the initial value";
        fill(0, 1, CoreReadShared, LineS, initial_a);
        fill(1, 1, CoreReadShared, LineS, initial_a);
        model.core_load_hit(0, LineBase, 8, initial_a);
        model.core_load_hit(1, LineBase + 40'd8, 8, initial_a);
        return "";
      end
      1: begin
        name = "ownership passes through a recall";
        fill(0, 2, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        model.core_lose(0, line_a, LineI, '0);
        fill(1, 3, CoreReadShared, LineS, after_x);
        model.core_load_hit(1, LineBase, 8, after_x);
        return "";
      end
      2: begin
        name = "a read in flight across a store may return the older value";
        model.core_request(1, request(CoreReadShared, 4, LineBase));
        fill(0, 2, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        model.core_response(1, response(4, RspFill, LineI, initial_a), '0);
        return "";
      end
      3: begin
        name = "a read issued after a store returns the older value";
        fill(0, 2, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        model.core_lose(0, line_a, LineI, '0);
        fill(1, 3, CoreReadShared, LineI, initial_a);
        return "never the latest";
      end
      4: begin
        name   = "a read during a DMA write sees the new data";
        ticket = model.dma_write_begin("dma", line_a, dma_data, '1);
        fill(1, 1, CoreReadShared, LineS, dma_data);
        model.dma_write_end(ticket, 1'b1);
        return "";
      end
      5: begin
        name   = "a read during a DMA write sees the old data, and the copy is recalled";
        ticket = model.dma_write_begin("dma", line_a, dma_data, '1);
        fill(1, 1, CoreReadShared, LineS, initial_a);
        model.dma_write_end(ticket, 1'b1);
        wait_cycles(100);
        model.core_load_hit(1, LineBase, 8, initial_a);
        model.core_lose(1, line_a, LineI, '0);
        wait_cycles(3000);
        return "";
      end
      6: begin
        name   = "a read after a completed DMA write returns the old data";
        ticket = model.dma_write_begin("dma", line_a, dma_data, '1);
        wait_cycles(5);
        model.dma_write_end(ticket, 1'b1);
        fill(1, 1, CoreReadShared, LineS, initial_a);
        return "never the latest";
      end
      7: begin
        name = "two AMOADDs answered with their old values, the second response first";
        model.core_request(0, request(CoreAmo, 1, LineBase, 64'd1));
        model.core_request(1, request(CoreAmo, 1, LineBase, 64'd2));
        wait_cycles(10);
        model.core_response(
            1, response(1, RspDone, LineI, with_word(initial_a, 0, initial_a[63:0] + 64'd1)), '0);
        model.core_response(0, response(1, RspDone, LineI, initial_a), '0);
        model.compare_memory(line_a, with_word(initial_a, 0, initial_a[63:0] + 64'd3));
        return "";
      end
      8: begin
        name = "an AMO answered with an old value the word never held";
        model.core_request(0, request(CoreAmo, 1, LineBase, 64'd1));
        wait_cycles(10);
        model.core_response(0, response(1, RspDone, LineI, with_word(initial_a, 0, 64'h77)), '0);
        return "no legal place";
      end
      9: begin
        name = "a misaligned LR and SC answered with Error leave the line alone";
        model.core_request(0, request(CoreLoadReserved, 5, LineBase + 40'd4));
        wait_cycles(4);
        model.core_response(0, response(5, RspError, LineI), '0);
        model.core_request(0, request(CoreStoreConditional, 6, LineBase + 40'd4, 64'h55));
        wait_cycles(4);
        model.core_response(0, response(6, RspError, LineI), '0);
        model.compare_memory(line_a, initial_a);
        return "";
      end
      10: begin
        name = "an LR answered with data the line never held";
        model.core_request(0, request(CoreLoadReserved, 5, LineBase));
        wait_cycles(4);
        model.core_response(0, response(5, RspDone, LineI, with_word(initial_a, 0, 64'h99)), '0);
        return "never the latest";
      end
      11: begin
        name = "an SC that succeeds without an LR";
        model.core_request(2, request(CoreStoreConditional, 6, LineBase, 64'h55));
        wait_cycles(4);
        model.core_response(2, response(6, RspDone, LineI, '0, 1'b0), '0);
        return "without a reservation";
      end
      12: begin
        name = "two cores hold the line M";
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        fill(1, 1, CoreReadUnique, LineM, initial_a);
        return "while core0 holds it M";
      end
      13: begin
        name = "an exclusive fill carries stale data";
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        model.core_lose(0, line_a, LineI, '0);
        model.core_request(1, request(CoreReadUnique, 1, LineBase));
        wait_cycles(2);
        model.core_response(1, response(1, RspFill, LineM, initial_a), '0);
        return "not the latest value";
      end
      14: begin
        name = "an S fill beside a Read-Write owner";
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        fill(1, 1, CoreReadShared, LineS, initial_a);
        return "filled S while core0 holds the line M";
      end
      15: begin
        name = "a full-line DMA write takes the line from a slow owner";
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        ticket = model.dma_write_begin("dma", line_a, dma_data, '1);
        wait_cycles(5);
        model.dma_write_end(ticket, 1'b1);
        model.core_load_hit(0, LineBase, 8, after_x);
        store(0, 8, 64'h9999);
        wait_cycles(20);
        model.core_lose(0, line_a, LineI, '0);
        fill(1, 1, CoreReadShared, LineS, dma_data);
        model.core_lose(1, line_a, LineI, '0);
        model.compare_memory(line_a, dma_data);
        return "";
      end
      16: begin
        name = "a partial DMA write completes while a core holds the line M";
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        ticket = model.dma_write_begin("dma", line_a, dma_data, 64'hff);
        wait_cycles(5);
        model.dma_write_end(ticket, 1'b1);
        return "no legal place";
      end
      17: begin
        name = "a sharer keeps its copy past the recall bound";
        fill(1, 1, CoreReadShared, LineS, initial_a);
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        wait_cycles(model.recall_grace + 200);
        return "still holds the line S";
      end
      18: begin
        name = "a sharer reads its stale copy and is recalled within the bound";
        fill(1, 1, CoreReadShared, LineS, initial_a);
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        wait_cycles(50);
        model.core_load_hit(1, LineBase, 8, initial_a);
        model.core_lose(1, line_a, LineI, '0);
        wait_cycles(model.recall_grace + 200);
        return "";
      end
      19: begin
        name = "a write-back is lost";
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        model.core_lose(0, line_a, LineI, '0);
        model.compare_memory(line_a, initial_a);
        return "memory holds";
      end
      20: begin
        name = "memory takes the write-back";
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        model.core_lose(0, line_a, LineI, '0);
        model.memory_write(line_a, after_x);
        model.compare_memory(line_a, after_x);
        return "";
      end
      21: begin
        name = "memory is written with a value the line never held";
        model.memory_write(line_a, random_line());
        return "never held";
      end
      22: begin
        name = "a request never completes";
        model.core_request(3, request(CoreReadShared, 9, LineBase));
        wait_cycles(model.request_timeout + 100);
        return "has not completed";
      end
      23: begin
        name = "a response for an id that is not outstanding";
        model.core_response(3, response(9, RspFill, LineS, initial_a), '0);
        return "no request outstanding";
      end
      24: begin
        name = "an Upgrade granted on a superseded copy";
        fill(0, 1, CoreReadShared, LineS, initial_a);
        fill(1, 1, CoreReadUnique, LineM, initial_a);
        store(1, 0, 64'h1111_2222_3333_4444);
        model.core_lose(1, line_a, LineI, '0);
        model.core_request(0, request(CoreUpgrade, 2, LineBase));
        wait_cycles(3);
        model.core_response(0, response(2, RspGrant, LineM), initial_a);
        return "not the latest value";
      end
      25: begin
        name = "an Upgrade granted on a current copy";
        fill(0, 1, CoreReadShared, LineS, initial_a);
        model.core_request(0, request(CoreUpgrade, 2, LineBase));
        wait_cycles(3);
        model.core_response(0, response(2, RspGrant, LineM), initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        model.core_load_hit(0, LineBase, 8, after_x);
        return "";
      end
      26: begin
        name = "a fill returns data the line never held";
        fill(0, 1, CoreReadShared, LineS, random_line());
        return "never the latest";
      end
      27: begin
        name   = "a DMA read overlapping a DMA write sees it";
        reader = model.dma_read_begin("dma read", line_a);
        ticket = model.dma_write_begin("dma", line_a, dma_data, '1);
        wait_cycles(3);
        model.dma_read_check(reader, dma_data, '1);
        model.dma_read_end(reader);
        model.dma_write_end(ticket, 1'b1);
        return "";
      end
      28: begin
        name   = "a DMA read returns half old and half new data";
        ticket = model.dma_write_begin("dma", line_a, dma_data, '1);
        reader = model.dma_read_begin("dma read", line_a);
        wait_cycles(3);
        model.dma_read_check(reader, {dma_data[511:256], initial_a[255:0]}, '1);
        model.dma_read_end(reader);
        model.dma_write_end(ticket, 1'b1);
        return "never the latest";
      end
      29: begin
        name = "a store without ownership";
        fill(0, 1, CoreReadShared, LineS, initial_a);
        store(0, 0, 64'h1);
        return "stored while holding the line S";
      end
      30: begin
        name = "a misaligned AMO answered with Error while another core holds the line M";
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        model.core_request(1, request(CoreAmo, 1, LineBase + 40'd4, 64'd1));
        wait_cycles(5);
        model.core_response(1, response(1, RspError, LineI), '0);
        store(0, 0, 64'h1111_2222_3333_4444);
        model.core_load_hit(0, LineBase, 8, after_x);
        model.core_lose(0, line_a, LineI, '0);
        model.compare_memory(line_a, after_x);
        return "";
      end
      31: begin
        name = "an error response where none was injected";
        model.core_request(0, request(CoreReadShared, 1, LineBase));
        wait_cycles(5);
        model.core_response(0, response(1, RspError, LineI), '0);
        return "completed with an error";
      end
      32: begin
        name = "a misaligned AMO answered with an old value";
        model.core_request(0, request(CoreAmo, 6, LineBase + 40'd4, 64'h55));
        wait_cycles(4);
        model.core_response(0, response(6, RspDone, LineI, initial_a), '0);
        return "not Error";
      end
      33: begin
        name = "a misaligned SC answered with Error whose data still reaches memory";
        model.core_request(0, request(CoreStoreConditional, 6, LineBase + 40'd4, 64'h55));
        wait_cycles(4);
        model.core_response(0, response(6, RspError, LineI), '0);
        model.compare_memory(line_a, with_word(initial_a, 0, 64'h55));
        return "memory holds";
      end
      34: begin
        name = "a ReadUnique answered with a Read-Only fill";
        fill(0, 1, CoreReadUnique, LineS, initial_a);
        return "answered with kind";
      end
      35: begin
        name = "a ReadShared answered with an E fill";
        fill(0, 1, CoreReadShared, LineE, initial_a);
        return "answered with kind";
      end
      36: begin
        name = "a ReadUnique answered with an E fill";
        fill(0, 1, CoreReadUnique, LineE, initial_a);
        return "answered with kind";
      end
      37: begin
        name = "an Upgrade granted E";
        fill(0, 1, CoreReadShared, LineS, initial_a);
        model.core_request(0, request(CoreUpgrade, 2, LineBase));
        wait_cycles(3);
        model.core_response(0, response(2, RspGrant, LineE), initial_a);
        return "answered with kind";
      end
      38: begin
        name = "a misaligned AMO answered with Error whose result still reaches memory";
        model.core_request(0, request(CoreAmo, 1, LineBase + 40'd4, 64'd1));
        wait_cycles(5);
        model.core_response(0, response(1, RspError, LineI), '0);
        model.compare_memory(line_a, with_word(initial_a, 0, initial_a[63:0] + 64'd1));
        return "memory holds";
      end
      39: begin
        name = "a Read-Only fill for this access only, then an Upgrade answered with data";
        fill(0, 1, CoreReadShared, LineI, initial_a);
        fill(1, 1, CoreReadShared, LineS, initial_a);
        model.core_lose(1, line_a, LineI, '0);
        fill(1, 2, CoreUpgrade, LineM, initial_a);
        store(1, 0, 64'h1111_2222_3333_4444);
        model.core_lose(1, line_a, LineS, after_x);
        fill(0, 3, CoreReadShared, LineS, after_x);
        model.core_load_hit(0, LineBase, 8, after_x);
        model.core_load_hit(1, LineBase, 8, after_x);
        return "";
      end
      40: begin
        name = "a sharer's Upgrade is granted after an AMO on the line failed";
        model.allow_error_responses = 1'b1;
        model.core_request(1, request(CoreAmo, 1, LineBase, 64'd1));
        wait_cycles(5);
        model.core_response(1, response(1, RspError, LineI), '0);
        fill(0, 1, CoreReadShared, LineS, initial_a);
        model.core_request(0, request(CoreUpgrade, 2, LineBase));
        wait_cycles(3);
        model.core_response(0, response(2, RspGrant, LineM), initial_a);
        return "";
      end
      41: begin
        name = "an owner keeps its own stores through a RecallShare after an AMO on the line failed";
        model.allow_error_responses = 1'b1;
        model.core_request(1, request(CoreAmo, 1, LineBase, 64'd1));
        wait_cycles(5);
        model.core_response(1, response(1, RspError, LineI), '0);
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        model.core_lose(0, line_a, LineS, after_x);
        wait_cycles(model.recall_grace + 200);
        return "";
      end
      42: begin
        name = "eight AMOADDs in flight at once, answered out of order";
        for (int c = 0; c < 8; c++) model.core_request(c, request(CoreAmo, 1, LineBase, 64'd1));
        wait_cycles(10);
        if (model.lines[line_a].candidates.size() > 2 * 8)
          model.violation($sformatf(
                          "%0d states for eight twin AMOs", model.lines[line_a].candidates.size()));
        for (int k = 0; k < 8; k++) begin
          model.core_response(
              answer_order[k], response(
              1, RspDone, LineI, with_word(initial_a, 0, initial_a[63:0] + 64'(old_rank[k]))), '0);
          wait_cycles(2);
        end
        model.compare_memory(line_a, with_word(initial_a, 0, initial_a[63:0] + 64'd8));
        return "";
      end
      43: begin
        name = "two AMOADDs answered with the same old value";
        model.core_request(0, request(CoreAmo, 1, LineBase, 64'd1));
        model.core_request(1, request(CoreAmo, 1, LineBase, 64'd1));
        wait_cycles(10);
        model.core_response(0, response(1, RspDone, LineI, initial_a), '0);
        model.core_response(1, response(1, RspDone, LineI, initial_a), '0);
        return "no legal place";
      end
      44: begin
        name = "eight AMOADDs, the last answered with an old value another already returned";
        for (int c = 0; c < 8; c++) model.core_request(c, request(CoreAmo, 1, LineBase, 64'd1));
        wait_cycles(10);
        for (int k = 0; k < 8; k++) begin
          model.core_response(answer_order[k], response(
                              1,
                              RspDone,
                              LineI,
                              with_word(
                                  initial_a,
                                  0,
                                  initial_a[63:0] + 64'(k == 7 ? old_rank[2] : old_rank[k]))
                              ), '0);
          wait_cycles(2);
        end
        return "no legal place";
      end
      45: begin
        name = "AMOADDs and an AMOSWAP beside a partial DMA write";
        model.core_request(0, request(CoreAmo, 1, LineBase, 64'd1));
        model.core_request(1, request(CoreAmo, 1, LineBase, 64'h55, AmoSwap));
        model.core_request(2, request(CoreAmo, 1, LineBase + 40'd8, 64'd1));
        ticket = model.dma_write_begin("dma", line_a, place_word(8, 8, 64'hd0d0), size_mask(8, 8));
        model.core_request(3, request(CoreAmo, 1, LineBase, 64'd1));
        wait_cycles(10);
        model.core_response(2, response(1, RspDone, LineI, with_word(initial_a, 0, 64'hd0d0)), '0);
        model.core_response(
            1, response(1, RspDone, LineI, with_word(initial_a, 0, initial_a[63:0] + 64'd1)), '0);
        model.core_response(0, response(1, RspDone, LineI, initial_a), '0);
        model.dma_write_end(ticket, 1'b1);
        model.core_response(3, response(1, RspDone, LineI, with_word(initial_a, 0, 64'h55)), '0);
        model.compare_memory(line_a, with_word(with_word(initial_a, 0, 64'h56), 8, 64'hd0d1));
        return "";
      end
      46: begin
        name = "an AMOADD issued after a twin's place was fixed claims that place";
        model.core_request(0, request(CoreAmo, 1, LineBase, 64'd1));
        model.core_request(1, request(CoreAmo, 1, LineBase, 64'd1));
        wait_cycles(10);
        model.core_response(
            1, response(1, RspDone, LineI, with_word(initial_a, 0, initial_a[63:0] + 64'd1)), '0);
        model.core_request(2, request(CoreAmo, 1, LineBase, 64'd1));
        wait_cycles(10);
        model.core_response(2, response(1, RspDone, LineI, initial_a), '0);
        return "no legal place";
      end
      47: begin
        name = "a line stays checked after an AMO on it failed";
        model.allow_error_responses = 1'b1;
        model.core_request(1, request(CoreAmo, 1, LineBase, 64'd1));
        wait_cycles(5);
        model.core_response(1, response(1, RspError, LineI), '0);
        fill(0, 1, CoreReadShared, LineS, random_line());
        return "never the latest";
      end
      48: begin
        name = "an AMO answered with an error whose result still reaches memory";
        model.allow_error_responses = 1'b1;
        model.core_request(1, request(CoreAmo, 1, LineBase, 64'd1));
        wait_cycles(5);
        model.core_response(1, response(1, RspError, LineI), '0);
        model.compare_memory(line_a, with_word(initial_a, 0, initial_a[63:0] + 64'd1));
        return "memory holds";
      end
      49: begin
        name = "a fill that timed out loses an owner's stores";
        model.allow_error_responses = 1'b1;
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        model.core_lose(0, line_a, LineI, '0);
        model.core_request(1, request(CoreReadUnique, 1, LineBase));
        wait_cycles(20);
        model.core_response(1, response(1, RspError, LineI), '0);
        fill(2, 1, CoreReadShared, LineS, initial_a);
        return "never the latest";
      end
      50: begin
        name = "a fill that timed out keeps an owner's stores in the line";
        model.allow_error_responses = 1'b1;
        fill(0, 1, CoreReadUnique, LineM, initial_a);
        store(0, 0, 64'h1111_2222_3333_4444);
        model.core_lose(0, line_a, LineI, '0);
        model.core_request(1, request(CoreReadUnique, 1, LineBase));
        wait_cycles(20);
        model.core_response(1, response(1, RspError, LineI), '0);
        fill(2, 1, CoreReadShared, LineS, after_x);
        model.core_lose(2, line_a, LineI, '0);
        model.compare_memory(line_a, after_x);
        return "";
      end
      default: begin
        name = "";
        return "";
      end
    endcase
  endfunction

  initial begin
    string name;
    string expected;
    failures = 0;
    scenarios = 0;
    line_a = line_of(LineBase);
    initial_a = initial_line(line_a);

    for (int index = 0;; index++) begin
      model = new(Cfg);
      model.quiet = 1'b1;
      model.recall_grace = 1000;
      model.request_timeout = 4000;
      expected = scenario(index, name);
      if (name == "") break;
      scenarios++;
      model.report_outstanding();

      if (expected == "") begin
        if (model.violation_count != 0) begin
          failures++;
          $error("legal history '%s' was flagged: %s", name, model.violations[0]);
        end else begin
          $display("legal: %s: accepted", name);
        end
      end else begin
        bit found;
        found = 1'b0;
        foreach (model.violations[i]) if (has_text(model.violations[i], expected)) found = 1'b1;
        if (!found) begin
          failures++;
          $error("illegal history '%s' was not flagged with '%s' (%0d other violations)", name,
                 expected, model.violation_count);
          foreach (model.violations[i]) $display("  got: %s", model.violations[i]);
        end else begin
          $display("illegal: %s: flagged: %s", name, model.violations[0]);
        end
      end
    end

    $display("ref model self-test: %0d histories, %0d misjudged", scenarios, failures);
    if (failures == 0 && scenarios > 0) $display("TEST PASSED");
    else $error("ref model self-test failed");
    $finish;
  end

endmodule
