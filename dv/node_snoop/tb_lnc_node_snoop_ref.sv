// Reference decisions of a node snoop unit, from the protocol's response rules
package tb_lnc_node_snoop_ref;

  import lnc_pkg::*;
  import lnc_node_pkg::*;

  // Figures of the unit under test that the model needs
  localparam int unsigned WindowCycles = 25;
  localparam int unsigned RecordCycles = 72;
  localparam int unsigned ReplyEntries = 2;
  localparam int unsigned TagBits = 26;
  localparam int unsigned HashBits = 6;

  typedef struct packed {
    logic       valid;
    msg_e       msg;
    line_addr_t line;
    stop_id_t   source;
    tag_t       tag;
    logic       escalated;
  } probe_t;

  typedef enum int {
    ReplyNone,
    ReplyData,
    ReplyWriteBack,
    ReplyClean
  } reply_kind_e;

  typedef struct {
    probe_resp_t   resp;
    logic          act;
    snoop_action_e action;
    logic          need_data;
    line_state_e   new_state;
    reply_kind_e   reply;
    logic          update_home;
    logic          window;
    logic          window_held;
    logic          sharer_invalidate;
    logic          owner;
    logic          reserved;
    logic          protocol_error;
  } decision_t;

  typedef struct {
    logic        held;
    logic        owner_mshr;
    logic        owed;
    logic        upgrade_in_flight;
    logic        window_open;
    logic        reserved;
    logic        record_other;
    logic        reply_free;
    logic        reply_room;
    line_state_e state;
  } inputs_t;

  localparam probe_resp_t Ack = '{ack: 1'b1, nack: 1'b0, exclusive: 1'b0, data_follows: 1'b0};
  localparam probe_resp_t AckData = '{
      ack: 1'b1,
      nack: 1'b0,
      exclusive: 1'b0,
      data_follows: 1'b1
  };
  localparam probe_resp_t Nack = '{ack: 1'b0, nack: 1'b1, exclusive: 1'b0, data_follows: 1'b0};

  // Tag bits and set bits 6 to 1 folded, taken through x(2x + 1), and the
  // tag pieces above the first added rotated left by their number plus two
  function automatic logic [HashBits-1:0] line_hash(line_addr_t line);
    logic [25:0] tag;
    int unsigned fold;
    int unsigned spread;
    tag = line[33:8];
    fold = int'(line[6:1]);
    spread = 0;
    for (int index = 0; index < 26; index++) begin
      if (tag[index]) begin
        fold ^= 1 << (index % HashBits);
        if (index >= HashBits)
          spread ^= 1 << ((index % HashBits + index / HashBits + 2) % HashBits);
      end
    end
    return HashBits'((fold * (2 * fold + 1)) ^ spread);
  endfunction

  // Counter index inside one half: set bits 7 to 1 and the hash
  function automatic int unsigned counter_index(line_addr_t line);
    return {line[7:1], line_hash(line)};
  endfunction

  function automatic int unsigned set_index(line_addr_t line);
    return int'(line[7:0]);
  endfunction

  // Owner table and rules 1 to 6, taken in the protocol's order
  function automatic decision_t decide(probe_t probe, inputs_t in);
    decision_t d;
    logic owner;
    logic busy;
    d = '{
        resp: RespNone,
        act: 1'b0,
        action: SnoopInvalidate,
        need_data: 1'b0,
        new_state: in.state,
        reply: ReplyNone,
        update_home: 1'b0,
        window: 1'b0,
        window_held: 1'b0,
        sharer_invalidate: 1'b0,
        owner: 1'b0,
        reserved: 1'b0,
        protocol_error: 1'b0
    };
    owner = in.state == LineE || in.state == LineM;
    d.owner = owner;
    d.reserved = owner && in.reserved;
    d.sharer_invalidate = in.state == LineS && is_invalidating(probe.msg);
    if (owner) begin
      d.act = 1'b1;
      d.window = 1'b1;
      d.resp = Ack;
      case (probe.msg)
        MsgReadShared: begin
          d.resp = AckData;
          d.action = SnoopShare;
          d.need_data = 1'b1;
          d.new_state = LineS;
          d.reply = ReplyData;
          d.update_home = 1'b1;
          d.window_held = 1'b1;
        end
        // Only the home answers an Upgrade: a node owner nacks it and counts
        // a protocol error, unless a window or its own fill explains it
        MsgUpgrade: begin
          d.resp = Nack;
          d.act = 1'b0;
          d.protocol_error = !in.window_open && !in.owner_mshr && !in.owed;
        end
        MsgReadUnique: begin
          d.resp = AckData;
          d.action = SnoopGiveUp;
          d.need_data = 1'b1;
          d.new_state = LineI;
          d.reply = ReplyData;
        end
        MsgReadOnce: begin
          d.resp = AckData;
          d.action = SnoopFetch;
          d.need_data = 1'b1;
          d.reply = ReplyData;
          d.window = 1'b0;
        end
        MsgWriteFull: begin
          d.action = SnoopInvalidate;
          d.new_state = LineI;
        end
        MsgWritePartial: begin
          d.action = in.state == LineM ? SnoopGiveUp : SnoopInvalidate;
          d.new_state = LineI;
          if (in.state == LineM) begin
            d.resp = Nack;
            d.need_data = 1'b1;
            d.reply = ReplyWriteBack;
            d.window_held = 1'b1;
          end
        end
        MsgCleanLine: begin
          if (in.state == LineM) begin
            d.action = SnoopShare;
            d.need_data = 1'b1;
            d.new_state = LineS;
            d.reply = ReplyClean;
            d.window_held = 1'b1;
          end else begin
            d.act = 1'b0;
            d.window = 1'b0;
          end
        end
        MsgFlushLine: begin
          d.action = SnoopGiveUp;
          d.need_data = 1'b1;
          d.new_state = LineI;
          d.reply = ReplyWriteBack;
          d.window_held = 1'b1;
        end
        default: ;
      endcase
    end
    busy = owner && (in.reserved || in.record_other ||
                     (d.need_data && !(in.reply_free && in.reply_room)));
    // Rule 5 holds for an MSHR that won the line and for a fill of M or a
    // grant that the L2 answered from its own copy, until the core takes it
    if (in.window_open || in.owner_mshr || in.owed || busy) begin
      d.resp = Nack;
      d.act  = 1'b0;
    end else if (d.sharer_invalidate && in.upgrade_in_flight) begin
      d.resp = Nack;
    end
    if (!d.act) begin
      d.reply = ReplyNone;
      d.window = 1'b0;
      d.window_held = 1'b0;
      d.new_state = in.state;
    end
    return d;
  endfunction

endpackage
