// Reissue bound of one request (Ring protocol, section Reissue bound)
package lnc_reissue_bound_pkg;

  // An L2 sends recalls from this many entries (Node document, Recalls)
  localparam int RecallEntries = 4;

  // A limit that no model keeps to, and the bound that follows from it
  localparam longint Unlimited = 64'h0000_0000_7fff_ffff;

  // Escalated passes that can meet one cause lasting the given cycles. An
  // escalated request passes once every two loops.
  function automatic longint passes_within(longint cycles, longint loop_cycles);
    if (cycles >= Unlimited) return Unlimited;
    return cycles / (2 * loop_cycles) + 1;
  endfunction

  // Cycles a waiting block may take to leave its stop (Ring document, Block grant)
  function automatic longint block_grant_bound(int stops, int frames);
    return longint'(6 + 5 * (stops - 1)) * longint'(3 * frames);
  endfunction

  // Environment limits are in cycles: the core takes a response within
  // fill_accept of its valid and answers a recall within recall_answer of
  // its valid, and the memory answers a read within mem_read and a write
  // within mem_write of the address valid. l1_lines is the most lines one
  // core's L1 holds. The result is Unlimited when a limit is.
  function automatic longint escalated_nacks(int nodes, int stops, int frames, int retry_limit,
                                             int l2_lines, int fill_accept, int recall_answer,
                                             int l1_lines, int mem_read, int mem_write,
                                             bit given_up = 1'b1);
    longint loop;
    longint grant;
    longint recall_trip;
    longint recalls;
    longint home_read;
    longint transfer;
    longint state_cache;
    longint reply_place;
    longint notice;
    longint upgrades;
    longint window;
    longint total;

    loop = 3 * frames;
    grant = block_grant_bound(stops, frames);
    recall_trip = longint'(recall_answer) + loop;
    recalls = (longint'(l1_lines < l2_lines ? l1_lines : l2_lines) + RecallEntries - 1) / RecallEntries;

    // Transfer under way: the home's reply waits for a write to the line,
    // a free read place and its own read, then the fill for a block slot,
    // the ring, the recalls ahead of it and the core
    home_read = longint'(mem_write) + 2 * longint'(mem_read) + loop;
    if (recall_trip > home_read) home_read = recall_trip;
    transfer =
        passes_within(home_read + grant + 2 * loop + recalls * recall_trip + fill_accept, loop);

    // State-cache miss at the home: a dirty victim entry out, after up to
    // four merge reads if it holds unknown lines, which needs a state entry
    // given up, and the new one in after up to four reads
    state_cache = passes_within(
        longint'(mem_write) + (given_up ? 8 : 4) * longint'(mem_read) + loop, loop
    );

    // Owner with every reply place full
    reply_place = passes_within(grant + recall_trip + loop, loop);

    // Notice ahead of the owner's replies: the retry limit in loops, the
    // probe grant and its reserved slot
    notice = passes_within(longint'(retry_limit + 1 + 3 + 2) * loop, loop);

    // One pending Upgrade of every other node
    upgrades = nodes - 1;

    // Old owner's window, with a write-back circling a full home
    window = passes_within(2 * loop + 2 * longint'(mem_write), loop);

    total = transfer + state_cache + reply_place + notice + upgrades + window;
    return total >= Unlimited ? Unlimited : total;
  endfunction

  // Most reissues of one request: retry_limit unescalated reissues, then
  // one escalated send for each escalated nack and one that is acked
  function automatic int reissue_bound(int nodes, int stops, int frames, int retry_limit,
                                       int l2_lines, int fill_accept, int recall_answer,
                                       int l1_lines, int mem_read, int mem_write,
                                       bit given_up = 1'b1);
    longint nacks;
    nacks = escalated_nacks(
        nodes,
        stops,
        frames,
        retry_limit,
        l2_lines,
        fill_accept,
        recall_answer,
        l1_lines,
        mem_read,
        mem_write,
        given_up
    );
    if (nacks + retry_limit + 1 >= Unlimited) return int'(Unlimited);
    return int'(longint'(retry_limit) + 1 + nacks);
  endfunction

endpackage
