// Core and L1 of one node for the proofs, on two lines with narrowed data
module lnc_cluster_formal_core #(
    parameter int unsigned DataBits = 2,
    parameter int unsigned Stall = 4
) (
    input  logic                               clk_i,
    input  logic                               rst_ni,
    input  lnc_pkg::line_addr_t [         1:0] line_i,
    output lnc_pkg::core_req_t                 req_o,
    input  lnc_pkg::core_rsp_t                 rsp_i,
    // Free choices of the solver
    input  logic                               issue_i,
    input  logic                               issue_line_i,
    input  lnc_pkg::core_op_e                  issue_op_i,
    input  logic                               evict_i,
    input  logic                               evict_line_i,
    input  logic                               store_i,
    input  logic                               store_line_i,
    input  logic                [DataBits-1:0] store_value_i,
    input  logic                               rsp_ready_i,
    input  logic                               rcl_ready_i
);

  import lnc_pkg::*;

  typedef logic [DataBits-1:0] value_t;
  localparam int unsigned StallWidth = $clog2(Stall + 1);

  line_state_e   [           1:0] l1_q;
  value_t        [           1:0] data_q;
  logic          [           1:0] busy_q;
  core_op_e      [           1:0] op_q;
  logic                           req_valid_q;
  core_request_t                  req_q;
  // Releases wait in order, an eviction or recall answer behind another
  logic          [           1:0] rel_count_q;
  core_release_t [           1:0] rel_q;
  logic                           rel_valid_q;
  logic          [StallWidth-1:0] rsp_wait_q;
  logic          [StallWidth-1:0] rcl_wait_q;

  // Handshakes, with ready forced after Stall cycles of waiting
  logic                           rsp_ready;
  logic                           rcl_ready;
  logic                           req_fire;
  logic                           rsp_fire;
  logic                           rcl_fire;
  logic                           rel_fire;

  assign rsp_ready = rsp_ready_i || rsp_wait_q == StallWidth'(Stall);
  assign rel_valid_q = rel_count_q != '0;
  assign rcl_ready = (rcl_ready_i || rcl_wait_q == StallWidth'(Stall)) && rel_count_q != 2'd2;
  assign req_fire = req_valid_q && rsp_i.req_ready;
  assign rsp_fire = rsp_i.rsp_valid && rsp_ready;
  assign rcl_fire = rsp_i.rcl_valid && rcl_ready;
  assign rel_fire = rel_valid_q && rsp_i.rel_ready;

  always_comb begin
    req_o           = '0;
    req_o.req_valid = req_valid_q;
    req_o.req       = req_q;
    req_o.rel_valid = rel_valid_q;
    req_o.rel       = rel_q[0];
    req_o.rsp_ready = rsp_ready;
    req_o.rcl_ready = rcl_ready;
  end

  logic answer_line;
  logic reply_line;

  assign answer_line = rsp_i.rcl.line == line_i[1];
  assign reply_line = rsp_i.rsp.id[0];

  // Requests the core model would send: loads miss from I, stores from I or
  // S, maintenance once the L1 has given the line back
  logic issue_ok;
  logic issue_now;
  logic releasing;

  // A request waits until every release of its line has been taken,
  // including a recall answer that is queued at this edge. The node does
  // not order the two channels, so a release taken after the request would
  // undo what the request's response installs.
  assign releasing =
      (rel_count_q != '0 && !rel_fire && rel_q[0].line == line_i[issue_line_i]) ||
      (rel_count_q == 2'd2 && rel_q[1].line == line_i[issue_line_i]) ||
      (rcl_fire && answer_line == issue_line_i);

  always_comb begin
    case (issue_op_i)
      CoreReadShared:               issue_ok = l1_q[issue_line_i] == LineI;
      CoreReadUnique:               issue_ok = l1_q[issue_line_i] != LineM;
      CoreUpgrade:                  issue_ok = l1_q[issue_line_i] == LineS;
      CoreCleanLine, CoreFlushLine: issue_ok = l1_q[issue_line_i] == LineI;
      default:                      issue_ok = 1'b0;
    endcase
    issue_ok = issue_ok && issue_i && !busy_q[issue_line_i] && !releasing;
  end

  assign issue_now = !req_valid_q && issue_ok;

  // No eviction of a line whose request is open or starts at this edge
  logic evict_ok;

  assign evict_ok = evict_i && !rel_valid_q && !rcl_fire && l1_q[evict_line_i] != LineI &&
      !busy_q[evict_line_i] && !(issue_now && issue_line_i == evict_line_i);

  always_ff @(posedge clk_i or negedge rst_ni) begin
    if (!rst_ni) begin
      l1_q        <= '{default: LineI};
      data_q      <= '0;
      busy_q      <= '0;
      op_q        <= '{default: CoreReadShared};
      req_valid_q <= 1'b0;
      req_q       <= '0;
      rel_count_q <= '0;
      rel_q       <= '0;
      rsp_wait_q  <= '0;
      rcl_wait_q  <= '0;
    end else begin
      rsp_wait_q <= (rsp_i.rsp_valid && !rsp_fire) ? rsp_wait_q + 1'b1 : '0;
      rcl_wait_q <= (rsp_i.rcl_valid && !rcl_fire) ? rcl_wait_q + 1'b1 : '0;

      // Request channel; the id is the line
      if (req_fire) req_valid_q <= 1'b0;
      if (issue_now) begin
        req_valid_q          <= 1'b1;
        req_q                <= '0;
        req_q.op             <= issue_op_i;
        req_q.id             <= core_id_t'(issue_line_i);
        req_q.addr           <= addr_t'(line_i[issue_line_i]) << LineOffsetWidth;
        req_q.double_word    <= 1'b1;
        busy_q[issue_line_i] <= 1'b1;
        op_q[issue_line_i]   <= issue_op_i;
      end

      // Responses; a write miss stores as soon as it is answered
      if (rsp_fire) begin
        busy_q[reply_line] <= 1'b0;
        if (rsp_i.rsp.kind == RspFill) begin
          l1_q[reply_line]   <= rsp_i.rsp.state;
          data_q[reply_line] <= value_t'(rsp_i.rsp.data);
        end else if (rsp_i.rsp.kind == RspGrant) begin
          l1_q[reply_line] <= LineM;
        end
        if (op_q[reply_line] inside {CoreReadUnique, CoreUpgrade} &&
            rsp_i.rsp.kind inside {RspFill, RspGrant}) begin
          l1_q[reply_line]   <= LineM;
          data_q[reply_line] <= store_value_i;
        end
      end else if (store_i && l1_q[store_line_i] == LineM) begin
        data_q[store_line_i] <= store_value_i;
      end

      // Recalls, answered from the L1 as it stands, and evictions
      begin
        core_release_t [1:0] queue;
        logic [1:0] count;
        queue = rel_q;
        count = rel_count_q;
        if (rel_fire) begin
          queue[0] = queue[1];
          count    = count - 1'b1;
        end
        if (rcl_fire) begin
          queue[count] = '0;
          queue[count].kind = (l1_q[answer_line] == LineM) ? ReleaseData : ReleaseAck;
          queue[count].line = rsp_i.rcl.line;
          queue[count].dirty = l1_q[answer_line] == LineM;
          queue[count].data = (l1_q[answer_line] == LineM) ? line_data_t'(data_q[answer_line]) : '0;
          count = count + 1'b1;
          if (rsp_i.rcl.kind == RecallInvalidate) l1_q[answer_line] <= LineI;
          else if (rsp_i.rcl.kind == RecallShare && l1_q[answer_line] != LineI) begin
            l1_q[answer_line] <= LineS;
          end
        end else if (evict_ok) begin
          queue[count] = '0;
          queue[count].kind = (l1_q[evict_line_i] == LineM) ? ReleaseWriteBack : ReleaseEvict;
          queue[count].line = line_i[evict_line_i];
          queue[count].dirty = l1_q[evict_line_i] == LineM;
          queue[count].data  = (l1_q[evict_line_i] == LineM) ? line_data_t'(data_q[evict_line_i]) : '0;
          count = count + 1'b1;
          l1_q[evict_line_i] <= LineI;
        end
        rel_q       <= queue;
        rel_count_q <= count;
      end
    end
  end

endmodule
