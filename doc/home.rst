Home agent
==========

A home (``lnc_home``) owns every line whose line address bit 1 matches its
number, answers probes for those lines whenever its ``dirty`` bit is clear,
and keeps memory current. It sits on one ring stop and drives one AXI4
master through ``lnc_mem_port``. The ``dirty`` and ``cached`` bits live in
the state region and are read through the home state cache
(``lnc_home_state``), which has its own document. Around the cache we have
four pieces of our own: a three-stage probe pipeline, reply trackers with
their read buffers (``lnc_home_replies``), buffers for incoming blocks and
notices (``lnc_home_blocks``), and the transfer windows and escalation
records (``lnc_home_records``).

Ports
-----

==================  =========  =========================  ============================================
port                direction  type                       description
==================  =========  =========================  ============================================
``clk_i``           in         ``logic``                  cluster clock
``rst_ni``          in         ``logic``                  cluster reset, active low, asynchronous
``view_i``          in         ``stop_view_t``            slot in the stop's first stage
``view_data_i``     in         ``line_data_t``            data of that slot
``cmd_o``           out        ``stop_cmd_t``             remove, insert, response write and
                                                          block-starvation bit for that slot
``insert_data_o``   out        ``line_data_t``            data of the inserted ``DataReply``
``take_o``          out        ``logic``                  copy the passing dirty reply and set
                                                          ``home_taken``
``axi_req_o``       out        ``axi_req_t``              AXI4 master request channels
``axi_rsp_i``       in         ``axi_rsp_t``              AXI4 master response channels
``init_done_o``     out        ``logic``                  the state region has been zeroed
``events_o``        out        ``home_events_t``          registered event pulses and error address
==================  =========  =========================  ============================================

==============================  =======  ==================================================
parameter                       default  meaning
==============================  =======  ==================================================
``Cfg``                                  configuration, uses ``num_frames``,
                                         ``home_trackers`` and the fields the state
                                         cache and memory port read
``axi_req_t``, ``axi_rsp_t``             AXI4 channel structs
``mem_cmd_t``, ``mem_done_t``            memory port structs
``HomeIndex``                   0        home number, stop id ``HomeStopBase + HomeIndex``
``ReplyBuffers``                8        reply reads in flight
``BlockEntries``                4        incoming-block buffers
``EscalationRecords``           4        live escalation records, also the pin count
==============================  =======  ==================================================

The 16 memory tags are split between the three users. Reply reads use tags
0 to 7, state-cache fills and write-backs 8 to 11, and block writes 12 to
15. During initialization every completion belongs to the state cache.

Probe pipeline
--------------

A probe for one of our lines is handled in four cycles, counted from the
cycle ``t`` in which it is in the stop's first stage.

=====  ====================================================================
cycle  action
=====  ====================================================================
t      the state cache lookup starts, and an escalated probe creates or
       refreshes its record
t+1    the line is compared with the trackers and the block buffers (the
       ordering table), the open transfer windows and the live records
t+2    the state cache result arrives and the decision is made
t+3    the trailing slot is in the first stage, and the decision is written
       into it if its response field is still empty
=====  ====================================================================

The decision follows the rules of the ring protocol in this order:

1. Nack if initialization has not finished, the line is busy in the
   ordering table, a block or notice for the line was taken in cycle
   ``t+1`` or ``t+2``, the state cache missed, or our own window on the line
   is open.
2. Stay silent if ``dirty`` is set and ``cached`` is clear.
3. Nack if a live escalation record names another source, or if the probe
   needs a tracker and none is left after holding one back for each live
   record. Every probe for an unknown line (both bits set, see `Errors`_)
   needs one.
4. Otherwise ack. For an unknown line the ack carries ``data_follows`` and
   the reply carries ``error``. Otherwise it carries ``exclusive`` for a
   ``ReadShared`` that finds ``cached`` clear and ``data_follows`` for
   ``ReadShared``, ``ReadUnique`` and ``ReadOnce``.

An ack writes the bits through the state cache's update port in the commit
cycle, as the protocol's table of bit changes gives, and opens a window
when it takes ownership away from the home (an E grant, ``ReadUnique``,
``Upgrade``, the DMA writes and ``FlushLine``). The next probe to the same
line arrives at least three cycles later and looks up at its own ``t``, so
it sees the update and the new tracker without a bypass.

The check on late takes needs a word. The lookup for a probe is made at
``t``, but the old owner's ``DataReply``, ``WriteBack`` or ``DmaWrite`` can
reach us in the block slot at ``t+1`` or ``t+2``. From then on we are the
owner. The old owner's window was loaded when the block left it, so when the
probe reaches the old owner about a loop later that window can already be
closed, and nobody would answer. For example, node 4 gives ``A`` to node 1
with a dirty reply, and node 6's ``ReadShared`` passes H0 two cycles before
the reply does. H0 must answer node 6, and it nacks, because the block
buffer still holds the line. A take in cycle ``t`` itself is already caught
by the ordering table compare at ``t+1``.

Windows and escalation records
------------------------------

Windows are kept in ``2 x Cfg.num_frames + 2`` entries (18 in the product),
allocated in turn, each with a line and a counter loaded with one loop plus
one cycle (25). At most two acks commit in a frame, one per probe slot, so
an entry has always expired by the time it is reused. An assertion checks
it.

An escalated probe for one of our lines creates a record of its line and
source, or refreshes the matching one, for three loops (72 cycles). A live
record pins its line's state-cache entry, so that once the entry is in, the
escalated probe is not nacked for a miss, and it holds back one tracker
for its requester. While it lives,
requests from other sources for that line are nacked. With all records in
use a new escalated probe is not recorded, and it is then served like any
other probe. The one case in which a pinned entry is evicted is a stuck
block intake, described under `Incoming blocks and notices`_.

Replies
-------

Every acked read gets a tracker (``Cfg.home_trackers``, 80 in the product,
which covers every miss that can be outstanding in the cluster). Trackers
wait in ack order for one of the reply buffers. A buffer reads its line from
memory under its own tag, and filled buffers move in completion order into
one staging register that drives the stop's insert header and data. The
reply goes into the next empty block slot that is not reserved for another
stop, or into a block slot that we empty in the same cycle. The tracker is
freed when the reply is inserted. The next free tracker is kept in a
register that is searched a cycle ahead, so a freed tracker counts as free,
and can be allocated again, two cycles after its release. While a tracker
lives, its line is busy in the ordering table, so a second read of the line
is nacked until the first reply has left.

A reply that has waited one loop for a block slot (24 cycles in the
product) sets our bit in the block-starvation mask until it is inserted.
The master's block grant then reserves the block slot of frame 0 for us,
independently of the probe grant, as the Ring document describes. The home
never asks for the probe grant, because it sends no probes.

Incoming blocks and notices
---------------------------

Every taken message gets a block buffer. The buffer holds it until its
write has been handed to the memory port and its bits are written. A buffer
needs no tracker and no block slot, so every taken message drains.

=================  ==================  =============  ===============
message            memory              ``dirty``      ``cached``
=================  ==================  =============  ===============
``WriteBack``      line write          cleared        ``keep_shared``
``DmaWrite``       write with the      cleared        cleared
                   byte mask
dirty reply        line write if       cleared        set
                   ``dirty`` is set
``EvictNotice``    none                cleared        cleared
=================  ==================  =============  ===============

Write-backs, DMA writes and notices are removed when taken. A
``DataReply`` with ``update_home`` and ``home_taken`` clear (the dirty
reply) is removed if its requester has already taken it, and otherwise
copied with ``take_o`` so that the requester removes it.

A buffer writes memory through one of four write tags. Separately it looks
its line up in the state cache in a block-slot cycle, which probes never use,
repeating until the lookup hits, and writes the bits one cycle after the
hit. The buffer stays valid, and its line busy, until both are done. When
every buffer is full we take nothing, and the message comes round again.
Its sender's window restarts as it passes, so this is safe.

The buffers waiting for their bits take turns at the lookup, starting after
the one that looked up last. The entries they wait for are held in the state
cache, so a probe's miss cannot evict an entry that a buffer is about to
hit. A buffer whose entry is missing starts a fill like a probe does, but
the fill needs a way of the set that is neither pinned nor held. Escalation
records can pin both ways of a set, and then a buffer waiting for a third
entry of that set waits until a record expires.

That wait can close a loop. For example, records of node 6 pin entries
``A`` and ``B`` of one set, all four buffers hold blocks for entry ``C`` of
the same set, and every block slot on the ring carries another block for
us that we cannot take. Our replies then find no empty block slot, the
escalated requests behind the pins are nacked because their lines are still
busy with those replies, and the records never expire. To break it, the
buffers count their lookups that miss in a row while all four are taken
and the state cache reports that only pins keep the entry out. Once every
waiting buffer has missed that way (four misses), the intake is stuck, and
the next lookup of a buffer may evict a pinned entry of its set, the least
recently used first. Any other result or a free buffer ends the run, so the
fill that the eviction starts ends it too. The escalated probe whose entry
was evicted is nacked for a miss and refills the entry on a later pass.

Note that a buffer is freed when the memory port accepts its write, not when
the write completes. The data then waits in the port's queues, and the write
keeps its tag until the port reports the completion. A read of the line that
follows is ordered behind it by the port's read-after-write check. So with
the AXI write channel held, a home takes up to eight messages that write
memory (four in the buffers and four holding write tags), and notices and
clean reply copies on top of those while their state-cache lookups hit.
After that, every write-back, DMA write and dirty reply for the home comes
round again until the channel moves. An assertion checks that the writes
taken and not yet completed always equal the buffers waiting to write plus
the busy write tags, and never exceed eight.

A ``DataReply`` addressed to our own stop matches no request. It is removed
and counted as ``unmatched_block``.

Memory port
-----------

The state cache, the block buffers and the reply buffers share the memory
port in that order of priority. The winner is loaded into a command register,
so a command held by backpressure never changes. Reads of a line that a
block buffer has issued a write for are ordered by the port's
read-after-write check, and a read of a line that a buffer has not yet
written cannot be issued, because the probe that would cause it is nacked
while the buffer is valid.

Initialization
--------------

After reset the state cache zeroes the home's part of the state region. The
memory port carries only those writes, and ``init_done_o`` rises after the
last one completes. Until then every probe for our lines is nacked, and no
block or notice is taken. The first probe after ``init_done_o`` finds every
line clear and is answered from the state cache like any other.

Errors
------

=============================  ============================================================
event                          action
=============================  ============================================================
AXI read error on a reply      the ``DataReply`` carries ``error``, ``read_error`` with the
                               line address
AXI write error on a block     ``write_error`` with the line address, memory holds what the
                               controller kept
error on a state-cache fill    the read is issued again, up to four reads in all, with
                               ``read_error`` for each failure. Meanwhile every probe to the
                               entry's lines misses and is nacked. After the fourth failure
                               the entry's lines are unknown
error on a merge read          the same, for the evicted entry. After the fourth failure the
                               bytes of the row that hold a known line are written back
error on a state-cache write   ``write_error`` with the entry's address
``DataReply`` for our stop     removed, ``unmatched_block``
=============================  ============================================================

A failed state-cache read leaves the entry's bits unknown, and a node may
own any of its lines. If we stayed silent for such a line and no node owned
it, nobody would answer, and if we answered as owner and a node did own it,
two agents would. While the fill reads again, a nack is right in both cases.

The fill gives up after four reads, so that a memory that keeps failing
holds neither the requests nor the fill slot. Four reads ride out an error
that clears within a few attempts, and each costs at most one memory read
latency, which the state-cache term of the Ring protocol document's reissue
bound counts. The fill then installs the entry with both bits set on every
line, a combination that no bit change of the protocol produces, and we call
such a line unknown. The entry is installed clean, and as long as nothing
updates it, it leaves the cache without a write and the next miss reads it
again.

For an unknown line we hand out neither data nor ownership. Every probe is
acked with ``data_follows`` and without ``exclusive``, and its tracker's
``DataReply`` carries ``error``, ``keep_shared`` and zero data, whatever
memory returns. The requester ends the request with ``Error``, as after a
failed read of the line's data. ``keep_shared`` tells it that we granted
nothing, so even a ``ReadUnique`` or ``Upgrade`` requester sends no
``EvictNotice`` afterwards. A node that owns the line finds our answer in
the field and keeps its copy, and no bits change. For example, node 2
sends ``CleanLine`` of a line that node 5 holds M, and H0, which is
upstream of node 5 and cannot read the entry, acks first. Node 2 gets
``Error``, and node 5 still holds M, with the home's bits still saying so
in memory. Had node 2 sent a ``ReadUnique`` and then a notice, the notice
could reach us after the entry has been read well again and clear
``dirty`` of the line that node 5 owns.

The error answer to an invalidating probe opens our transfer window, as a
granted one does. Sharers drop their copies on that ack, and a sharer whose
``Upgrade`` was already on the ring would otherwise find us owner again if
the entry is read well in between, and we would ack the ``Upgrade`` without
data.

DMA writes are answered the same way. An ack with ``data_follows`` tells the
bridge that it has not become owner, and it ends the write line with
``error`` when our reply arrives, sending no ``DmaWrite``, so the AXI write
gets SLVERR and memory keeps its data. This matters when a node owns the
line. Had we acked the write without ``data_follows``, the bridge would have
become owner and written memory while node 5 kept its M copy, leaving two
different values of the line. With the error answer node 5 keeps M and
memory is untouched, so nothing is stale.

A block or notice for an unknown line writes memory as usual and updates
the line's bits like any other. Every update a block or notice makes sets
both bits to a fixed value (a ``WriteBack`` without ``keep_shared`` clears
both, for example), so the line is known from then on. Dropping it instead
would lose the hand-back. Memory still holds the bits from before the line
was handed back, and once the entry was read well again the line would
show ``dirty`` with no owner, so nobody would ever answer it.

An updated entry that still holds unknown lines is partly known, and it is
merged on its way out of the cache. The fill slot that evicts it reads it
from memory again, up to four times. After a good read every line that is
still unknown takes memory's bits and every other line keeps ours, and the
merged row is written back. If all four reads fail, we write back only the
bytes of the row that hold a known line. Each byte holds four lines, so the
few unknown lines that share a byte with a known one stay unknown after the
next read until a block or notice makes each one known, and the others keep
memory's bits. For example, node 5 flushes a line
of a given-up entry, its ``WriteBack`` clears the line's bits in the cache,
and when the entry is evicted after the memory has recovered, the merge
writes memory's bits for the other 127 lines and clear bits for this one.

When a read error and a write error are reported in the same cycle,
``error_addr`` holds the reply's address first, then the block's, then the
state cache's. A requester whose E or M grant arrives with ``error`` hands
the line back with an ``EvictNotice``, which we take as usual.

Events
------

``events_o`` is registered. Every field but ``error_addr`` is a pulse of
one cycle, one cycle after the cycle in which the action happens at the
stop or in the pipeline, and a counter can count each pulse as one event.

=====================  ======================================================================
field                  pulse
=====================  ======================================================================
``init_done``          ``init_done_o`` rose
``read_line``          an ack with ``data_follows`` was written, so a tracker and a
                       ``DataReply`` from memory follow
``write_back``         a ``WriteBack`` was taken and removed
``notice``             an ``EvictNotice`` was taken and removed
``dma_write``          a ``DmaWrite`` was taken and removed
``state_hit``          a probe for one of our lines found its entry in the state cache
                       (stage ``t+2``, after initialization), and the line is not
                       unknown
``state_miss``         such a probe missed the state cache or found the line unknown
``nack_sent``          a nack was written
``nack_state_miss``    the nack was for a state-cache miss
``nack_busy``          the nack was for a busy line: a tracker or block buffer holds it,
                       a block for it was taken after the lookup, its transfer window is
                       open, or an escalation record of another requester covers it
``nack_full``          the nack was for lack of a tracker
``nack_init``          the nack came before the state region was initialized
``read_error``         see `Errors`_
``write_error``        see `Errors`_
``unmatched_block``    a ``DataReply`` addressed to our stop was removed
=====================  ======================================================================

Every nack has exactly one cause, so ``nack_sent`` is the sum of the four
cause pulses. The causes are checked in the order of the table when more
than one applies: ``nack_init`` before ``nack_state_miss`` before
``nack_busy`` before ``nack_full``. A probe that is answered by a node
downstream (``dirty`` set) and a probe whose trailing slot already holds an
answer give a hit or a miss but no nack. Lookups of the block buffers are
not counted as hits or misses.

Verification
------------

The testbench in ``dv/home`` places home 0 on a real ring stop in a ring of
behavioural agents: eight nodes and the bridge, each following the owner
table and response rules of the ring protocol, a master that stamps slots
and grants escalation one stop at a time, and an AXI memory model with
random ready, a set latency and poisoned lines. A reference of every line's
bits and memory, written from the protocol, checks each answer and each take
at the stop. A silent answer is an error unless the line is still dirty when
the trailing slot arrives, every ack must find the line clean, every reply
must carry the reference data and flags, and memory must match the
reference at the end. Every probe must come back with exactly one answer,
and the agents check fills, Upgrade grants and reissue counts. The verdict
counts every failed check and prints ``TEST PASSED`` only when there is
none.

For lines whose entry fails every read the reference expects the answers of
`Errors`_: never silence, and every ack with ``data_follows``, no
``exclusive`` and a reply with ``error`` and zero data, with no change of
the reference bits. The bench's bridge writes such lines too, and a write
acked with ``data_follows`` waits for its reply, sends no ``DmaWrite`` and
must end in error. Its nodes hand a line back with an error notice only
after an E or M grant, as the node does. Both tests set a retry limit of 4
and check the escalation bound. A copy of the home whose fill reads again
without limit fails both, with the first read still open after 91 reissues
and, in ``state_entries_dead``, the read of the fifth entry still open after
4,000 cycles. A copy of the home and the bridge that nacked DMA writes to
unknown lines fails both as well, with the ``WriteFull`` still open after 85
reissues.

Every test also checks the window: for one loop and one cycle after the
home acks an invalidating probe, the error answer for an unknown line
included, it must nack every probe to that line.

The events are checked against the stop port in every test. Each
``read_line`` must match an ack with ``data_follows`` written by the home,
each ``write_back``, ``dma_write`` and ``notice`` a message of that kind
removed at the stop, and every probe for our lines that passed after
initialization one ``state_hit`` or ``state_miss``, all in the cycle the
pipeline gives. The nack causes must add up to the nacks written, and there
can be no more state-miss nacks than state misses. An action cut off by a
reset is dropped with its event.

===========================  ==============================================================
test                         what it covers
===========================  ==============================================================
``hot_lines``                two lines, every agent contending
``state_misses``             48 lines over a four-entry state cache
``full_buffers``             slow memory (5% ready, latency 60), full trackers and buffers
``axi_errors``               read and write errors on poisoned lines
``state_read_errors``        the first three reads of state entries answer ``SLVERR``
``state_entry_dead``         the entry of one line fails every read. A ``ReadShared`` of the
                             line must end in ``Error`` within 4,000 cycles, and so must a
                             ``WriteFull`` and a ``WritePartial`` of it from the bridge,
                             each leaving its memory unchanged. Then random traffic
``state_entries_dead``       four entries fail every read. A ``ReadShared`` of a line of each,
                             and 300 cycles later one of a line of a fifth entry that is not
                             in the state cache, which must be granted E. Then the two DMA
                             writes of ``state_entry_dead`` and random traffic
``state_entry_revived``      a ``WriteBack`` with and without ``keep_shared``, an
                             ``EvictNotice`` and a ``DataReply`` with ``update_home`` are each
                             taken for a line of a given-up entry, and the next request to
                             that line must be answered as for a known line
``full_entry_revived``       the same at the default configuration
``unknown_answer_window``    a ``ReadUnique``, a ``FlushLine`` and a ``WriteFull`` each get the
                             error answer for an unknown line, and a ``ReadShared`` or an
                             ``Upgrade`` sent up to nine cycles past the window must be nacked inside it
                             and get the error answer right after it
``full_answer_window``       the same at the default configuration
``unknown_window_refill``    after a ``ReadUnique``'s error answer the entry is pushed out and
                             read well again from a one-cycle memory, and the ``Upgrade`` of a
                             sharer whose copy that answer took must be nacked, not granted
``escalation``               retry limit of 4, escalated probes in reserved slots, at most
                             the limit plus 11 reissues
``reset_mid_traffic``        three resets under traffic, a probe right after each
``block_grant``              a stream from the bridge fills every block slot that reaches the
                             home for 10 of every 16 loops, so replies leave only through the
                             block grant
``write_hold``               the default trackers, 64 lines, write-backs and DMA writes
                             at every agent, and the AXI write channel held four times for
                             12 loops each
``full_random``              the default 80 trackers, 32 lines
``full_hot_slow``            the default trackers, three lines, slow memory
===========================  ==============================================================

The bench's master grants the block slot of frame 0 to the home whenever
the home asked in the last window, because no other agent asks. No staged
reply may wait longer than the Ring document's bound with no other stop in
the rotation, six loops, and in ``block_grant`` the home must ask for the
grant. A copy of the home that never asks failed both checks. A full set of
escalation records is not covered.

The bench counts the taken messages that write memory and the line writes
the memory model has completed. The difference may never exceed eight, and
in ``write_hold`` it must reach eight and some write-back or DMA write must
come round during a hold. A copy of the home whose write tags were never
marked busy failed the occupancy assertion in that test.

The top-level test ``home_write_hold`` holds the write channel of home 0
for 20 loops, four times, under write-backs and DMA writes. It checks that
the memory took no write burst during a hold, and the reference model and
the reissue bound are checked as in every top-level test.

In the top-level testbench a monitor bound into every home
(``lnc_home_slot_bind.sv``) counts, while the ring figures are measured, the
block slots that leave the home empty while it owes a reply, that is from
the ack of a read until its ``DataReply`` is inserted. Each such slot has one
cause: the slot was reserved for the block grant's holder, no reply was
staged yet, or something else. The throughput test prints the counts next
to its utilization figures, together with what every holder did with the
reserved slots that reached it.
