Snoop pipeline
==============

Every probe that passes a node is looked up and answered by the node's
snoop unit (``lnc_node_snoop``) in four cycles. The node's stop shows it
each slot on the incoming link, one cycle before the slot enters the stop's
first register, and we call the cycle in which the probe is shown ``t``. We
read the presence filter at ``t``, read the dual-tag bank of the probe's
parity at ``t+1`` if the filter says the line may be present, decide at
``t+2`` and commit at ``t+3``, when the trailing slot of the same parity is
shown and carries the probe's response field. The response leaves the node
from its command register at ``t+4``, when the trailing slot is in the
stop's first register, and the stop writes it there. Probes of one parity
come at most once a frame, so each bank has exactly one probe in flight,
and its commit falls in the same cycle as the next probe's filter read.
The command that the commit owes the L2 is offered at ``t+4`` from a
register of the half, and the L2 takes it in that cycle.

Moving the response write into the cycle after the commit keeps rule 1.
The trailing field is still read at the commit, and the answer still goes
into that same slot, the one a frame behind the probe, before the slot
leaves the stop. The slot leaves the stop at ``t+5`` with the answer in it,
exactly as when the stop wrote it in the commit cycle. What moved is
only the register that the command leaves from, which takes the snoop
pipeline and the request engine off the stop's path.

The even and odd halves are two copies of the same pipeline. The even
probe slot leads the frame, so the odd pipeline runs one cycle behind the
even one. Everything below is written for the even half. For the odd half,
add one cycle to every cycle named.

The pipeline uses these structures:

======================  ====================================================
structure               what it holds
======================  ====================================================
presence filter half    a four-bit counter per set and six-bit tag hash,
                        counting the ways of that set whose tag has that
                        hash (``lnc_presence_filter``)
dual-tag bank           the tag and state of every way of the half's sets,
                        a one-port RAM per way behind a small write buffer
                        (``lnc_dual_tags_bank``)
MSHR view               ``mshr_view_t`` of every MSHR, from ``lnc_node_req``
owed lines              the lines of every fill of M and grant that the L2
                        has decided and the core has not taken
                        (``owed_t``, from ``lnc_l2``)
transfer windows        lines whose ownership this node gave away, or is
                        giving away by a write-back or notice, until a loop
                        after the message was last seen
reservation             the line held by an LR reservation
                        (``reservation_t``), nacked while ``window``
                        is high
escalation records      line and source of every escalated probe seen in the
                        last three loops
======================  ====================================================

Stages
------

The table gives every read and write of one probe P. The cycles of the
frame repeat, so ``t+3`` is also cycle ``t`` of the next probe.

=====  ==========================  ==========================  ===============================
cycle  presence filter             dual-tag bank               decision, tables and ring
=====  ==========================  ==========================  ===============================
t      read P's counter (present   buffer drains one write     P shown on the link
       bit), answer at ``t+1``
t+1    update of the previous      read P's set if the         hand-over from the core side
       commit fires                counter is nonzero,         accepted and registered, L2
                                   otherwise the buffer        tags written
                                   drains
t+2    update of the hand-over     buffer drains one write,    tag compare over read data and
       fires                       the hand-over's write       the hand-over write, tables
                                   joins it                    read, hand-over window written,
                                                               decision registered
t+3    read of the next probe      buffer drains one write,    trailing field read, response
                                   then the commit's write     registered (``resp_write``),
                                   joins it                    owner action and table writes
t+4                                                            stop writes the response into
                                                               the trailing slot
=====  ==========================  ==========================  ===============================

At ``t`` the snoop unit presents ``hdr.line`` of the slot to the filter when
the view is valid, the slot is an even probe slot, ``hdr.valid`` is set and
``hdr.source`` is not this node. The filter's ``present_o`` gates the bank
read at ``t+1`` (``read_valid_i``), and the read data comes back at ``t+2``.
With ``filter_enable`` clear every probe reads the bank. The unit pulses
``probe_seen`` of ``node_events_t`` for every probe it looks up and
``bank_read`` for every bank read, and the ratio of the two is the figure
that the snoop filtering target limits to 30%.

The decision at ``t+2`` combines the hit way and its state with the MSHR
view, the transfer window, the reservation, the escalation records, the
free entries of the reply buffer and the L2's ``reply_room_i`` as they
stand in that cycle. The result is registered and carried to ``t+3``
unchanged, and nothing is read again at the commit. An ack with data
reserves its reply buffer entry at ``t+2``, so the commit always has room
for the reply. The count of reserved entries and its two room flags, for
normal and for escalated probes, are kept in registers. Both outcomes of the
next count are worked out ahead, and the decision's reservation only picks
one, so the other half's decision in the next cycle reads its room straight
from a register.

Bank port schedule
~~~~~~~~~~~~~~~~~~

Each bank is read at most once a frame, at ``t+1``. The write buffer drains
its oldest write into the way RAM in every cycle without a read, which is
at least two cycles a frame. At most two writes can join the buffer in a
frame, one hand-over at ``t+2`` and the commit's write at ``t+3``. The buffer
therefore never holds more than two writes, and a commit never finds it
full. The model checks this with a buffer of two entries, and the RTL
buffer of four has room to spare.

=====  ========  ============================  ===========================
phase  cycle     bank RAM                      write buffer
=====  ========  ============================  ===========================
0      t, t+3    free, oldest write drains     the commit's write joins
1      t+1       probe read, or a drain if
                 the filter said absent
2      t+2       free, oldest write drains     the hand-over's write joins
=====  ========  ============================  ===========================

Decision
--------

The decision gives a tentative response, an owner action and two marks.
The rows are taken in order, and the first that matches sets the response
and the action. ``M`` in the dual tags means that the line may be dirty,
either written or given to the L1 with write permission, and ``E`` means
that it is clean everywhere.

==  ================================================  =========  ==========================
#   condition                                         response   owner action
==  ================================================  =========  ==========================
1   transfer window open                              nack       none
2   MSHR for the line ``MshrWon`` or ``MshrFilling``  nack       none
    with ownership (``ReadUnique``, ``Upgrade``, or
    ``ReadShared`` with ``exclusive``), or the line
    among the owed lines
3   line ``E`` or ``M``, and any of: the reservation  nack       none
    window on it for a probe that is not escalated,
    an escalation record for it from another source,
    an action that needs data with no reply buffer
    entry free or ``reply_room_i`` low (for an
    escalated probe only its own buffer entries
    count), no free window entry, or ``hdr.msg``
    is ``Upgrade``
4   line ``M`` and ``hdr.msg`` is ``WritePartial``    nack       write back, go to I,
                                                                 open the window
5   line ``E`` or ``M``, any other request            ack        by message, see below
6   line ``S``, invalidating probe, own ``Upgrade``   nack       none
    for the line ``MshrInFlight``
7   anything else                                     none       none
==  ================================================  =========  ==========================

The owner's action for row 5 is a data reply and a move to S for
``ReadShared``, a data reply with no state change for ``ReadOnce``, and a
move to I for ``ReadUnique``, ``WriteFull`` and ``WritePartial`` (with data
for ``ReadUnique``). A node owner never has to answer an ``Upgrade``,
because an ``Upgrade`` comes only from a node that holds S, so the home is
the owner. A node owner that sees one nacks it under row 3 and pulses
``bad_response`` of ``node_events_t`` at the commit, which the registers
count as a protocol error. It is not an error when row 1 or 2 explains the
owner state, for example a line whose fill the core has not taken yet. Every action except the one for
``ReadOnce`` opens the transfer window. ``CleanLine`` and ``FlushLine`` are
answered on the same path, with a write-back as the action and S or I as
the new state, as the protocol specification gives them. The write-back is
sent even for a clean line, so that every owner reply rides a block slot
and none waits in the in-order reply buffer behind a notice.

The two marks are independent of the rows:

- sharer invalidation, when the line is ``S`` and ``hdr.msg`` is
  invalidating (``is_invalidating``)
- stale fill, when the probe is invalidating and a ``ReadShared`` MSHR for
  the line is ``MshrInFlight``, or ``MshrWon`` or ``MshrFilling`` without
  ``exclusive``

Commit
------

At ``t+3`` the trailing slot's ``hdr.resp`` decides what happens. First
response wins: the node writes its response and takes its owner action only
if the field is empty. The two marks apply unless the probe leaves the node
nacked, whether the nack was already in the field or written by the node.

==============  ======================================  ==========================
trailing field  response and owner action               marks
==============  ======================================  ==========================
empty           ``resp_write`` with the tentative       apply unless the node
                response (none writes nothing), owner   wrote a nack
                action taken
``ack``         nothing written, no action              apply
``nack``        nothing written, no action              dropped
==============  ======================================  ==========================

In the commit cycle the snoop unit also:

- registers the change of the core-side copy (``snoop_cmd_t``), which is
  offered to the L2 at ``t+4``. The L2 must show the new state to every
  core access that it admits after the command
- pushes the changed way into the bank's write buffer (``write_valid_i``),
  with the way found by the decision
- registers the counter update for ``t+4`` when the line leaves the set
- sends ``probe_seen_t`` for an invalidating probe, with ``nacked`` set when
  the probe leaves the node nacked, so that the request engine can mark a
  stale fill and convert a queued ``Upgrade``
- writes the escalation record when ``hdr.escalated`` is set, and opens the
  transfer window for an owner action
- pulses ``nack_sent`` for a nack it writes, and ``resv_nack`` when that
  nack was written while the reservation window covered the line

Flow control and the owner lock
-------------------------------

Work that a probe gives the node is of two kinds. An owner's action is
voluntary: the owner nacks when it cannot take it on (row 3), which rule 1
allows whenever the trailing field is empty. A sharer's invalidation under
rule 2 is forced, because the probe may already carry an ack from
upstream. It is a one-pass change of the dual tags and the filter at the
commit and one command to the L2, which never refuses it, so nothing can
back up behind the pipeline. Each half holds at most one command, in the
register that offers it at ``t+4``. The halves offer in different cycles,
so at most two commands reach the L2 in a frame. The snoop unit asserts
that ``snoop_cmd_ready_i`` is high whenever it offers a command.

An owner reply may wait in the L2 for an L1 recall. ``reply_room_i`` tells
the snoop unit that the L2 can park one more such reply, and it must
count every command that the L2 took before the current cycle. The odd
half decides in the cycle in which the even half's command is committed,
and the even half decides in the cycle in which the odd half's command is
offered, so neither command is in ``reply_room_i`` yet. A half therefore
sees room only when ``reply_room_i`` is high and the other half has no
data command at its commit or in its offer register. An owner action that
needs data and finds no room, here or in the reply buffer, is nacked. An
owner action without data (``WriteFull``, ``WritePartial`` to E) needs no
room.

An escalated probe is never nacked for lack of room, as the protocol
specification requires. The L2 keeps a place of each parity for its
parked reply, so the decision ignores ``reply_room_i`` for it, and the
reply buffer has one entry per half beyond ``ReplyEntries`` that only
escalated probes may take.

On the L2 side the owner replies still leave in command order from one
ring of four slots, and the reservation is kept by counting places. Two
are normal places, and ``reply_room`` is high only while more of them are
free than there are data commands on their way through the L2 pipeline.
The other two are reserved for escalated replies. A reply that finds both
normal places taken when it is allocated can only be escalated, because
every earlier command was counted against the normal places when its room
was checked, so it takes a reserved place. An escalated reply that finds a
normal place free takes that one and leaves the reserved places for later
escalated replies.

The protocol specification gives the L2 one reserved place of each
parity, on the grounds that an escalated reply leaves within a loop. In
the L2 a reply keeps its place until it leaves for the send queue, in
command order, so it can wait longer behind older replies. In the cluster
testbench (random traffic, seed 11) a second escalated reply of the odd
parity arrived 27 cycles after the first while the first still waited, and
a strict place per parity had nothing for it. We therefore let either
reserved place serve either parity. The snoop unit's reply buffer shares
its two spare entries in the same way, so the L2 has a place for every
reply that the snoop unit accepts, and the L2 asserts that an owner reply
always finds a slot. Only the two probe slots of the reserved frame
carry escalated probes, so one of each parity passes per loop. An
escalated reply that still waits for a block slot when the next one of
its parity arrives leaves that one nothing, and the owner nacks it, so
the bound rests on the block-slot grant as well.

The L2 may read an owner's reply data as early as ``t+2``. A core store
admitted between that read and the command would be lost with the line it
gives away, so each half drives ``snoop_lock_o`` with the line:

===========  ==============================================================
cycle        lock of the half
===========  ==============================================================
``t+2``      the probe's set was read at ``t+1`` or met a hand-over there,
             which covers every decision that finds the line in E or M
``t+3``      the same decision, whatever the trailing field holds
``t+4``      the commit took an owner action, and its command is offered
===========  ==============================================================

So the lock ends with the commit when the probe was nacked (by this node or
upstream) or leaves no command, and with the offer otherwise. The L2 parks
core requests to a locked line. The lock at ``t+2`` is driven from registers
rather than from the tag compare, so the decision does not run into the L2's
hazard check in the same cycle. It therefore also covers probes that find no
owner, most of them filtered out already, and a core access to such a line
parks for that one cycle. Whether the lock is taken at ``t+2`` is worked out
at ``t+1`` and registered too, because the hand-over that can set it is
accepted late in that cycle. A sharer's invalidation takes no lock at
``t+3``, because a core store never hits an S line.

Example: node 1 holds A in M and its L1 does not hold A. A ``ReadUnique``
to A passes at ``t``. At ``t+2`` the decision finds A in M and the lock
rises, and the L2 reads A's data. A core store to A at ``t+2`` or ``t+3``
parks. At ``t+3`` the field is empty, node 1 acks with data, and at
``t+4`` the ``SnoopGiveUp`` enters the L2 ahead of every core request of
that cycle. From ``t+5`` the store misses and goes to the ring.

The window table also compares every MSHR's line with its live windows
and drives ``mshr_window_o``, one bit per MSHR, which the request engine
takes as its hold. A stop inserts no request for a line while its own
window on it is open, because nobody would answer the probe (rule 10).
For example, a node that gives A to a reader keeps its window held until
its data reply to the home is inserted, and an ``Upgrade`` that its core
raises meanwhile waits in the MSHR until a loop after that insert.

The hold leaves the snoop unit from a register, so it follows the table
by one cycle. Two cases need care. A window opens at a commit or a
hand-over, when the node gives up a line it owned, and a miss of that line
reaches an MSHR only after the L2 has taken the snoop command or finished
the eviction, several cycles later. A new MSHR can be inserted in its
first cycle, so the halves also look up the line of the miss that the
request engine takes (``miss_taken_i``, ``miss_line_i``). If that line has
a window, every MSHR that is free in that cycle is held in the next one,
since the miss will occupy one of them. A window that closes releases the
hold one cycle late.

The register is therefore right only because no window opens on a line
in the cycle before a miss of that line could go out from an MSHR, or
while one is queued. An assertion at the end of ``lnc_node_snoop``
(``window_hold_in_time``) checks this in every cycle: an MSHR that is
queued or held and whose line has a live window in either half must
already be held by the register. The snoop unit's random testbench keeps
to the same rule, so it shows a queued or held MSHR only for a line that
the node neither owns nor holds a window on, and it does not install a
line in E or M while such an MSHR waits for it.

Only the insert of a message that carries ownership releases a held window
or restarts its count. The node reports every insert with its line only,
and a data reply without ``update_home`` (to a ``ReadOnce`` or a
``ReadUnique``) carries no ownership. The snoop unit therefore remembers
the line of the last such reply that it handed to the node and does not
pass the next insert of that line to the windows. The node stages one
block at a time, so that insert is the reply itself, unless a notice of the
line overtook it. The window then runs from the reply's insert instead of
the notice's, which only makes it longer. For example, node 1 holds A in
E and acks a ``ReadOnce`` from the bridge and then a ``ReadShared`` from
node 4. The ``ReadOnce`` reply is inserted first, and the window that the
``ReadShared`` opened stays held until the reply with ``update_home``
follows it, so a ``ReadUnique`` from node 6 that comes in between is
nacked.

The reservation of the atomics unit is a ``reservation_t`` level. While
``window`` is high the owner nacks every probe to ``line`` that is not
escalated, and counts each such nack in ``resv_nack``. An escalated probe
is never nacked for a reservation, which keeps the escalation grant's bound.

Bypasses
--------

A probe of the same parity and line can follow every frame, and a
hand-over reaches the bank and the window table a cycle after it is taken,
so four paths carry state that has not reached the RAMs or the tables.

============================  ===============================================
bypass                        why
============================  ===============================================
commit to the next probe's    The commit's write cannot reach the way RAM
bank read, through the        before the next read at ``t+4``. It joins the
write buffer                  write buffer at ``t+3``, and the bank lays every
                              buffered write of the set over the RAM data of
                              a read, newest last.
hand-over to the decision,    The bank's override covers only writes accepted
way by way at ``t+2``         before the read cycle, and a hand-over accepted
                              at ``t+1`` joins the buffer only at ``t+2``.
                              Its set and way are matched with the probe at
                              ``t+1`` and the match is registered, so at
                              ``t+2`` it replaces that way of the read data,
                              also when the read was skipped.
hand-over window to the       A hand-over that gives ownership away writes
decision at ``t+2``           its window at the end of ``t+2``. Meanwhile the
                              window table counts it open for its line and
                              keeps its entry out of the free entries, so the
                              decision nacks a probe of that line and never
                              picks the same entry for its commit.
counter update to the next    The filter's own bypass returns the counter
filter read                   being written and the one written last, so an
                              update that fired by ``t-1`` is seen at ``t``.
============================  ===============================================

There is no other bypass and no stall of the probe pipeline. The tables
are flops that the decision reads directly, and nothing but the pending
hand-over window writes them between a decision and its commit (see the
hand-over rules).

The commit's write must join the buffer in the commit cycle. If it waited
until ``t+5``, it would meet the write of a hand-over taken at ``t+4``,
which may reuse the way the commit just freed. The older invalidation
could then land on top of the new line, and later probes would miss a line
that the L2 holds.

Hand-over with the core side
----------------------------

The L2 and the request engine change a line's state on the core side, and
those changes race the probes. We keep them apart with one rule: every
core-side change that a probe decision can see is taken in the bank-read
cycle of the line's parity (``t+1`` of the even half), at most one per half
and frame. In that cycle the L2 writes its tags and the snoop unit takes
the ``dir_update_t`` into registers of the half. The dual-tag write joins
the bank's write buffer and a window that the hand-over opens is written
one cycle later, both from those registers, so nothing from the core side
reaches the bank or the window table in the cycle it arrives from the L2.
The bypasses above cover that cycle. The counter update of the hand-over
fires in the same cycle as its bank write, so the next filter read already
counts an installed line.

==========================  =================================================
core-side change            what is handed over
==========================  =================================================
fill install                ``DirFill`` with the granted state, counter
                            increment
Read-Only fill found stale  no install, the data serves the waiting accesses
                            only
Upgrade grant               ``DirState`` to M
first write or writable L1  ``DirState`` E to M
copy of an E line
clean of an M line          ``DirState`` M to S, and the transfer window
                            opened and held until the write-back with
                            ``keep_shared`` is inserted
eviction                    ``DirEvict``, counter decrement, and for an E
                            or M line a write-back or notice with the
                            transfer window opened in the same cycle
==========================  =================================================

The MSHR is freed by ``fill_done``, which the L2 pulses only when the core
has taken the fill or grant, and that can be many cycles after the
install. Until then the MSHR stays ``MshrFilling`` and row 2 nacks every
probe to the line, although the dual tags already show it in E or M
(rule 5). The MSHR view is read only by the decision, so a ``fill_done``
in any cycle acts as if it came in the next bank-read cycle.

A ``ReadUnique`` or ``Upgrade`` that the L2 answers from its own E or M
copy has no MSHR, so row 2 also reads the owed lines. The L2 drives them
from the registers of its stages D and R and of its response queue, and
the decision compares them with the probe's line at ``t+2``. An answer
decided at stage C in cycle ``t+1`` is in stage D at ``t+2``. One that
would be decided at ``t+2`` or later, up to the probe's command, finds the
line under the snoop lock and parks. For example, the core sends an
``Upgrade`` of a line that the L2 holds E, stage C answers it with a grant
and the core takes the grant 28 cycles later. A ``WriteFull`` that reaches
the node meanwhile is nacked, and the bridge's first try after the core
has taken the grant is acked. Acking it at once would invalidate the L2's line while the
grant still gave the core M.

A ``DirEvict`` or ``DirState`` must name a way that the dual tags hold
with that line, and a ``DirFill`` a way that they hold empty. The L2 must
therefore drop an eviction whose victim a snoop command took away after
the victim was chosen. Otherwise the commit and the eviction both
decrement the line's counter. A simulation-only shadow of the bank's valid
ways checks both rules at every hand-over.

Because nothing changes between the decision at ``t+2`` and the commit at
``t+3``, the decision is what a node that handled the probe alone, at
``t+3``, would decide. A change that would fall between them waits for the
next bank-read cycle. For example, take an acked ``ReadUnique`` of this
node whose fill is ready at ``t+2``, while P, a foreign probe to the same
line, is in the pipeline. The fill is installed at ``t+4``. P is nacked at
``t+3`` under row 2 of the decision. The probe that arrives at ``t+3``
finds the line installed, and it is acked only if the core has taken the
fill by its decision at ``t+5``.

The keep-or-use-once choice of a Read-Only fill is taken in its hand-over
cycle from the MSHR's stale mark as it stands then, which includes every
commit up to the cycle before. A state in ``fill_t`` chosen when the fill
was sent to the L2 can be out of date by then.

A fill that needs a victim hands the eviction over first, in an earlier
frame, so that each hand-over changes one way and one counter. The wait for
the hand-over cycle adds up to two cycles to a fill, which the
cache-to-cache budget of 42 cycles absorbs.

Other core-side events need no slot:

- MSHR allocation and probe insertion are seen through the MSHR view,
  which changes only in the cycles that show the node its own slots
  (insertion at ``t``, response read at ``t+3``), at a fill's arrival and
  at ``fill_done``.
- A queued ``Upgrade`` is not inserted into the slot whose arrival commits
  a decision with sharer invalidation for its line. It waits one frame and
  is then converted to ``ReadUnique`` if the probe invalidated the copy. The
  request engine takes the hold from a register of the snoop unit, loaded
  from the decision at ``t+2``, so no path
  runs from the trailing field to the insert.
- Window expiry, the end of a reservation and the end of an escalation
  record take effect at the next decision. The model places them in the
  bank-read cycle, which is equivalent because the decision is the only
  reader.

Presence filter
---------------

A counter counts the ways of its set whose tag has its hash, so it holds 0
to 8 and is zero only when no way of the set holds a line with that hash.
Each half takes two updates a frame in fixed cycles: the commit's decrement
at ``t+4`` (the cycle after the commit) and the hand-over's increment or
decrement at ``t+5`` (the cycle after the hand-over). Updates are visible to
probe reads from the cycle after they fire.

The order matters. A commit that invalidates a way and a hand-over that
fills a way of the same set with the same hash in the next cycle must
update the counter in that order. The other way round the counter reaches 9
for a frame, which a four-bit counter holds but which breaks the filter's
range assertion and the bound of 8 that its sizing assumes.

The halves must have an update port each. With one port for both halves a
frame carries two commits and two hand-overs, four updates in three cycles,
and the even hand-over's update collides with the odd commit's in phase 2.
Each half therefore has its own ``lnc_presence_filter`` over its half of
the sets.

The filter read is answered with the present bits only, so a probe whose
counter is zero skips the bank read. The decision still checks the MSHR
view and the windows for it, and still applies the hand-over bypass.

Decisions taken in modelling
----------------------------

These rules were settled while the pipeline model was built.

- Core-side changes are taken only in the bank-read cycle of their half,
  one per half and frame.
- The commit's dual-tag write joins the buffer in the commit cycle.
- Counter updates fire in the cycle after their commit or hand-over,
  commits first.
- The filter has an update port per half.
- An ``Upgrade`` waits a frame behind a commit that invalidates its copy.
- The decision's sources are sampled once, at ``t+2``, and an ack with
  data reserves its reply buffer entry there.
- An eviction of an E or M line opens the transfer window at its
  hand-over, so the write-back buffer needs no check of its own.
- A sharer in its transfer window nacks an invalidating probe with an empty
  field but still invalidates when the field arrives with an ack.
- ``probe_seen_t.nacked`` means that the probe left the node nacked.
- The command is offered at ``t+4``, the owner lock covers ``t+2`` to the
  offer, and the L2 admits the command ahead of core requests of that cycle.
- ``reply_room_i`` counts commands taken before the current cycle, and the
  decision also counts the other half's data command that is not in it yet.
- ``reply_room_i`` covers the L2's two normal reply places, and an
  escalated reply that finds them taken uses one of the two reserved
  places, whatever its parity.
- The insert of a data reply without ``update_home`` neither releases nor
  restarts a transfer window.
- The MSHR stays owning until ``fill_done``, which comes only when the core
  has taken the fill or grant. A fill of M or grant from the L2's own copy
  owns its line until the core takes it.
- The dual-tag state M covers an E line whose L1 copy is writable, so
  ``WritePartial`` nacks it (write-back or notice, then I).

The L2 reads an owner's reply data and changes the line's state with no
core write to the line in between. The owner lock makes it hold core
writes from the data read to the command. The model has no data, but it
checks that no core store is admitted between the read and the command.

Pipeline model
--------------

The Murphi model of the pipeline (the ``snoop_pipeline`` model run by
``make model``) follows one even half of one node cycle by cycle: the
filter read, the bank read with its write buffer, the decision with the
hand-over bypass, the commit, the hand-overs and the filter updates in the
cycles given above. A hand-over writes the L2 tags at ``t+1`` and is held
in a register of the half until ``t+2``, when its dual-tag write joins the
buffer and the window that an eviction of an E or M line opens is written.
The decision at ``t+2`` takes both from that register, the way through the
hand-over bypass and the window through the window bypass. The model holds
two lines of one set in two ways, a two-bit counter per hash, and the hash
of the two lines either equal or different.
Foreign probes arrive in any frame with any of ``ReadShared``,
``ReadUnique``, ``Upgrade``, ``ReadOnce`` and ``WritePartial``, escalated or
not, from one of two sources, and with any trailing field the protocol
allows. The node's own requests to the first line go through allocation,
insertion, return, response, fill or grant, and the core's taking of the
fill, which frees the MSHR in any later frame. The second line is only
installed Read-Only, evicted and probed, to compete for ways and counters.
The L2 has one place for an owner reply that waits for a recall. An owner
command takes it at ``t+4`` when it must wait, and it is freed in any
later frame, and the decision reads it as ``reply_room_i``. A core store
to the first line can come in any cycle in which the L2 holds the line in
M and the lock is down. The lock at ``t+2`` is taken from the registers,
as in the design (a probe of the line whose set was read or met a
hand-over at ``t+1``), and not from the decision.

Beside the pipeline the model keeps a reference, the state of each line as
a node that handled each probe alone at its commit would have it. The
tables are shared by both and written once at the commit, so the model
checks when they are read, not what the rules write into them. The checks:

=========================================  ==================================
check                                      property
=========================================  ==================================
decision equals the reference              response, owner action, sharer
                                           invalidation and stale mark of
                                           every commit
dual tags follow the L2                    bank RAM with the buffer and the
                                           registered hand-over laid over it
                                           equals the L2 tags, always
L2 follows the reference                   no owner action lost or taken
                                           twice, and every stale fill
                                           decided as the reference does
presence filter zero while the line is     no filter read returns zero for a
held                                       line the L2 holds
bank read skipped while the line is held   no skipped read misses a line the
                                           bank holds
counter range and exact count              never below 0 or above the ways,
                                           and equal to the ways held once
                                           pending updates are counted
write buffer overflow, bank written in     port schedule
its read cycle
Upgrade inserted without a valid copy      an ``Upgrade`` goes out only while
                                           its copy is valid
owner reply parked without room            no owner command must park while
                                           the L2's place is taken
line taken while the core has not yet      no owner action on the line
taken its fill                             between its install and
                                           ``fill_done``
no core store between an owner's data      the lock covers the owner's early
read and its command                       data read up to its command
=========================================  ==================================

With both hash cases the model explores 713,256 states and fires
18,465,096 rules. That run found no error and took 440 seconds at a load
average near 45, past the five minutes of ``make model``. The default run
therefore keeps both lines on one counter (``SEPARATE_HASHES`` clear),
where a commit and a hand-over of different lines meet in one counter. It
explores 365,688 states, fires 9,241,848 rules and found no error, in
139 seconds at a load average near 35 and in 268 seconds under
``make model`` at a load average near 60, which leaves little margin on a
machine that busy. Lines with a counter each add probes of the first line
that skip the bank read while the second line is held, and only the run
with the constant set covers them.

Every check but the underflow check was also seen to fail, on copies of
the model with one rule of this document removed or one table write
dropped. For the three newest checks the copies ended the lock with the
decision, let the decision ignore the room, and ended rule 5 at the
install. The underflow check never fired first, because the exact count
fails as soon as an update goes missing. With the registered hand-over, a
copy whose decision ignores the registered window fails in 14 seconds
with a response that differs from the reference, and one that ignores
the registered way fails in 2 seconds with a sharer invalidation that
differs from it. A copy whose lock at ``t+2`` covers only probes whose
set was read finds no error. A probe whose set was not read can find an
owner only through a fill handed over at ``t+1``, and row 2 nacks it
until the core has taken the fill, so no data is read. The model
therefore does not show that the hand-over half of that lock is needed.

The model leaves out:

- the odd half, which is the same pipeline one cycle later, and the shared
  filter read port
- more than two lines and two ways, owner states of the second line, more
  than one MSHR and merged secondary misses
- ``WriteFull``, ``CleanLine`` and ``FlushLine``, which use the commit paths
  of ``Upgrade`` and the write-back, and the core-side clean of an M line,
  whose window opens at its hand-over as an eviction's does
- data, the data reply, the reply buffer and the L1. A recall is only the
  choice whether an owner command parks, and every owner action of the
  model needs data
- the other half's share of the L2's reply room, which the decision
  counts as described under flow control, and the reserved room of
  escalated probes, which the model treats like any other probe's
- the L2's own tag port
- the timers of windows, reservations and records, which the model lets
  expire in any frame
- the response rules themselves, which the message model checks
- power-down, the filter's zeroing walk, parity errors and resets
- in the default run, lines with a counter each (see above)
- the register that the response leaves the node from at ``t+4``. The
  model reads the trailing field and answers it at the commit, which is
  the same slot and the same answer
- the window hold that the request engine takes from a register, and the
  look-up of a miss as it is taken, since the model inserts requests
  without looking at the window
