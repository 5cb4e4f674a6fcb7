Lancelet-CRI interface
======================

Lancelet-CRI is one synchronous block. Every port is sampled on the rising
edge of ``clk_i``, and ``rst_ni`` is an active-low asynchronous reset that
is synchronized on deassertion inside the block. The top level is
``lnc_cluster``. Its structured ports use the types of ``lnc_pkg`` by
default, and each struct type is a type parameter so that an integrator can
pass an equivalent type of its own.

Parameters
----------

==============  =======================  =================================================
parameter       default                  meaning
==============  =======================  =================================================
``Cfg``         ``lnc_pkg::DefaultCfg``  build configuration (nodes, homes, frames, sizes)
``core_req_t``  ``lnc_pkg::core_req_t``  core port, core to node
``core_rsp_t``  ``lnc_pkg::core_rsp_t``  core port, node to core
``axi_req_t``   ``lnc_pkg::axi_req_t``   AXI4 request channels (AW, W, AR and B/R ready)
``axi_rsp_t``   ``lnc_pkg::axi_rsp_t``   AXI4 response channels (B, R and AW/W/AR ready)
``apb_req_t``   ``lnc_pkg::apb_req_t``   APB4 request
``apb_rsp_t``   ``lnc_pkg::apb_rsp_t``   APB4 response
==============  =======================  =================================================

Three configurations are provided. ``DefaultCfg`` is the product: eight
nodes with 128 KiB L2s, two homes, the I/O stop and eight frames.
``LayoutCfg`` differs only in a 16 KiB L2 and is the size taken through
place and route. ``FormalCfg`` has three nodes, one home, the I/O stop and
four frames, with small tables, and is the size of the proofs.

Ports
-----

==============  =========  ==================  ================================================
port            direction  type                description
==============  =========  ==================  ================================================
``clk_i``       in         ``logic``           cluster clock, 450 MHz target
``rst_ni``      in         ``logic``           cluster reset, active low, asynchronous
``core_req_i``  in         ``core_req_t [N]``  request and release channels of each node's core
``core_rsp_o``  out        ``core_rsp_t [N]``  response and recall channels of each node's core
``mem_req_o``   out        ``axi_req_t [H]``   AXI4 master of each home, 256-bit data
``mem_rsp_i``   in         ``axi_rsp_t [H]``   AXI4 master of each home, responses
``dma_req_i``   in         ``axi_req_t``       AXI4 slave of the I/O bridge, 256-bit data
``dma_rsp_o``   out        ``axi_rsp_t``       AXI4 slave of the I/O bridge, responses
``apb_req_i``   in         ``apb_req_t``       APB4 slave of the register block
``apb_rsp_o``   out        ``apb_rsp_t``       APB4 slave of the register block
``irq_o``       out        ``logic``           level interrupt, error and event status
==============  =========  ==================  ================================================

``N`` is ``Cfg.num_nodes`` and ``H`` is ``Cfg.num_homes``. Arrays are
unpacked and indexed by node or home number.

Core port
---------

Each node has four ready/valid channels to its core. A transfer takes
place in a cycle in which both valid and ready are high. Valid never
waits for ready, and the payload is held stable until the transfer.

========  ============  ===================  ==========================================
channel   direction     payload              use
========  ============  ===================  ==========================================
request   core to node  ``core_request_t``   line requests, AMO, LR and SC, maintenance
response  node to core  ``core_response_t``  fills, grants, completions and errors
recall    node to core  ``core_recall_t``    invalidate, share or fetch an L1 line
release   core to node  ``core_release_t``   recall answers and L1 write-backs
========  ============  ===================  ==========================================

The core must answer a recall without waiting for any of its own
requests, and the node accepts a release without waiting for anything but
its L2 array. The core must also take every response without waiting for
any of its own requests. Until the core has taken a fill of M or a grant,
the node nacks every other agent's probe to the line, so a response held
back delays every other requester of that line. The reissue bound of the
protocol specification holds only for a core that keeps to the limits
given under `Environment limits`_. Fills carry the state the L1 may keep (I,
S or M). A fill with state I returns data for the waiting access only. The
node picks the state when it installs the fill in its L2, so a probe that
passes after that can still recall an S or M fill right after the core
has taken it.

The request and release channels are not ordered against each other, so
the core sends no request for a line while a release of that line is
waiting on the release channel. Without this rule a clean eviction taken
after a later ``ReadUnique`` of the same line would clear the node's
record of the new M copy in the L1, and a later probe would be served from
the L2's older data.

For the same reason the core gives up no copy of a line (``ReleaseEvict``
or ``ReleaseWriteBack``) while a request of its own to that line is open.
From the request until the core has taken its response, the L1's copy
leaves only through a recall, which the node orders against the response.
The node decides a response some cycles before it offers it, so a give-up
taken in between would cross it. An ``Upgrade``'s ``Grant`` would then
reach an L1 that holds no copy, and a give-up taken just before a ``Fill``
of M would clear the node's record of the new M copy. The testbench
checks this rule at every core port.

Reset and initialization
~~~~~~~~~~~~~~~~~~~~~~~~

``rst_ni`` is synchronized inside the block, so the logic leaves reset two
clock edges after ``rst_ni`` rises. After that the ring master stamps the
ring in one loop (``3 x Cfg.num_frames`` cycles) and each home zeroes its
state region through its memory port, one 32-byte write per 128 lines of
the home's memory. A home of ``DefaultCfg`` (4 GiB of memory, two homes)
therefore issues 262,144 writes, and a small test memory of 16 MiB needs
1,024. The memory ports carry only these writes until the homes report
``HOME_INIT.DONE``. Until every home is done, every core port and the DMA
port hold their ready signals low. The APB port works from the first
cycle after the internal reset ends.

Each node also has a node-local reset, which the power manager asserts
while the node is powered down and for a software reset of the node (see
`Power control`_). The node is in reset while either reset is asserted.
The node-local reset asserts at a clock edge and is released two edges
after the power manager lets it go, so a node leaves a cluster reset two
cycles after the rest of the block. While a node is in either reset its
core port holds ``req_ready`` and ``rel_ready`` low, so it accepts no
transfer, and its stop passes every slot without acting on it. The ring, the
homes, the bridge and the other nodes keep running.

From the start of a power-down or node reset until the node has rejoined
the ring, the node's request channel is closed (``req_ready`` low). The
response, recall and release channels keep working until the node enters
reset, because the flush recalls the L1 and the core must answer. A
request that the core holds valid across the sequence is accepted once
the node has rejoined. The L1 holds no line of the node when the node
enters reset, and the node comes back with empty tags.

Responses
~~~~~~~~~

Every request gets exactly one response with the request's ``id``. Ids
may be reused once their response has been taken, and responses to
different ids come back in any order.

==================  ============================================================
request             response
==================  ============================================================
``ReadShared``      ``Fill`` with state S, or state I when the data is valid for
                    this access only (the line is not kept)
``ReadUnique``      ``Fill`` with state M
``Upgrade``         ``Grant`` (no data) when the L1's copy is still current, or
                    ``Fill`` with state M when a recall took it while the
                    request waited, or when the ``Upgrade`` was nacked and
                    went out again as ``ReadUnique`` (Ring protocol, rule 6),
                    even though the L1 still holds its copy
``CleanLine``       ``Done`` once the line is clean in the L2. Memory is written
                    after it, and no agent can read the old data meanwhile
``FlushLine``       ``Done`` once no cache of the cluster holds the line
AMO                 ``Done`` with the old value in ``data[63:0]``, sign-extended
                    to 64 bits for a word operation
LR                  ``Done`` with the loaded value in ``data[63:0]``,
                    sign-extended for ``LR.W``
SC                  ``Done`` with ``data[63:0]`` 0 and ``sc_fail`` clear when
                    the store was performed, 1 and ``sc_fail`` set when it failed
AMO, LR or SC with  ``Error``, and nothing is read or written (see
a bad address       `Atomics`_)
==================  ============================================================

The L1 is never given E. A core that holds a line S and wants to write
sends ``Upgrade`` or ``ReadUnique``, and the node answers from its own L2
without ring traffic when the L2 holds the line E or M. Such a fill of M
or grant holds other agents' probes off like one that came over the ring,
until the core has taken it. Before a
``CleanLine`` or ``FlushLine`` of a line that the L1 holds M, the core
writes the line back on the release channel.

Atomics
~~~~~~~

AMO, LR and SC are performed by the node, in its L2, on a line that the
node owns. The node first takes ownership with ``ReadUnique`` (or
``Upgrade`` for a line it holds S), as for a write miss, and then reads,
computes and writes the word in one pass, so no other agent can see or
change the line in between. The core gives back any L1 copy of the line
before it sends the request, as for ``CleanLine``, and keeps no copy from
the response (``state`` is I).

==================  ====================================================================
request field       use
==================  ====================================================================
``op``              ``CoreAmo``, ``CoreLoadReserved`` or ``CoreStoreConditional``
``amo``             the RISC-V ``funct5`` of the AMO (``amo_op_e``), ignored for LR and SC
``double_word``     1 for the ``.D`` forms, 0 for the ``.W`` forms
``addr``            byte address, aligned to 8 bytes for ``.D`` and to 4 bytes for ``.W``
``data``            the AMO operand or the SC store value. A ``.W`` request uses bits
                    31:0 and ignores bits 63:32. Ignored for LR.
``aq``, ``rl``      carried for the core, no effect in the node (see the ordering below)
==================  ====================================================================

Every AMO of the RISC-V A extension is supported in both sizes: ``AMOSWAP``,
``AMOADD``, ``AMOXOR``, ``AMOAND``, ``AMOOR``, ``AMOMIN``, ``AMOMAX``,
``AMOMINU`` and ``AMOMAXU``. A word operation computes on the 32-bit word
and writes only its four bytes. ``AMOMIN.W`` and ``AMOMAX.W`` compare as
signed 32-bit numbers and ``AMOMINU.W`` and ``AMOMAXU.W`` as unsigned
ones, and the returned old value is sign-extended in every case, as for a
load. For example, ``AMOMAXU.W`` with operand ``0x0000_0001`` on a word
holding ``0x8000_0000`` leaves ``0x8000_0000`` in memory and returns
``0xFFFF_FFFF_8000_0000``.

An address that is not aligned to the operation's size, that lies outside
memory (``addr >> Cfg.mem_bytes_log2`` is not zero) or that lies in a home's
state region (the top 1/256 of memory) gets ``Error``. Nothing is read or
written, no probe is sent and the reservation is left as it was.

LR places a reservation on the whole 64-byte line, and the node keeps one
reservation for its core. A later LR replaces it, every SC clears it
whether it succeeds or not, and the node clears it when the line leaves
its L2 or the node loses write permission to it (an eviction, or a probe
of another agent that invalidates the line or takes a copy). An SC
succeeds when the reservation is still there and covers the SC's line, at
any offset within the line, and fails otherwise. An SC to a line that the
node does not own fails at once, without a ring request, because a
reservation never outlives ownership. An AMO or a store of the node's own
core leaves the reservation in place, and so does an LR or SC that ends
in ``Error`` for any reason, a failed fill included.

For ``CONFIG.RESV_WINDOW`` cycles after an LR the node nacks the probes of
other agents to the line, so that a short LR/SC sequence can finish
without losing the line. The window ends early at the SC, and an escalated
probe is never nacked for it. After the window the reservation stays
until the line is taken. A ``RESV_WINDOW`` of zero turns the window off.
The protocol specification gives the bound that this puts on other
requesters.

``aq`` and ``rl`` are carried on the port for the core's own use. The node
does not order two outstanding requests of one core, even to one line:
requests with different ids are performed, and answered, in any order.
Every response is sent only once its operation is performed and visible
to every other agent. A core therefore keeps the order that ``aq``,
``rl``, a fence or two accesses to one address need by holding the later
request until the earlier one's response has arrived.

Where an atomic meets another request on the same line, the outcome is as
follows.

==========================================  =================================================================
case                                        outcome
==========================================  =================================================================
two AMOs of different cores                 performed one after the other, in the order in which the two
                                            nodes gain the line, and the second returns the first's result
                                            as its old value. Which comes first is free.
two AMOs of one core, both outstanding      performed one after the other, in either order
AMO and a load or store of another core     the AMO is wholly before or wholly after it, and a load never
                                            sees a half-done AMO. The order is free.
AMO and a DMA write, full or partial        the owner orders them. Either the AMO comes first and the DMA
                                            bytes replace or merge with its result, or the DMA write comes
                                            first and the AMO computes on its data. The order is free.
AMO and a DMA read                          the read returns the line wholly before or wholly after the AMO
LR, then a write of another agent or the    the write takes the line and the SC fails. Inside the window
bridge before the SC                        the write's probe is nacked and waits, unless it is escalated.
LR/SC of two cores on one line              at most one of two overlapping sequences succeeds; the other SC
                                            fails
SC and a probe that takes its line in the   the SC fails
same cycle
==========================================  =================================================================

Recalls
~~~~~~~

======================  =====================  =========================================
recall                  L1 state afterwards    answer on the release channel
======================  =====================  =========================================
``RecallInvalidate``    I                      ``ReleaseData`` with the line if it was
                                               M, else ``ReleaseAck``
``RecallShare``         S                      the same
``RecallFetch``         unchanged              the same
======================  =====================  =========================================

A release's ``dirty`` bit is set when the L1 has written the line since it
last received or returned the line's data. The node keeps the release's
data only when ``dirty`` is set.

The state change takes effect when the recall is taken. A recall that
crosses an L1 write-back of the same line (``ReleaseWriteBack``) is
answered with ``ReleaseAck`` after the write-back. A request of the core's
own can also cause a recall, when it finds that the L1 may hold its line
modified (for example a ``ReadShared`` sent before the fill of an earlier
``ReadUnique`` of the line arrived). The node sends that recall only after
the core has taken every fill and grant of the line sent before, and
answers the request once the recall is answered. The node gives the
core no fill or grant until the core has answered every recall caused by
a probe that passed the node before that fill or grant arrived, so a core
that has seen a later store can never read an older copy from its L1.

DMA port
--------

The DMA port is an AXI4 slave with 256-bit data and 4-bit IDs. It takes
INCR and WRAP bursts of any legal length, narrow and unaligned transfers,
and splits each burst into line operations, up to 16 in flight. Reads of
a line return its latest value in the cluster, wherever it is cached.
Writes of a full line replace it, and partial writes are merged at the
home with the byte strobes.

=====================================================  ====================================
access                                                 response
=====================================================  ====================================
any line of the burst outside memory or in a home's    ``DECERR``, no line is read or
state region (the top 1/256 of memory)                 written
``FIXED`` burst, reserved burst type, WRAP of an       ``SLVERR``, no line is read or
illegal length or alignment, size above 32 bytes       written (``SLVERR`` wins over
                                                       ``DECERR``)
exclusive access (``AxLOCK`` = 1)                      done as a normal access, ``OKAY``
line read that the home's memory answers with an       ``SLVERR`` on the beats of that line
error
line write that the home's memory answers with an      ``OKAY``, because B is sent once the
error                                                  write is ordered at the home. The
                                                       home records ``HOME_WRITE`` and
                                                       ``HOME_ERROR_ADDR_LO`` and ``_HI``
=====================================================  ====================================

Read data of one ID returns in request order, and B responses of one ID
return in request order. A write burst of one ID takes effect only after
every earlier write burst of that ID has taken effect, so a later
same-ID write is never visible before an earlier one. Bursts of different
IDs are independent. Between a read and a write to the same line the
order is free in AXI; the bridge orders them by when each took its
buffer. A write is complete, and its B response sent, once its data is
ordered at the home, so every load that starts after B sees it.

Environment limits
------------------

The reissue bound of the protocol specification is a formula of the
configuration and of the following limits on the cores and the memories.
The cluster stays coherent whatever the latencies are, but the bound holds
only while the environment keeps to these values. Cycles are those of
``clk_i``, and a cycle in which the cluster holds a ready low or has not
yet sent its write data does not count.

==========================  =======  ==================================================
limit                       cycles   counted from, to
==========================  =======  ==================================================
core fill acceptance        32       response valid, to its transfer
core recall answer          64       recall valid, to the valid of its answer on the
                                     release channel
memory read latency         256      first cycle of ``ar_valid``, to the transfer of
                                     the last R beat
memory write acceptance     256      first cycle of ``aw_valid``, to the transfer of
                                     the B response
==========================  =======  ==================================================

The bound also uses the size of the core's L1, taken as at most 512
lines (32 KiB), because an L2 may owe a recall for every line that the L1
holds and a fill waits for the recalls owed ahead of it. A core with a
smaller L1 gets a tighter bound.

Registers
---------

The registers sit behind the APB4 port in a 4 KiB window (``PADDR`` is 12
bits wide). Every register is 32 bits wide at a 4-byte offset, and the
byte offsets, field masks and reset values are also given in the C header
``sw/lnc_regs.h``. Reset values in this section are those of
``DefaultCfg``. ``BUILD`` reflects the configuration, and ``CONFIG`` and
``FILL_TIMEOUT`` reset to ``Cfg.retry_limit_reset``,
``Cfg.resv_window_reset`` and ``Cfg.fill_timeout_reset``.

Bus timing
~~~~~~~~~~

Every transfer takes exactly one wait state. The block captures the
request in the first cycle in which ``PSEL`` is high while no transfer is
in progress, which is normally the setup cycle. ``PREADY`` stays low in the
first cycle of the access phase and is high for one cycle in the second,
together with ``PRDATA`` and ``PSLVERR``. A master may start the next
setup phase in the cycle after ``PREADY``.

A read returns the registers as they stand at the end of the setup cycle.
A write takes effect at the end of the first access cycle, so a read that
follows back to back returns the new value. ``PRDATA`` is zero for writes
and for reads that end in an error.

A write changes only the byte lanes whose ``PSTRB`` bit is set, and a write
with ``PSTRB`` all zero changes nothing and ends without error, unless the
list below refuses it. Reserved
bits read as zero and ignore writes. ``PPROT`` is ignored.

``PSLVERR`` is raised, and nothing changes, for:

- a read or write of an offset that is not in the address map below,
  including the holes between registers, the counters of nodes and homes
  that the build does not have and the DMA counters of a build without the
  I/O stop
- a read or write whose ``PADDR[1:0]`` is not zero
- a write to a read-only register

While ``rst_ni`` is low ``PREADY`` is low, so no transfer completes. Reset
returns every register to its reset value, so a write cut short by reset
leaves no trace. A transfer whose access phase is still held when reset
ends is captured in the first cycle after reset and completes with one
wait state, like a new one.

Events
~~~~~~

The counters and the error status are fed by the event structs of the
nodes, the ring master, the stops, the homes and the I/O bridge, and the
power events by the power manager's completion pulses. An event flag
counts once for every cycle in which it is high, and ``init_done`` may be
a pulse or a level. The block registers every event input before use, so
an event that is high in cycle *t* updates counters, status bits and
records at the end of cycle *t* + 1. A read whose setup cycle is *s*
therefore includes the events of cycles up to *s* - 1. The power manager's
state and progress are registered once as well, so such a read returns in
``POWER_STATUS`` and ``POWER_STATE`` the values of cycle *s*. Without the
I/O stop the bridge event inputs are ignored.

Where a write and an event meet on one register at one clock edge, the
outcome is fixed:

- A write to a counter with any ``PSTRB`` bit set, or a clear of all
  counters, replaces that edge's increment. Events of later cycles count on
  from the written value.
- An error that sets a status bit wins over a write of one that clears the
  same bit at the same edge, so the bit stays set. The record of that bit
  then captures the new error. A completion that sets a ``POWER_EVENT``
  bit wins over its clear in the same way.
- A write to ``COUNTER_CONTROL.ENABLE`` applies from the next edge. The
  edge of the write still counts with the old setting.

Address map
~~~~~~~~~~~

Access types are RO (read-only), RW (read and write), W1C (write one to
clear) and WO (write-only, reads as zero). *h* is a home number, *n* a
node number, *k* the place of a node counter in the table of
`Counters`_ (0 to 7), *j* that of a home counter (0 to 9) and *a* that
of an atomics counter (0 to 3).

==========================  ======================  ======  ==============  =========================================
offset                      register                access  reset           description
==========================  ======================  ======  ==============  =========================================
``0x000``                   ``ID``                  RO      ``0x4C4E4352``  block identifier (ASCII ``LNCR``)
``0x004``                   ``VERSION``             RO      ``0x00010001``  register map version 1.1
``0x008``                   ``BUILD``               RO      ``0x00001828``  build configuration
``0x010``                   ``CONFIG``              RW      ``0x00012006``  retry limit, reservation window, filter
``0x014``                   ``FILL_TIMEOUT``        RW      ``0x00001000``  fill timeout
``0x018``                   ``COUNTER_CONTROL``     RW      ``0x00000001``  counter enable and clear
``0x01C``                   ``HOME_INIT``           RO      ``0x00000000``  state-region initialization per home
``0x020``                   ``ERROR_STATUS``        W1C     ``0x00000000``  sticky error bits
``0x024``                   ``ERROR_IRQ_ENABLE``    RW      ``0x00000000``  interrupt enable per error bit
``0x028``                   ``PARITY_RECORD``       RO      ``0x00000000``  frame of the first header parity error
``0x030`` + 8 *h*           ``HOME_ERROR_ADDR_LO``  RO      ``0x00000000``  first AXI error of home *h*, address low
``0x034`` + 8 *h*           ``HOME_ERROR_ADDR_HI``  RO      ``0x00000000``  first AXI error of home *h*, address high
``0x040``                   ``POWER_REQUEST``       RW      ``0x00000000``  power-down and reset requests per node
``0x044``                   ``POWER_STATUS``        RO      ``0x00000000``  power-down progress per node
``0x048``                   ``POWER_STATE``         RO      ``0x00000000``  power state per node
``0x04C``                   ``POWER_EVENT``         W1C     ``0x00000000``  power-down and wake completion per node
``0x050``                   ``POWER_IRQ_ENABLE``    RW      ``0x00000000``  interrupt enable per completion bit
``0x080`` to ``0x08C``      error counters          RW      ``0x00000000``  see `Counters`_
``0x0C0`` to ``0x0D8``      ring counters           RW      ``0x00000000``  see `Counters`_
``0x0E0`` to ``0x0E4``      DMA counters            RW      ``0x00000000``  see `Counters`_
``0x0F0`` + 4 *h*           ``HOME_NACKS``          RW      ``0x00000000``  see `Counters`_
``0x100`` + 32 *n* + 4 *k*  node counters           RW      ``0x00000000``  see `Counters`_
``0x200`` + 64 *h* + 4 *j*  home counters           RW      ``0x00000000``  see `Counters`_
``0x280`` to ``0x29C``      occupancy counters      RW      ``0x00000000``  see `Counters`_
``0x300`` + 16 *n* + 4 *a*  atomics counters        RW      ``0x00000000``  see `Counters`_
==========================  ======================  ======  ==============  =========================================

Identification
~~~~~~~~~~~~~~

``ID`` reads ``0x4C4E4352`` and ``VERSION`` reads ``0x00010001``
(``MAJOR`` in bits 31:16, ``MINOR`` in bits 15:0). A driver should check
both before it touches anything else.

``BUILD``

====  ==============  ======  =====  ==================
bits  field           access  reset  meaning
====  ==============  ======  =====  ==================
3:0   ``NODES``       RO      8      ``Cfg.num_nodes``
7:4   ``HOMES``       RO      2      ``Cfg.num_homes``
11:8  ``FRAMES``      RO      8      ``Cfg.num_frames``
12    ``IO_PRESENT``  RO      1      ``Cfg.io_present``
====  ==============  ======  =====  ==================

Configuration
~~~~~~~~~~~~~

These registers drive the run-time settings (``rt_cfg_o``, of type
``rt_cfg_t``) of every unit. A new value appears on ``rt_cfg_o`` in the
cycle in which the write's ``PREADY`` is high. Software should change the
settings only while the ring is idle, because a unit may take a new value
in the middle of a transaction.

``CONFIG``

====  =================  ======  =====  ================================================
bits  field              access  reset  meaning
====  =================  ======  =====  ================================================
4:0   ``RETRY_LIMIT``    RW      6      reissues before a request asks for escalation
15:8  ``RESV_WINDOW``    RW      32     length of the LR/SC reservation window in cycles
16    ``FILTER_ENABLE``  RW      1      presence filter may skip dual-tag bank reads
====  =================  ======  =====  ================================================

``FILL_TIMEOUT``

====  ==========  ======  =====  ==========================================================
bits  field       access  reset  meaning
====  ==========  ======  =====  ==========================================================
15:0  ``CYCLES``  RW      4096   cycles an acked request waits for its fill before it fails,
                                 reset well above the block grant's bound, which is
                                 (6 + 5 x 10) x 24 or 1,344 cycles (Ring document,
                                 section Block grant)
====  ==========  ======  =====  ==========================================================

A request that fails this way gets an error response. If it was granted E
or M, its node still owns the line, waits for the late reply and writes
its data back to the home, so no data is lost and a later request to the
line waits until then (Ring protocol document, section Errors and
timeouts). A timeout below a legitimate reply wait therefore costs errors
but never data.

The request timers count with ``Cfg.request_timer_width`` bits (16 in
every provided configuration) and stop at their largest value, so a
``CYCLES`` value at or above two to that power never ends a request. The
proof configuration's reset value is 512.

``COUNTER_CONTROL``

====  ==========  ======  =====  ==================================================
bits  field       access  reset  meaning
====  ==========  ======  =====  ==================================================
0     ``ENABLE``  RW      1      counters and maxima take events while set
1     ``CLEAR``   WO      0      writing one sets every counter and maximum to zero
====  ==========  ======  =====  ==================================================

For example, a measurement writes ``0x3`` to ``COUNTER_CONTROL`` to start
from zero, runs the workload, writes ``0x0`` to freeze the counters and
then reads them at leisure.

Status and errors
~~~~~~~~~~~~~~~~~

``HOME_INIT``

====  ========  ======  =====  ====================================================================
bits  field     access  reset  meaning
====  ========  ======  =====  ====================================================================
1:0   ``DONE``  RO      0      bit *h* is set once home *h* reports that its state region is zeroed
====  ========  ======  =====  ====================================================================

``ERROR_STATUS`` and ``ERROR_IRQ_ENABLE`` share one layout. A status bit is
set by its event and stays set until software writes one to it. An enable
bit lets its status bit drive the interrupt. Status bits of homes that the
build does not have never set. Their enable bits can be written and read
back, and have no effect.

====  ===================  =====  ==================================================================
bits  field                reset  set by
====  ===================  =====  ==================================================================
0     ``PARITY``           0      a header parity error found by the ring master
1     ``FILL_TIMEOUT``     0      an acked fill missing past the fill timeout, at any node
2     ``BAD_RESPONSE``     0      a probe returning with neither or both of ack and nack
3     ``UNMATCHED_BLOCK``  0      a block for a stop with no matching request (node, home, bridge, or a node's stop in bypass)
5:4   ``HOME_READ``        0      bit 4 + *h*: an AXI read error at home *h*
7:6   ``HOME_WRITE``       0      bit 6 + *h*: an AXI write error at home *h*
8     ``DMA_DECODE``       0      a DMA access answered with DECERR
9     ``DMA_SLAVE``        0      a DMA access answered with SLVERR
====  ===================  =====  ==================================================================

The records keep the first error since their status bits were last clear.
``PARITY_RECORD`` is loaded by a parity error that arrives while
``ERROR_STATUS.PARITY`` is clear, and holds its value until the next such
error. The error address of home *h* is loaded by a read or write error of
that home that arrives while both ``HOME_READ`` bit *h* and ``HOME_WRITE``
bit *h* are clear. A clear and an error at the same edge count as clear,
so the record takes the new error.

``PARITY_RECORD``

====  =========  ======  =====  =============================================
bits  field      access  reset  meaning
====  =========  ======  =====  =============================================
2:0   ``FRAME``  RO      0      frame index of the slot with the parity error
====  =========  ======  =====  =============================================

``HOME_ERROR_ADDR_LO`` holds address bits 31:0 of the recorded error.

``HOME_ERROR_ADDR_HI``

====  =========  ======  =====  =======================================
bits  field      access  reset  meaning
====  =========  ======  =====  =======================================
7:0   ``ADDR``   RO      0      address bits 39:32
16    ``WRITE``  RO      0      1 for a write error, 0 for a read error
====  =========  ======  =====  =======================================

A read error and a write error of one home in the same cycle record the
write error's address with ``WRITE`` set.

A home also reads its own state region, and a read error there is recorded
like any other, with the address of the 32-byte entry. The home reads the
entry up to four times, and requests to the 128 lines it covers are nacked
and reissued meanwhile. If all four reads fail, the home cannot tell who
owns those lines, and it answers every request to them as for a failed read
of the line's data. A core gets ``Error``, a DMA read gets ``SLVERR`` on
the beats of the line, and a DMA write gets ``SLVERR`` in its B response
and does not change the line's memory. This lasts until the home reads the
entry again, which it does for the first request to one of its lines after
the entry has left the home's state cache. A line whose owner hands it back
meanwhile (a write-back, a flush, or the owner's reply to a read) is known
again from then on and served as usual. When such an entry leaves the state
cache the home reads it once more, up to four times, to keep what it learnt
from those hand-backs. If those reads fail as well, up to three other lines
for each line handed back (those whose bits share its byte of the entry)
stay answered with errors after the next good read, until each is handed
back by an owner or the cluster is reset.

Power control
~~~~~~~~~~~~~

The power manager runs one sequence per node, as the power manager
document describes. Software starts a power-down by setting ``DOWN`` bit *n* and
a wake by clearing it. The request is a level: a node whose bit is set
goes off and stays off, and a node whose bit is clear comes back on. A
request that changes while a sequence runs is served when the sequence
has ended, so a power-down withdrawn before the node is off still ends
with the node off, and it then wakes at once. A power-down requested
while the node wakes starts once the node is back on.

Writing one to ``NODE_RESET`` bit *n* asks for a node-local reset of node
*n*. The node is drained and flushed as for a power-down, held in reset
with its clock running and woken at once. A reset request is taken only
while the node is on and its ``DOWN`` bit is clear, and is dropped
otherwise. Both requests reach the power manager from the cycle in which
the write's ``PREADY`` is high.

``POWER_REQUEST``

=====  ===============  ======  =====  ==============================================
bits   field            access  reset  meaning
=====  ===============  ======  =====  ==============================================
7:0    ``DOWN``         RW      0      bit *n*: power node *n* down, or wake it when 0
15:8   ``NODE_RESET``   WO      0      bit *n*: reset node *n* through a power cycle
=====  ===============  ======  =====  ==============================================

The ``DOWN`` and ``NODE_RESET`` bits of nodes that the build does not have
read as zero and ignore writes.

``POWER_STATUS`` shows how far the current or last sequence of each node
has come, one byte lane per step and bit *n* of each lane for node *n*.
``DRAINED``, ``FLUSHED`` and ``WINDOWS_CLOSED`` are set as the node passes
each step and stay set until the node is back on. ``COLD_DONE`` is set
when the wake's cold init has finished and stays set until the next
sequence of the node starts, so it is clear after a cluster reset. A
node is off once the first three bits are set and its state reads
``OFF``, and awake again once ``COLD_DONE`` is set.

``POWER_STATUS``

=====  ==================  ======  =====  ==========================================================
bits   field               access  reset  set while
=====  ==================  ======  =====  ==========================================================
7:0    ``DRAINED``         RO      0      the node drained (no MSHR busy, send queue empty)
15:8   ``FLUSHED``         RO      0      the L2 walk wrote back every M line and sent its notices
23:16  ``WINDOWS_CLOSED``  RO      0      every transfer window closed together with the two above
31:24  ``COLD_DONE``       RO      0      the wake cleared the tags, dual tags and presence filter
=====  ==================  ======  =====  ==========================================================

``POWER_STATE`` holds a four-bit state for each node, in bits
4 *n* + 3 to 4 *n*. A node reads ``OFF`` from the cycle its stop is put in
bypass until the wake starts, also during a node reset.

=====  ============  ===========================================================
value  state         meaning
=====  ============  ===========================================================
0      ``ON``        the node is on the ring and its request channel is open
1      ``DRAINING``  request channel closed, outstanding requests finishing
2      ``FLUSHING``  L1 recall and L2 walk, waiting for every window to close
3      ``OFF``       stop in bypass, node in reset, clock stopped for a power-down
4      ``WAKING``    clock on, reset released, cold init behind the bypass
=====  ============  ===========================================================

``POWER_EVENT`` (W1C) records completions and ``POWER_IRQ_ENABLE`` (RW)
lets each of them drive the interrupt. Both use the layout below. An event
bit is set when its completion happens and stays set until software
writes one to it. As with ``ERROR_STATUS``, a completion that meets a
clear of its bit at one edge leaves the bit set.

=====  =======  =====  =====================================================
bits   field    reset  event
=====  =======  =====  =====================================================
7:0    ``OFF``  0      bit *n*: node *n* has stopped its clock at power-down
15:8   ``ON``   0      bit *n*: node *n* is back on after a wake or a reset
=====  =======  =====  =====================================================

For example, a driver that powers node 2 down writes ``0x4`` to
``POWER_IRQ_ENABLE`` and ``0x04`` to ``POWER_REQUEST``, and waits for the
interrupt. It then finds ``POWER_EVENT`` bit 2 set and ``POWER_STATE``
bits 11:8 reading 3, and writes ``0x4`` to ``POWER_EVENT``.

Counters
~~~~~~~~

Every counter is 32 bits wide and saturates at ``0xFFFFFFFF``, which
takes about 9.5 seconds at one event per cycle at 450 MHz. A write
loads the written byte lanes, so writing zero clears one counter, and
``COUNTER_CONTROL.CLEAR`` clears them all. The error counters add every
unit's pulse of a cycle, so they can advance by more than one per cycle.
``NODE_MAX_REISSUES`` is not a counter but the largest ``done_reissues``
of any completion since it was last cleared, in bits 4:0.

==================  =======================  ======================================================
offset              register                 counts (event field)
==================  =======================  ======================================================
``0x080``           ``PARITY_ERRORS``        ring ``parity_error``
``0x084``           ``FILL_TIMEOUTS``        ``fill_timeout`` of every node
``0x088``           ``BAD_RESPONSES``        ``bad_response`` of every node
``0x08C``           ``UNMATCHED_BLOCKS``     ``unmatched_block`` of every node, home, the bridge and every node's stop in bypass
``0x0C0``           ``PROBE_SLOTS``          ring ``probe_slot``: probe slots passing the master
``0x0C4``           ``PROBE_BUSY``           ring ``probe_busy``: of those, holding a probe
``0x0C8``           ``NOTICE_BUSY``          ring ``notice_busy``: of those, holding a notice
``0x0CC``           ``BLOCK_SLOTS``          ring ``block_slot``: block slots passing the master
``0x0D0``           ``BLOCK_BUSY``           ring ``block_busy``: of those, holding a block
``0x0D4``           ``GRANT_CHANGES``        ring ``grant_change``: probe escalation grants
``0x0D8``           ``BLOCK_GRANT_CHANGES``  ring ``block_grant_change``: block-slot grants
``0x0E0``           ``DMA_READ_LINES``       bridge ``read_line``
``0x0E4``           ``DMA_WRITE_LINES``      bridge ``write_line``
``0x0F0`` + 4 *h*   ``HOME_NACKS``           ``nack_sent`` of home *h*
``0x100`` + 32 *n*  ``NODE_PROBES_SEEN``     ``probe_seen`` of node *n*
``0x104`` + 32 *n*  ``NODE_BANK_READS``      ``bank_read``: dual-tag bank reads
``0x108`` + 32 *n*  ``NODE_NACKS_SENT``      ``nack_sent``
``0x10C`` + 32 *n*  ``NODE_NACKS_RECEIVED``  ``nack_received``
``0x110`` + 32 *n*  ``NODE_REISSUES``        ``reissue``
``0x114`` + 32 *n*  ``NODE_MAX_REISSUES``    largest ``done_reissues`` (bits 4:0)
``0x118`` + 32 *n*  ``NODE_COMPLETIONS``     ``done``
``0x11C`` + 32 *n*  ``NODE_C2C_FILLS``       ``c2c_fill``: fills supplied by another node
==================  =======================  ======================================================

The homes, the stops and the atomics units have counters of their own.
The occupancy counters take the ``stop_events_t`` of each stop, which
describes the slot leaving the stop after its agent has acted. The
``STOP_`` counters add the flags of every stop in each cycle, so they can
advance by up to the number of stops per cycle. The ``HOME_LINK_``
counters watch only the stop of home *h*, the link leaving it.

=======================  ===========================  ======================================================
offset                   register                     counts (event field)
=======================  ===========================  ======================================================
``0x200`` + 64 *h*       ``HOME_READS``               ``read_line`` of home *h*: lines read for a reply
``0x204`` + 64 *h*       ``HOME_WRITE_BACKS``         ``write_back``: write-backs taken
``0x208`` + 64 *h*       ``HOME_NOTICES``             ``notice``: eviction notices taken
``0x20C`` + 64 *h*       ``HOME_DMA_WRITES``          ``dma_write``: DMA lines written
``0x210`` + 64 *h*       ``HOME_STATE_HITS``          ``state_hit``: state-cache hits
``0x214`` + 64 *h*       ``HOME_STATE_MISSES``        ``state_miss``: state-cache misses and lookups of lines
                                                      whose entry could not be read
``0x218`` + 64 *h*       ``HOME_NACKS_STATE_MISS``    ``nack_state_miss``: nacks for a state-cache miss
``0x21C`` + 64 *h*       ``HOME_NACKS_BUSY``          ``nack_busy``: nacks for a line busy in the home
``0x220`` + 64 *h*       ``HOME_NACKS_FULL``          ``nack_full``: nacks for a full tracker
``0x224`` + 64 *h*       ``HOME_NACKS_INIT``          ``nack_init``: nacks before initialization ended
``0x280``                ``STOP_PROBE_SLOTS``         ``probe_slot`` of every stop: probe slots leaving it
``0x284``                ``STOP_PROBE_BUSY``          ``probe_busy`` of every stop: of those, holding a probe
``0x288``                ``STOP_NOTICE_BUSY``         ``notice_busy`` of every stop: of those, holding a notice
``0x290`` + 8 *h*        ``HOME_LINK_BLOCK_SLOTS``    ``block_slot`` of home *h*'s stop
``0x294`` + 8 *h*        ``HOME_LINK_BLOCK_BUSY``     ``block_busy`` of home *h*'s stop: holding a block
``0x300`` + 16 *n*       ``NODE_AMOS``                ``amo_done`` of node *n*: AMOs performed
``0x304`` + 16 *n*       ``NODE_SC_SUCCESSES``        ``sc_success``: store-conditionals that succeeded
``0x308`` + 16 *n*       ``NODE_SC_FAILURES``         ``sc_failure``: store-conditionals that failed
``0x30C`` + 16 *n*       ``NODE_RESV_NACKS``          ``resv_nack``: probes nacked for the reservation window
=======================  ===========================  ======================================================

``NODE_MAX_REISSUES`` holds the five-bit ``done_reissues`` of the
completion with the most reissues. The node's reissue count stops at 31,
so a value of 31 means 31 or more, and a write loads the whole field from
byte lane 0.

The targets of the specification come out of these counters. Probe-slot
utilization is the mean over all stops of the fraction of probe slots
passing each stop that are occupied, which is ``STOP_PROBE_BUSY`` plus
``STOP_NOTICE_BUSY`` over ``STOP_PROBE_SLOTS``. The same ratio taken at
the master (``PROBE_BUSY`` plus ``NOTICE_BUSY`` over ``PROBE_SLOTS``)
samples one point of the ring only. Block-slot occupancy at the busiest
link is the larger of ``HOME_LINK_BLOCK_BUSY`` over
``HOME_LINK_BLOCK_SLOTS`` of the two homes. The nack rate of the nodes is
the sum of ``NODE_NACKS_RECEIVED`` over ``PROBE_BUSY`` (every probe
passes the master once), snoop filtering is ``NODE_BANK_READS`` over
``NODE_PROBES_SEEN`` of each node, and forward progress is the largest
``NODE_MAX_REISSUES``.

Interrupt
---------

``irq_o`` is a level interrupt. It is high while any ``ERROR_STATUS`` bit
is set whose ``ERROR_IRQ_ENABLE`` bit is also set, or any ``POWER_EVENT``
bit whose ``POWER_IRQ_ENABLE`` bit is set. It is driven from a register,
so it follows the status and enable bits one cycle later. Every enable
bit resets to zero, so the interrupt stays low until software enables
it. An event in cycle *t* raises ``irq_o`` in cycle *t* + 3 at the
earliest.

The handler reads ``ERROR_STATUS`` and ``POWER_EVENT``, reads the records
of the bits it finds set, and writes each value it read back to its
register. That clears
exactly the bits it has handled, and an error that arrived after the read
keeps its bit and the interrupt. ``irq_o`` falls in the cycle after the
``PREADY`` of the write that clears the last enabled bit or disables it.
