I/O bridge AXI front end
========================

The I/O-coherent bridge is the agent of the I/O stop. Its AXI front end,
``lnc_io_axi``, is the AXI4 slave of the DMA port. It cuts every burst into
operations on whole 64-byte lines and hands them to the ring side, which
turns them into ReadOnce, WriteFull and WritePartial probes and DmaWrite
blocks. The ring side completes each operation when it is done, in any
order, and the front end puts the R beats and B responses back together in
the order that AXI4 requires for each ID.

Each operation lives in a slot from the moment it is set up until it has
completed (and, for a read, until its data has left on R). There are
``Cfg.bridge_inflight`` slots, 16 in the default configuration, so never more
than 16 line operations are in flight. The slot number doubles as the index
of the line buffers, and the ring side can use it as its transaction tag.

Normal operation
----------------

AW and AR requests first enter two-entry queues and then a decoder, which
checks the burst, works out which lines it touches and registers the result.
For an INCR burst the lines run from the line of the start address to the
line of the last byte. A WRAP burst touches every line of its wrap region,
starting with the line of the start address and wrapping inside the region,
or a single line when the region is 64 bytes or less. A burst of 16 beats of
32 bytes at ``0x1020`` has the region ``0x1000`` to ``0x11FF``, so it visits
lines ``0x1000``, ``0x1040`` up to ``0x11C0`` and finally returns to
``0x1000`` for its last beat. Such a burst gets one operation for that line,
which keeps its slot until the burst is over.

A read burst is split by the read splitter, which takes one slot for each
line, one line a cycle, and chains the slots of a burst in a list. A slot
is offered to the ring side as soon as it is taken. When the data of a line
arrives it is written to the read buffer. A scheduler then picks a burst
that is the oldest of its ID and whose next line is in, and queues a run of
the beats that fall in that line. The beat engine reads the buffer and sends
those beats on R, and the slot is freed after the run's last beat. Bursts of
different IDs may interleave on R, but only at line boundaries.

A write burst is walked by the gatherer as its W beats arrive. The first
beat in each line takes a slot, and the bytes that are both strobed and
inside the beat's active lanes go into the write buffer and into the slot's
64-byte mask. When the last beat of the line is in, the slot is offered to
the ring side with its mask. A burst that comes back to its first line
offers that line only at the end of the burst. Every write burst has an
entry that counts its lines still in flight. When the count reaches zero and
every W beat has arrived, the B response is queued.

Slots are offered to the ring side one a cycle, round robin among the slots
that are ready, through a registered request port. Read operations of a
burst can therefore go out in any order, as can the lines of one write
burst.

Ordering
--------

======================================  =====================================================
case                                    what the front end does
======================================  =====================================================
reads of one ID                         R returns the bursts in AR order, each complete
                                        before the next begins
writes of one ID                        a burst's line operations are offered only after every
                                        line of each earlier burst of that ID has completed
                                        and its B response is queued, and B follows AW order
different IDs                           independent, apart from the shared slots and the two
                                        rules below
a write and another operation on one    never in flight at the ring side together, because
line                                    the later one waits for the earlier one to complete
two reads of one line                   may be in flight together
======================================  =====================================================

We chose the simple rule for same-ID writes. Offering the next burst's lines
before the earlier ones complete would need the ring side to promise that
they take effect in order, and a nacked probe is reissued, so a later
operation can overtake an earlier one on the ring. The rule serializes whole
bursts, which is more than AXI asks (it orders only overlapping bytes). With
one ID and a 30-cycle ring the write rate falls from 0.82 to 0.48 beats a
cycle (the rates are given under Structure and timing).

A write slot's permission to issue is registered, a cycle behind its
burst's place in the ID order, to keep that lookup off the issue path. The
first line of the next burst of an ID therefore reaches the ring side one
cycle later than the lookup alone would allow. The rates given below include
that cycle.

AXI4 leaves a read and a write on different channels unordered, even with
the same ID. The front end orders them only where they share a line, by
when they took their slots. A read waits for every earlier write to the line
whose data is complete. A write whose line is still being gathered when a
read of that line takes its slot waits for that read. The read therefore
returns the data from before that write, even if the AW was accepted first.
Note that a write whose B has been returned has completed, so a read issued
after that B always sees the write.

Errors
------

====================================================  ============================================
request                                               response
====================================================  ============================================
FIXED burst, reserved burst type, ``AxSIZE`` above    SLVERR for the whole burst, without any line
5, or a WRAP burst whose length is not 2, 4, 8 or 16  operation
beats or whose address is not aligned to its size
any byte of the burst outside memory or in the state  DECERR for the whole burst, without any line
region                                                operation
exclusive access (``AxLOCK`` set)                     served as a normal access, OKAY when it
                                                      succeeds, never EXOKAY
read line completed with ``error`` set                SLVERR on the beats in that line, the other
                                                      beats as usual
write line completed with ``error`` set, which the     SLVERR in the burst's B response, the other
ring side does when the home cannot read the line's   lines of the burst written as usual
state entry and the line is left unwritten
====================================================  ============================================

SLVERR for a malformed burst takes precedence over DECERR. Every R beat
that carries SLVERR or DECERR has zero data. A refused write burst still
takes all its W beats, and a refused read burst still returns ``AxLEN`` + 1
beats with RLAST on the last.

Memory and the state region follow ``lnc_pkg::in_memory`` and
``lnc_pkg::in_state_region``. Because memory starts at zero and the state
region is its top, the decoder checks only the last byte of the burst (with
the carry out of bit 39). It adds up only the low 13 bits of that byte,
which hold the largest span, and checks the address bits above both with and
without the carry, so the check does not wait for a 41-bit add. Legal INCR
bursts never cross a 4 KiB boundary, but an INCR burst that does is still
served line by line, and is refused if any of its lines lies outside memory
or in the state region.

Reset and initialization
------------------------

``rst_ni`` clears every slot, entry and queue, so operations in flight are
forgotten. The ring side must be reset with the front end. While
``rst_ni`` is low and until ``init_done_i`` has been sampled high, AWREADY,
WREADY and ARREADY stay low and no response or operation is valid.
``init_done_i`` may be a pulse or a level, since it is kept in a register
until the next reset. AWREADY and ARREADY rise right after the clock edge at
which ``init_done_i`` is first sampled high, so an AW or AR held valid
through initialization is accepted at the next edge. WREADY rises only once the
burst's AW has been decoded, three cycles after its AW handshake at the
earliest.

Line-operation interface
------------------------

The ring side sees three channels, whose types are in ``lnc_io_pkg``. The
slot number is 4 bits wide (``slot_index_t``) and always below
``Cfg.bridge_inflight``.

=================  =========  ===================================================================
``line_op_t``      width      meaning
=================  =========  ===================================================================
``slot``           4          slot and buffer index, not reused before this operation completes
``write``          1          1 for a write, 0 for a read
``line``           34         line address (``line_addr_t``)
``mask``           64         bytes to write, bit *n* for byte *n* of the line, zero for a read
``id``             4          AXI ID of the burst, for information only
=================  =========  ===================================================================

=================  =========  ===================================================================
``line_done_t``    width      meaning
=================  =========  ===================================================================
``slot``           4          slot of the operation that completes
``error``          1          the operation failed (a read's data is then ignored)
``data``           512        line data of a read, byte *n* in bits 8n+7 to 8n (unused for a write)
=================  =========  ===================================================================

=================  =========  ===================================================================
``line_write_t``   width      meaning
=================  =========  ===================================================================
``data``           512        the write data of the slot, undefined outside the mask
``mask``           64         the slot's mask, the same as in the operation
=================  =========  ===================================================================

The request channel (``op_valid_o``, ``op_ready_i``, ``op_o``) is ready/valid
and driven from a register. A request is held stable until it is accepted.
A full mask asks for WriteFull and anything else for WritePartial. A mask
can be all zero when a master sent a line with no strobe set. Such an
operation writes nothing, but must still be completed, and the ring side may
complete it without touching the ring.

The ring side reads write data through the buffer read port. It raises
``buffer_read_i`` with ``buffer_slot_i``, and ``buffer_o`` holds the data and
mask in the next cycle only. It may read a slot any number of times between
the acceptance of its write operation and its completion, and no other slot.

The completion channel (``done_valid_i``, ``done_i``) has no ready. The front
end takes one completion in every cycle in which ``done_valid_i`` is high.
A completion may come at the earliest in the cycle after its operation was
accepted, exactly once, and in any order across slots. The front end
registers it, so a slot comes back in a new request at the earliest three
cycles after its completion.

The ring side must complete a write only once its data is ordered at the
home, so that any operation it accepts afterwards observes it. The front end
relies on that for the B response and for the order of the next same-ID
burst. It never has two operations on one line in flight when either is a
write, so the ring side needs no ordering of its own between them.

Reads never take more than ``Cfg.bridge_inflight`` - 2 slots, which leaves two
to writes. A master that holds R until it sees a B, or one that sends W data
only after its reads have returned, therefore cannot stall the front end.
With fewer than four slots there is no such reserve. With two slots, only
one of the read and write paths at a time may hold the first line of a WRAP
burst that returns to it, since each would otherwise wait for the other's
slot.

Ports and parameters
--------------------

===================  =========  ===================  =======================================================
port                 direction  type                 description
===================  =========  ===================  =======================================================
``clk_i``            in         ``logic``            cluster clock
``rst_ni``           in         ``logic``            asynchronous reset, active low
``init_done_i``      in         ``logic``            the homes have zeroed their state regions
``axi_req_i``        in         ``axi_req_t``        DMA port, AW, W and AR channels and B and R ready
``axi_rsp_o``        out        ``axi_rsp_t``        DMA port, B and R channels and AW, W and AR ready
``op_valid_o``       out        ``logic``            line operation valid
``op_ready_i``       in         ``logic``            line operation accepted when both are high
``op_o``             out        ``line_op_t``        line operation
``done_valid_i``     in         ``logic``            completion valid, no ready
``done_i``           in         ``line_done_t``      completion
``buffer_read_i``    in         ``logic``            read the write buffer
``buffer_slot_i``    in         ``slot_index_t``     slot to read
``buffer_o``         out        ``line_write_t``     write data and mask, one cycle after the read
``events_o``         out        ``events_t``         event pulses for the counters
===================  =========  ===================  =======================================================

================  ===============================  ==============================================
parameter         default                          meaning
================  ===============================  ==============================================
``Cfg``           ``lnc_pkg::DefaultCfg``          ``bridge_inflight`` slots (2 to 16) and
                                                   ``mem_bytes_log2`` for the address check
``axi_req_t``     ``lnc_pkg::axi_req_t``           DMA request channels
``axi_rsp_t``     ``lnc_pkg::axi_rsp_t``           DMA response channels
``line_op_t``     ``lnc_io_pkg::line_op_t``        line operation
``line_done_t``   ``lnc_io_pkg::line_done_t``      completion
``line_write_t``  ``lnc_io_pkg::line_write_t``     buffer read data
``events_t``      ``lnc_pkg::bridge_events_t``     event pulses
================  ===============================  ==============================================

``events_o`` drives ``read_line`` and ``write_line`` for each accepted read
or write operation, ``decode_error`` when a decoded burst gets DECERR,
``slave_error`` when a decoded burst gets SLVERR or a completion has its
error flag set, and leaves ``unmatched_block`` low for the ring side to
drive. An AR and an AW refused in the same cycle give one pulse.

Ring side
---------

The ring side, ``lnc_io_bridge``, is the agent of the I/O stop behind the
front end. Every line operation takes the table entry of its slot. A read
goes out as a ``ReadOnce`` probe, a write with a full mask as
``WriteFull`` and any other write as ``WritePartial``, each in a probe slot
of its line's parity, with the slot number as tag. A nacked probe is
reissued. An acked read waits for its ``DataReply``, and the operation
completes when the data is taken. An acked write makes the bridge owner of
the line. The bridge then reads the write data from the buffer, stages a
``DmaWrite`` with the mask and completes the operation when the
``DmaWrite`` is inserted, because from then on nobody can read the line
before the home has merged it.

A write can also be acked with ``data_follows``. Only a home that cannot
read the line's state entry answers a write that way, and it follows the ack
with a ``DataReply`` that carries ``error`` (Ring protocol, section Errors
and timeouts). The bridge does not become owner then. The operation waits
for the reply like a read and completes with ``error`` when the reply is
taken, so the line gets no ``DmaWrite``, memory keeps its data and the
burst's B response is SLVERR. No window is opened, so the bridge does not
nack probes to the line. A node that owns such a line and sits downstream of
the home finds the home's ack in the field and keeps its copy, which is
still current because memory did not change.

While the bridge owns a line it nacks every probe to it (rule 5 of the
protocol). Its transfer window (rules 4 and 9) starts with the insertion of
the ``DmaWrite`` and is restarted by each pass of that ``DmaWrite``, which
comes round again when the home leaves it on the ring. The window is one
loop and one cycle long, and a probe is nacked when the bridge owned the
line or its window was open as the probe passed, or when the bridge owns
the line by the time the trailing slot arrives. A write's probe comes back
one loop after insertion, and the bridge reads the ack in the trailing slot
three cycles later, so it learns of its ownership late. A probe that passes
the bridge in between is covered by the home's own window, which the home
opens when it acks the bridge's write.

The bridge asks for the probe grant when an operation has been nacked the
retry limit times (``CONFIG.RETRY_LIMIT``), or has waited more than that
many loops for a probe slot. Such an operation is held, and its reissue
count stays frozen while it waits. In a reserved probe slot the bridge sends
one held operation of the slot's parity escalated, and from then on that
operation keeps every reserved slot of its parity until it is acked, however
often it is nacked. Other held operations of that parity wait behind it,
even those with a lower slot number. Without that rule a lower slot held
later took the reserved slot and restarted the wait of the one already
escalated, which could then starve. Once an escalated operation has been
acked the bridge starts no new escalation in that turn of the grant, and
once no escalation of either parity is open it rests for two loops without
asking, so that a steady stream of DMA operations cannot keep the grant
(Ring protocol, section Escalation). A staged ``DmaWrite`` that has waited
one loop for a block slot asks for the block grant, as the Ring document
describes.

The held operations of a parity are escalated in turn. The next one is the
first held slot above the slot escalated last in that parity, wrapping round
to slot 0. While an operation is held, every other slot of its parity is
therefore escalated at most once ahead of it, so it waits for at most
``Cfg.bridge_inflight`` - 1 escalations of its parity (15 with 16 slots),
each in a turn of the grant of its own. We first sent the lowest held slot,
and under a steady DMA stream a high slot then waited for as long as lower
slots kept becoming held. The pick is made a cycle ahead, like the other
probe picks, and starts from the escalated slot that the bridge keeps
anyway, so the insert path is unchanged.

The bridge keeps no escalation records of its own. It never acks another
stop's probe, because as an owner it nacks every probe to the line until its
``DmaWrite`` has left and its window has closed, so a record would change
none of its answers. The homes keep the records for three loops.

Ring-side verification
~~~~~~~~~~~~~~~~~~~~~~

The testbench in ``dv/io_bridge`` places the bridge on a real ring master
and real stops (``TbCfg``: three nodes, two homes, five frames), with
scripted homes and nodes that follow the owner table of the protocol. The
scripted homes answer from their ``dirty`` bits and keep their transfer
window after acking a write, the scripted nodes own lines, answer reads,
write back on a ``WritePartial`` and issue reads of their own, and a home
may leave a ``DmaWrite`` on the ring. A home can also treat some lines as
unknown, as a home does whose state entry for them cannot be read. It acks
every probe to them with ``data_follows`` and an error reply, and a
``DmaWrite`` for one of them is an error. A random AXI master drives the DMA
port, and a byte-level reference memory built from the AXI rules checks
every R beat and the memory at the end.

Every nack of the bridge is judged by the ownership and window rules. The
testbench tracks when the bridge reads the ack of each write, when it
inserts the ``DmaWrite`` and each pass of it, and from these decides for
every probe that passes the bridge whether it must be nacked, may be nacked
(the bridge becomes owner before the trailing slot arrives), or must not
be. A missing or a surplus nack is an error, and the counts of owner and
window nacks come from the same classification. Every node read must come
back with exactly one of ack and nack.

A reset empties the ring and the bridge. The reference then makes unknown
the bytes of writes without a B response and of the ``DmaWrite`` and
``WriteBack`` messages on the ring. The scripted nodes are outside the
reset and give back to memory the lines they own and the write-backs still
in their queues.

=======================  ==============================================================
test                     what it covers
=======================  ==============================================================
``read_clean``           reads of home-owned lines
``read_modified``        reads of lines owned by nodes
``write_full``           full-line writes, 40% of lines node-owned
``write_partial``        partial writes, node owners that write back first
``nack_reissue``         30% nacks from homes and nodes
``escalation``           75% nacks and a retry limit of 2, escalated probes
``escalation_order``     as ``escalation``, with 60% of escalated probes nacked as
                         well, so that lower slots are held while a higher one is
                         escalated
``escalation_rotation``  every probe nacked until it is escalated, half of the
                         escalated ones too, and a retry limit of 1, so that every
                         operation is held and waits for its turn
``transient_owner``      eight hot lines, node reads racing writes, homes leaving
                         ``DmaWrite`` on the ring, owner and window nacks
``per_id_order``         two IDs on twelve lines, same-ID write order
``read_error``           poisoned lines, ``error`` in the reply
``unknown_lines``        about a quarter of the lines unknown at the home, so their
                         reads get SLVERR beats and every write burst that strobes a
                         byte of one gets SLVERR in B with that line's memory unchanged
``unmatched_block``      stray replies addressed to the bridge
``reset_mid_burst``      three resets under traffic
``mixed``                every kind of traffic and fault at once
``small_table``          four slots, node reads and owners
``small_reset``          four slots, two resets
``small_unknown_lines``  four slots, 40% of the lines unknown, home nacks and two resets
=======================  ==============================================================

The testbench follows the bridge's escalated probes of each parity from
the first escalated pass to the ack, and fails if a reserved slot of that
parity carries another operation in between. In ``escalation_order`` it
also requires passes in which a lower slot of the same parity was held,
which is the order that starved before. A copy of the bridge that always
sends its lowest held slot failed that check.

The testbench also counts the nacks of each operation, so it knows which
operations are held, and fails if another slot of the same parity starts a
second escalation while one of them waits. An escalated probe of an
operation that has not reached the retry limit is an error as well. A copy
of the bridge that sent the lowest held slot first failed
``escalation_rotation`` and ``escalation_order`` on this check.

A copy of the bridge that took every acked write as owner fails both
unknown-line tests, because it sends a ``DmaWrite`` for the unknown line
and returns OKAY in B.

All eighteen tests pass in the simulator and in the Verilator build.

Structure and timing
--------------------

===========================  ==============================================================
module                       contents
===========================  ==============================================================
``lnc_io_axi``               address queues, completion register, ready gating, events
``lnc_io_axi_decode``        burst check and line walk, one per address channel
``lnc_io_axi_slots``         slot states, line-conflict dependencies, allocation, issue
``lnc_io_axi_read``          splitter, read entries, run scheduler, beat engine, read buffer
``lnc_io_axi_write``         gatherer, write entries, masks, write buffer, B queue
``lnc_io_bridge``            ring side's operation table, probe issue and reissue, replies,
                             nacks, completions, stop command
``lnc_io_bridge_dma_write``  write data read, DmaWrite staging and its block-grant wait,
                             transfer windows
===========================  ==============================================================

Both line buffers are ``lnc_sram_1r1w`` arrays of 16 lines of 512 bits,
which map to twelve ``fakeregfile_32x46`` macros each on ASAP7. The write
buffer has byte write lanes so that each W beat writes only its strobed
bytes. Slot masks, line addresses and entries are in flops.

Reads and writes take slots from opposite ends of the free list, so both can
take one in the same cycle. When only one slot is free they take turns. The
number of free slots is kept in a register, so the grants need no count over
the slot states. The scheduler picks a burst in one cycle and works out its
run in the next, so one burst gets at most one run every other cycle. Other
bursts fill the cycle between. Whether the next line of each burst has
arrived is kept in a register per entry. It is worked out a cycle ahead from
the burst's next head slot and the slot states of the next cycle, so the
pick reads no slot state.

=========================================================  ======
measured latency (ready master, ring completing at once)   cycles
=========================================================  ======
AR handshake to the first line operation offered           5
completion of a read line to its first R beat              6
completion of a burst's last write line to its B           3
AW handshake to the first W beat accepted                  3
=========================================================  ======

No test or make target measures the latencies above, so they have not been
checked against the current RTL.

The rates below come from the rate tests of ``dv/io_axi``, one seed each.
Every test sends 1,000 full-width, aligned INCR bursts of random length up
to the 4 KiB boundary, all but the first in one direction, from a master
that is always ready to a ring side that accepts every operation at once
and completes it after a fixed latency. A write also waits for the ring
side's read of its buffer, which the ring model makes in 60% of cycles. A
rate is the number of beats on R or W divided by all cycles of the run. The
tests check the data as every other test does, but they only print the
rates, since no target is set for them.

================================  =========  ============  ===  ================
test                              channel    ring latency  IDs  beats a cycle
================================  =========  ============  ===  ================
``rate_read_ring_1``              R          1 cycle       16   0.99
``rate_write_ring_1``             W          1 cycle       16   0.99
``rate_read_ring_30``             R          30 cycles     16   0.67
``rate_write_ring_30``            W          30 cycles     16   0.82
``rate_write_ring_30_one_id``     W          30 cycles     1    0.48
================================  =========  ============  ===  ================

With a 30-cycle ring, reads are held back by their limit of 14 slots, and
the writes of a single ID by the same-ID rule above. The figures are from
the simulator. In the Verilator build, whose random streams differ, every
rate came within 0.01 of them.

A trial synthesis of the default configuration at the slow ASAP7 corner
gave about 26,400 cells, 6,100 of them registers, and met the 2.22 ns clock
by the layout estimate. Built for speed, its worst path (the completion
register to the read buffer's write enables) had about 150 ps of slack. It
was a one-off run and is not part of the build.

A later synthesis of ``lnc_io_bridge`` alone, with the block's synthesis
script and constraints (slow corner, 450 MHz, 600 ps port delays), met the
clock on the netlist as written. The front end's latest path, from the W
channel's valid input through the write allocation into a slot state, had
106 ps of slack, and the ring side's 225 ps. Both paths start at a port
with 600 ps of input delay, and the fan-out of the W handshake takes most
of the rest. The block's ``make synth`` times the front end inside the
whole cluster, where the results differ (see Synthesis and timing).

Verification
------------

The testbench in ``dv/io_axi`` drives the front end from a random AXI4
master and stands a behavioural ring side behind it. The master follows the
AXI4 rules: INCR, WRAP and some FIXED bursts, narrow and unaligned
transfers, lengths up to 256 beats within 4 KiB, random IDs, exclusive
accesses, addresses inside and outside memory, in the state region and just
below it, W data sent ahead of its AW, and random valid and ready on every
channel. The ring model accepts operations with random ready, reads write
data through the buffer port at a random time and completes after a random
latency, in any order across slots. It fails every operation to a set of
poisoned lines and checks that slots are unique, that no operation falls
outside memory and that no write shares a line with another operation in
flight.

The scoreboard works from the AXI4 rules alone. It computes every beat's
address and byte lanes, predicts the expected response, keeps a byte-level
reference memory updated in AW order, and checks every R beat, every B
response, every operation's line and mask, the per-ID order of R, B and
write operations, and that no R beat of a line leaves before an operation on
that line has completed. At the end it compares the ring model's memory with
the reference. Without ``+racy`` a burst never shares a line with an
outstanding write of another ID, nor a write with an outstanding read. With
``+racy`` they may, the racing lines of a read go unchecked, and the bytes
that two racing writes both write are left undefined. A reset makes the
bytes of writes in flight undefined. Every run checks that the
first AW and AR held through initialization are accepted in the cycle after
``init_done_i``.

=======================  ========================  ==============================================================
test                     top                       what it covers
=======================  ========================  ==============================================================
``random_1/2``           ``tb_lnc_io_axi``         mixed traffic, 5,000 bursts each
``narrow_unaligned``     ``tb_lnc_io_axi``         90% narrow, 80% unaligned, stray strobes off the lanes
``wrap``                 ``tb_lnc_io_axi``         70% WRAP, many returning to their first line
``long_bursts``          ``tb_lnc_io_axi``         60% long INCR bursts up to 4 KiB
``errors``               ``tb_lnc_io_axi``         poisoned lines, FIXED and malformed bursts, DECERR, 30%
                                                   exclusive
``cross_4k``             ``tb_lnc_io_axi``         INCR bursts across 4 KiB and into the state region
``same_id_order``        ``tb_lnc_io_axi``         two IDs, hot lines, overlapping same-ID writes
``single_id``            ``tb_lnc_io_axi``         one ID
``racy``                 ``tb_lnc_io_axi``         reads and writes of all IDs racing on 32 lines
``backpressure``         ``tb_lnc_io_axi``         ready 10% to 15% on B, R and the ring, slow completions
``inflight_16``          ``tb_lnc_io_axi``         100 to 300 cycle ring, all 16 slots in flight
``reset_mid_traffic``    ``tb_lnc_io_axi``         six resets under traffic
``r_waits_for_b``        ``tb_lnc_io_axi_small``   master holds R behind older writes, four slots
``master_dependencies``  ``tb_lnc_io_axi_small``   R behind older writes and W behind reads, racing lines
``w_waits_for_r``        ``tb_lnc_io_axi``         W held behind reads, also in mid-burst, racing lines
``small``                ``tb_lnc_io_axi_small``   four slots, all in flight
``small_reset``          ``tb_lnc_io_axi_small``   four slots, four resets
``formal_cfg``           ``tb_lnc_io_axi_formal``  ``FormalCfg``: two slots, 64 KiB of memory
``formal_cfg_reset``     ``tb_lnc_io_axi_formal``  ``FormalCfg`` with resets and poisoned lines
``rate_*``               ``tb_lnc_io_axi``         five runs of long bursts in one direction at full rate, which
                                                   print the rates given under Structure and timing
=======================  ========================  ==============================================================

All 25 tests pass in the simulator and in Verilator. The RTL carries
assertions on every AXI channel (stable payloads, RLAST against the burst
length, B and R only for outstanding IDs, no EXOKAY), on the slot states and
dependencies, on the entry lists and on the line-operation interface. Over
the first 20 tests, Verilator's line coverage (which counts each branch arm)
reached all 415 points in the five RTL files. That was measured before the
head state of the read lists was registered and has not been measured
since. Toggle coverage was not measured.
