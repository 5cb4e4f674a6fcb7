Memory port
===========

Each home reaches its memory controller through ``lnc_mem_port``, an AXI4
master with 256-bit data. The home hands it one command at a time over a
ready/valid interface, and the port turns each command into one burst and
returns one completion when the burst has finished. Up to
``Cfg.mem_outstanding`` transactions (16 in the default configuration) can be
in flight at once.

A command enters a two-entry queue. The command at the head issues when no
transaction in flight conflicts with it on the same 64-byte line, its tag is
not in flight, and the limit has not been reached. Issue writes the address
channel queue, and for a write also the write-data queue, so W beats always
follow AW order. Responses land in two-entry buffers, read beats are gathered
by ID, and a completion register drives the home.

Ports
-----

=================  ==========  ===========================================
Port               Direction   Description
=================  ==========  ===========================================
``clk_i``          in          Cluster clock
``rst_ni``         in          Asynchronous reset, active low
``init_i``         in          High while the home zeroes its state region
``cmd_valid_i``    in          Command valid
``cmd_ready_o``    out         Command accepted when both are high
``cmd_i``          in          ``mem_cmd_t``
``done_valid_o``   out         Completion valid, one cycle, no ready
``done_o``         out         ``mem_done_t``
``axi_req_o``      out         AXI4 master request channels (``axi_req_t``)
``axi_rsp_i``      in          AXI4 master response channels (``axi_rsp_t``)
=================  ==========  ===========================================

The module takes ``Cfg`` and the types ``axi_req_t``, ``axi_rsp_t``,
``mem_cmd_t`` and ``mem_done_t`` as parameters, with the shared package's
types as defaults.

Commands and bursts
-------------------

=====================  ==========================  ===========================
Command                AXI burst                   Data
=====================  ==========================  ===========================
line read              AR, INCR, len 1, size 5     completion ``data[511:0]``
line write             AW, INCR, len 1, size 5     ``data[255:0]`` with
                                                   ``mask[31:0]`` first, then
                                                   the upper half
state-entry read       AR, INCR, len 0, size 5     completion ``data[255:0]``,
                                                   upper half zero
state-entry write      AW, INCR, len 0, size 5     ``data[255:0]``,
                                                   ``mask[31:0]``
=====================  ==========================  ===========================

A line command must be 64-byte aligned and a state entry 32-byte aligned. The
mask becomes the write strobes, so a DMA partial write reaches memory as
written. The AXI ID is the command's tag. Every burst has ``cache`` set to
normal non-cacheable bufferable (``0011``), ``prot`` and ``qos`` zero, and no
lock. A two-beat burst at a 64-byte boundary never crosses a 4 KiB page.

Ordering
--------

A command waits at the head of the queue while any transaction in flight to
the same line is a write, or while the command is a write and a read to that
line is in flight. A write counts as in flight until its B response has been
taken, and a read until its last beat. For example, a read of line 0x1000
issued after a write to 0x1000 stays in the queue until the write's B
response arrives, and then returns the written data whatever order the memory
controller serves the two in. Reads of one line do not wait for each other.

The port keeps a table of 16 entries indexed by tag, one per transaction in
flight. A command is compared against it when it enters the queue, one
comparator per entry, so it needs no search. The result is kept with the
command as one conflict bit per tag and one bit for its own tag being in
flight. A completion clears its tag's bit in every queued command, and a
command that issues sets its bits in the commands behind it, so the bits
always match what a compare against the table would give. The issue decision
then reads only registered bits, which keeps the wide line compare out of
the path from the queue into the address and write-data queues. Because the
head waits, a conflicting command also holds back the commands behind it.
The home orders requests per line before they get here, so this is rare.

A tag is reused only after its completion. A command whose tag is still in
flight waits, which keeps at most one transaction per AXI ID and lets the
table be indexed by tag.

Completions
-----------

One completion leaves per cycle. When a read and a write finish in the same
cycle they alternate, and the other one waits in its response buffer. The
home must take every completion in the cycle it is valid, so ``mem_done_t``
has no ready.

A completion carries ``write``, ``tag``, ``error`` and, for reads, ``data``.
``error`` is set when any beat of the burst came back SLVERR or DECERR. The
port keeps nothing else of an error, because the home logs it.

AXI4 allows read beats of different IDs to interleave, so the first beat of
each line read is held in a register per ID until its second beat arrives.

Reset and initialization
------------------------

In reset, and in the cycle after it ends, ``cmd_ready_o`` is low and no AXI
valid is asserted. A command presented in the first cycle after reset is
accepted in the next one. Reset drops everything in flight, so the memory
controller must be reset with the port.

While ``init_i`` is high the port carries the home's zeroing writes to the
state region. It treats them as ordinary writes. An assertion checks that no
read arrives while ``init_i`` is high.

Timing
------

In a synthesis of the whole home (``lnc_home``) at the slow ASAP7 corner
with the block's synthesis script and constraints (450 MHz, 600 ps port
delays), the port's worst endpoint had 859 ps of slack, and the path from
the queue head into the address queues 1,187 ps. Place and route has not
been run on this unit.

Verification
------------

The testbench in ``dv/mem_port`` drives random commands from a home model
against an AXI4 slave memory model. The slave applies random latency and
ready on every channel, answers across IDs out of order, interleaves read
beats, returns DECERR above the 512 GiB boundary and injects SLVERR. Writes
take effect in the slave when their B response is taken, and reads sample
memory at their first beat, so a broken hazard check shows up as wrong data.
A scoreboard keeps its own copy of memory in command order and checks every
completion's data, error flag and type. An assertion in the RTL compares the
conflict and busy bits of every queued command with the table in every
cycle.

=====================  ====================================================
Test                   What it covers
=====================  ====================================================
``random_1/2``         Mixed traffic, 20,000 commands each
``hazards``            Four hot lines, heavy backpressure
``errors``             10% SLVERR and 10% DECERR
``outstanding_16``     Long latency, checks that 16 transactions are reached
``reset_mid_traffic``  Four resets under traffic, a command at each restart
``backpressure``       Ready 5% of cycles, responses 10%
``in_order_reads``     No read interleaving
``outstanding_4``      A limit of 4, below the tag count
=====================  ====================================================

Each test checks that every accepted command completes once, apart from
those dropped by a reset, and that the command presented at reset release is
accepted within two cycles.
