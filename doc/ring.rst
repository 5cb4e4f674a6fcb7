Ring
====

The ring is a circular pipeline of ``3 x Cfg.num_frames`` slot registers
(24 in the product, 12 in the proof size). Every stop owns two of them and
the ring master owns the rest, the padding stages, so a slot moves one
stage per cycle and comes back to the same place after exactly one loop.
Slots are grouped in frames of three: an even probe slot, an odd probe slot
and a block slot. Each slot carries a header (``slot_hdr_t``) and a 512-bit
data field, and the data field means something only in a valid block slot.

The stops sit after the master in the order that ``stop_at_position``
gives: the I/O stop, home 0, the first half of the nodes, home 1 and the
second half. The padding is ``3 x frames - 2 x stops``, which is 2 stages
in both the product and the proof size. The master refuses to elaborate
with less than one padding stage or with a frame count outside 2 to 8.

Ring stop
---------

A stop (``lnc_ring_stop``) is a two-stage pass-through. Its first register
holds the slot that the agent's command applies to, and its second register
drives the link to the next stop. The command shapes the slot as it moves
from the first register into the second. Nothing else adds a register, so
the stop is two cycles deep in every mode, bypass included.

The second stage holds the header in two parts. Its header register takes
the slot with the message fields of the first register, and a register
beside it takes ``insert_hdr`` in every slot that could take an insert (an
actionable slot that is empty or a block). One more flop records whether
the insert went in, and the link picks the message fields from one of the
two registers by it. The outgoing slot is the same as if the insert had
been selected before the register.

A stop offers its agent two views of the ring, and the agent uses one:

- A late agent (the homes and the I/O bridge) looks at the first register
  (``view_o``) and returns its command in the same cycle, so its whole
  decision runs between the two registers.
- An early agent (the nodes) looks at the incoming link (``link_view_o``),
  one cycle before the slot reaches the first register, and returns the
  command for that slot from a register of its own in the next cycle. None
  of the agent's decision is then on the stop's path, which matters for the
  nodes because their response write and inserts depend on the snoop
  pipeline and the request engine.

Both views are ``stop_view_t``, and each comes with the slot's data
(``view_data_o``, ``link_view_data_o``):

==============  =============================================================
field           meaning
==============  =============================================================
``valid``       the agent may act on this slot: the stop is out of bypass,
                the header carries ``ring_ready`` and its parity checked good
``parity_ok``   header parity of the slot, checked on the incoming link
``hdr``         the header in the first stage, or on the link
==============  =============================================================

Note that ``valid`` is not the message's valid bit (``hdr.valid``). A slot
is empty when ``hdr.valid`` is clear. The parity check is done on the
incoming link and registered beside the header, so a slot with a flipped
header bit is never shown as actionable. The link view takes the check
straight from the link and ``bypass_i`` in place of its registered copy,
so its ``valid`` equals the first-stage ``valid`` of the next cycle. Since
the first-stage view shows the slot that the command applies to in every
case, it is also what the cluster's checks watch.

The agent answers with ``cmd_i`` (``stop_cmd_t``), ``insert_data_i`` and
``take_i``. Each is for the slot in the first stage, which an early agent
saw on the link one cycle before:

====================  ==========================================================
command               effect on the slot as it enters the second stage
====================  ==========================================================
``remove``            clears ``hdr.valid``; the message fields are left as they
                      were
``insert``            writes the message fields of ``insert_hdr``, sets
                      ``hdr.valid`` and, for a block slot, loads
                      ``insert_data_i``
``resp_write``        writes ``resp`` into ``hdr.resp`` of this probe slot
``starving``          sets the stop's own bit of ``hdr.starving``
``block_starving``    sets the stop's own bit of ``hdr.block_starving``,
                      unless the stop is resting (see `Block grant`_)
``take_i``            sets the stop's delivery bit of a passing block:
                      ``home_taken`` for a home, ``requester_taken`` otherwise
====================  ==========================================================

An insert keeps the slot's own fields: kind, frame, ``ring_ready``,
``resp``, ``reserved``, ``reserved_for``, ``starving`` and
``block_starving``. The agent's
values for them in ``insert_hdr`` are ignored, and so is its
``insert_hdr.parity``. The message fields are ``msg``, ``line``, ``source``,
``tag``, ``escalated``, ``dest``, ``update_home``, ``dirty``,
``keep_shared``, ``exclusive``, ``requester_taken``, ``home_taken``,
``error`` and ``byte_mask``.

Slot rules
~~~~~~~~~~

These rules hold for every stop:

- A stop acts only on a slot whose view is valid. The two starvation bits
  are the exception: they are set in every slot that passes while the stop
  is out of bypass.
- A stop inserts only into an empty slot of the kind its message rides. A
  probe or notice rides the probe slot of its line parity (``line[0]``), and
  ``DataReply``, ``WriteBack`` and ``DmaWrite`` ride block slots.
- A stop never inserts into a slot that is reserved for another stop
  (``reserved`` set and ``reserved_for`` different from its id).
- A stop that removes a probe or a notice lets the slot leave empty on the
  same pass. A block slot is different: any stop may remove a block and
  insert its own in the same cycle.
- A response write goes only into a probe slot, and a take only into a
  valid block slot that is not being removed.

The stop enforces these rules itself. A command that breaks one is refused
(an insert does not happen, a take or response write is dropped), and the
contract assertions named ``cmd_*`` at the end of the module flag it in
simulation. An agent therefore must compute the same conditions to know
whether its insert went in. The testbench turns the ``cmd_*`` assertions off
only for the test that drives illegal commands on purpose.

Slot port timing
~~~~~~~~~~~~~~~~

The response to a probe rides in the trailing slot of the same parity, one
frame (three cycles) behind the probe. The agent issues ``resp_write`` when
that trailing slot is in its first stage, and the stop writes the field of
whatever slot passes. For example, a late responder sees a probe at cycle
``t`` and answers it at ``t+3``:

=====  ==========================  ===============================  ==========================
cycle  first stage (view)          command                          second stage, next cycle
=====  ==========================  ===============================  ==========================
t      even probe slot, probe P    none (decision starts)           P unchanged
t+1    odd probe slot              anything for that slot           
t+2    block slot                  anything for that slot           
t+3    even slot behind P          ``resp_write``, ``resp = ack``   slot with ``resp = ack``
=====  ==========================  ===============================  ==========================

An early responder sees the probe on the link at ``t-1`` and the trailing
slot at ``t+2``, decides its answer in that cycle and registers it, and the
stop writes it at ``t+3``, into the same slot in the same cycle as for a
late responder. The response therefore leaves the agent one cycle after
it has read the trailing field, and still reaches the slot before the slot
leaves the stop.

Along the ring, a slot that leaves stop ``p`` at cycle ``t+1`` is in the
first stage of the next stop at ``t+2``. A message inserted at stop ``p`` in
cycle ``t`` is therefore seen by the stop at position ``q`` at
``t + (2 x (q - p) mod 3F)`` and comes back to stop ``p`` at ``t + 3F``,
where its sender removes it. The sender reads and clears the response field
in the trailing slot at ``t + 3F + 3`` with ``resp_write`` and
``resp = RespNone``.

Data registers
~~~~~~~~~~~~~~

Each data register loads only when a valid block enters it or a block is
inserted. The first stage loads when the link carries a valid block slot.
The second stage loads when the slot leaves valid and is a block slot, from
``insert_data_i`` on an insert and from the first stage otherwise. A removed
block, an empty slot and every probe slot leave the data registers as they
were, which keeps the 1,024 data flops of a stop from switching in most
cycles.

Bypass
~~~~~~

``bypass_i`` is registered inside the stop, so bypass takes effect on the
slot in the first stage one cycle after ``bypass_i`` rises, and ends one
cycle after it falls. While the stop is in bypass, its view is not valid,
every command and ``take_i`` are ignored, and slots pass through the same
two registers unchanged, with the same data-enable rule. The one exception
is a ``DataReply`` addressed to the stop, with ``ring_ready`` and good
parity. Such a reply can reach a node in bypass when its S grant ended
with the fill timeout before the node was powered down (an E or M grant
keeps its MSHR, and so the node, until the reply comes), and without an
agent it would go round for as long as the node stays off, taking a block
slot every loop. The stop therefore does the requester's part itself. It
removes the reply, or sets ``requester_taken`` when ``update_home`` is set
and ``home_taken`` is clear, so that the home takes its copy and removes
it. Each such reply sets ``unmatched_block`` in the stop's events. The
agent may be held in reset or have its clock stopped during bypass. The
stop leaves reset in bypass and joins the ring one cycle after reset when
``bypass_i`` is low.

Timing
~~~~~~

For a late agent the agent's decision is the long path of the ring. The
stop's own logic on that path is the qualification of ``insert`` and
``remove``, the select and enable of the 512 second-stage data flops, the
outgoing parity and the rest counter. The message fields of the header are
selected after the second stage (see `Ring stop`_), because in synthesis of
the whole cluster the select of about 120 fields behind the I/O bridge's
decision took about 0.5 ns of buffering and the stop missed 450 MHz on it.
The link carries one multiplexer more in exchange. The outgoing parity is
built from pieces that are ready early: the parity of the old message
fields comes from the first register, and the parity of ``insert_hdr`` is a
tree of its own that runs beside the agent's decision when the agent drives
``insert_hdr`` from a register. Agents should not compute ``insert_hdr``
from the slot they are looking at. The I/O bridge picks it by the kind of
the slot in view, so the parity tree runs after that pick, and this is the
stop's longest path behind the bridge.

An early agent's command comes from its own register, so the stop's logic
is all that lies between two registers. The link view adds the parity
tree of the incoming link to the start of the agent's paths, in place of
the stop's logic at their end. In synthesis of the stop alone for ASAP7 at
the slow corner, with 600 ps of delay both before the link and after the
view, the link view's ``valid`` has 402 ps of slack, so the tree takes
about 0.5 ns.

Ring master
-----------

The master (``lnc_ring_master``) owns the padding stages. Every slot is
rewritten as it enters the first of them, and the other padding stages are
plain registers with the same data-enable rule. The master keeps a slot
counter (kind and frame) that tells it which slot is entering.

Stamping and ring_ready
~~~~~~~~~~~~~~~~~~~~~~~

Reset clears every header in the ring. On the first rising edge after reset
the master writes slot 0 (frame 0, even probe) into its first stage, and so
on, one slot per cycle. Counting rising edges after reset:

================  ===========================================================
edges             what the master writes
================  ===========================================================
1 to 3F           empty slots with kind, frame and parity, ``ring_ready``
                  clear (the stamping loop)
3F+1 to 6F        the same slots with ``ring_ready`` set
6F on             normal operation; ``ring_ready_o`` is high from edge 6F
================  ===========================================================

A stop at position ``p`` first sees a valid view after edge
``3F + 1 + padding + 2p``, and that slot is always slot 0. The
``ring_ready_o`` output rises only once every slot carries ``ring_ready``,
so a unit that waits for it finds every slot actionable. Kind and frame
are never changed after the stamping loop, except when a failing slot is
restamped with the values it had.

In normal operation the master clears the starvation mask, sets
``ring_ready``, restamps ``reserved`` and ``reserved_for`` and leaves the
message and response fields alone. It regenerates parity from the bits it
changed.

Parity
~~~~~~

Header parity is even parity over every header bit but ``parity``
(``hdr_parity``). Every stop checks it on its incoming link. A stop
regenerates parity on every header it changes, by flipping the parity bit
for each changed group of bits, so a header that arrived with bad parity
still fails when it reaches the master.

From the second loop on, the master frees a slot whose header fails parity:
the header is replaced by an empty one with the kind and frame from its
counter, ``ring_ready`` set, the reservation stamp and good parity. Its data
register does not load. The error is reported through
``events_o.parity_error`` with the frame in ``events_o.parity_frame``. The
message in the slot is lost, and its mask bits are not collected.

When the freed slot is a probe slot, the master also clears the response
field of the slot three positions later, the trailing slot of the same
parity. Its responders may already have answered the lost probe there, and
with the probe gone nobody else would clear the field before the next probe
in that slot used it. A sender can tell that its probe was lost because it
does not see it come back at exactly one loop after insertion.

Probe grant
~~~~~~~~~~~

A stop asks for the probe grant by setting its bit in ``hdr.starving`` of
every slot it passes (``cmd_i.starving``). The master ORs the masks of the
slots that pass with good parity over a window and clears the mask in every
slot. A window is one loop of slots that ends just before the last slot of a
loop (frame ``F-1``, block slot). When that last slot enters, the master
decides from the completed window:

- If the granted stop's bit is in the window, the grant stays.
- Otherwise the grant goes to the next requester in the window in stop-id
  order after the last grantee (stop 0 first after reset), or ends when the
  window has no request. Bits of stop ids that the configuration lacks are
  ignored.

The new grant holds from the next slot, frame 0, for a whole loop. While a
grant lives, the master sets ``reserved`` and ``reserved_for`` on the even
and odd probe slots of frame 0 in every loop. A reservation applies only
to inserts, so a reserved slot that already holds a message keeps it, and
a stamp can outlive the grant by up to one loop until the slot passes the
master again. Because the frame never changes, a reserved slot that was
stamped while busy comes round empty once its message has been removed,
and no other stop can take it from the holder meanwhile.

A grant ends at most three loops after its stop stops asking: up to one loop
for its last marked slot to reach the master, the rest of that window, and
one whole window without its bit.

A stop lets its bit fall for two loops at the end of each turn of the grant,
once the escalations it started in the turn have been acked (Ring protocol,
section Escalation). The master keeps no count of its own, so this rest is
what hands the grant on when a stop always has another held request. A stop
that asks then gets the grant again after at most one turn of every other
stop that asks.

Block grant
~~~~~~~~~~~

Block slots have a grant of their own, so that a block never waits behind
the probe grant. A stop whose block has waited one loop for a block slot
sets its bit in ``hdr.block_starving`` (``cmd_i.block_starving``), and the
master collects and clears this mask over the same windows as the other.
The decision is made at the same point and by the same rule: the holder
keeps the grant while its bit is in the window, otherwise the grant passes
round robin by stop id, with a pointer of its own. While a block grant
lives, the block slot of frame 0 is reserved for the holder in every loop,
and the probe grant never touches block slots. The two grants are
independent and can be held by different stops at once. The master reports
a change of the block grant with ``events_o.block_grant_change``.

When the block slot of frame 0 comes back to the master holding a block
that the holder itself sent, the master leaves it unreserved for that pass.
The holder has just used its reservation and is resting (see below), so it
does not need the slot again in this loop. Without this rule the slot kept
its reservation for the whole pass, so a home that took the holder's
write-back could not refill it, and the homes upstream of the holder saw it
go by empty after the block had been removed. In the throughput test the
holders are mostly nodes 0 and 4, which sit right behind the homes and find
few empty block slots, and those passes cost each home about one block slot
in sixty.

A home whose block buffers are all full leaves a block for it on the ring,
and the block comes round every loop until a buffer frees, which under a
stream of state-cache misses can take many loops. When such a block sits
in the reserved slot, the holder cannot use its reservation, and it keeps
the grant meanwhile because its own block still waits, so every other
stop that asks waits as well. The master therefore passes the reservation
on. A block slot that comes back to it still reserved for the holder and
holding a block of another stop has been once round without being taken,
because nobody else could fill it after the stamp. The master keeps that
slot's reservation, so that it reaches the holder empty once the home has
taken the block, and also reserves the next block slot for the holder,
three cycles later in the same loop. Each slot that comes back in that
state passes a reservation on in the same way. In
``dir_d5_escalated_probe_state_cache_slow_fill_limit20`` with seed 60,
before this rule, home 0's buffers were full in 95% of the cycles, a dirty
reply that node 6 had sent for home 0 sat in node 7's reserved slot for 60
loops, node 7 held the grant for 1,488 cycles without inserting, and an
owner reply queued behind its waiting block reached its requester after the
fill timeout.

A stop that inserts a block into a block slot reserved for it, or inserts a
block while it is asking, rests for two loops (``2 x 3F`` cycles): during
that time the stop sets no ``block_starving`` bit, whatever its agent asks.
We need the rest because a home or a bridge often has its next block
waiting behind the one it just sent. Without it that stop would keep its
bit in every window and hold the grant for ever. Two loops of silence
always contain one whole window, so the master passes the grant on at the
decision after it.

The bound below holds only for agents that keep asking. A stop must ask
from the loop after its block started to wait until the block is inserted,
must never ask without a block waiting, and must put its own stop id in the
``source`` field of every block it inserts. The nodes, the homes and the
I/O bridge do all three. A stop that stopped asking early could insert
without resting and keep the grant, and a block that named another stop as
its source would look to the master like the holder's own block.

A waiting block therefore leaves within a bound that follows from the ring
alone. With ``L = 3F`` cycles per loop and ``R`` other stops that may ask:

================================================  ==============
step                                              loops, at most
================================================  ==============
the block waits before its stop may ask (one      2
loop, or the end of a rest)
its bit reaches the master and the window closes  2
each holder ahead of it in the rotation: its      5 x R
reserved slot reaches it within two loops, then
three loops until a window without its bit
closes
the reserved slot reaches the stop, empty by the  2
second loop
================================================  ==============

A pass that the master leaves unreserved after the holder's own block
changes none of these steps, because the holder then rests, and a block
that waits at a resting stop is counted from the end of its rest.

The bound is ``(6 + 5R) x L`` cycles. For the product (eleven stops,
``R = 10``, ``L = 24``) it is 56 loops, or 1,344 cycles. For ``FormalCfg``
(``R = 4``, ``L = 12``) it is 312 cycles. The reserved slot can reach its
stop occupied only by a block that was inserted before the stamp, which
has left by the second loop, or by a block that a home leaves on the ring
because its buffers are full. The bound does not count the second kind.
Each such block delays the holder by the loop in which it first comes
back, because the master then reserves the slot behind it as well, so the
wait grows by one loop for every block that a full home leaves in the
slots the reservation meets. The block-bound proof keeps to agents that
remove every block on its first pass, and proves that no reservation is
passed on there. Nodes go into bypass in that proof once they have no
block waiting, and a block sent to a node is a reply that its stop removes
in bypass, so a node that is off holds no block slot. The
fill timeout (``FILL_TIMEOUT``, reset value ``Cfg.fill_timeout_reset``, 4,096
cycles in the product and 512 in ``FormalCfg``) is set well above the bound.

Occupancy events
~~~~~~~~~~~~~~~~

``events_o`` is registered and describes the slot that entered the master
one cycle earlier. Nothing is reported during the stamping loop.

========================  ==========================================================
field                     set when
========================  ==========================================================
``probe_slot``            a probe slot entered
``probe_busy``            it held a probe (any message but ``EvictNotice``)
``notice_busy``           it held an ``EvictNotice``
``block_slot``            a block slot entered
``block_busy``            it held a block
``parity_error``          the header failed parity and the slot was freed
``parity_frame``          the frame of that slot, zero without ``parity_error``
``grant_change``          the probe grant started, moved to another stop or ended
``block_grant_change``    the block grant started, moved to another stop or ended
========================  ==========================================================

A failing slot counts as a slot but not as busy.

Each stop also reports the slot that leaves it, after its agent's command,
on ``events_o`` (``stop_events_t``). The output is decoded from the
stop's outgoing header register, so it describes the slot on ``slot_o`` in
the same cycle, and the agent's command reaches it only through that
register. Counting these over
all stops gives the probe-slot utilization of the whole ring, and the
events of a home's stop give the occupancy of the link leaving that home.

===================  ==========================================================
field                set when the leaving slot
===================  ==========================================================
``probe_slot``       is a probe slot with ``ring_ready``
``probe_busy``       is a probe slot and holds a probe (any message but
                     ``EvictNotice``)
``notice_busy``      is a probe slot and holds an ``EvictNotice``
``block_slot``       is a block slot with ``ring_ready``
``block_busy``       is a block slot and holds a block
``unmatched_block``  held a ``DataReply`` for this stop in bypass, which the
                     stop removed or marked
===================  ==========================================================

A slot whose header failed parity counts as a slot but not as busy, as at
the master.

Ports
-----

``lnc_ring_stop`` parameters are ``Cfg`` and ``StopId``. A stop whose id is
``HomeStopBase`` or above and below ``IoStopId`` is built as a home, and an
id that the configuration does not have stops elaboration.

=====================  =========  ==========================  ===============================
port                   direction  type                        description
=====================  =========  ==========================  ===============================
``clk_i``              in         ``logic``                   cluster clock
``rst_ni``             in         ``logic``                   cluster reset, active low
``slot_i``             in         ``slot_t``                  link from the previous stage
``slot_o``             out        ``slot_t``                  second stage, link to the next
``bypass_i``           in         ``logic``                   ignore the agent, pass slots
                                                              unchanged but replies to
                                                              this stop
``view_o``             out        ``stop_view_t``             first stage for a late agent
``view_data_o``        out        ``line_data_t``             first-stage data register
``link_view_o``        out        ``stop_view_t``             incoming link for an early
                                                              agent
``link_view_data_o``   out        ``line_data_t``             data on the incoming link
``cmd_i``              in         ``stop_cmd_t``              agent command for the first
                                                              stage
``insert_data_i``      in         ``line_data_t``             data of an inserted block
``take_i``             in         ``logic``                   set this stop's delivery bit
``events_o``           out        ``stop_events_t``           occupancy of the leaving slot
=====================  =========  ==========================  ===============================

``lnc_ring_master`` takes ``Cfg``.

===================  =========  ==========================  ===============================
port                 direction  type                        description
===================  =========  ==========================  ===============================
``clk_i``            in         ``logic``                   cluster clock
``rst_ni``           in         ``logic``                   cluster reset, active low
``slot_i``           in         ``slot_t``                  link from the last stop
``slot_o``           out        ``slot_t``                  last padding stage, link to the
                                                            first stop
``ring_ready_o``     out        ``logic``                   every slot carries ring_ready
``grant_valid_o``    out        ``logic``                   a probe grant lives
``grant_stop_o``     out        ``stop_id_t``               the probe grantee, or the last
                                                            one when no grant lives
``events_o``         out        ``ring_events_t``           occupancy and error events
===================  =========  ==========================  ===============================

Verification
------------

The testbench (``dv/ring``) builds the master and every stop of one
configuration in ring order, at the product size (``lnc_ring_tb_full``,
eleven stops) and the proof size (``lnc_ring_tb_formal``, five stops).
Each stop is driven by an agent model that follows the slot rules and the
response protocol above. A reference model of the whole loop, written from
this document, is stepped beside the design, and every header, every valid
block's data, every view, the master's outputs and the events are compared
in every cycle. The testbench also checks that a data register never changes
for a slot that is not a valid block, that stamps follow from the cycle
count alone, and that each stop's own ports obey the slot rules. A
scoreboard follows every message: it must reach each stop downstream at the
cycle the geometry gives, come back one loop after insertion, carry the
first answer written into its trailing slot, and be delivered with its data.
Header bits are flipped on the links between modules by the testbench, never
by a switch in the design.

==================  ==========================================================
test                what it covers
==================  ==========================================================
``stamp``           stamping loop, ``ring_ready`` in the headers and at
                    ``ring_ready_o``, first valid view at each stop, event
                    counts on an idle ring
``first_insert``    an insert in the first cycle each stop's view is valid,
                    with a reset before each stop's turn, and traffic from the
                    cycle ``ring_ready_o`` rises
``probe_loop``      probes of both parities from every stop, with no
                    responder and with every stop answering (the next stop
                    downstream must win), and notices to every home
``refill``          a node may not refill the probe slot it empties and the
                    next stop can use it, a home refills the block slot of a
                    write-back and a node the block slot of its reply in
                    the same pass
``delivery``        dirty replies with the requester before and after the
                    home, and a home that leaves the block on the ring for a
                    loop
``bypass``          a stop in bypass with its agent driving random commands,
                    traffic passing it, and its return
``bypass_reply``    replies to a stop in bypass, removed on their first pass
                    or marked for the home and counted, and a reply taken by
                    the stop's agent once it is back
``parity``          flipped bits in an empty slot, a probe, a block, a probe
                    whose trailing slot holds an answer, and a starvation bit
``grant``           four starving stops served in stop-id order, reserved
                    probe slots used only by the grantee, each grant ending
                    after its stop stops asking
``block_grant``     a write-back held up by a home's reply stream leaves
                    within the bound, probe and block grants held by two
                    stops at once, every stop's block sent through the
                    rotation within the bound and in stop-id order
``reset_mid``       resets during traffic and during the stamping loop, and a
                    probe in the first cycle after each reset
``illegal``         every kind of command that breaks a slot rule, refused by
                    the stop
``random``          random traffic of every message kind with answers, homes
                    that leave blocks on the ring, escalation to the grant,
                    parity flips and bypass of idle nodes, on fixed seeds
==================  ==========================================================

In every cycle the testbench also checks the reservation stamps of the
loop: the two probe slots of frame 0 while the probe grant lives and the
block slot of frame 0 while the block grant lives, each for its holder, and
nothing else. The block slot of frame 0 may go out unreserved only when it
came back holding a block of the holder.
Every test in ``dv/ring/tests.list`` runs at both sizes and passes in the
simulator and in the Verilator build. The agent models of this testbench
are late agents, so the link view is covered by the node testbench and
the cluster tests, and by the stop's own assertion that the link view's
valid bit and header are what the first stage shows one cycle later. Starvation through a real request
engine, the fill timeout and the reaction of real agents to a lost probe are
left to the units that own them.
