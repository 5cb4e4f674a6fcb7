Ring protocol
=============

Lancelet-CRI keeps the eight L2s, the two homes and the I/O bridge coherent
by snooping on one unidirectional slotted ring. Every request is a probe
that travels the whole ring once and is seen by every stop. The agent that
owns the line answers it, in a response field that trails the probe by one
frame, and sends the data in a block slot straight to the requester. There
is no directory and no backpressure: an agent that cannot act nacks, and
the requester reissues. The protocol is the snooping protocol of the
slotted-ring multiprocessors thesis (chapter 2, sections 2.2 and 2.3.3),
extended with an Exclusive state, clean-eviction notices, DMA coherence,
maintenance operations, starvation escalation and node power-down.

This document is the reference for the node request engine, the snoop
unit, the home agent, the I/O bridge and the ring master, and for the
transaction-level model that the tests check against. Field and message
names are those of ``lnc_pkg``.

Ring, frames and slots
----------------------

The ring has ``3 x Cfg.num_frames`` stages (24 in the product), and a slot
moves one stage per cycle, so a message comes back to its sender after one
loop of 24 cycles. Each frame holds an even probe slot, an odd probe slot
and a block slot, in that order. A probe for line address ``A`` rides a
probe slot whose parity equals bit 0 of ``A``. Two probes to the same line
therefore pass a stop at least one frame (three cycles) apart.

The response to a probe is written into the ``resp`` field of the next
slot of the same parity, one frame behind the probe. We call that slot the
trailing slot. A stop sees a probe at cycle t and sees the trailing slot at
t+3, and that is where it commits its answer. A node sees each slot one
cycle before it enters its stop's first stage and sends its answer from a
register one cycle after the commit, so the answer reaches the trailing
slot in the stop all the same (see the Ring document). The sender removes
its probe when the probe comes back and reads and clears the response
three cycles later.

Notices ride probe slots of their line's parity but are addressed to the
home, which removes them. Blocks ride block slots, are addressed, and are
removed by the last agent that must take them. A stop that removes a
probe or a notice lets that slot pass empty on the same pass. A stop that
removes a block may fill the same block slot with a block of its own in
that pass, because the links leaving the homes are the ring's busiest and
a home must refill every block slot it empties. The block-slot grant
(see `Escalation`_) keeps this from starving a stop downstream.

Header fields
~~~~~~~~~~~~~

=====================  ==========  ===========================================================
field                  slots       meaning in the protocol
=====================  ==========  ===========================================================
``kind``, ``frame``    all         stamped by the master at initialization, never changed
``valid``              all         a message occupies the slot
``msg``                all         message type (``msg_e``)
``line``               all         line address
``source``, ``tag``    all         sending stop and its transaction tag
``resp``               probe       answer to the probe one frame ahead: ``ack``, ``nack``,
                                   ``exclusive`` (E grant), ``data_follows`` (set with every ack
                                   that a ``DataReply`` follows)
``escalated``          probe       the probe is sent under an escalation grant
``reserved``,          all         stamped by the master on the two probe slots of the frame
``reserved_for``                   reserved for the escalation grant and on the block slot
                                   reserved for the block-slot grant; only the named stop
                                   inserts into them
``dest``               block       requester of a ``DataReply``
``update_home``        block       the home must also take this ``DataReply``
``dirty``              block       the data differs from memory
``keep_shared``        block       a ``WriteBack`` whose sender keeps a Read-Only copy; on a
                                   home's ``DataReply`` with ``error``, the line is unknown at the
                                   home and nothing was granted (see `Errors and timeouts`_)
``exclusive``          block       the ``DataReply`` grants E (copy of the response bit)
``requester_taken``,   block       delivery bits of a ``DataReply`` with ``update_home``
``home_taken``
``error``              block,      data lost or failed (AXI read error, and the notice that
                       probe       returns a line whose reply carried it)
``byte_mask``          block       bytes written by a ``DmaWrite``
``starving``           all         one bit per stop asking for the escalation grant
``block_starving``     all         one bit per stop asking for the block-slot grant
=====================  ==========  ===========================================================

A response field with both ``ack`` and ``nack`` set, or a probe that
comes back with neither, is a protocol error. It is counted, raises the
interrupt and is treated as a nack.

Messages
--------

=======================  =====  ================================  ====================================
message                  slot   sent by                           meaning
=======================  =====  ================================  ====================================
``MsgReadShared``        probe  node                              read miss
``MsgReadUnique``        probe  node                              write miss, AMO or LR miss, failed
                                                                  Upgrade
``MsgUpgrade``           probe  node                              write to a Read-Only copy
``MsgReadOnce``          probe  bridge                            DMA read, no copy kept
``MsgWriteFull``         probe  bridge                            DMA write of a whole line
``MsgWritePartial``      probe  bridge                            DMA write of some bytes of a line
``MsgCleanLine``         probe  node                              make memory current, copies stay
``MsgFlushLine``         probe  node                              make memory current, drop all copies
``MsgEvictNotice``       probe  node                              an E line was dropped clean
``MsgDataReply``         block  owner or home                     line data for a requester
``MsgWriteBack``         block  node                              line returned to the home, dirty or given
                                                                  up by an owner
``MsgDmaWrite``          block  bridge                            DMA data, merged by ``byte_mask``
=======================  =====  ================================  ====================================

Line states and ownership
-------------------------

A node holds each line in one of four states. I is invalid, S (Read-Only)
is a clean copy that others may share, E (Exclusive) is a clean copy that
nobody else holds, and M (Read-Write) is the only copy and may be
modified. A node in E may be written by its L1 without any message, so E
and M both answer as owner.

Every line has exactly one owner at any time: the home, a node in E or M,
or the bridge while a DMA write is on its way to memory. The owner answers
probes. The home keeps two bits per line:

===========  ===================================================================
bit          meaning
===========  ===================================================================
``dirty``    an agent other than the home owns the line (a node in E or M, a
             ``DataReply`` or ``WriteBack`` still travelling to the home, or the
             bridge during a DMA write)
``cached``   a node may hold an S copy
===========  ===================================================================

So the home answers a probe only when ``dirty`` is clear, and grants E on
a read only when ``cached`` is clear as well. The bits change as follows:

======================================================  ===========  ===========
event at the home                                       ``dirty``    ``cached``
======================================================  ===========  ===========
acks ``ReadShared`` with ``cached`` clear (E grant)     set          unchanged
acks ``ReadShared`` with ``cached`` set                 unchanged    unchanged
acks ``ReadUnique``, ``Upgrade``, ``WriteFull`` or      set          clear
``WritePartial``
acks ``FlushLine``                                      unchanged    clear
takes a ``DataReply`` with ``update_home``              clear        set
takes a ``WriteBack`` with ``keep_shared``              clear        set
takes a ``WriteBack`` without ``keep_shared``, a        clear        clear
``DmaWrite`` or an ``EvictNotice``
======================================================  ===========  ===========

A ``cached`` bit that is set while no copy exists (an S line dropped
silently) only costs an S grant where E was possible. It is never wrong.

Response rules
--------------

These rules decide who answers a probe and what the others do. Each stop
computes its answer when the probe passes at t and commits it when the
trailing slot arrives at t+3. Rules 1 to 8 come from the slotted-ring
protocol. Rules 9 to 11 were added because the protocol model found a
failing case without them, and rule 12 states a property that the model
checks.

1. **First response wins.** A stop writes the response field, or takes an
   owner's action (state change, data reply, ownership transfer), only if
   the trailing slot arrives with an empty field. An owner that finds a
   response already written does nothing.

2. **Sharers invalidate unless nacked.** A node holding S invalidates its
   copy on every invalidating probe (``ReadUnique``, ``Upgrade``,
   ``WriteFull``, ``WritePartial``, ``FlushLine``) unless the trailing slot
   carries a nack. A sharer downstream of the owner sees the ack and still
   invalidates.

3. **The owner answers.** The home answers when ``dirty`` is clear, a node
   when it holds E or M. An answer is an ack with the action in the owner
   table below, or a nack when the owner cannot act now (no reply buffer,
   no room to park a reply that waits for an L1 recall, an LR reservation
   window, an escalation record for another requester). Only an owner's
   work may be refused this way, never a sharer's invalidation (see
   `Owner actions`_).

4. **The old owner covers the transfer.** An agent that gave up ownership
   nacks every probe to that line for one transfer window after the
   message that carries ownership was last seen passing it. The messages
   are the probe's ack, a ``DataReply`` with ``update_home``, a
   ``WriteBack``, an ``EvictNotice`` and a ``DmaWrite``. A message that is
   still queued holds the window open, and one that comes round again
   restarts it. The home is an agent like any other here: it opens its
   window when it acks a probe that takes ownership away.

5. **The new owner nacks until its core has the line.** A requester
   learns that it won from the response field. From then until its core
   has accepted the fill (for an ``Upgrade``, the grant), it nacks every
   probe to the line. Installing the line in the L2 does not end the rule:
   the response channel may hold a fill behind an older recall, and a
   probe acked in that time would take the line while the core is about to
   receive it as E or M. The rule applies to E and M grants and to the
   bridge between the ack of a DMA write and the insertion of its
   ``DmaWrite``. An S grant does not make the requester an owner. A node
   that answers its core's ``ReadUnique`` or ``Upgrade`` from its own E or
   M copy, with no probe on the ring, nacks in the same way from that
   answer until its core has taken the fill or grant. Otherwise a
   ``WriteFull``, which needs no data from the owner, would be acked and
   the line invalidated while the core is about to receive it as M.
   A requester whose fill failed keeps nacking until it has returned the
   line (see `Errors and timeouts`_).

6. **A pending Upgrade protects its copy for one flight.** A node whose
   ``Upgrade`` is on the ring nacks any other invalidating probe to the
   line whose response field is still empty, escalated probes included, and
   keeps its copy. If the other probe was already acked, the node
   invalidates its copy. A nacked ``Upgrade`` is always reissued as
   ``ReadUnique`` (thesis, section 2.3.3, footnote 8), so one ``Upgrade``
   can nack other requesters during one flight only. An ``Upgrade`` that
   has not been inserted when its copy is invalidated is converted to
   ``ReadUnique`` before insertion.

7. **A read fill can be stale on arrival.** If an invalidating probe to
   the line passes a node between the insertion of its ``ReadShared`` and
   the fill's install in the L2 (Snoop pipeline, section Hand-over with the
   core side), and the node does not see that probe nacked, an S fill is
   returned to the core for the waiting access only, with state I, and the
   line is not kept. The choice is made at the install, not when the core
   accepts the fill. A probe that passes after the install invalidates the
   installed copy under rule 2, and the L1 is recalled once it has taken
   the fill. The node cannot see a nack written
   downstream of it, so this is conservative. E fills are safe because the
   granting owner nacks under rule 4. The mark is cleared when the
   ``ReadShared`` is reissued, because a probe that passed before the
   reissue is ahead of the new one. An access that misses after the mark
   is set does not join the marked request, because the writer may have
   stored already. It is sent as a request of its own once the marked one
   is done.

8. **The home nacks when it does not know.** A state-cache miss, a line
   busy in the home's ordering table or an uninitialized state region is a
   nack, subject to rule 1. A node owner downstream of such a home then
   stays silent. A line whose state entry the home could not read at all
   gets an error answer instead (see `Errors and timeouts`_).

9. **The transfer window includes the loop's end.** The window is one
   loop plus one cycle long (25 cycles in the product). A counter is loaded
   with that value each time the ownership message passes, and the stop
   nacks while it is nonzero. A message that comes round arrives exactly
   one loop later, and in that cycle the stop can be committing an answer
   for the probe one frame ahead. With a window of exactly one loop the
   stop sees a closed window there, stays silent, and only then notices its
   own message. The window must be timed in cycles. A count of probe
   commits, or a window that closes when the message is seen to leave,
   reads closed between two passes of a message that the home left on the
   ring, and the power manager's drain would then let the node enter bypass
   while its ``WriteBack`` still needs it.

10. **No request while the own window is open.** A stop does not insert a
    request probe for a line while its own transfer window on that line is
    open. A stop never answers its own probe, so during its window nobody
    would answer: the home still has ``dirty`` set. The request waits in
    its MSHR, and the window closes within one loop of the last pass of the
    message.

11. **The home's window also follows a FlushLine ack.** The home opens its
    transfer window when it acks any invalidating probe, ``FlushLine`` and
    the error answer for an unknown line included, although neither moves
    ownership. A node whose ``Upgrade``
    was inserted before an acked flush passed it has dropped its copy under
    rule 6, and its ``Upgrade`` reaches the home less than one loop later.
    Without the window the home, still owner with ``dirty`` clear, would
    ack it and the node would own the line without data.

12. **Only the home answers an Upgrade.** While a node holds a line in E
    or M no other node holds it, so an ``Upgrade`` can reach a node owner
    only after its requester lost its copy to an acked probe. That probe's
    acker nacks the ``Upgrade`` under rule 4, or its new owner does under
    rule 5, before the new owner's fill can land. The protocol model checks
    that a node owner never has to answer an ``Upgrade``. The snoop unit
    nacks one if it ever sees it and counts it as a protocol error, because
    an ack without data would leave the requester owning stale data. The
    home acks an ``Upgrade`` without data, and rules 4, 6 and 11 make sure
    that the requester still holds S when it does.

Owner actions
~~~~~~~~~~~~~

The owner's ack comes with these actions. A node owner whose L1 holds the
line recalls it first where the table says so. The recall answer arrives
before the data is sent, and the ack is committed at t+3 regardless,
because the transfer window covers the time the reply waits.

====================  ==============================================  ==============================================
probe                 home (``dirty`` clear)                          node in E or M
====================  ==============================================  ==============================================
``ReadShared``        ack (with ``exclusive`` if ``cached`` is        ack; ``DataReply`` to requester with
                      clear); ``DataReply`` from memory               ``update_home``, ``dirty`` if M; go to S
``ReadUnique``        ack; ``DataReply`` from memory                  ack; ``DataReply`` to requester; go to I
``Upgrade``           ack, no data                                    never happens (rule 12); nack and count a
                                                                      protocol error
``ReadOnce``          ack; ``DataReply`` to the bridge                ack; ``DataReply`` to the bridge; state kept
``WriteFull``         ack                                             ack; go to I, data dropped
``WritePartial``      ack                                             M, or E with the line in its L1: nack,
                                                                      recall, ``WriteBack`` (clean if not
                                                                      modified), go to I.
                                                                      E without the line in its L1: ack, go to I
``CleanLine``         ack                                             M: ack, ``WriteBack`` with ``keep_shared``,
                                                                      go to S. E: ack, recall, and a modified L1
                                                                      line is written back in the same way
``FlushLine``         ack                                             ack; ``WriteBack`` (clean if not
                                                                      modified); go to I
====================  ==============================================  ==============================================

A node owner gives a line up with a ``WriteBack`` even when the line is
clean, so every owner reply rides a block slot. Replies leave the owner in
command order, and a notice among them would hold the block replies behind
it until a probe slot of its parity came free, which no grant bounds. The
home takes a clean ``WriteBack`` like any other, so the cost is one block
slot and one memory write where a notice would have done.

A node owner that needs a reply buffer that is busy nacks and takes no
action. So does an owner whose L1 holds the line when the L2
has no room left to park a reply that waits for the recall answer (the
L2's ``reply room`` is low). Rule 1 allows these nacks because an owner
acts only on an empty response field, and the requester reissues.

An escalated probe is never nacked for lack of room. The L2 keeps two
reply places, shared by both parities, for escalated probes, and the
snoop unit keeps two spare reply-buffer entries to match. Only the two
probe slots of the reserved frame carry escalated probes, so at most two
pass per loop. A reply keeps its place until it leaves, in order behind
older replies, so it can outlive one loop. With one place per parity a
second escalated reply of one parity found no place in ``random_mixed``,
and sharing the places between the parities covers that case. Without
the rule itself the protocol model finds an escalated request that needs
one reissue more than the bound given under `Reissue bound`_.

The work a probe gives a sharer is different. A sharer's invalidation
under rule 2 is forced: the probe may already carry an ack from upstream,
and then it cannot be refused. It is therefore a state change that always
finishes in one pass. The snoop unit updates its dual tags at the commit,
the L2 takes the command ahead of every other operation and never parks
it, and an L1 copy that the invalidation removes is marked in the L2's
tags as owing a recall instead of being queued. No queue behind the snoop
pipeline can then overflow however many acked invalidations arrive, at
most two a frame. The ``WritePartial`` nack of an owner that holds
modified data is required: after an ack the bridge sends its bytes to the
home at once, and they would be merged into stale memory and then
overwritten by the ``WriteBack``.

Transactions
------------

The examples use the product ring. Positions are counted from the master:
the I/O stop (D), home 0 (H0), nodes 0 to 3, home 1 (H1) and nodes 4 to 7.
Line ``A`` belongs to H0 and line ``B`` to H1. Times are in cycles from the
insertion of the first probe.

Read miss served by the home
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Node 2 misses on ``A``, which nobody holds. It inserts ``ReadShared`` into
the next free probe slot of ``A``'s parity. The probe passes node 3, H1,
nodes 4 to 7, the master and D, which find nothing to do, and reaches H0. ``dirty``
and ``cached`` are clear, so H0 acks with ``exclusive`` in the trailing
slot, sets ``dirty`` and opens its window, and queues a ``DataReply`` with
``exclusive``. The probe returns to node 2 at 24, the ack at 27, and node
2 installs E when the reply lands. With ``cached`` set, H0 acks without
``exclusive``, leaves ``dirty`` clear, and node 2 installs S.

Read miss served by an owner, dirty reply
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Node 5 holds ``A`` in M and node 1 reads it. Node 5 acks, goes to S,
opens its window, and sends a ``DataReply`` with ``dest`` node 1,
``update_home`` and ``dirty``. H0 stays silent because ``dirty`` is set.
Both node 1 and H0 must take the block. Each copies the data and sets its
delivery bit (``requester_taken``, ``home_taken``), and whichever sets the
second bit removes the block. Here the block passes H0 first (nodes 6 and
7, the master, D, H0, node 0, node 1), H0 takes it, clears ``dirty`` and sets
``cached``, and node 1 removes it. If H0's block buffers are full it leaves
the block, node 1 takes its copy and lets it pass, and H0 takes it on the
next loop and removes it. Each pass of the block restarts node 5's window.

Write miss
~~~~~~~~~~

Node 0 writes ``A``, which it does not hold. It sends ``ReadUnique``. The
owner acks, sends a ``DataReply`` without ``update_home``, and opens its
window. Every node holding S invalidates (rule 2). Node 0 reads the ack,
nacks every probe to ``A`` until the data lands (rule 5), installs M and
performs the store. A home owner sets ``dirty`` and clears ``cached``. A
node owner goes to I, and ``dirty`` stays set.

Upgrade and its conversion
~~~~~~~~~~~~~~~~~~~~~~~~~~

Node 0 writes ``A``, which it holds in S. It sends ``Upgrade``. The home
acks without data, sets ``dirty`` and clears ``cached``, and the sharers
invalidate. Node 0 reads the ack, still holds S, and goes to M. If the
``Upgrade`` is nacked, node 0 reissues it as ``ReadUnique``, whether or not
it still holds S. If its copy is invalidated before the ``Upgrade`` is
inserted, the request goes out as ``ReadUnique`` at once.

Write-backs and keep-shared
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A node that evicts an M line goes to I, queues a ``WriteBack`` and keeps
its window open until the block has been gone for one window. The home
takes it, writes memory, clears ``dirty`` and clears ``cached``. A clean
(``CleanLine`` on an M line) sends the ``WriteBack`` with ``keep_shared``
and keeps an S copy, and the home then sets ``cached``. Without the flag a
later reader would be granted E beside the cleaner's S copy. A node that
drops an S line sends nothing. A core request to a line whose
``WriteBack`` or notice has not yet left the node waits until it has, and
then until the node's window on the line has closed (rule 10).

E grant and EvictNotice
~~~~~~~~~~~~~~~~~~~~~~~

A node that evicts an E line whose L1 copy is clean goes to I and sends an
``EvictNotice`` in a probe slot of the line's parity. The home removes it,
clears ``dirty`` and ``cached``, and owns the line again. Until then the
node nacks probes to the line under rule 4. If the home cannot take the
notice, the notice comes round, and its pass restarts the node's window
(rule 9). If the L1 has modified the line, the eviction is a
``WriteBack``.

CleanLine and FlushLine
~~~~~~~~~~~~~~~~~~~~~~~

A core's clean or flush of a line that its node owns is done locally: M
sends a ``WriteBack`` (with ``keep_shared`` for a clean), E sends an
``EvictNotice`` for a flush and nothing for a clean. A clean of an S line
is done at once, since memory is current or is being updated by a dirty
reply. A flush of an S line drops the node's copy and sends ``FlushLine``
to drop every other copy. A clean or flush of a line the node does not
hold sends ``CleanLine`` or ``FlushLine``, which the owner answers as in
the owner table. The operation completes at the ack. Memory may be written
a little later, but until it is, ``dirty`` is set and the old owner's
window covers the line, so no agent can read stale memory.

ReadOnce
~~~~~~~~

The bridge reads a line with ``ReadOnce``. The owner acks and sends a
``DataReply`` to the bridge, and nobody changes state. An S copy is
unaffected.

WriteFull and WritePartial
~~~~~~~~~~~~~~~~~~~~~~~~~~

The bridge sends ``WriteFull`` or ``WritePartial``. Sharers invalidate.
The owner acks: the home sets ``dirty`` and clears ``cached``, a node goes
to I (a ``WritePartial`` to M, or to E with the line in the L1, is nacked
first and written back as in the owner table). Ownership now sits at the
bridge, which nacks probes to the line (rule 5) and sends a ``DmaWrite``
with ``byte_mask``. The home writes memory with the mask, clears ``dirty``
and ``cached``, and the bridge's window (rule 4) runs from the last pass of
the ``DmaWrite``. The bridge completes the AXI write when the ``DmaWrite``
is inserted, because from then on no agent can read the line before the
home has merged it. Writes of one AXI ID are issued in order.

LR, SC and AMOs
~~~~~~~~~~~~~~~

A node performs AMO, LR and SC in its own L2, on a line that it owns, so
atomics add no message to the protocol. A line that the node does not
own is fetched first with ``ReadUnique``, or ``Upgrade`` for an S copy, as
for a write. The atomics unit then computes the new word and the L2
writes it in the same pass. The snoop lock keeps a probe's commit out of
that pass, so the owner orders an atomic against every probe exactly as it
orders a store.

An LR places a reservation on its line and opens the reservation window.
For ``CONFIG.RESV_WINDOW`` cycles after the LR is performed (reset value
32, 8 in ``FormalCfg``), the node nacks every probe of another stop to the
line whose owner decision falls inside the window, unless the probe is
escalated. This is an owner's nack under rule 3, and rule 1 applies to it
as to any other. The window lets an LR/SC sequence of a few instructions
finish without the line being taken in between. It closes early at the
SC, and once it has closed the reservation stays, without nacking, until
the line is taken. The node clears the reservation when it evicts the line
and when a probe takes the line or its write permission (the owner's ack
of ``ReadShared``, ``ReadUnique``, ``WriteFull``, ``WritePartial``,
``CleanLine`` or ``FlushLine``, and the ``WritePartial`` nack that writes
the line back). A reservation therefore lives only on a line that its
node holds E or M. An SC to the reserved line writes it in the L2, and an
SC to any other line fails at once, without a probe.

For example, node 1 holds ``A`` in M and its core performs an LR at cycle
0. Node 4's ``ReadUnique`` reaches node 1 at cycle 10 and is nacked. The
core's SC follows at cycle 12 and closes the window. Node 4 reads its nack
one loop and a frame after inserting the probe, reissues, and about 30
cycles after the first pass finds node 1 an ordinary M owner, which acks
and sends the line with the SC's store in it.

The window nacks one requester at most twice for each LR. A reissued
probe passes the owner at least one loop and one frame (27 cycles) after
the previous pass, so with the reset value of 32 cycles the second pass
can still fall in the window but the third cannot. The owner's core can
open the window again with a new LR, so the window alone does not bound
the wait. Escalation does: after ``RETRY_LIMIT`` nacks the requester asks
for the grant, and its escalated probe is never nacked for a reservation.
The owner acks it and acts as the owner table says. A probe that takes
the line clears the reservation, so the core's SC fails (a ``ReadOnce``
leaves both in place). The core's next LR needs a
``ReadUnique``, which the escalation record nacks until the escalated
requester has been served. Window nacks happen only before escalation and
do not add to the reissue bound.

A reservation window and rule 6 never act on one line at the same time.
The window needs an E or M owner, rule 6 needs an S copy at another node,
and the two cannot exist together. When an LR finds its line S, the node's
``Upgrade`` is protected by rule 6 during its flight, and the reservation
starts only when the LR is performed after the grant. The two differ on
escalated probes on purpose. Rule 6 nacks them, because a nacked
``Upgrade`` returns as ``ReadUnique`` and can block only one flight. The
window does not, because nothing else would bound it.

An SC and a probe commit that takes its line in the same cycle count as
the probe first, so the SC fails and writes nothing.

Escalation
~~~~~~~~~~

Every request counts its reissues. When the count reaches the retry limit
(``CONFIG.RETRY_LIMIT``) the stop sets its ``starving`` bit and holds the
request, without reissuing and with the count frozen. A stop that has
waited more than the retry limit in loops for a free probe slot asks in
the same way, for a request or for a notice. A block that waits for a
block slot uses the block-slot grant below instead.

The master grants one stop at a time, round robin. For the granted stop it
stamps ``reserved`` and ``reserved_for`` on the even probe slot and the
odd probe slot of frame 0 in every loop. Only that stop inserts into these
slots, and it sends its held requests there with
``escalated`` set. A nacked escalated request waits for the next reserved
slot, and these reissues are counted. All other slots stay free for every
stop, notices included. The grant ends when the stop has not requested for
one loop.

The reservation stays on the same frame for the whole grant. A slot that
already carries a message when it is stamped keeps it, but once that
message is removed nobody else may fill the slot, so it reaches the holder
empty on the following loop, within two loops of the stamp.

A node escalates one request of each parity at a time. The first held
request that goes out in a reserved slot keeps the reserved slot of its
parity until it is acked, even while the node's own transfer window holds
it back, and the node's other held requests of that parity wait. A node
starts a new escalation only once its ``starving`` bit has stood for
eight cycles. The bit then rides a slot that reaches the master inside the
window of its next decision, which keeps the grant for the request's later
passes. Without that wait a reserved slot
stamped for a grant that was just ending could carry the first pass, and
the second would wait for the grant to come round again. A notice that
has waited more than the retry limit in loops takes the node's reserved
slot of its parity ahead of a new escalation and of any other request, but
not ahead of an escalation that has already gone out. The Node document
describes the notice's wait.

Every agent that sees an escalated probe records its line and source.
The record lives three loops (72 cycles) and every escalated pass
restarts it. While the record lives, an owner nacks requests from other
sources for that line, and the home holds a tracker for the escalated
requester and pins the line's state-cache entry, so it does not nack the
escalated probe for lack of room or state. The one exception is a home
whose block buffers are all stuck behind pins, which evicts a pinned entry
(Home document, section Incoming blocks and notices). An escalated request is
reissued every two loops (one loop for the probe, one frame for the
response, then the next reserved frame), and a record of two loops would
expire in the very cycle its next pass arrives. Rule 6 still applies to
escalated probes.

Both rules on the reserved slot keep that period. When the reserved frame
moved on by one every loop, the holder's slot often arrived carrying a
probe or notice of another stop, and when two held requests of one parity
took turns, each went out only every fourth loop. In both cases the
records lapsed between two passes, another requester's probe was acked,
and the escalated request was nacked again for that transfer. The first
case showed in ``random_mixed_formal`` with other seeds and the second in
``dir_f1_escalation_in_busy_ring_formal``.

A grant serves its stop for one turn. Once one of the stop's escalated
requests has been acked, the stop starts no new escalation, and when its
other open escalation has ended too, it drops its ``starving`` bit for two
loops. Two loops always contain a whole window of the master, so the grant
passes to the next stop that asks, or ends, and the stop asks again
afterwards like any other. A turn therefore escalates at most one request
of each parity. Without it a stop kept its bit up while any of its
escalated requests was open, and a stop whose new requests kept being held
kept the grant for as long as they came. With a retry limit of 1 and two
nodes reading lines of one state-cache set of home 0, node 4 held the grant
for about 23,000 cycles and node 5 after it, and the writes of nodes 0 to 3
waited 54,357 cycles for it (``dir_d5_escalated_probe_state_cache_limit1``).

An LR reservation window never nacks an escalated probe (see `LR, SC and
AMOs`_).

Block-slot grant
~~~~~~~~~~~~~~~~

Block slots have a grant of their own, independent of the escalation
grant. Without it an owner's ``DataReply`` could wait for a block slot
behind an escalation grant that its own requester keeps alive: the
requester nacks the escalated probe under rule 5 until the data lands, and
the grant does not end while the escalated request is nacked.

A stop whose oldest block has waited one loop for a free block slot sets
its ``block_starving`` bit. The master grants one requesting stop at a
time, round robin, and stamps ``reserved`` and ``reserved_for`` on the
block slot of one frame per loop for the holder. The holder keeps the grant
while its bit is set. A stop that has just inserted a block into its
reserved slot, or inserted any block while asking, sets no bit for two
loops, so that a home with a steady stream of replies cannot keep the
grant. A waiting block therefore leaves within ``(6 + 5R)`` loops, where
``R`` is the number of other stops that may ask: 56 loops (1,344 cycles) on
the product ring, whatever the escalation grant is doing. The ring
description gives the arithmetic. The reset value of ``FILL_TIMEOUT``
(4,096 cycles) is well above that. A block that a home with full buffers
leaves on the ring can sit in the reserved slot for many loops. The master
then reserves the block slot behind it as well, so each such block adds
about one loop to the wait rather than holding the grant's holder for as
long as it circulates.

The escalation grant reserves only the two probe slots of its frame and
the block-slot grant only the block slot, so the two never compete for a
slot.

Reissue bound
~~~~~~~~~~~~~

A request is reissued at most ``L`` times before it escalates, where ``L``
is the retry limit, so its first ``L + 1`` sends can all be nacked. After
the grant it is sent in the reserved slot of its parity, once every two
loops, until it is acked. The bound is therefore

.. code-block:: text

   R = L + 1 + E

where ``E`` counts the nacks that an escalated request can still meet. We
take ``E`` as the sum of one term per cause below, each cause costing at
most one nack per escalated pass while it lasts. A cause that lasts ``T``
cycles meets at most ``n(T) = floor(T / 2P) + 1`` passes, with ``P = 3F``
cycles per loop.

The terms use the configuration and the environment limits of the
Interface document (section Environment limits):

==========  ===================================================================
symbol      meaning
==========  ===================================================================
``N``       nodes (``Cfg.num_nodes``)
``S``       stops, the nodes, the homes and the I/O stop
``P``       cycles per loop, ``3 x Cfg.num_frames``
``L``       retry limit (``CONFIG.RETRY_LIMIT``)
``G``       block grant bound, ``(6 + 5(S - 1)) x P`` (Ring document, Block
            grant)
``K``       recall rounds ahead of a fill, ``ceil(min(C, Cfg.l2_sets x
            Cfg.l2_ways) / 4)``, because the four recall entries of an L2 send
            recalls for at most every line the L1 holds
``Tf``      core fill acceptance
``Tr``      core recall answer
``C``       lines one core's L1 holds
``Tm``      memory read latency
``Tw``      memory write acceptance
==========  ===================================================================

================================================  =========================================================
cause of a nack to an escalated probe             term
================================================  =========================================================
other starving stops ahead in the probe grant's   0, because a held request is not reissued and its count
rotation                                          stays frozen until its grant
a transfer of the line under way when the         ``n(H + G + 2P + K(Tr + P) + Tf)`` with
escalation record was set                         ``H = max(Tw + 2Tm + P, Tr + P)``
the home's state-cache miss (rule 8)              ``n(Tw + 8Tm + P)``, or ``n(Tw + 4Tm + P)`` while no state
                                                  entry read has failed since the last reset
an owner with no free reply place                 ``n(G + Tr + 2P)``
an owner whose replies wait behind a notice       ``n((L + 6)P)``
pending ``Upgrade`` requests (rule 6)             ``N - 1``
the old owner's window (rule 4)                   ``n(2P + 2Tw)``
an LR/SC reservation window                       0, because an escalated probe breaks the reservation
================================================  =========================================================

The terms come from the following reasoning.

A transfer under way when the record was set is served by the home or by
a node owner. The home's reply waits for a write of the line that the
memory port still holds (``Tw``), for a free read place behind reads that
each end within ``Tm``, and for its own read. A node owner's reply waits
for one recall round trip. The reply then waits for a block slot
(``G``) and travels to the requester. The fill there waits behind the
recalls that earlier probes left owing (``K`` rounds of one recall
answer and one pass of the L2 each), and the new owner nacks under rule 5
until its core takes the fill (``Tf``). We allow one loop for the fixed
pipelines of the home, the memory port and the L2 wherever a term crosses
them.

The home pins the line's state-cache entry for a live record, so a
state-cache miss costs only the first pass: the write of a dirty victim
entry and up to four reads, of which the first three may fail. A victim
that holds unknown lines and has been updated is first read again, up to
four times, and merged before its write (`Errors and timeouts`_). Such a
victim exists only after a state entry was given up, so without a failed
state entry read the term counts four reads. The figures below count
eight. After
a fourth failed read of the new entry the next pass gets its error
answer. A home whose
block buffers are all stuck behind pins evicts a pinned entry and costs
that again, and the term does not count those evictions. An owner whose
reply places are all taken nacks until the escalated reply place is
free, which happens when the reply in it leaves, within the block
grant's bound and, where the L1 holds the line modified, one recall
round trip. A notice waits at most ``L`` loops for a free probe slot
before its stop asks for the probe grant, then up to three loops for the
grant and two for its reserved slot. Every other node can hold one
``Upgrade`` that nacks one pass, because sharers downstream of that nack
keep their copies, and the ``Upgrade`` then returns as ``ReadUnique``
and loses to the record. The old owner's window lasts one loop and one
cycle after its ownership message last passed. A ``WriteBack`` that a
full home leaves on the ring comes round once a loop until a block
buffer frees, which takes one memory write once the home's earlier
writes have been taken, so we count ``2Tw`` and two loops.

A reservation window never nacks an escalated probe (see `LR, SC and
AMOs`_), and the escalation record lives three loops (`Escalation`_), so
neither adds to ``E``.

Evaluated with the limits that the Interface document states:

=======================================  =========  ===========
term                                     product    FormalCfg
=======================================  =========  ===========
``P``                                    24         12
``G``                                    1,344      312
``K``                                    128        2
transfer under way                       281        55
state-cache miss                         49         97
reply place                              31         17
notice                                   7          5
pending ``Upgrade`` requests             7          2
old owner's window                       12         23
``E``                                    387        199
``R`` (``L`` = 6 and 2)                  394        202
=======================================  =========  ===========

The recall rounds dominate the product's figure. With the L1 that the
core models keep in the top-level tests (at most 72 lines), and their
latencies, the product's bound is about 100 and the proof
configuration's about 70. Each test evaluates the formula with its own
models' limits (Top-level test plan, section Bounds).

The protocol model, with three nodes, a retry limit of 2 and no memory
or core latency, finds a request that needs 4 escalated reissues and none
that needs 5. The formula gives at least that for every configuration.
The Test&Test&Set target of 16 reissues is a separate requirement,
measured on the product configuration by ``tts_lock``.

Where requests meet
-------------------

The owner serializes requests to one line. The outcome depends only on the
order in which the probes reach the owner and on the rules above.

============================================  =================================================================
case                                          outcome
============================================  =================================================================
two reads, home owns                          both acked in ring order; the home serves the second only after
                                              its first reply has left (ordering table, else nack)
read and write miss                           the one that reaches the owner first wins; a read acked first
                                              gets its data, and its S fill is use-once if the write miss
                                              passed it unnacked (rule 7)
two write misses                              the first to reach the owner wins; the second is nacked by the
                                              old owner's window or by the winner (rules 4 and 5) and reissues
two Upgrades from sharers                     each nacks the other if it sees it with an empty field (rule 6);
                                              both reissue as ``ReadUnique``. If one is acked first, the other
                                              node invalidates and its ``Upgrade`` is nacked
Upgrade and write miss                        see corner case 1 below
write-back and a request                      see corner case 3 below
notice and a request                          see corner case 4 below
DMA write and a core request                  the owner orders them; the loser is nacked by the bridge
                                              (rule 5) or by the old owner's window
DMA write and a flush or clean                ordered by the owner like any two requests; a ``WritePartial``
                                              meeting an M owner is nacked until the ``WriteBack`` lands
request and a node powering down              the draining node answers as owner until it has written the line
                                              back, then nacks under rule 4 until the window closes
AMO, LR or SC and a request of another agent  ordered by the owner like a store and the request; the atomic is
                                              wholly before or wholly after it
LR reservation and a probe of another stop    nacked while the window is open, unless escalated. An acked
                                              probe that takes the line clears the reservation, and the SC fails
owner without room for a reply                the owner nacks (rule 3) unless the probe is escalated; a sharer's
                                              invalidation is never refused
requests on two lines                         independent, except for shared buffers (one reply buffer and one
                                              notice buffer per node in the model, the home's trackers) and
                                              the reserved frame
============================================  =================================================================

Corner cases
------------

1. **A write-on-clean that loses to a concurrent write miss.** Nodes 1
   and 3 hold ``A`` in S and the home owns it. Node 6 sends
   ``ReadUnique``, and node 1 then sends ``Upgrade``. The ``ReadUnique``
   reaches the home first (H0 comes before node 1 on its way) and is acked.
   Node 1 sees it acked, invalidates its copy, and keeps its ``Upgrade`` in
   flight. The ``Upgrade`` reaches H0 inside the home's window and is
   nacked, so node 1 reissues it as ``ReadUnique`` and receives node 6's
   data after node 6 has stored. If the writer is node 0 instead, its
   ``ReadUnique`` passes node 1 before H0. Node 1, with its ``Upgrade`` on
   the ring and the field still empty, nacks it and keeps its copy (rule
   6). Node 1's ``Upgrade`` is acked by H0, and node 0's reissued
   ``ReadUnique`` finds node 1 as M owner.

2. **A third probe passing the old owner while the block travels.** Node
   5 owns ``A`` in M, node 0's ``ReadUnique`` is acked by node 5, and the
   ``DataReply`` travels towards node 0. Node 2's ``ReadShared`` passes
   node 5 during that time. Node 5 nacks it (rule 4) if node 5 is reached
   first. If node 0 is reached first and has read its ack, node 0 nacks it
   (rule 5). A probe that passes node 0 before node 0 has read its ack
   reaches node 5 less than one loop after node 5's ack and is nacked
   there, so the two windows leave no gap.

3. **A write-back crossing a read miss at the home.** Node 5 evicts ``A``
   from M and sends a ``WriteBack``, and node 2's ``ReadShared`` reaches H0
   before the block. H0 still has ``dirty`` set and stays silent, and node
   5 nacks under rule 4. Node 2 reissues and is served by H0 from the new
   data. If the ``WriteBack`` reaches H0 before the ``ReadShared`` commits,
   H0 acks and serves the written-back data. Node 5 never answers a probe
   with data from its write-back buffer.

4. **An Exclusive eviction notice crossing a probe.** Node 5 drops ``A``
   from E and sends an ``EvictNotice`` while node 2's ``ReadUnique`` is on
   the ring. If the probe reaches H0 before the notice, H0 has ``dirty`` set
   and is silent, and node 5 nacks under rule 4. If H0 could not take the
   notice, the notice comes round past node 5 in the cycle in which node 5
   may be committing the answer for node 2's probe, and rule 9 keeps that
   answer a nack. Node 2 reissues and H0, now owner, acks.

5. **Powering down a node that holds dirty lines and has probes
   outstanding.** The power manager stops the node's core requests. The
   node's outstanding requests complete normally, reissues and escalation
   included. The node recalls its L1 and walks its L2, sending a
   ``WriteBack`` for every M line and an ``EvictNotice`` for every E line,
   and dropping S lines. It keeps snooping throughout: it answers as owner
   for lines it has not written back yet, nacks under rule 4 for lines it
   has, and takes its own fills. It enters bypass only when it holds no
   line, no MSHR, no queued block or notice, no owner reply it has acked
   and not yet sent, none of its messages is still on the ring, every
   window has closed (rule 9) and no probe is waiting for its commit. An
   owner's reply to a ``ReadUnique`` holds no window, so the queue alone
   keeps the node on until that reply has left. A stop in bypass passes
   every slot unchanged but a ``DataReply`` addressed to its node, which
   can only be a late reply for a request that ended with the fill
   timeout. The stop removes it, or sets ``requester_taken`` when the home
   has still to take its copy, as the node would for an unmatched reply. A
   ``DataReply`` that the node already took may still be circulating for
   the home and passes the bypassed stop.

Errors and timeouts
-------------------

A header parity error makes every stop ignore the slot, and the master
frees it. The message is lost, and the protocol recovers as follows:

- A sender reads the response field of its trailing slot one loop and one
  frame after inserting the probe, whether or not the probe came back. A
  field without an answer, or a lost trailing slot, counts as a nack and
  the request is reissued. If the lost answer was an ack, the owner has
  already given the line away and the line is left without an owner, as
  below.

- A requester whose acked fill has not arrived within the fill timeout
  (``CONFIG`` fill timeout, reset value above the longest wait of a reply
  for a block slot under escalation) completes the request to its core
  with an error. An S grant ends there, and a reply that arrives later
  matches no request and is removed and counted. After an E or M grant
  the requester still owns the line, and the reply may be late for a
  legitimate reason (a slow L1 recall at the old owner, or a block-slot
  wait past the bound) while it carries the only current data. The MSHR
  therefore stays allocated and nacks probes to the line under rule 5
  until the reply arrives. It then sends the reply's data to the home as a
  dirty ``WriteBack``, or an ``EvictNotice`` with ``error`` set if the
  reply carried an error, and frees as described below. A core request to
  the line waits for the MSHR meanwhile. A block that arrives for a
  node that has been powered down meanwhile is removed by its stop in
  bypass.
- A lost ``DataReply`` with ``update_home``, ``WriteBack`` or
  ``EvictNotice`` leaves ``dirty`` set with no owner. Every later probe to
  the line comes back without a response and is counted as a protocol
  error, and the line stays unusable until a cluster reset. A lost
  ``DataReply`` for an E or M grant leaves the requester's MSHR waiting
  and nacking, so the line is unusable in the same way, one MSHR stays
  busy and the node cannot finish a power-down drain. SECDED on slot
  headers, which is later work, would correct these errors.
- An AXI read error at the home sets ``error`` in the ``DataReply``. The
  requester completes with an error and does not keep the line. After an
  E grant it returns the line with an ``EvictNotice`` with ``error`` set,
  as below.
- A home reads a state entry up to four times. If every read fails, the
  bits of the entry's lines are unknown. The home then acks every probe to
  them with ``data_follows`` and no ``exclusive`` and sends a ``DataReply``
  with ``error`` and ``keep_shared``, so the request ends as after an AXI
  read error, but the requester has been granted nothing and returns
  nothing. The home changes no bits on such an ack, and a node owner
  downstream keeps its line under rule 1. After an invalidating probe the
  ack still opens the home's window (rule 11), because sharers have
  dropped their copies and the entry may be read well again before a
  sharer's ``Upgrade`` arrives. A block or
  notice for an unknown line is taken as usual and sets the line's bits as
  the table of bit changes says. Each of those changes gives both bits a
  value that does not depend on the old ones, so the line is known from
  then on. A ``WriteFull`` or ``WritePartial`` acked this
  way does not make the bridge owner. The bridge ends the write with an
  error when the reply arrives and sends no ``DmaWrite``, so memory stays
  as it was and an M copy downstream stays current. Sharers still drop
  their S copies under rule 2, which loses nothing.

A requester that returns a line this way is the old owner of rule 4. Its
MSHR stays allocated and keeps nacking probes to the line while the
``WriteBack`` or notice waits in the node's send queue and for one
transfer window (rule 9) after it was inserted or last came round. Take an
``EvictNotice`` with ``error`` that waits for a slot while another node's
probe passes the home, which still has ``dirty`` set and stays silent. The
probe then reaches the requester, which nacks it, and the other node
reissues once the notice has passed the home.

A requester whose reply carried an error drops any copy of the line that
it still holds, such as the S copy under a ``ReadUnique``. If the grant was
E or M, it then sends an ``EvictNotice`` with ``error`` set, so that the
home owns the line again with the last data written to memory. A reply with
both ``error`` and ``keep_shared`` comes from a home that could not read
the line's state entry and granted nothing, so the requester sends no
notice, also after a ``ReadUnique`` or ``Upgrade``. Such a notice would
otherwise reach the home after it has read the entry again and clear
``dirty`` of a line that another node owns. The notice
leaves only after the copy is dropped and the core has taken the error,
because the home clears ``cached`` on it and may grant the line E to
another node at once.

Resets
------

A cluster reset (``rst_ni``) empties the ring and every agent. The master
stamps ``kind`` and ``frame`` during the first loop and the homes zero
their state regions, so every line starts home-owned with ``dirty`` and
``cached`` clear and no windows or records. Until both have finished, the
core ports and the DMA port are not ready, so the first request is seen on
a fully initialized ring.

A node-local reset is used only by the power manager and only while the
node's stop is in bypass, after the drain described in corner case 5. At
that point the node holds no line, no request and no window. The only
messages on the ring that can still be addressed to it are late
``DataReply`` blocks of requests that ended with the fill timeout, and its
stop removes those in bypass (corner case 5), so the reset has no effect
on the protocol. On wake the node comes out of reset with cold tags and an empty
presence filter, the stop leaves bypass, and the node ignores response
fields for probes it did not see, which is at most one frame of them. No
other node-local reset exists. The power manager asserts it only after the
drain has finished and bypass is in place, and releases bypass only after
the reset has ended.

Protocol model
--------------

``dv/murphi/ring_protocol.m`` is a Murphi model of the messages, checked
with rumur by ``make model``. It has three nodes, one home, the I/O bridge
and two lines, and models the ring as six slots in order: two frames of an
even probe slot, an odd probe slot and a block slot, one stage per stop
(master, I/O stop, home, nodes 0 to 2). Six stages is the smallest ring
with a stage for each of the five stops, and with two slots per parity two
probes to one line can be on the ring together. Line 0 is even and line 1
is odd. A probe's answer rides the same-parity slot one frame behind it, as
on the real ring, and every stop keeps, per parity, the probe it saw one
frame earlier.

One rule moves the whole ring by one stage and lets every stop act on the
slot in front of it. Core requests, the bridge's requests, stores to E and
M lines, evictions, LR and SC, a core taking its fill or grant, power-down
and wake are separate rules that can fire between any two ring steps.
Inside a ring step the home may nack a request once for unknown state
(never while an escalation record pins the line), may leave any block or
notice on the ring once, an E owner may find the line in its L1 on a
``WritePartial``, and a node owner may lack room for a reply and nack a
probe that needs data, once per request and never an escalated one. A
message that a state does not expect is an error.

A node owner that gives a line up for a ``FlushLine`` or ``WritePartial``
queues a ``WriteBack`` in its reply buffer, with ``dirty`` set only when
the line was M, and nacks when the buffer is taken. Only a node's own
eviction or flush of an E line sends an ``EvictNotice``. The home checks
that a ``WriteBack`` without ``dirty`` carries the data already in
memory. A copy of the model that clears ``dirty`` on every ``WriteBack``
fails that check in Maintenance after 2,228 states.

An E or M fill and an ``Upgrade`` grant are installed when they arrive and
taken by the core in a separate rule, which performs the waiting store or
LR. Rule 5 holds until then. The core takes them within four ring steps
(two thirds of the model's loop), and the ring waits for a core that has
not. In the Atomics scenario nodes 0 and 1 also run LR and SC. An LR on a
line that the node holds E or M sets the reservation and opens a window of
two commits of the line, about one loop. On any other line it sends
``ReadUnique`` or ``Upgrade`` and takes effect when the core takes the
grant. An SC with the reservation stores, every SC clears the
reservation, and the node clears it whenever it loses write permission.
The window nacks every probe from another stop that is not escalated.

Each line carries a data value of 0 to 2, advanced by every store and DMA
write, and the model checks:

- at most one node holds a line in E or M, then no other node holds it,
  and the home has ``dirty`` set;
- every valid copy holds the latest store, the home's memory does whenever
  ``dirty`` is clear, and every owner serves the latest store;
- every fill carries the data its owner served, and a ``WriteBack`` or
  dirty reply carries the latest store when the home takes it, which for
  a ``WriteBack`` without ``dirty`` is also the data in memory;
- a ``WritePartial`` is merged into current memory;
- every probe comes back with exactly one answer, no two owners answer one
  probe, an ``Upgrade`` is acked without data only to a node that still
  holds S, and no node owner is ever asked to answer an ``Upgrade``;
- every awaited fill and every probe in flight is on its way, so no
  request waits for a message that no longer exists;
- nothing is addressed to a node in bypass (the model has no fill
  timeout, so no late reply arises in it and the stop's removal of late
  replies is not modelled);
- a node still holds the line E or M when its core takes the fill or
  grant;
- a reservation lives only on a line that its node holds E or M, and an
  SC succeeds only if no other agent has written the line since the LR;
- no request is reissued more than ``RETRY_LIMIT + ESCALATED_RETRIES``
  times (2 + 4).

Data values are stored relative to the latest store of their line, so
states that differ only by the absolute value fold together. Windows and
records are counted in the stop's commits of the line's parity rather than
in stages, which is exact for every decision taken at a commit. The drain
check, which is taken between commits, also waits for the node's messages
to leave the ring, as a window timed in stages does.

The whole model does not fit in five minutes, so it is split into seven
scenarios, each a starting state of its own, and ``SCENARIOS`` selects the
ones that a run checks. Every scenario has loads, stores, evictions and
escalation, and the table gives what each adds and the size and time of
its own run with the current model.

==============  ========================  =====  =======  ==========  ==========  =====
scenario        nodes issuing requests    lines  at once  nacks and   states      time
                                                          refusals                (s)
==============  ========================  =====  =======  ==========  ==========  =====
Core            0, 1, 2                   1      3        home, room   8,661,010    254
TwoLines        0 and 1 on line 0, 1 and  2      1        home         4,160,179    310
                2 on line 1
CrossLines      0 on line 0, 1 on both    2      2        none           909,874     11
Dma             0, 1 and the bridge       1      3        home         4,489,757    278
Maintenance     0, 1 with clean, flush    1      2        home, room     913,351    120
PowerDown       0, 1, 2; node 2 drains,   1      2        home         4,102,754    381
                enters bypass and wakes
Atomics         0, 1 with LR and SC       1      2        home, room     382,259      7
==============  ========================  =====  =======  ==========  ==========  =====

In the nacks column, home stands for the home's nacks for unknown state
and the blocks and notices it leaves on the ring, and room for the
owners' nacks for lack of room. The constants at the top of the model
size each scenario.

Each scenario was run on its own with rumur 2025.02.02 (C compiled with
``-O2 -mcx16``, one thread per core, ``--pack-state off``), and none
found an error. The runs shared the build machine with other work, whose
load average moved between about 10 and 55, and that explains most of the
spread in speed. Only Maintenance and Dma have node owners that answer
``FlushLine`` or ``WritePartial``, so only they reach the owner's clean
``WriteBack``. The other five explored exactly the states of the version
with the ``EvictNotice``.

``make model`` checks Maintenance and Atomics (``SCENARIOS`` 80), which
explored 1,295,610 states and fired 2,742,160 rules in 42 seconds with no
error. Dma alone took 278 seconds, too close to the five minutes of that
run on a loaded machine, so it is run on its own with the other four by
setting ``SCENARIOS``.

Larger configurations were run by hand with the model as it stood before
LR and SC, the owner's nack for lack of room and the later end of rule 5
were added, and have not been rerun since:

==========================================  ============  =======  ===================================
configuration                               states        time     result
==========================================  ============  =======  ===================================
Core with two lines (3 nodes, 3 requests)   181,600,000   900 s    no error, stopped, not exhaustive
Dma with three nodes and the bridge         50,169,539    376 s    no error, exhaustive
Maintenance with three nodes, 3 requests    38,872,534    256 s    no error, exhaustive
PowerDown with two lines (3 nodes)          153,870,000   600 s    no error, stopped, not exhaustive
==========================================  ============  =======  ===================================

Each fix of rules 9, 10 and 11, the three-loop record and the drain
condition was taken out of the model in turn, and the default run then
fails (no response, reissue bound, an ``Upgrade`` granted without a copy,
and a message from a node in bypass).

Five more rules of this specification come from counterexamples of the
model with LR, SC, room nacks and the core's acceptance added. Each was
found by a run of the scenario named, and with the rule in place that run
finds no error.

- A core that never takes its E fill keeps its node nacking under rule 5,
  and an escalated requester of the line is reissued past the bound
  (Atomics, before the core had to take its responses). The core port
  therefore requires the core to take every response without waiting for
  its own requests.
- With rule 5 ending when the L2 installs the line, a probe is acked and
  takes the line between the install and the core's acceptance, and the
  core then stores into a line it no longer owns (Atomics, with four ring
  steps to accept; two steps were too few to show it).
- With the owner allowed to nack an escalated probe for lack of room, an
  escalated request needs five reissues: the four of the reissue bound
  and one for the room (Maintenance). So an escalated probe is never
  nacked for lack of room.
- With the reservation window nacking escalated probes as well, the
  escalated requester is nacked by every new LR and the reissue bound is
  exceeded (Atomics). So the window never nacks an escalated probe.
- Without clearing the reservation when the owner goes to S, a
  reservation outlives the node's ownership (Atomics), and an SC to a
  line that the node does not own could no longer fail at once.

The model leaves out the following:

- eight nodes and the second home;
- more than one outstanding request per node (one MSHR) or at the bridge,
  so secondary misses and per-ID ordering are not modelled;
- more than one reply buffer and one notice buffer per node, and more than
  one reply tracker per line at the home. A node's replies therefore never
  wait behind one another, and the model cannot show a reply held up
  behind a notice;
- memory latency, state-cache fills and the recall round trip (the home
  decides at once, and a recall is answered before the reply leaves);
- AMOs other than a store (the owner performs an AMO like a store), LR
  and SC at more than two nodes or together with DMA, maintenance or
  power-down, and a reservation window timed in cycles (it is counted in
  commits of the line);
- a core that holds a fill or grant for more than four ring steps, and
  room nacks more than once per request;
- a node refilling the block slot that it has just emptied (only the home
  does);
- the block-slot grant and its request, and the wait for a free probe slot, so
  escalation comes only from nacks, and no check that a request waiting
  for a free slot or for the grant gets one (a rumur liveness property for
  it did not finish in reasonable time, so deadlock freedom rests on the
  two checks above and the reissue bound);
- header parity errors, the fill timeout and AXI errors;
- the master's stamping of reserved slots, replaced by reserving the two
  probe slots of frame 0 for the current grant;
- home nacks for unknown state more than once per request, and a block or
  notice left on the ring more than once;
- the cycle-by-cycle snoop pipeline (a stop decides when the trailing slot
  arrives, with the state of that moment), which the snoop pipeline model
  covers;
- in ``make model``, the five scenarios other than Maintenance and
  Atomics, which are run on their own as given above;
- in any run, the combinations that no scenario has. Three nodes
  with DMA, and three nodes with clean and flush, were checked
  exhaustively by hand as listed above. Three nodes with two lines and
  concurrent requests, and power-down with two lines, were only searched
  for the time given there.
