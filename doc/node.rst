Node
====

A node is the agent of one ring stop. It holds the core's private L2 and
joins the protocol on the core's behalf. It is built from four units that
meet through the types of ``lnc_node_pkg``:

==================  =====================================================
unit                job
==================  =====================================================
``lnc_l2``          core port, L2 tags and data, write-back buffer, L1
                    recall and release, hits, installs and evictions
``lnc_node_req``    eight MSHRs, probe issue, responses, reissue,
                    escalation, fill reception and the fill timeout
``lnc_node_snoop``  dual tags, presence filter, the snoop pipeline,
                    owner replies and nacks, transfer windows, escalation
                    records
``lnc_node``        wiring, the node's ring port (one stop command per
                    cycle) and the block send queue
==================  =====================================================

The atomics unit (``lnc_node_amo``) sits beside the L2 pipeline, inside
``lnc_l2``. It computes every read-modify-write on a line that the node owns and keeps
the LR reservation.

The request engine keeps its probe issue in a module of its own,
``lnc_node_req_issue``: the choice of the MSHR for each free probe slot,
the escalation of each parity, the end of a turn of the grant and the
starvation request. The fill offer
to the L2 is in ``lnc_node_req_fill``, and the choice of the next line
return in ``lnc_node_req_notice``. A line return is the ``EvictNotice``
with ``error`` of an owner whose reply carried an error, or the
``WriteBack`` of an owner whose reply came after the fill timeout. Such an
MSHR keeps nacking under rule 5 until its message has been inserted and
one transfer window has passed, because it is the line's old owner. A
reply with both ``error`` and ``keep_shared`` comes from a home that granted
nothing (Ring protocol, Errors and timeouts). Its MSHR stops counting as
owner when the reply is taken and frees after the fill, on time or late,
with no line return. A
miss of the line neither merges into an MSHR whose fill timed out nor
takes a new one until that MSHR is free.

Ports of ``lnc_node``
---------------------

``lnc_node`` takes ``Cfg``, its stop number ``StopId`` and the core port
types ``core_req_t`` and ``core_rsp_t`` as parameters.

==================  =========  =========================  ==============================================
port                direction  type                       description
==================  =========  =========================  ==============================================
``clk_i``           in         ``logic``                  cluster clock
``rst_ni``          in         ``logic``                  node reset, active low (cluster or node-local)
``core_req_i``      in         ``core_req_t``             request and release channels from the core
``core_rsp_o``      out        ``core_rsp_t``             response and recall channels to the core
``view_i``          in         ``stop_view_t``            slot on the link into the stop
``view_data_i``     in         ``line_data_t``            data of that slot
``cmd_o``           out        ``stop_cmd_t``             command for that slot, a cycle later
``insert_data_o``   out        ``line_data_t``            data of an inserted block
``take_o``          out        ``logic``                  copy the passing block and set the delivery bit
``ready_i``         in         ``logic``                  ring stamped and every home initialized
``rt_cfg_i``        in         ``rt_cfg_t``               retry limit, fill timeout, window, filter enable
``power_i``         in         ``node_power_ctrl_t``      drain, flush and cold-start requests
``power_o``         out        ``node_power_status_t``    drain, flush and cold-start progress
``events_o``        out        ``node_events_t``          one-cycle event pulses for the counters
==================  =========  =========================  ==============================================

The core port accepts nothing while ``rst_ni`` is low or ``ready_i`` is
low.

Interfaces
----------

Every channel below is valid/ready unless it says otherwise. Payloads are
held stable until taken.

======================  ====================  ================================  ==================================================
channel                 from                  to                                payload and contract
======================  ====================  ================================  ==================================================
miss                    ``lnc_l2``            ``lnc_node_req``                  ``miss_req_t``. A request that the L2 cannot
                                                                                serve. The request engine merges it into an MSHR
                                                                                of the same line or allocates one, and is not
                                                                                ready while it can do neither. The payload is held
                                                                                until taken, except that a pending Upgrade whose
                                                                                copy is lost turns into ReadUnique while offered.
                                                                                The L2 settles the message late in the cycle, so
                                                                                the request engine registers it and writes it
                                                                                into the MSHR a cycle after the allocation.
fill                    ``lnc_node_req``      ``lnc_l2``                        ``fill_t``. Data or an Upgrade grant with the
                                                                                state to keep. State I means the data serves the
                                                                                waiting accesses only (stale fill). Held until
                                                                                taken or until the L2 reports it asleep.
fill sleeping           ``lnc_l2``            ``lnc_node_req``                  A level from a register: the offered fill could
                                                                                not install in its last pass, no pass of it is in
                                                                                the pipeline and none is admitted in this cycle.
                                                                                The request engine may then offer another ready
                                                                                fill instead.
stale mark              ``lnc_node_req``      ``lnc_l2``                        One bit per MSHR, a level, set for a Read-Only MSHR
                                                                                without an E grant that an unnacked invalidating
                                                                                probe has passed. The L2 reads it in the
                                                                                hand-over cycle to decide whether a Read-Only fill
                                                                                is kept, and a marked fill does not wait for a
                                                                                miss of its line.
fill done               ``lnc_l2``            ``lnc_node_req``                  ``fill_done_t``, a pulse once the line is installed
                                                                                and the core has taken every response that the
                                                                                fill answers. Only then may the MSHR stop nacking
                                                                                and free, because a fill of E or M held in the
                                                                                response channel still belongs to the core.
MSHR view               ``lnc_node_req``      ``lnc_node_snoop``                ``mshr_view_t [MSHRs]``, a level. Read at the
                                                                                decision stage of every probe.
window hold             ``lnc_node_snoop``    ``lnc_node_req``                  One bit per MSHR, a level from a register: the
                                                                                node's own transfer window covers the MSHR's line,
                                                                                so the request is not inserted (rule 10). The
                                                                                snoop unit also sees each miss the request engine
                                                                                takes, so a new MSHR is held from its first cycle.
probe seen              ``lnc_node_snoop``    ``lnc_node_req``, ``lnc_l2``      ``probe_seen_t`` with a valid strobe, a pulse at
                                                                                commit time for every invalidating probe from
                                                                                another stop, with whether the probe left the node
                                                                                nacked. Drives Upgrade conversion and stale fills.
invalidation hold       ``lnc_node_snoop``    ``lnc_node_req``                  The line of a sharer invalidation decided at t+2,
                                                                                a level for one cycle at the commit, from one
                                                                                register for both halves. A queued Upgrade of
                                                                                that line waits one frame.
victim recall           ``lnc_l2``            ``lnc_node_req``                  The line of a victim recall that a fill decided, a
                                                                                pulse one cycle after the decision. No queued
                                                                                Upgrade is inserted in that cycle. One of that
                                                                                line also waits the next cycle, while the
                                                                                registered match turns it into ReadUnique.
snoop command           ``lnc_node_snoop``    ``lnc_l2``                        ``snoop_cmd_t``. Change the core-side copy
                                                                                (invalidate, share, give up) or fetch data. The L2
                                                                                takes a command in the cycle it is offered, ahead
                                                                                of every other source, and finishes a state change
                                                                                in one pass. An L1 copy that the change removes is
                                                                                marked in the core-side tags as owing a recall.
                                                                                Only a command that needs data from the L1 waits,
                                                                                in room that ``reply room`` promised.
snoop lock              ``lnc_node_snoop``    ``lnc_l2``                        ``snoop_lock_t [2]``, a level per half. Valid from
                                                                                every decision at t+2 that may find an owner (the
                                                                                set was read or met a hand-over) and, for an
                                                                                owner, until its command has entered the L2
                                                                                pipeline, or until the commit cycle when the
                                                                                probe leaves no command. Core requests to a
                                                                                locked line park.
reply room              ``lnc_l2``            ``lnc_node_snoop``                A level. The L2 has room to park one more owner
                                                                                reply that waits for an L1 recall. Without it the
                                                                                owner nacks any probe that needs data.
owed lines              ``lnc_l2``            ``lnc_node_snoop``                ``owed_t``, six lines with valid bits, a level from
                                                                                registers: every fill of M and grant in stage D,
                                                                                stage R or the response queue. The decision nacks
                                                                                every probe to these lines (rule 5), which covers
                                                                                the answers that the L2 gives from its own E or M
                                                                                copy without an MSHR.
snoop data              ``lnc_l2``            ``lnc_node_snoop``                ``snoop_data_t``. Data for an owner reply, after
                                                                                any recall.
hand-over               ``lnc_node``          ``lnc_l2``                        One strobe per parity, the bank-read cycle of that
                                                                                half of the snoop pipeline. Core-side changes that
                                                                                a probe can see happen only then.
directory update        ``lnc_l2``            ``lnc_node_snoop``                ``dir_update_t``, offered only in the hand-over
                                                                                cycle of the line's parity, where the snoop unit
                                                                                holds ready high and takes it into registers.
                                                                                For ``DirEvict`` the state is the one left.
                                                                                Every install, eviction and core-side state
                                                                                change, for the dual tags and the presence
                                                                                filter.
notice starving         ``lnc_node``          ``lnc_node_req``                  Two bits, a level from a register: the staged
                                                                                notice of each parity has waited more than the
                                                                                retry limit in loops. The request engine then
                                                                                leaves the node's reserved slot of that parity to
                                                                                the notice (see `The ring port`_).
block send              any unit              ``lnc_node``                      ``block_send_t`` with 512-bit data. Data replies,
                                                                                write-backs and notices wait here for a slot of
                                                                                their kind.
sent                    ``lnc_node``          ``lnc_node_snoop``,               A line address and a pulse when the node inserts a
                                              ``lnc_node_req``                  block or notice. The snoop unit restarts the
                                                                                transfer window of the line only for a message
                                                                                that carries ownership, and leaves out a data
                                                                                reply without ``update_home`` that it handed over
                                                                                itself. The request engine times the nacking of
                                                                                a returned line from it.
atomic operation        ``lnc_l2``            ``lnc_node_amo``                  ``amo_req_t`` and the line's data, a pulse from the
                                                                                L2 pipeline's data stage for an AMO, LR or SC on
                                                                                a line that the node owns.
atomic result           ``lnc_node_amo``      ``lnc_l2``                        ``amo_rsp_t``, a pulse ``AmoLatency`` cycles after
                                                                                the operation: the new line, whether to write it,
                                                                                the old word and the SC outcome.
reservation clear       ``lnc_l2``            ``lnc_node_amo``                  A line address and a pulse for every eviction and
                                                                                every snoop command that takes a line from the L2.
reservation             ``lnc_node_amo``      ``lnc_node_snoop``, ``lnc_l2``    ``reservation_t``, a level. The snoop unit nacks
                                                                                probes from other stops to the line while
                                                                                ``window`` is high, escalated probes excepted.
power                   ``lnc_node``          ``lnc_l2``, ``lnc_node_snoop``    ``node_power_ctrl_t``: ``drain`` closes the core
                                                                                request channel, ``flush`` starts the L2 walk that
                                                                                writes back M lines and sends notices for E lines,
                                                                                ``cold_init`` clears the tags, dual tags and filter.
======================  ====================  ================================  ==================================================

The ring port
-------------

The stop shows one slot a cycle, on its incoming link, and ``lnc_node``
returns the command for that slot from a register in the next cycle, when
the slot has reached the stop's first register. The view therefore starts
the node's paths with a register of the ring and the command ends them with
a register of the node, and no path runs from the snoop pipeline or the
request engine into the stop. ``lnc_node`` builds the one stop command
for each slot from three sources: the request engine (removal of its own
returning probe, reading and clearing its response three cycles later,
probe insertion, removal or take of a block addressed to the node), the
snoop unit (the response write into the trailing slot) and the send
queue (insertion of a block or a notice). Insertion follows the stop's
rules: an empty slot of the right kind that is not reserved for another
stop, and never a slot that the node emptied in the same pass. The node
decides an insert on the view, so it knows at once whether the insert will
go in. A staging register cannot reload until the cycle after its insert,
so the stop reads the inserted data from the block register without a
copy. The command register holds no header. The request engine's insert
settles late, so the engine registers which MSHR went out and builds its
header again in the next cycle from that MSHR's registers, and a staged
header is picked from its staging register in the same way, after the
command register.

The send queue takes one message a cycle from the L2, the request engine
and the snoop unit, round robin, into a free staging register: the block
register or the notice register of the line's parity. The snoop unit's
owner replies are always blocks (see the Ring protocol document), so only
the L2 and the request engine can fill a notice register, and the snoop
unit's reply buffer has no path into them.

The request engine has the first claim on every empty probe slot, and a
staged notice takes an empty slot of its parity that the engine leaves.
A node that keeps many misses of one parity in flight can therefore hold
its own notice back for a long time, and a notice of an E line keeps the
line's window open meanwhile, so other requesters are nacked. Each notice
register counts the loops it has waited. Past the retry limit the node
sets its ``starving`` bit and tells the request engine, which from then on
leaves the reserved slot of that parity to the notice. Only an escalated
request that has already gone out in that slot keeps it, so the notice
follows once that request is acked. For example, with the retry limit at
its reset value of 6, a notice that finds no slot for seven loops asks for
the grant, and once the master grants the node it leaves in the first
reserved slot of its parity.

The L2 pipeline
---------------

``lnc_l2`` is a pipeline that takes one operation a cycle and never
stalls. An operation that cannot finish in its pass goes back to where it
came from and is admitted again later. Core requests wait in the request
table (``lnc_l2_table``, one entry per core id), and fills wait in the
request engine, which keeps offering them. Snoop commands and releases
always finish in their pass.

Every operation takes the same five stages:

=====  ===========  ===============================================================
stage  name         work
=====  ===========  ===============================================================
A      admit        pick one operation, read the tag RAMs of its set
B      compare      lay over the tag writes that the read missed, compare the tags
C      decide       check hazards, choose a victim, write the tags, offer the
                    directory update, start the data access, decide the outcome
D      data         data array access
R      respond      push the response, fill the owner-reply slot, or hand an
                    evicted line to the write-back buffer
=====  ===========  ===============================================================

Stage C sees every tag write made before it, so two operations on one set
or one line in consecutive cycles need no stall. The data array is read or
written at stage C and its data comes out at stage R, one 512-bit line per
cycle.

The tag write of stage C is laid over the compare of stage B in the same
cycle, and the reservation clear of stage C is compared with the atomics
unit's reservation in the same cycle too. To keep both paths short, the
line to write and to clear is chosen from the operation and the victim
before the decision is made (only an invalidation writes or clears a line
other than the one decided on, either the victim of a fill or the walked
way), and stage B encodes the way it read before the write arrives. The
write can then only add its own way to the hit or take away the way that
was read.

Stage C's own compares are also made a cycle early. In stage B the line
that enters stage C next is compared with the lines and sets of the recall
entries, the owner-reply slots and the request table's entries, and the
results are registered, so stage C reads one flag per entry. An entry or
slot written in that same cycle is compared by the line it takes. A
release's kind and dirty bit travel with it in the stage registers from
admission, because the core port holds them until stage C takes the
release, so no path runs from the core port into the decision.

``lnc_l2`` itself holds stages A to C and the fill hand-shake, and the
work is split into these modules:

======================  ==================================================================
module                  contents
======================  ==================================================================
``lnc_l2_admit``        source arbitration of stage A and the flush walk's position
``lnc_l2_tags``         tag RAMs with the write overlay of stage B
``lnc_l2_decide``       stage C: the outcome, tag write, data access and recall of a
                        core request, and the line that stage C writes
``lnc_l2_decide_line``  stage C for snoop commands, releases, fills, recall scans
                        and the flush walk: tag write, data access, recall and reply work
``lnc_l2_victim``       stage C's victim choice and pseudo-LRU, snoop hazards and the
                        directory update payload
``lnc_l2_late``         stages D and R, with the data array, the response queue
                        (``lnc_l2_respond``), the atomics path (``lnc_l2_atomics``)
                        and the eviction path (``lnc_l2_evict``)
``lnc_l2_table``        request table of the core requests
``lnc_l2_recall``       recall entries and owner-reply slots
``lnc_l2_scan``         the sets that owe a recall and the scan's pick, inside
                        ``lnc_l2_recall``
``lnc_l2_barrier``      the fill barrier's epoch counts, inside ``lnc_l2_recall``
======================  ==================================================================

Admission
~~~~~~~~~

A snoop command is admitted in the cycle it is offered (``snoop_cmd``
ready is always high). Otherwise one of five sources is admitted by a
rotating priority: releases, fills, core requests, recall scans and the
flush walk. Within the core requests a second rotating priority picks among
the ids, so no id waits behind lower ids. Operations that may change a state
that probes can see (fills, everything but ReadShared, the flush walk) are
admitted only two cycles before a hand-over cycle of their line's parity,
because stage C must offer the directory update in that cycle. The L2
predicts the hand-over cycle from the one three cycles earlier.

The choice sets the tag RAM address in the same cycle, so the address is
selected by the one-hot grant and the sources with a choice of their own
make it a cycle ahead. The request engine loads the line, state, grant and
error of the fill it offers into registers when it selects the fill, and
reads only the stale mark of a Read-Only fill live, through a one-hot copy
of the MSHR index. The recall scan offers a registered set (see
`Recalls`_). The request table's pick, a rotating priority over the ids, is
the one choice still made in the admission cycle, because a registered pick
would delay every core request by a cycle. Nothing of the admission choice
reaches the compare stage or the snoop unit: the hazard check of stage C
reads a snoop command in stage A from the L2's input rather than from the
admitted operation.

Hazards
~~~~~~~

The snoop unit commits a probe's directory change before its command
reaches the L2. A core request, or a fill or eviction that would change
the directory, therefore treats a line as taken while the snoop lock names
it or while a snoop command for it is in stages A or B. Core requests park
and fills wait. This also keeps a store from hitting a line whose owner
reply is being decided.

Every branch of stage C that wants a directory update has already checked
its line (the request's, the victim's or the walked way's) against these
hazards, so ``dir_update_valid`` is the branch's want alone. The update's
payload is formed from the operation and the tag result, without the
hazards and without ``dir_update_ready``, because the snoop unit's ready
depends on the payload. Only the tag write and the outcome wait for ready.

A line is also locked while it has a recall entry or a parked owner reply,
and core requests to it park. Releases take no lock.

What parks and why
~~~~~~~~~~~~~~~~~~

==========================================  =====================================
case                                        what happens
==========================================  =====================================
core request to a locked line               parks until the next wake-up
core request to a line whose fill or        parks until the core takes that
grant is in stage D or R or in the          response
response queue
core request to a line the L1 may hold      a recall is started (``RecallShare``
modified                                    for ``ReadShared`` and ``CleanLine``,
                                            ``RecallInvalidate`` otherwise), the
                                            request parks
response queue full                         parks
E to M, CleanLine or FlushLine outside      goes back to the table and is picked
its hand-over cycle                         again in an aligned cycle
FlushLine or an atomic whose line the L1    a ``RecallInvalidate`` is started, the
holds                                       request parks
fill behind the fill barrier                stays in the request engine
fill whose line has a miss on offer         stays in the request engine, so that
                                            the miss merges into its MSHR, unless
                                            the miss or the fill belongs to a
                                            ``CleanLine`` or ``FlushLine``
fill whose victim the L1 holds              a recall of the victim is started, the
                                            fill waits
fill whose victim needs room in the         the fill waits
write-back buffer or send queue
fill whose victim must first be evicted     the eviction takes this pass, the fill
                                            installs in a later one
fill whose victim has an ``Upgrade`` on     the fill waits and the next victim is
the ring                                    tried
owner reply whose line the L1 may hold      parks in its reply slot until the L1
modified, or whose line has a recall out    answers
owner reply behind a parked reply of its    parks, and sends its own recall once
line                                        the older replies have left
==========================================  =====================================

Parked core requests and waiting fills are woken by any event that may
clear their condition (a snoop command or release passing, a response
taken, a send, a fill, a lock), so the conditions are not tracked one by
one.

A core may have several requests to one line outstanding, and the L2
keeps two orders between them. First, a request never checks the L1 while
a fill or grant of its line is still on its way to the core. Take a load
whose fill waits behind the fill barrier and an AMO that the core sends to
the same line meanwhile. If the AMO recalled the line before the core had
the fill, the core would answer that it holds nothing, the AMO would write
the line, and the fill would then leave a stale copy in the L1. The AMO
therefore parks until the core has taken the fill, and only then finds the
L1 bit and recalls the copy. Second, a snoop command goes ahead of every
core request parked on its line. A parked request holds no state of its
own and comes back through the tag lookup when it wakes, and its line is
locked while its recall or an owner reply's recall is out. A read woken by
its recall answer after another node's write has taken the line therefore
misses, where acting on the Read-Write state it saw before parking would
have filled the L1 beside the other node's copy.

The request engine never merges a ``CleanLine`` or ``FlushLine`` with
another request, and takes such a miss only once the line's MSHR is done.
A fill therefore never waits for such a miss, and the fill of a
``CleanLine`` or ``FlushLine`` (a grant with state I) waits for no miss.

A miss also never merges into a Read-Only MSHR with the stale mark. Take
core 5's read of a line, acked S, and an ``Upgrade`` from node 1 that
passes node 5 unnacked before the data arrives. Core 1 may store as soon
as it has its grant, and a second read of core 5 accepted after that
store must see it, so it cannot share a fill that may hold the old data.
The second miss waits until the MSHR frees and then goes out as a new
request. The fill of a marked MSHR therefore does not wait for a miss of
its line either.

Such a request must not leave for a line that another miss of the same
core is about to bring back. A node never answers its own probe, so the
request would wait for itself, and a ``FlushLine`` of a line the node then
held S would leave the node's copy behind. A ``CleanLine`` or
``FlushLine`` that finds another miss of its line out parks until that
miss is filled. The other order is kept by the miss pick: the table offers
the misses of one line in the order they missed, so a read that misses
after a waiting ``FlushLine`` leaves only after it. Each entry keeps the set
of older waiting misses of its line, registered when stage C decides its
miss, and the pick reads only that set and the entries' phases.

A victim whose ``Upgrade`` still waits in the table for an MSHR is taken
like any other. Its recall marks the ``Upgrade`` lost, so it leaves as a
``ReadUnique``. The recall may take some cycles to reach the core, and the
``Upgrade`` can get its MSHR meanwhile, so the decision itself is passed to
the table and to the request engine a cycle later, before that ``Upgrade``
can be inserted. We do not let such an ``Upgrade`` hold the fill back,
because the fill keeps its own MSHR: with two MSHRs and two ways, a fill
into a set whose two lines both wait to be upgraded held the other MSHR's
fill behind it, and the node stopped until another node's probe took one
of the two lines. Runs of ``random_mixed_formal`` with seeds other than
its listed one stalled a node this way for 478 cycles and for good.

The request engine compares the recalled line with the line of every
queued MSHR into a register, because the compare feeding the probe pick
in the same cycle missed the clock. In the cycle of the recall it holds
back every queued ``Upgrade``, whatever its line, and in the next cycle
the one whose line matched. That one turns into a ``ReadUnique`` at the
end of the second cycle. An unrelated ``Upgrade`` loses at most one slot
this way.

The L2 turns an offered ``Upgrade`` whose copy is lost into a
``ReadUnique`` late in the cycle. The request engine allocates an MSHR
without reading the miss's message, because that turn never makes or
unmakes a ``CleanLine`` or ``FlushLine``, so the late message reaches
only the ready signal and the registers of the taken miss.

An ``Upgrade`` that is already in an MSHR does keep its way, and that
way can still become the only victim a fill may take. The core may give
its copy back with a clean eviction while its ``Upgrade`` is out, which
clears the L1 bit of the way, and victims are chosen among the ways the
L1 does not hold first. Take a set of two ways holding X and Z, both in
the L1. The core sends an ``Upgrade`` of X, then evicts X, and a read of
Y in the same set follows. If the home nacks the ``Upgrade`` once, Y's
data comes back first. Y's fill then takes X's way as its victim every
time and sleeps, and X's fill (a ``ReadUnique`` after the nack) is ready
behind it. With one fill offered at a time the node stopped here, with
both MSHRs nacking probes to X and Y.
The L2 therefore reports the offered fill asleep, and the request engine
then offers another ready fill in its place. X's fill installs in its
own way, the ``Upgrade``'s entry is answered, and Y's fill finds the way
free of protection when its turn comes again. A sleeping fill is offered
again in round-robin order, so a fill that waits for a recall answer is
still tried every few cycles. ``node_fill_behind_sleep`` of the node
testbench drives this case.

Recalls
~~~~~~~

Each tag entry holds, besides the tag and the state, an L1-presence bit
``l1`` and a bit ``l1_dirty`` that says the L1 may hold the line modified.
A sharer invalidation (or a give-up whose L1 copy is clean) sets the state
to I and keeps ``l1`` set. Such a way owes the L1 a recall, stays
allocated and is never chosen as a victim. The recall is sent from one of
four recall entries (``lnc_l2_recall``). When no entry is free, only the
mark in the tags and one bit per set remain, and a scan pass later reads
the set and moves the mark into an entry. The backlog of recalls is
therefore bounded by the lines of the L1 and never by a queue, and the
recall channel may stay shut for any length of time. A new mark's set bit
is set a cycle after stage C, from a register, because the mark is decided
late and would otherwise hold up every set bit. The scan's set is picked
from the per-set bits a cycle ahead and registered, and no scan is offered
in the cycle after one finishes, because the pick may still name the set
it just cleared. A scan that clears a set while its new bit still waits in
the register leaves the bit set, which costs one more scan of that set and
nothing else.

An owner reply that needs the L1's data takes one of four reply slots in
command order and waits there for the answer. Four is the snoop unit's
reply buffer (two entries, and one more per half for escalated probes), so
a command always finds a slot. A sharer invalidation of a
line whose reply waits (a ReadShared reply, then another node's write) is
kept in the slot and applied when the reply leaves, and a copy that the L1
still holds then owes a recall counted in the reply's epoch. Replies leave in command
order. ``reply room`` is high while a slot is free for a command that the
snoop unit may still send. At most one recall of a line is out at a time,
so an answer always names its recall. A recall is never sent while a
response for its line is in the pipeline or the response queue. Every
waiting recall checks its own line against these responses and against the
recalls out, so a recall that must wait holds back no other.

A release finishes in its own pass: a recall answer writes the line, frees
its entry, applies the waiting reply's state change and hands the reply its
data. An L1 eviction that crosses a recall not yet sent cancels it, and one
that crosses a recall already sent leaves the answer to settle it. In the
second case the eviction cancels nothing, not even the recalls queued
behind the one that is out. Its data goes to the array, the answer finds
the line there, and the queued recalls are sent afterwards and come back
as ``ReleaseAck``. For example, a fetch and then a give-up of an M line
both park their replies. The L1 writes the line back as it takes the
fetch's recall, both replies carry the written-back data, and the give-up's
recall follows the fetch's answer. The give-up parks the same way when it
reaches the L2 only after the write-back. The write-back has cleared
``l1_dirty`` by then, but a reply that left at once would invalidate the
line before the fetch's answer arrives. An owner reply therefore also
parks whenever a recall of its line is out.

An eviction that crosses a sent recall keeps the L1 bit while a recall
entry of any kind is out for the line, and the entry notes the crossing,
so that its answer clears the bit. A snoop invalidation without data that
comes in between then marks the way and rides on the entry's answer, and
the ``ReleaseAck`` still finds its way. A reply slot's ``RecallShare`` or ``RecallFetch`` drops the bit at the
eviction instead, because an invalidation of a line whose reply waits is
kept in the slot.

A mark on a line that already has a recall entry joins that entry rather
than taking one of its own, and is counted in the fill barrier with it. An
entry not yet sent becomes a ``RecallInvalidate``. An entry already sent
as a ``RecallShare`` leaves the L1 its copy, so after its answer it is
sent again as a ``RecallInvalidate``, and the mark stays counted until
that second answer. A crossed entry is not sent again, because its answer
clears the bit. For example, a core sends a ``ReadUnique`` and then a
``ReadShared`` of one line, takes the fill of the first and stores. The
``ReadShared`` recalls the line with ``RecallShare``, and a ``WriteFull``
is acked as owner after the core has taken that recall. The core answers
with its stores and keeps S, the entry then recalls that copy, and the
``ReadShared`` misses and gets the written data once the L1 has given the
copy up.

Two replies of one line can ride on one recall entry, for example an I/O
stop's ``ReadOnce`` and another node's ``ReadUnique`` of a line whose L1
copy already waits in an entry. An answer hands data to one reply only,
so the entry's answer settles the older reply in command order. The other
leaves the entry, stays parked and sends a recall of its own, which the L1
answers with ``ReleaseAck``, and its data then comes from the array.

Replies of one line act in command order, so an owner reply also parks
while an older reply of its line is parked, whatever the L1 holds. Each
parked reply notes the older parked replies of its line when it takes its
slot. It sends its own recall, and an answer settles it, only once those
have left, because the reply slots send their recalls lowest slot first and
a younger reply may sit in a lower slot. Take two fetches and then a
give-up of an M line that the L1 has written back across the first fetch's
recall. The first fetch's answer settles it, and the second must send a
recall of its own, which may wait behind another line's recall on the
channel. If the give-up went ahead meanwhile, it would invalidate the line,
and the second fetch's answer would then find no way to read.

Fill barrier
~~~~~~~~~~~~

A fill or grant may not reach the core before the recalls that probes owed
before it arrived are answered. Marks made by probes are counted in one of
two epochs. A fill passes when no mark is counted and no invalidating probe
has been seen for six cycles, so that any probe ahead of it has reached the
tags. Otherwise the fill closes the current epoch six cycles after it first
tries, and passes once every mark of the closed epoch is answered. Hits go
on meanwhile, and marks made after the fill do not hold it.

Stage C decides a count's step late in its cycle, so the step is
registered and reaches the count a cycle later. Each test of a count for
zero allows for the step still in its register, from two flags kept beside
each count, so a fill passes in the same cycle as it would with the count
stepped at once.

A fill installs its line and sends the waiting requests back to the
pipeline, where they hit. Those requests stay bound to the fill's MSHR, so
``fill done`` pulses only once the core has taken each of their responses,
and the installed line is not chosen as a victim until then. An E or M fill
and an ``Upgrade`` grant keep the line meanwhile, because the MSHR nacks
every probe of it until ``fill done`` (Ring protocol, rule 5). An S fill has
no such cover. An invalidating probe from another stop may pass in the
install cycle itself, too late for the stale mark, or at any later time
before a waiting read passes the pipeline again. The read is ordered ahead
of that probe (rule 7), so it must still be answered once from the fill.
An S fill therefore stays in the request engine after its install until
every waiting request has passed the pipeline. A read that still finds the
line is answered as a hit and the L1 keeps the line, to be recalled by a
later probe. A read that no longer finds it is answered from the fill's
data with state I, and never waits for an MSHR again. A fill that is
not kept (state I, which includes the grant of a ``CleanLine`` or
``FlushLine``, a stale Read-Only fill, an error, or a grant for a line that
is not held) stays in the request engine while its waiting requests
pass the pipeline and are answered from the fill's data, and no miss of its
line leaves the table meanwhile. An error fill that finds its line in the
tags (an S copy under a ``ReadUnique``) first invalidates it in its
hand-over cycle with a ``DirEvict``, and an L1 copy then owes a recall.
The request engine sends an owner's error notice only after ``fill
done``, so the home cannot grant the line elsewhere while the node still
holds that copy.

Power hooks
~~~~~~~~~~~

``drain`` closes the core request channel. ``flush`` starts a walk that
visits every way once, recalls the L1 where it holds the line, and evicts
the line with a write-back (M), a notice (E) or nothing (S), one way per
aligned pass while the write-back buffer and the send queue have room.
Probes are handled throughout. ``cold_init`` clears the tags and, through
its ``clear_i``, the snoop unit's dual tags and filter.

==================  ==========================================================
``power_o`` field   high when
==================  ==========================================================
``drained``         ``drain`` is high, no core request is in the L2, every MSHR
                    is idle, the send queue and its staging registers are
                    empty and the snoop unit has no reply that it has decided
                    and not yet offered
``flushed``         ``flush`` is high, the walk has passed every way, and the
                    send queue, its staging registers and the snoop unit's
                    replies are empty as for ``drained``
``windows_closed``  the snoop unit has no transfer window open
``cold_done``       ``cold_init`` is high and both tag walks have finished
==================  ==========================================================

Atomics
~~~~~~~

``lnc_l2`` holds the atomics unit and runs AMO, LR and SC through the
pipeline like any core request. At stage C an atomic needs its line E or
M with no L1 copy. A missing line goes to the request engine as
``ReadUnique`` and an S line as ``Upgrade``, and the request comes back
to the pipeline after the fill and hits. Where the L1 holds the line, a
recall is started and the request parks. An AMO or an SC on an E line
changes it to M in its hand-over cycle, as a store would, and an LR
leaves it E. An atomic to an owned line therefore uses no ring traffic.

The atomic reads the line at stage C and hands it to the unit at stage
R. Two cycles later (``AmoLatency``) the unit returns the new line, the
old word and the SC outcome. The response is pushed then, and the new
line is written through the stage C data port in a cycle that the
operation in stage C does not use. While a result may need the port,
only snoop commands are admitted, so the write waits at most behind snoop
reads. The result stays in a line register until it is written. A snoop
read of the line that passed stage C before the write takes its data
from that register at stage R. Hits to other lines go on throughout,
with a gap of three admissions for each atomic.

Atomics in flight are always on one line. An atomic to that line may
follow while the earlier one is still in stage D or R, because the unit
forwards its own results. Any other core request to the line, an atomic
to another line and an atomic that comes later go back to the table and
retry. Fills do not evict the line and the flush walk skips it
meanwhile, so no other data is written to the line while an operation on
it is in the unit.

The unit checks the reservation. An SC to a line that the node does not
own is handed to the unit without data and fails there, because no
reservation lives on such a line, so it needs no ring request and still
clears the reservation. The reservation is cleared by every eviction,
every snoop command that invalidates or shares the line (a parked owner
reply included), and by a ``CleanLine`` that writes the line back. A
``Fetch`` (``ReadOnce``) leaves it.

An atomic whose address is misaligned, outside memory or in a home's
state region is answered with ``Error`` at stage C. Its line is neither
fetched nor written, and the reservation stays as it was.

============================  =================================================
response                      ``data[63:0]``
============================  =================================================
AMO                           old value, sign-extended for ``.W``
LR                            loaded value, sign-extended for ``.W``
SC                            0 when it stored, 1 when it failed (``sc_fail``)
============================  =================================================

``amo_done``, ``sc_success`` and ``sc_failure`` pulse when the result
leaves the unit.
