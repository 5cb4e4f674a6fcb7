Power manager
=============

The power manager (``lnc_power``) takes a node off the ring and brings it
back without stopping the rest of the cluster. It sits between the register
block and the nodes, and runs one sequencer (``lnc_power_node``) per node.
A sequencer drives the node's ``power_i`` (``node_power_ctrl_t``), reads its
``power_o`` (``node_power_status_t``), puts the node's stop in bypass, gates
the node's clock through ``lnc_clock_gate`` and holds the node in its
node-local reset. The node side of the interface (draining, the L2 walk,
the transfer windows and the cold init) belongs to ``lnc_node`` and is
described in the node document.

Clock and reset of a node
-------------------------

Every node runs on its own gated clock. ``lnc_cluster`` places one
``lnc_clock_gate`` per node, enabled by ``clock_enable``, and gives the node
the AND of the synchronized cluster reset and its node-local reset as
``rst_ni``. The node-local reset goes through ``lnc_reset_sync``: it asserts
in the cycle the sequencer asks for it and is released two edges after the
sequencer lets go. The synchronizer is also reset by the cluster reset, so
a node leaves a cluster reset two cycles after the rest of the block.

The sequencers run on the free-running clock and reset with the cluster.
After a cluster reset every node is on, with its clock enabled, its stop
out of bypass and every request clear, whatever sequence was running.

Power-down
----------

A power-down runs the steps below in order. Each step waits for the
status it names. A status sample is trusted only two cycles after the
request it answers, because the node registers its answer and the
sequencer registers it again, and cycles in which the node is still in
reset do not count.

=========  =======================================  ====================================================
step       controls                                 leaves when
=========  =======================================  ====================================================
on         none                                     ``DOWN`` is set or a node reset is requested
drain      ``drain``                                ``drained``
flush      ``drain``, ``flush``                     ``drained``, ``flushed`` and ``windows_closed`` in
                                                    one sample
isolate    ``drain``, ``bypass``                    three cycles, so the stop has left the ring
reset      ``drain``, ``bypass``, reset asserted    three cycles and the synchronized reset is low
off        as reset, ``clock_enable`` low           ``DOWN`` is clear
=========  =======================================  ====================================================

``drain`` closes the core request channel. The node finishes its MSHRs and
empties its send queue, and reports ``drained``. ``flush`` starts the L1
recall and the L2 walk, which writes back every M line and sends a notice
for every E line while the node keeps answering probes. Each write-back or
notice opens a transfer window, so ``windows_closed`` falls while the walk
runs and rises again one loop after the last message passed the node. An
owner's reply to a ``ReadUnique`` opens no window, so the node keeps
``drained`` and ``flushed`` low itself until such a reply has left its
staging register. Once the three are high together no message of the node
is owed on the ring, and the stop can be put in bypass.

Note that the three inputs are levels, and the sequencer takes the first
sample in which all three are high. The node must therefore never show
them high together while a message is still due. For example, a
write-back leaving the send queue must open its window in the same cycle,
or ``drained`` and ``windows_closed`` could both read high for one cycle
between the two.

The stop takes ``bypass`` into a register, so it stops acting one edge
after the sequencer raises it. Until then it keeps answering probes for
the node. A node that held the probe or block escalation grant has no
waiting request once it is drained, and a stop in bypass sets no
starvation bit, so the master ends the grant after one loop. A reply that
reaches the node after it has gone off, for an S grant that ended with
the fill timeout, is removed by its stop (Ring document, Bypass), so the rest
of the cluster keeps its block slots.

Wake
----

=========  ========================================  ======================================
step       controls                                  leaves when
=========  ========================================  ======================================
clock on   ``drain``, ``bypass``, reset asserted     three cycles with the clock running
release    ``drain``, ``bypass``                     the synchronized reset is high
cold       ``drain``, ``bypass``, ``cold_init``      ``cold_done``
rejoin     ``drain``                                 three cycles, so the stop is on the ring
on         none
=========  ========================================  ======================================

The wake releases the reset only with the clock running, then asks the
node to clear the valid bits of its L2 tags, its dual tags and its
presence filter. The stop stays in bypass until the node reports
``cold_done``, and the request channel opens only after the stop has
rejoined.

Software reset
--------------

A node-local reset requested by software (``POWER_REQUEST.NODE_RESET``)
runs the power-down steps up to reset, holds the reset for three cycles
with the clock running and goes straight to release. Dirty lines are
written back first, so a node reset loses no data. The clock is never
stopped and no ``OFF`` event is raised.

Requests that meet a sequence
-----------------------------

The sequencer reads its requests only in the on and off steps, so every
sequence runs to its end:

- A power-down withdrawn before the node is off ends with the node off,
  and the wake starts at once.
- A power-down requested while the node wakes starts once the node is on,
  after the ``ON`` event.
- A node reset requested while the node is not on, or in the same cycle as
  a power-down, is dropped.
- A cluster reset in any step returns the node to on, and the node leaves
  the cluster reset like every other unit.

Status and events
-----------------

The sequencer reports a state (on, draining, flushing, off, waking), the
progress of the sequence, and two one-cycle events: ``off_done`` when the
clock stops and ``on_done`` when the node is back on. The isolate and
reset steps read as off, and the clock-on, release, cold and rejoin steps
as waking. The register block shows these in ``POWER_STATE``,
``POWER_STATUS`` and ``POWER_EVENT``, and the interface specification
gives their layout.

Assertions
----------

Each sequencer checks, as concurrent assertions:

- the bypass rises only from the flush step, after a sample with
  ``drained``, ``flushed`` and ``windows_closed`` high
- the node-local reset is asked for only behind a stop that was already in
  bypass in the cycle before
- the clock is off only while the node is in reset
- the reset is released only with the clock enabled for two cycles
- ``cold_init`` is high only out of reset, with the clock on and behind
  the bypass
- the bypass falls only from the cold step, after ``cold_done``
- ``drain`` is high in every step but on, and ``flush`` only with
  ``drain`` and without bypass

``lnc_cluster`` adds that a node's core port is not ready while the node is
in reset, and that a node with its clock stopped is in reset behind a
bypassed stop.

Verification
------------

The testbench in ``dv/power`` drives ``lnc_power`` with eight node models,
each behind a real ``lnc_clock_gate`` and its node-local reset, and a model
of the stop's bypass register. A node model answers ``drain``, ``flush`` and
``cold_init`` after delays drawn for each sequence, lets ``drained`` dip and
``windows_closed`` fall during the walk, may show stale status before the
request, and holds all three high once they were high together under a
flush. The testbench checks every rule above from the models' side, the
order of the states, the progress bits and events against the state, and
that each step ends within 12 cycles of what it waits for.

==================  =================================================================
test                what it covers
==================  =================================================================
``orders``          60 power-downs and wakes of one node; all six orders of the last
                    rise of ``drained``, ``flushed`` and ``windows_closed`` and a step
                    ending over 100 cycles late must occur
``two_nodes``       two nodes powered down and woken at once, 30 times
``software_reset``  node resets, reset requests while draining and while off (dropped),
                    and a power-down and a reset requested together
``wake_race``       a power-down requested while the node wakes, and a request
                    withdrawn before the node is off
``cluster_reset``   a cluster reset at a random point of a sequence, then a request in
                    the first cycle after the reset
``random``          3,000 random requests, resets and cluster resets on every node
==================  =================================================================

A second testbench (``dv/power/cluster``) runs ``lnc_cluster`` at the proof
size with idle cores and checks the wiring through the registers. Each
node's power status is forced from a node model, so that the bench sets
the timing of every step. Every node in turn is powered down and woken, then reset,
and the testbench checks the state, progress and event registers, the
interrupt, that the node's clock stops while it is off, that its stop is in
bypass and its core port not ready, and that the other nodes stay on the
ring. A cluster reset while a node is off brings every node back on.

The unit tests pass in the simulator and in Verilator. The node's own
drain, flush and wake run at the top level in ``tb/corner_power_down``.
