Protocol test plan
==================

These directed tests exercise the ring protocol where the design review and
the protocol model found it fragile. Each one runs in the top-level
testbench against the transaction-level reference model, so a wrong value,
a lost write or a second owner fails the test through the model's own
checks. The stimulus is given as core requests and ring events. A ring
event that a test cannot cause directly is forced through the ports: the
home leaves a block on the ring when its memory port is held not ready long
enough to fill its block buffers, and it nacks for unknown state on the
first touch of a line after its state-cache entry was evicted by touching
lines of 512 other entries of that home's state cache. Offsets are swept
where the exact cycle matters, because the RTL's latencies decide where the
window falls.

Unless a row says otherwise, line ``A`` belongs to home 0 and line ``B``
to home 1, the tests run at ``DefaultCfg``, and every test ends with the
top-level testbench's final flush and memory comparison.

Design review cases
-------------------

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - test
     - stimulus
     - expected outcome
   * - ``dir_r1_sharer_downstream_of_home``
     - nodes 0 and 5 read ``A`` (S, ``cached`` set); node 4 stores to ``A``; node 0 reloads ``A`` after node 4's store; repeat with ``Upgrade``, ``WriteFull`` and ``FlushLine`` as the writer
     - node 0 (downstream of home 0 for node 4's probe) invalidates although the home acked first; its reload misses and returns node 4's value
   * - ``dir_r2_read_fill_passed_by_write``
     - node 4 sends ``ReadUnique`` for ``A``; node 0 misses on ``A`` one to six cycles later, so the write passes node 0 before its read is acked
     - node 0's fill is returned with state I; a second load by node 0 misses again and returns node 4's value
   * - ``dir_r3_clean_keeps_shared``
     - node 2 holds ``A`` M and cleans it; node 6 then reads ``A``; node 6 and node 2 then store
     - node 6 gets S, never E; node 2's later store sends ``Upgrade`` and invalidates node 6
   * - ``dir_r4_partial_write_sharers_and_e``
     - nodes 1 and 3 hold ``A`` S, then a DMA partial write; repeat with node 1 in E and its L1 empty, and with node 1 in M
     - sharers invalidate; the E owner acks and invalidates; the M owner nacks, writes back and goes to I, and memory holds the owner's data merged with the DMA bytes
   * - ``dir_r5_notice_under_grant``
     - node 3 holds ``B`` in E; node 1 is escalated on ``A`` (retry limit 1, home nacks forced); node 3 evicts ``B`` while the grant is held
     - node 3's notice leaves in an unreserved slot; the grant ends; ``GRANT_CHANGES`` counts two changes
   * - ``dir_r6_upgrade_against_escalation``
     - every node spins on S copies of ``A`` (Test&Test&Set); the holder releases; retry limit 2
     - the escalated request wins within the reissue bound; every nacked ``Upgrade`` comes back as ``ReadUnique``
   * - ``dir_r7_starving_stops_hold``
     - four nodes reach the retry limit on ``A`` together
     - no held request reissues before its grant; each completes within the reissue bound
   * - ``dir_r8_reset_then_first_access``
     - cluster reset; a core request and a DMA read in the first cycle in which each port is ready
     - both stay not ready until initialization ends, then complete with the memory model's data and an E fill (every line starts home-owned with ``dirty`` and ``cached`` clear)
   * - ``dir_r9_lost_fill_times_out``
     - node 2's ``ReadUnique`` for ``A`` is acked; the reply's header parity is flipped by the testbench's ring fault hook
     - node 2 completes with an error after the fill timeout and keeps nacking ``A``, which stays unusable, because a lost reply of an M grant may have held the only current data
   * - ``dir_r10_filter_gates_bank_read``
     - node 3 has no line of a set; probes to that set pass node 3, then node 3 fills a line and the next probe to the set arrives one frame later
     - no bank read for the first probe; the second decision sees the fill (bypass of the previous commit)
   * - ``dir_r11_block_slots_from_home0``
     - all nodes read lines of home 0 with every MSHR busy
     - block-slot occupancy and nack rate are reported; ``throughput`` holds the targets
   * - ``dir_d1_partial_write_to_exclusive_l1``
     - node 1 reads ``A`` (E); its core stores silently (L1 E to M); DMA partial write to ``A``; repeat with the L1 copy clean
     - node 1 nacks, recalls, writes back and goes to I; the DMA bytes land on node 1's data; with a clean L1 it sends a notice instead
   * - ``dir_d2_home_buffers_drain``
     - home 0's AXI write channel held not ready while four nodes write back lines and a dirty reply passes
     - blocks stay on the ring, then are taken once the buffers drain; no tracker is used by a block
   * - ``dir_d3_recall_before_fill``
     - node 2's L1 holds ``A`` S; node 5 stores ``A`` then ``B``; node 2 misses on ``B`` before answering the recall of ``A``
     - node 2's fill for ``B`` waits for its ``A`` recall answer, so a load of ``A`` after ``B`` never returns the old value
   * - ``dir_d4_block_slot_starvation``
     - node 7 owns ``A`` M; other stops keep every block slot busy with replies and write-backs; node 0 reads ``A``
     - node 7 asks for the grant after the retry limit in loops and sends its reply in the reserved block slot before the fill timeout
   * - ``dir_d5_escalated_probe_state_cache``
     - retry limit 1; node 4 is escalated on ``A`` while other nodes touch lines of 600 other state-cache entries of home 0
     - the escalated probe is never nacked by home 0 for state or room
   * - ``dir_d6_home_nacks_only_by_rule``
     - ``throughput`` workload
     - every home nack is counted under state, busy line or record; none for a full tracker

Protocol model counterexamples
------------------------------

Each row is a failing case that the protocol model found in an earlier
form of the rules. The fixed rules are in the ring protocol
specification, and each test checks the fix on the design.

.. list-table::
   :header-rows: 1
   :widths: 25 40 35

   * - test
     - stimulus
     - expected outcome
   * - ``model_notice_returns_at_window_end``
     - node 5 holds ``A`` E and evicts it; home 0's state-cache entry for ``A`` is cold so the notice is left on the ring once; node 2 reads ``A`` with its probe one frame ahead of the returning notice (sweep node 2's request over 24 cycles)
     - node 5 nacks node 2's probe in the cycle its notice comes round (window of loop + 1); no probe comes back without a response
   * - ``model_request_inside_own_window``
     - node 5 holds ``A`` M and evicts it; home 0's write channel is held so the ``WriteBack`` comes round once; node 5's core loads ``A`` again at once
     - node 5's new ``ReadShared`` waits in its MSHR until its window has closed, then is served from the written data; no probe comes back without a response
   * - ``model_record_outlives_reissue``
     - retry limit 1; node 1 escalated on ``A`` with ``ReadShared``; node 4 sends ``ReadShared`` for ``A`` timed to reach home 0 one frame ahead of node 1's second escalated pass
     - no other request to ``A`` is acked between two escalated passes; node 1 completes within the reissue bound
   * - ``model_upgrade_after_acked_flush``
     - nodes 0 and 1 hold ``A`` S; node 1 flushes ``A``; node 0 stores ``A`` so that its ``Upgrade`` is inserted before the ``FlushLine`` passes node 0
     - node 0's ``Upgrade`` is nacked by home 0's window and reissued as ``ReadUnique``; node 0 never owns ``A`` without data
   * - ``model_drain_with_circulating_writeback``
     - node 2 holds ``A`` M; home 0's write channel is held so node 2's ``WriteBack`` comes round once; ``POWER_REQUEST`` for node 2 in the same cycle; node 5 reads ``A`` while the block circulates
     - ``WINDOWS_CLOSED`` stays clear and node 2 stays out of bypass until one loop after the block was taken; node 5's probe is nacked by node 2, never left unanswered, and then served by the home
