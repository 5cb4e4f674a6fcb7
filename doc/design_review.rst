Design review
=============

The architecture was reviewed against the requirements before design work
by working concrete cases through its rules, and the ring protocol was then
model-checked, which found further faults. Each row gives the failing case,
its severity, the fix and the test or run that covers it; rows R are from
the review of the plan, D from a second review, M from the protocol model,
A from the review of the changed architecture (the core-side L2 pipeline,
snoop-side flow control and the block-slot grant), E from a review of the
landed design and its tests, P from the protocol model after those
changes, F from requests that the top-level tests saw reissued past the
bound or left waiting, B from the review of the reissue
bound, same-core requests to one line and the throughput figure, and C
from cases run at the cluster's ports and on single units after the units
were laid out.

.. list-table::
   :header-rows: 1
   :widths: 5 40 8 32 15

   * - id
     - failing case
     - severity
     - fix
     - covered by
   * - R1
     - The home acks a ``ReadUnique``. A sharer downstream of the home sees
       the ack already written, does nothing under "first response wins", and
       keeps a stale S copy after the writer stores. ``Upgrade``,
       ``WriteFull`` and ``FlushLine`` fail the same way.
     - high
     - Sharers invalidate on every invalidating probe unless the trailing
       slot carries a nack. "First response wins" governs only the response
       write and owner actions.
     - ``dir_r1_sharer_downstream_of_home``, make model (ring protocol model)
   * - R2
     - A node's ``ReadShared`` is acked by the home with S, and then a
       ``ReadUnique`` that had already passed the node is acked too. The
       node installs its old-data fill as S beside the writer's M.
     - high
     - An S fill is use-once if an invalidating probe passed the node,
       unnacked as far as the node can see, between the read's insertion and
       the fill (rule 7).
     - ``dir_r2_read_fill_passed_by_write``, make model
   * - R3
     - An M owner acks a ``CleanLine``, writes back and keeps S. The home
       clears both bits and grants E to the next reader, which then stores
       silently beside the cleaner's S copy.
     - high
     - ``WriteBack`` carries ``keep_shared``, with which the home sets
       ``cached``.
     - ``dir_r3_clean_keeps_shared``, make model
   * - R4
     - A DMA partial write to a line held S by two nodes: the home merges and
       clears its bits while the sharers keep pre-DMA data. An E owner had no
       action, so it either overwrote the DMA bytes later or nobody answered.
     - high
     - Sharers invalidate; an E owner acks and invalidates; an M owner nacks,
       writes back and goes to I.
     - ``dir_r4_partial_write_sharers_and_e``, make model
   * - R5
     - Reserving one probe slot of each parity in every frame reserves all
       16 probe slots. A node with a queued ``EvictNotice`` never sends it,
       nacks the granted stop under its window, and the grant never ends.
     - high
     - Only the slots of one frame per loop are reserved; all others stay
       free, notices included.
     - ``dir_r5_notice_under_grant``, make model
   * - R6
     - Test&Test&Set: a sharer's pending ``Upgrade`` nacks the escalated
       requester, the home's record nacks the ``Upgrade``, the sharer reissues
       the ``Upgrade``, and the escalated requester is nacked every loop.
     - high
     - Every nacked ``Upgrade`` is reissued as ``ReadUnique``, so one
       ``Upgrade`` nacks for one flight only. Letting escalated probes
       override the protection was rejected, because an ``Upgrade`` ahead of
       the escalated probe could still be acked at the home without data.
     - ``dir_r6_upgrade_against_escalation``, ``tts_lock``, make model
   * - R7
     - Starving stops keep reissuing while they wait for the single grant and
       are nacked by the records every loop. The third stop in line exceeds
       16 reissues, the last about 29.
     - high
     - A stop with its starving bit set holds the request without reissuing,
       count frozen, until granted.
     - ``dir_r7_starving_stops_hold``, make model
   * - R8
     - After reset every port stays not ready until the homes have zeroed
       their state regions, which they do through their memory ports, so
       reset never ends.
     - high
     - The memory ports run during initialization and carry only the zeroing
       writes. Only the core ports and the DMA port wait.
     - ``dir_r8_reset_then_first_access``
   * - R9
     - A header bit flips in a ``DataReply``. Stops ignore the slot for ever,
       and the requester waits for ever while nacking the line.
     - medium
     - The master frees a slot that fails parity. An acked fill missing past
       the fill timeout completes with an error, so the core does not wait.
       After an E or M grant the requester keeps the line until the reply
       comes (row C3), so a lost reply, like a lost dirty reply or
       write-back, leaves the line unusable (Ring protocol, section Errors
       and timeouts).
     - ``dir_r9_lost_fill_times_out`` (the fill timeout), the ring test
       ``parity`` (the freed slot)
   * - R10
     - The presence filter and the dual-tag bank were read in the same
       cycle, so the filter could not gate the bank read, and reading them in
       series cannot close timing.
     - medium
     - Filter at t, bank at t+1 only when the counter is nonzero, decision at
       t+2, commit at t+3, with bypass of the previous commit.
     - ``dir_r10_filter_gates_bank_read``, make model (snoop pipeline model)
   * - R11
     - Block slots: 0.533 probes per cycle, 1.3 blocks per miss and 12 stages
       each need 8.3 of the 8 block slots, and home 1's replies averaged 14
       stages in the first ring order.
     - medium
     - Ring order master, I/O stop, home 0, nodes 0 to 3, home 1, nodes 4 to
       7; the budget treats block slots as binding and counts notices.
     - ``dir_r11_block_slots_from_home0``, ``throughput``
   * - D1
     - A ``WritePartial`` reaches an E owner whose L1 has silently written
       the line. Acking and invalidating loses the L1's bytes, or merges the
       DMA bytes into stale memory.
     - high
     - An E owner whose L1 holds the line nacks, recalls it, writes back if
       modified or sends a notice if clean, and goes to I. Without the line
       in its L1 it acks and invalidates.
     - ``dir_d1_partial_write_to_exclusive_l1``, make model
   * - D2
     - A home's incoming blocks wait on a request tracker or a state-cache
       fill, which waits on a block slot, which the waiting blocks occupy.
     - high
     - Block buffers are separate from the trackers and always drain to
       memory. A home may leave a block on the ring while they are full.
     - ``dir_d2_home_buffers_drain``, make model
   * - D3
     - A fill for a second line reaches the core before the core has
       answered the recall of a first line invalidated earlier by the same
       writer, so the core reads the new second line and the old first one.
     - high
     - No fill or grant is delivered to the core before it has answered every
       recall caused by probes that passed the node earlier.
     - ``dir_d3_recall_before_fill``
   * - D4
     - Other stops keep every block slot busy, an owner's reply never leaves,
       and its requester nacks the line until the fill timeout.
     - high
     - The reserved frame's block slot is reserved too. A stop that has
       waited the retry limit in loops for a block slot asks for the grant.
       The fill timeout's reset value lies above the resulting bound.
     - ``dir_d4_block_slot_starvation``
   * - D5
     - An escalated probe is nacked at the home for a state-cache miss or a
       full tracker on every pass, so escalation does not bound its reissues.
     - high
     - While a record lives, the home holds a tracker for the escalated
       requester and pins the line's state-cache entry.
     - ``dir_d5_escalated_probe_state_cache_slow_fill`` (the one that
       fails without the pin), ``dir_d5_escalated_probe_state_cache``,
       make model
   * - D6
     - Homes that nack for full trackers, and that cannot reuse the block
       slot they have just emptied, miss the nack and utilization targets.
     - medium
     - A home may refill a block slot it empties in the same pass, and has a
       tracker for every miss that can be outstanding in the cluster. It
       nacks only for unknown state, a busy line or another requester's
       record.
     - ``dir_d6_home_nacks_only_by_rule``, ``throughput``
   * - M1
     - An E owner evicts, and the home leaves the ``EvictNotice`` on the ring.
       The notice comes round exactly one loop later, in the slot whose
       response field answers another node's probe. The owner's one-loop
       window has just closed, so it stays silent, and the home, still dirty,
       is silent too: the probe returns with no response.
     - high
     - The transfer window lasts one loop plus one cycle, so it is still open
       in the cycle the message comes round (rule 9).
     - ``model_notice_returns_at_window_end``, make model
   * - M2
     - An M owner evicts, the home leaves the ``WriteBack`` on the ring, and
       the owner's core misses on the same line at once. The owner sends a
       ``ReadShared`` while its own window is open; the home is still dirty
       and a stop never answers its own probe, so nobody answers.
     - high
     - A stop inserts no request probe for a line while its own window on
       that line is open (rule 10).
     - ``model_request_inside_own_window``, make model
   * - M3
     - An escalated request is reissued every two loops, so a record of two
       loops expires in the cycle its next pass arrives. A plain
       ``ReadShared`` one frame ahead is acked E in that gap, and the
       escalated request is nacked again.
     - medium
     - Records live three loops.
     - ``model_record_outlives_reissue``, make model
   * - M4
     - Two nodes hold S. One flushes; the other's ``Upgrade`` is inserted
       before the acked ``FlushLine`` passes it, so it drops its copy. The
       ``Upgrade`` reaches the home, still owner with no window, and is acked:
       the node owns the line without data.
     - high
     - The home opens its transfer window on every invalidating probe it
       acks, ``FlushLine`` included (rule 11).
     - ``model_upgrade_after_acked_flush``, make model
   * - M5
     - A draining node's last ``WriteBack`` is left on the ring by the home.
       A window counted in commits, or cleared when the block leaves, reads
       closed before the block comes round; the node enters bypass and
       probes to the line find no responder.
     - high
     - The window is timed in cycles from the last pass of the message, and
       the drain waits until the node has no message left on the ring.
     - ``model_drain_with_circulating_writeback``, make model
   * - M6
     - The model's worst case is the retry limit plus 4 escalated reissues
       with three nodes, one of them per other node's pending ``Upgrade``.
       With eight nodes and the retry limit at 8 the bound is 18, above the
       Test&Test&Set target of 16.
     - medium
     - The reset value of the retry limit is 6, which bounds every request at
       16 reissues with eight nodes.
     - ``tts_lock``, ``dir_r7_starving_stops_hold``, make model
   * - A1
     - Node 2 holds a line Read-Write and its L1 holds it modified. A
       ``ReadUnique`` is acked, the snoop command parks for the recall and
       locks the line, and the core's release of the line finds it locked
       and parks too. Neither moves, and the requester's fill timeout
       returns stale memory.
     - high
     - Releases never park and take no lock. A release writes its line in
       its own pass and wakes the operation waiting for it.
     - ``dir_a1_release_during_recall``
   * - A2
     - An owner reply for a ``ReadUnique`` is read early and leaves no lock.
       A core store hits the Read-Write line a cycle later and is answered,
       and the reply then leaves with the old data, so the store is lost.
     - high
     - The snoop unit locks the line in the L2 from its decision until the
       committed command or the nack reaches the L2. Core requests to the
       line park meanwhile.
     - ``dir_a2_core_store_during_owner_reply``
   * - A3
     - A fill in E is installed in the L2 while the response channel holds
       it behind an unanswered recall of another line. A passing
       ``ReadUnique`` is acked from the L2, and the core then receives the
       held fill and stores beside the new owner.
     - high
     - Rule 5 and the rule 7 mark end only when the core accepts the fill or
       grant.
     - ``dir_a3_fill_held_behind_recall``
   * - A4
     - A node holds many lines S in its L1 and its core holds the recall
       channel not ready. ``ReadUnique`` probes acked upstream arrive two
       per frame, the node may not refuse them, and the snoop command queue
       overflows and loses an invalidation.
     - high
     - A sharer's forced invalidation is a one-pass state change that the
       L2 always admits, and the L1 recall it owes is a mark in the
       core-side tags. Only an owner's voluntary work is refused by nack.
     - ``dir_a4_forced_invalidations_recall_blocked``
   * - A5
     - Node 0's owner reply waits for a block slot behind home 0's stream.
       Its requester nacks under rule 5, which keeps another node's
       escalated request, and so the probe grant, alive. The reply waits
       behind that grant until the fill timeout.
     - high
     - Block slots have their own round-robin grant, requested after one
       loop of waiting, and the fill timeout lies above its bound.
     - ``dir_a5_owner_reply_behind_home_stream``
   * - A6
     - Notices are about 0.31 per miss and travel about 13 stages, so with
       the block slots binding the probe-slot utilization of the throughput
       workload is about 74 to 75%, below the 80% target.
     - medium
     - Budget corrected. The target and workload stay as defined, and the
       throughput test reports block-slot occupancy on the links leaving the
       homes beside the utilization, so a miss can be traced to its cause.
     - ``throughput`` (listed as a known issue)
   * - E1
     - A sharer invalidation commits and decrements its presence-filter
       counter, but waits in the snoop unit's command queue. The L2 picks
       the same line as a victim from tags that are still stale and hands
       over an eviction, which decrements the counter a second time.
     - high
     - Commands reach the L2 four cycles after the probe with no queue, and
       the L2 drops an eviction whose victim a snoop command has taken.
     - ``random_mixed_formal`` in Verilator from random state
   * - E2
     - The snoop unit acked an ``Upgrade`` that it saw as a node owner in E
       or M, where the specification says a node owner nacks it and counts a
       protocol error.
     - medium
     - Nack and count the protocol error.
     - ``node_snoop/upgrade_node_owner``
   * - E3
     - Two functions of the snoop half read module variables directly, so
       synthesis warned that simulation and netlist could differ.
     - medium
     - Windows and escalation records moved to a module of plain logic.
     - the elaboration check of ``lnc_node_snoop``
   * - E4
     - The request engine issued the lowest free MSHR first, and the old L2
       table picked the lowest core id, so requests of high core ids waited
       over 20,000 cycles in the snoop-filter workload.
     - medium
     - Round robin among MSHRs for probes, fills and notices, and among core
       ids in the L2.
     - ``node_req/fair_issue``, the wait-bound check of every top-level test
   * - E5
     - A core's ``CleanLine`` of an M line wrote the line back without a
       transfer window, so a probe passing meanwhile found neither the node
       nor the home answering.
     - high
     - The clean opens a held window like any ownership transfer.
     - ``node_snoop/clean_hand_over_window``
   * - E6
     - Rule 10 (no request of a node's own inside its transfer window for the
       line) was specified but not wired between the snoop unit and the
       request engine.
     - high
     - The snoop unit reports its windows per MSHR, and the request engine
       holds such a request.
     - ``node_snoop/own_request_in_window``, ``node_req/window_hold``,
       ``dma_coherence``
   * - E7
     - A core evicts a clean line, and before the release is taken it asks
       for the same line with ``ReadUnique``. The late release clears the
       node's record of the new M copy, and a later read is served from the
       L2's older data.
     - high
     - The core port orders a request behind a queued release of its line
       (core port specification), and the core model keeps the rule.
     - ``snoop_filter``
   * - E8
     - The I/O bridge's own testbench judged the bridge against a home model
       without a transfer window, against an estimate of window nacks, and
       against a memory image that ignored what a reset loses.
     - low
     - The bench's home keeps its window, every nack is classed by rules 4,
       5 and 9, and a reset loses only messages on the ring.
     - ``io_bridge/mixed``, ``io_bridge/small_table``,
       ``io_bridge/transient_owner``, ``io_bridge/reset_mid_burst``,
       ``io_bridge/small_reset``
   * - E9
     - From a random start the synchronized reset can be low without a
       falling edge, so the port reset checks of the memory port and the
       bridge fired at the first clock edge.
     - low
     - The checks skip the first clock edge of a simulation.
     - ``smoke`` in Verilator from random state (outside CI)
   * - E10
     - Owner replies leave the snoop unit in command order. An owner that
       gave a clean E line up for a ``FlushLine`` sent an ``EvictNotice``,
       and while that notice waited for a probe slot of its parity (the
       requester held the escalation grant on a busy ring), every reply
       behind it waited too. The reply buffer filled, and the owner nacked
       the escalated ``FlushLine`` for lack of room, which the reissue bound
       does not count. Two flushes were reissued 18 times against the bound
       of 16.
     - medium
     - An owner's give-up is always a ``WriteBack`` (clean when the line
       was not modified), so every owner reply rides a block slot under the
       block-slot grant and none waits behind a probe slot.
     - ``snoop_filter``
   * - E11
     - A victim recall (``RecallInvalidate``) of a line the L1 held S was
       sent, and before the core took it the L1 evicted the line, which
       cleared the L1 bit, and a snoop then invalidated the way. The way
       then matched nothing, and the core's ``ReleaseAck`` to the recall
       found no way (the L2's release assertion), or would have been decoded
       against way 0 while the way was reused. Seen in Verilator from random
       state with seeds 1234 and 7193 of ``l2_recall_stall``.
     - high
     - An L1 eviction that crosses a sent ``RecallInvalidate`` of a valid
       line keeps the L1 bit until the answer, as the eviction of an
       already invalid copy did.
     - ``l2/l2_recall_stall_2`` (in Verilator)
   * - P1
     - A core that never takes its E fill keeps its node nacking under rule
       5, and another requester passes the reissue bound.
     - medium
     - The core takes every response without waiting for its own requests
       (core port specification).
     - make model (ring protocol model)
   * - P2
     - If rule 5 ended when the L2 installs the line, a probe could take the
       line before the core has it.
     - high
     - Rule 5 ends when the core accepts the fill or grant.
     - make model, ``dir_a3_fill_held_behind_recall``
   * - P3
     - An owner that nacks an escalated probe for lack of reply room costs
       one reissue beyond the bound.
     - medium
     - An escalated probe is never nacked for room, and the L2 keeps one
       parked-reply place of each parity for it.
     - make model, ``node_snoop`` escalation cases
   * - P4
     - A reservation window that also nacks escalated probes breaks the
       reissue bound.
     - medium
     - Escalated probes are never nacked for a reservation and clear it.
     - make model, ``node_amo`` reservation cases
   * - P5
     - Unless the reservation is cleared when the owner drops to S, it
       outlives ownership and a later SC succeeds without it.
     - high
     - Every snoop command that takes the line or its write permission
       clears the reservation.
     - make model, ``sc_fail_intervening_store``
   * - P6
     - Node 0 holds a line S with its ``Upgrade`` on the ring. Node 1's
       ``ReadUnique`` reaches the home first while the line's entry is
       given up and gets the error answer, and node 0, downstream, drops
       its copy on the acked probe. The entry is read well again before the
       ``Upgrade`` arrives, and the home, owner with ``dirty`` clear, acks
       it without data, so node 0 owns a line it does not hold.
     - high
     - The error answer to an invalidating probe opens the home's window,
       as a granted one does (rule 11), so the ``Upgrade`` is nacked and
       comes back as a ``ReadUnique``.
     - make model (the ring model's give-up scenarios)
   * - F1
     - The probe grant's reserved frame moved on by one every loop. The
       slot stamped for the holder often still carried a probe or notice of
       another stop, and once that message was removed the next stamp went
       to another frame, which other stops could fill. An escalated request
       then waited three or more loops between sends, the three-loop
       records at the home and the owners lapsed, the home acked another
       node's request, and the escalated request was nacked again for that
       transfer. An I/O stop ``WritePartial`` was reissued 12 times against
       the bound of 7 (``random_mixed_formal``, seed 101).
     - medium
     - The probe grant reserves the probe slots of frame 0 in every loop, so
       a reserved slot that was stamped while busy comes round empty and the
       holder sends every second loop.
     - ``dir_f1_escalation_in_busy_ring``,
       ``dir_f1_escalation_in_busy_ring_formal``
   * - F2
     - Two held requests of one parity at a node took turns in the reserved
       slot, so each was sent only every fourth loop and the records that
       held its line lapsed between sends.
     - medium
     - The request engine sends the same held request in every reserved
       slot of its parity until it is acked.
     - ``dir_f1_escalation_in_busy_ring_formal``, ``node_req/held_order``
   * - F3
     - A fill waited while every way of its set held a line whose
       ``Upgrade`` was queued in the L2 for an MSHR. The fill kept its own
       MSHR, the request engine offered the other MSHR's fill only after
       it, and the ``Upgrade`` found no MSHR. With two MSHRs and two ways
       the node stopped until another node's probe took one of the lines.
       Meanwhile it nacked an escalated ``ReadShared`` of the fill's line
       16 times under rule 5 (``random_mixed_formal`` with seed 102 and F1
       fixed), and with seed 109 and F1 and F2 fixed the node stopped for
       good.
     - high
     - Only an ``Upgrade`` on the ring keeps its copy from a fill. The
       recall of a victim whose ``Upgrade`` still waits for an MSHR marks it
       lost, and it leaves as a ``ReadUnique``.
     - ``dir_f3_fills_in_one_set_formal``, in which every MSHR's fill
       needs a victim in the set, ``dir_f3_fill_against_waiting_upgrades_formal``
       (passes without the fix since row F15)
   * - F4
     - With a lock on the reserved slot, a request's first escalated pass
       could ride a reserved slot of a grant that was just ending, and its
       next pass then waited for the next grant (252 cycles in
       ``dir_f1_escalation_in_busy_ring_formal``).
     - medium
     - A node starts a new escalation only after its starvation bit has
       been up for eight cycles.
     - ``node_req/escalation_steady`` (since row F17 the ending grant is
       one that a starving notice asked for, because a node rests after a
       turn of escalations), ``dir_f1_escalation_in_busy_ring_formal``
   * - F5
     - A node's own misses took every free probe slot of a parity, reserved
       ones included, so a notice could wait without bound and an owner's
       replies behind it with it.
     - high
     - Notices are counted per parity. A notice that has waited past the
       retry limit requests the probe grant and takes the reserved slot,
       behind only an escalation already under way.
     - ``node_req/notice_grant``, ``dir_b3_notice_starved``
   * - F6
     - The I/O bridge sent its lowest-numbered held operation in each
       reserved slot, so an operation held later with a lower number took
       the slot from one already escalated, whose records then lapsed.
     - medium
     - One escalated operation of each parity keeps every reserved slot of
       that parity until it is acked, and the others wait with their counts
       frozen.
     - ``io_bridge/escalation_order``
   * - F7
     - A ``ReadUnique`` merged into a ``ReadShared`` in the cycle the
       ``ReadShared`` went onto the ring turned the MSHR into a
       ``ReadUnique`` after the fact, so a shared fill was installed as M.
     - medium
     - The miss message is registered and merged only while its MSHR is
       still off the ring a cycle later.
     - ``node_req/merge_at_insert``
   * - F8
     - An ``Upgrade`` waiting for an MSHR took one between a fill's victim
       recall of its line and the send of that recall. The victim stayed
       protected for the ``Upgrade`` with its L1 copy gone, the fill slept
       on the protected way, and the ``Upgrade``'s grant waited behind the
       sleeping fill, so the node stopped (``random_mixed_formal`` with seeds
       103 and 110).
     - high
     - The L2 passes each victim recall decision of a fill, registered, to
       its request table and the request engine, which turn a waiting
       ``Upgrade`` of that line into a ``ReadUnique`` before insertion.
     - ``dir_upgrade_meets_victim_recall_formal`` (a store that leaves
       as an ``Upgrade`` keeps its L1 copy), ``random_mixed_formal_seed103``,
       ``random_mixed_formal_seed110``
   * - F9
     - A core request to a line that the L1 may hold modified waited for an
       L1 write-back that the core had no reason to send. A ``ReadShared``
       after the core's own ``ReadUnique`` of the line hung, and so did any
       request after a ``RecallFetch`` answer, which leaves the L1-dirty bit
       set.
     - high
     - The request recalls the L1 copy (``RecallShare`` for ``ReadShared``
       and ``CleanLine``, ``RecallInvalidate`` otherwise) and parks until
       the answer.
     - ``same_line_plain``, ``same_line_plain_formal``,
       ``l2/l2_same_line_pairs``
   * - F10
     - A fill waited for an offered ``CleanLine`` or ``FlushLine`` miss of
       its line, which the request engine never merges, so a ``ReadShared``
       followed by a ``FlushLine`` of the same line deadlocked.
     - high
     - A fill does not wait for a maintenance miss of its line.
     - ``l2/l2_same_line_pairs``, ``same_line_plain``
   * - F11
     - The grant of a ``CleanLine`` or ``FlushLine`` (state I) that arrived
       after a later miss had brought the line back installed it as M.
     - high
     - A grant with state I installs nothing.
     - none since F16, which keeps the later miss from going out first.
       Until then the F11 sequence of ``l2/l2_same_line_pairs`` reached it.
   * - F12
     - A ``CleanLine`` or ``FlushLine`` that missed beside another miss of
       its line went to the ring after the fill had brought the line back,
       and never completed.
     - high
     - The maintenance request parks while another miss of its line is out.
     - ``same_line_plain_formal``, ``same_line_plain``
   * - F13
     - Two owner replies of one line parked on one recall entry, an I/O
       stop's ``ReadOnce`` and another node's ``ReadUnique`` of a line whose
       L1 copy was already being recalled. The entry's answer settled both
       but carried data for one, so the other reply never left and its
       requester ended in a fill timeout (``random_mixed_formal`` with seed
       102 in Verilator from random state).
     - high
     - The answer settles the oldest reply in command order. The others
       leave the entry and send recalls of their own. An assertion checks
       that an answer settles at most one reply.
     - ``l2/l2_two_replies_on_one_recall_entry``,
       ``random_mixed_formal_seed13`` in Verilator,
       ``random_mixed_formal_seed102``
   * - F14
     - An owner reply parked only when the L1 copy was dirty or a recall of
       its line was out. Once an answer had settled the first of two parked
       fetches of a line, the second waited for a recall of its own behind
       another line's recall, and a give-up of the line that came meanwhile
       read the array and invalidated the line. The second fetch's answer
       then matched no way and read another line's data.
     - high
     - A reply also parks while an older reply of its line is parked. Each
       parked reply sends its own recall, and is settled by an answer, only
       once the older parked replies of its line have left, because the
       slots send their recalls lowest slot first. Assertions check that no
       reply passes a parked reply of its line.
     - ``l2/l2_reply_behind_parked_reply``,
       ``l2/l2_reply_behind_parked_reply_wrapped``,
       ``l2/l2_reply_behind_parked_reply_crossed``
   * - F15
     - The core sent an ``Upgrade`` and then evicted its clean copy, so the
       line's way kept its protection without an L1 bit and became the only
       victim of a fill into the same set. That fill slept on the way in the
       request engine's one fill place, and the ``Upgrade``'s own fill,
       which would end the protection, waited behind it. Both MSHRs nacked
       their lines for good.
     - high
     - The L2 reports the offered fill asleep, and the request engine then
       offers another ready fill in its place. The sleeping fill is offered
       again in its round-robin turn.
     - ``node/node_fill_behind_sleep``, ``node_req/fill_sleep``
   * - F16
     - A ``CleanLine`` or ``FlushLine`` that missed and a later read of its
       line that missed too both waited for the miss port, and the miss
       pick, a rotating priority over the ids, could take the read first.
       The read's fill brought the line back, and the maintenance request
       then went to the ring for a line the node held. Its probe would reach
       only the node itself, which never answers its own probe, and a
       ``FlushLine`` of a line held S would leave the node's copy behind.
       With the fix taken out of a copy, ``dir_f16_read_behind_maintenance``
       saw a request nacked past the reissue bound in its first trial (a
       ``CleanLine``), the interrupt raised and the watchdog expire.
     - high
     - The request table offers the misses of one line in the order they
       missed. Each entry keeps the set of older waiting misses of its
       line, registered when stage C decides its miss, and is not picked
       while one of them waits. An assertion checks that no miss of its line
       goes out ahead of a waiting ``CleanLine`` or ``FlushLine``.
     - ``l2/l2_same_line_pairs`` (its F11 and F16 sequences, with a check
       that a ``CleanLine`` or ``FlushLine`` leaves only for a line the
       node does not hold), ``dir_f16_read_behind_maintenance``
   * - F17
     - A stop kept its ``starving`` bit up while any of its escalated
       requests was open, and the master keeps the grant with a stop whose
       bit is in every window. With a retry limit of 1, nodes 4 and 5 read
       lines of three entries of one state-cache set of home 0 and had a
       held request at every moment, so node 4 kept the probe grant for
       about 23,000 cycles and node 5 after it. The writes of nodes 0 to 3,
       held since their first nack, waited 54,357 cycles, and with an
       endless stream they would never have been served.
     - high
     - A grant serves its stop for one turn. Once one of its escalations
       has been acked the stop starts no new one, and when the last open
       one has ended it drops its bit for two loops, which contain a whole
       window of the master. The node and the bridge both follow the rule.
     - ``dir_d5_escalated_probe_state_cache_limit1`` (at most four
       escalations of a reading node while a round of writes waits),
       ``dir_d5_escalated_probe_state_cache``,
       ``dir_d5_escalated_probe_state_cache_dma`` (the bridge reads too)
   * - F18
     - The I/O bridge escalated the lowest-numbered held operation of a
       parity first. A turn of the grant escalates at most one operation of
       each parity, so under a steady DMA stream an operation held in a
       high slot waited for as long as lower slots kept becoming held, and
       its wait had no bound. This was found by reasoning, and a copy of the
       bridge with that order then failed the tests named here.
     - medium
     - The held operations of a parity are escalated in turn, starting
       above the slot escalated last. Each other slot of the parity is then
       escalated at most once while an operation waits, so it waits for at
       most 15 escalations of its parity.
     - ``io_bridge/escalation_rotation``, ``io_bridge/escalation_order``
       (both fail when another slot of the parity is escalated twice while
       an operation is held)
   * - F19
     - A home whose block buffers were full left a dirty reply for it on the
       ring, and the reply came round in the block grant's reserved slot for
       60 loops. The holder, node 7, could not use the slot and kept the
       grant for 1,488 cycles without inserting, so its staged reply and the
       owner reply queued behind it waited too. Node 6's fill arrived 4,438
       cycles after node 7's ack, past the fill timeout, and core 6's read
       ended in ``Error``. The block grant's bound leaves such blocks out.
     - high
     - A block slot that comes back to the master still reserved for the
       holder and holding another stop's block keeps its reservation, and
       the master reserves the next block slot for the holder as well. An
       assertion in the master checks that the reservation is passed on.
     - ``dir_d5_escalated_probe_state_cache_slow_fill_limit20``,
       ``ring/ring_random_*`` (the reference model follows the rule, and the
       ring bench's homes leave blocks), ring proofs (``make formal``)
   * - E12
     - A ``CleanLine``'s ``RecallShare`` was crossed by an L1 write-back and
       then by a snoop invalidation without data. The way lost its L1 bit,
       the ``ReleaseAck`` matched no way and the L2's assertion fired. A
       ``RecallFetch`` fails the same way. Row E11 had fixed only
       ``RecallInvalidate``.
     - high
     - The L1 bit is kept for a crossed recall entry of any kind and
       cleared at its answer.
     - ``l2/l2_clean_recall_crossed_then_invalidated``,
       ``l2/l2_share_recall_crossed_then_invalidated``,
       ``l2/l2_fetch_recall_crossed_then_invalidated``
   * - B1
     - Core 0's load of X wins X in E, and the fill is held behind an older
       recall of Y. Core 0 then sends an AMO to X, which finds that the L1
       may hold X modified and recalls it. The core answers "not present"
       because the fill has not arrived, the AMO writes v+1, and the held
       fill then installs X with v in the L1.
     - high
     - A core request to a line whose fill or grant the core has not yet
       accepted parks until the core accepts it, and only then checks the
       L1 and recalls.
     - ``dir_b1_amo_after_held_fill``, ``same_line_held_fill``
   * - B2
     - Core 0 writes X back and misses X again with a ``ReadShared``, which
       recalls X and parks. A ``ReadUnique`` from node 5 is acked by node 0,
       and its owner reply parks behind the core request's lock. The woken
       ``ReadShared`` still sees Read-Write and fills the L1 with E beside
       node 5's M copy.
     - high
     - A snoop command on a line goes ahead of every core request parked on
       that line, and a woken core request repeats its tag lookup.
     - ``dir_b2_read_after_write_back``, ``same_line_plain``,
       ``same_line_write_in_flight``
   * - B3
     - An escalated request's returning slot passes empty, so its passes
       are two loops apart, the whole life of a two-loop escalation record.
       In the lapse the owner acks another requester, whose rule 5 nacks
       then meet the next escalated pass, and this can repeat without limit.
     - high
     - The record lives three loops. A stop escalates one request of each
       parity at a time, in every reserved slot of that parity until it
       completes.
     - ``node_snoop/escalation_record_three_loops``,
       ``node_req/held_window``, ``node_req/held_frozen``,
       ``io_bridge/escalation_order``, ``dir_f1_escalation_in_busy_ring``
   * - B4
     - A core spinning on LR keeps reopening the reservation window on the
       lock line, so the releasing store is nacked on every pass and the
       lock never frees.
     - high
     - An escalated probe breaks the reservation, so the window costs an
       escalated request nothing. The reissue bound has a row for it.
     - ``bound_lr_spin``
   * - B5
     - The reissue bound counted pending ``Upgrade`` probes as one loop,
       but every other sharer's ``Upgrade`` can nack one pass. The core's
       recall answer, the memory's write acceptance and a state-cache miss
       at the home lengthen other causes and were not counted.
     - medium
     - The bound is one formula with an ``N - 1`` loop term for pending
       ``Upgrade`` probes and terms for the recall answer, the memory's
       write acceptance and the state-cache refill, each an environment
       limit of the Interface document.
     - the reissue check of every top-level test, ``bound_transfer_slow_memory_and_core``,
       ``bound_reply_places_full``, ``bound_notice_behind_upstream_traffic``,
       ``bound_staggered_upgrades``
   * - B6
     - At 70% probe-slot utilization the links leaving the homes should be
       near full, yet they were about 90% occupied, so about one block slot
       in ten left a home empty while every MSHR was busy.
     - medium
     - The throughput test counts every block slot that leaves a home empty
       while the home had a block to send, by cause. Most were reserved for
       the block grant's holder on the pass after the holder had used the
       reservation, so the master now leaves the frame's block slot
       unreserved on that pass. Utilization rose from 70.1% to 70.9%.
     - ``throughput`` (counts by cause), ``ring/ring_block_grant_formal``,
       ring proofs (``make formal``)
   * - C10
     - ``lnc_sync`` with its input held at 1 and its reset falling in a low
       clock phase, held over one rising edge and released in the next low
       phase. The output is right, but the assertion that the output
       follows the input after ``Stages`` cycles fails at the first edge
       after the release, because ``$past`` of the reset saw it high at
       both sampled edges.
     - low
     - The assertion counts edges out of reset in a register that the reset
       clears at once, and checks only after ``Stages`` such edges.
     - ``common/clock_reset_1``, ``common/clock_reset_2``
   * - C1
     - A core's ``Upgrade`` is answered from the L2's E copy, and the core
       takes the grant 28 cycles later. A DMA ``WriteFull`` of the line
       meanwhile is acked by the node, whose L2 drops the line, and the
       core then holds M with the data from before the write. A
       ``ReadUnique`` answered from an E or M line fails the same way.
     - high
     - The L2 shows the snoop unit the line of every fill of M and grant in
       its data and response stages and response queue, and the decision
       nacks every probe to those lines, as for an MSHR that won the line
       (rule 5).
     - ``dir_c1_dma_write_during_local_grant``, ``node/node_owed_grant``,
       ``node_snoop/owed_grant``, the owed-line check of the L2 testbench
   * - C7
     - Two nodes hold a line S. One core's ``ReadUnique`` is acked by the
       home, whose memory read fails. The core gets ``Error``, the node
       returns the line with an error notice, and the home clears
       ``cached``. Another node is then granted E and stores, while the
       first node's L2 still answers reads from its old S copy.
     - high
     - An error fill drops the L2's copy of its line, with a ``DirEvict``
       and a recall of any L1 copy. The request engine sends the error
       notice of an owner only after that fill is done.
     - ``dir_c7_error_fill_drops_shared_copy_formal``,
       ``node/node_error_fill_copy``, ``node_req/error_reply``, the error
       fills of the L2 testbench
   * - C3
     - Core 0 holds a line M, and node 1's ``ReadUnique`` is acked by node
       0, whose reply waits about 6,000 cycles for the L1 recall. Node 1's
       fill timeout (4,096) gives core 1 an error and returns the line with
       an ``EvictNotice`` with ``error``. The late reply is then removed as
       unmatched, and core 2 reads the data from before core 0's stores.
     - high
     - After an E or M grant the timed-out requester answers its core with
       an error but keeps the MSHR, nacking under rule 5, until the reply
       arrives. It then writes the reply's data back to the home, or sends
       the error notice if the reply carried an error. A later miss of the
       line waits for the MSHR.
     - ``dir_c3_owner_data_after_fill_timeout``, ``node_req/late_reply``,
       ``node_req/timeout``
   * - C6
     - Core 5's ``ReadShared`` is acked S, and node 1's ``Upgrade`` passes
       node 5 unnacked before the data arrives, so the MSHR is marked
       stale. Core 1 stores, and a second read of core 5 accepted after
       the store merges into the stale MSHR and returns the old data.
     - high
     - A miss never merges into a Read-Only MSHR with the stale mark and
       no E grant. It waits for the MSHR to free and goes out on its own,
       and the stale fill does not wait for it in the L2.
     - ``dir_c6_second_read_after_write``, ``node_req/stale_merge``
   * - C8
     - The home's reply to node 1's E grant carries a memory error, node 1
       sends an ``EvictNotice`` with ``error`` and frees the MSHR at core
       1's error. Node 2's probe passes the home before the notice reaches
       it and then passes node 1, and comes back without an answer.
     - low
     - An MSHR that returns its line (error notice or late write-back)
       stays allocated and nacks under rule 5 while the message is queued
       and for one transfer window after it was inserted or came round.
     - ``dir_c8_probe_after_fill_error``, ``node_req/error_cover``
   * - C9
     - Escalation records pin both ways of a state-cache set of home 0, and
       its four block buffers wait for other entries of that set. The
       buffer with the lowest index wins every lookup, so buffers whose
       entries are present never hit either. The write-backs and DMA writes
       that home 0 cannot take fill every block slot, its replies find no
       slot, the escalated requests behind the pins are nacked as busy, and
       the records never expire.
     - high
     - The buffers take turns at the lookup, and the entries they wait for
       are held against other misses. Once all four buffers are taken and
       each waiting one has missed in a row, their lookups may evict a
       pinned entry.
     - ``dir_d5_escalated_probe_state_cache_slow_fill_limit31``,
       ``dir_c9_state_pressure_dma_limit31``,
       ``home_state/small_stuck_set``, ``home_state/one_home_stuck_set``
   * - C2
     - A failed read of a state entry installs the entry with every line
       dirty and cached. No node owns those lines, so the home's silence
       leaves every probe to them with neither ack nor nack, and their
       requests are never answered.
     - high
     - The fill read is issued again, four reads in all. Until then the
       entry counts as a fill in flight, so the home nacks its lines'
       probes, which is right whether or not a node owns the line. After a
       fourth failure the home takes the lines as unknown and acks every
       probe with an error reply, changing no bits, so a memory that keeps
       failing holds neither the requests nor the fill slot. The bridge
       ends a DMA write acked this way with SLVERR and no ``DmaWrite``.
     - ``dir_c2_state_entry_read_error_formal``,
       ``home/state_read_errors``, ``home_state/small_fill_errors``,
       ``home/state_entry_dead``, ``home/state_entries_dead``,
       ``home_state/small_dead_entries``, ``io_bridge/unknown_lines``,
       ``io_bridge/small_unknown_lines``,
       ``dir_state_entry_always_fails_formal``,
       ``dir_failing_entries_spare_other_fills_formal``
   * - C4
     - A node powering down (or reset by software) acks a ``ReadUnique`` as
       owner during its flush. The reply waits for the L1 recall, and once
       its data is in the node's staged block register, ``drained``,
       ``flushed`` and ``windows_closed`` all read high, because the staged
       block was not in the drain condition and such a reply holds no
       transfer window. The stop goes into bypass with the reply unsent, the
       requester is never answered and the core's stores are lost.
     - high
     - ``drained`` and ``flushed`` stay low while the staged block or
       notice registers are full, a source offers a message, or the snoop
       unit has decided a reply that it has not yet offered. Every busy
       MSHR already keeps ``drained`` low.
     - ``dir_c4_probe_meets_power_down_flush``, ``node/node_power_reply``,
       ``node/node_power_reply_slow``
   * - C5
     - A ``DataReply`` that outlives its requester's fill timeout arrives
       after the node has powered down. A stop in bypass acted on nothing
       and the master removes no block, so the reply went round for as long
       as the node stayed off, taking a block slot every loop. With four
       such replies on ``FormalCfg`` no block slot was ever free and the
       other nodes' requests ended in fill timeouts.
     - high
     - A stop in bypass removes a ``DataReply`` addressed to it, or sets
       ``requester_taken`` when the home still needs its copy, and counts it
       in ``UNMATCHED_BLOCKS``. The block grant's bound is proved with nodes
       going into bypass.
     - ``dir_c5_late_blocks_for_bypassed_stop_formal``,
       ``ring/ring_bypass_reply_formal``, ``ring/ring_bypass_reply_full``,
       ring proofs (``make formal``)
   * - C11
     - Core 2 sends ``ReadUnique`` and then ``ReadShared`` of a line that
       node 2's L2 holds M, takes the fill of the first and stores. The
       ``ReadShared`` recalls the line with ``RecallShare``, and the
       bridge's ``WriteFull`` is acked by node 2 as owner after the core
       has taken that recall. The L2 line goes to I with a mark for the
       L1's copy, but the mark did not join the recall entry already sent
       as ``RecallShare``, and the set scan skipped the busy way. The core
       keeps its S copy with the data from before the DMA write, and the
       mark's count in the fill barrier holds the ``ReadShared`` for good.
     - high
     - A mark joins every recall entry of its line. An entry already sent
       as ``RecallShare`` goes out again as ``RecallInvalidate`` after its
       answer, and the mark stays counted until that second answer.
     - ``dir_own_recall_meets_dma_write_formal``,
       ``dir_own_recall_pairs_formal``, ``dir_own_recall_pairs_formal_seed3``,
       ``l2/l2_own_share_recall_then_write_full``,
       ``l2/l2_own_share_recall_then_write_full_evicted``
   * - C12
     - Node 1's ``ReadShared`` is acked S and its fill installs the line.
       In that cycle node 2's escalated ``ReadUnique`` passes node 1 and
       invalidates the line before the waiting read passes the L2 pipeline
       again. The read misses, although the ``ReadShared`` is ordered ahead
       of the ``ReadUnique``, and waits for an MSHR behind the core's other
       misses once more, with nothing to bound how often that repeats.
     - medium
     - An S fill stays in the request engine after its install until its
       waiting reads have passed the pipeline. A read that still finds the
       line is answered as a hit, and one that no longer does is answered
       once from the fill's data.
     - ``dir_c9_state_pressure_dma_limit1_seed44``,
       ``l2/l2_fill_lost_next_cycle``, ``l2/l2_fill_lost_under_lock``,
       ``l2/l2_fill_lost_two_readers``, ``l2/l2_fill_lost_two_readers_lock``,
       ``l2/l2_fill_lost_later``
   * - C13
     - Core 2 holds a line M, and the line's state entry is written back
       dirty and then given up after four failed reads. Core 2 flushes the
       line, and the home writes its data but drops the bit update,
       because the line is unknown. The memory recovers, the entry leaves
       the cache unwritten and is read again with the line dirty and no
       owner. The home stays silent, nobody answers, and every later
       request to the line is reissued for good. A ``CleanLine`` of an M
       line, a ``FlushLine`` of an E line and an owner's ``DataReply``
       with ``update_home`` hang the line in the same way.
     - high
     - A block or notice updates an unknown line as usual, which makes it
       known. An updated entry that still holds unknown lines is read
       again when it is evicted, up to four times, and merged before its
       write-back. If every merge read fails, only the bytes that hold a
       known line are written.
     - ``dir_given_up_writeback_formal``, ``dir_given_up_clean_line_formal``,
       ``dir_given_up_evict_notice_formal``,
       ``dir_given_up_owner_reply_formal``,
       ``dir_given_up_merge_fails_formal``, ``home/state_entry_revived``,
       ``home/full_entry_revived``, ``home_state/small_merge_unknown``,
       ``home_state/one_home_merge_unknown``,
       ``home_state/small_revive_random``
   * - C14
     - Node 0 owns a line M downstream of the home, whose entry for it is
       given up. Core 2's ``ReadUnique`` of the line is acked with an error
       reply, and the entry is read well again before the reply arrives.
       Core 2 gets ``Error`` and returns the line with an ``EvictNotice``
       with ``error``, which clears ``dirty``. Core 1's ``ReadShared`` is
       then granted E with memory's stale data while node 0 still holds M.
     - high
     - The home's error reply for an unknown line carries ``keep_shared``,
       and a requester that gets such a reply returns nothing.
     - ``dir_given_up_late_notice_formal``,
       ``dir_given_up_upgrade_error_formal``, ``node_req/unknown_reply``,
       ``node_req/unknown_late``, ``node/node_unknown_line``
