Lancelet-CRI top-level test plan
================================

The top-level testbench (``tb_cluster``) drives ``lnc_cluster`` through its
ports only. Each node's core port is driven by a core and L1 model, each
home's AXI4 master port ends in an AXI4 memory model, the DMA port is
driven by an AXI4 master model and the APB4 port by a register driver. All
of them report what they see to one transaction-level reference model,
which is written from the specification and never from the design. A test
is chosen with ``+test=NAME``, and ``+size=N`` sets the length of a random
workload. ``tb_cluster`` builds ``DefaultCfg`` with a 16 MiB memory
(``lnc_tb_pkg::TestCfg``, so that each home zeroes its state region in
1,024 writes instead of 262,144), or the configuration of ``lnc_pkg`` named
by the ``LNC_TB_CFG`` define. ``tb_cluster_full`` builds ``DefaultCfg``
with its full memory, and ``tb_cluster_formal`` builds ``FormalCfg``.

The testbench drives ``rst_ni`` high at time zero and low one time unit
later, before the first rising clock edge, so every asynchronous reset
driven from the port sees a falling edge whatever state the simulator
starts from, and holds it low for ten clock cycles. A reset made inside the
cluster (a node's reset from the power manager) can start low from a random
state without ever falling, and its flops then take it only at the first
clock edge, so the reset checks of the reset synchronizer, the memory port
and the DMA port start at the second edge. Every test first reads ``ID`` and then polls ``HOME_INIT`` until every
home is done, for at most one ring loop plus 8 cycles per state-region
write of a home plus 1,000 cycles. The APB driver starts no transfer
before the block's internal reset has ended, two edges after ``rst_ni``
rises.

Every test ends the same way. The cores give back their L1 lines, one core
after another issues a FlushLine for every line the test touched, the
memory ports go quiet, and then the memory image is compared with the
reference model line by line. A FlushLine is done once no cache holds
the line, not once memory has it (Interface document, Responses), so its
WriteBack may still wait for a block slot up to the block grant's bound
and travel one loop to its home. The memory ports must therefore stay
idle for that bound plus two loops, one for the travel and one for the
home and its memory port (1,392 cycles in the product), before the
comparison. A write that the memory has taken but not answered keeps its
port busy, so the wait also covers the write acceptance.
``ERROR_STATUS`` and the error counters are read last. A test passes when
none of this, no reference model check and no protocol assertion has
failed, and it then prints ``TEST PASSED``.

Models
------

=====================  ==========================================================================
model                  behaviour
=====================  ==========================================================================
core and L1            holds lines I, S, E or M, goes E to M on a store without telling the node,
                       issues ReadShared, ReadUnique, Upgrade, CleanLine, FlushLine, AMO, LR and
                       SC, evicts to a capacity (WriteBack for M, Evict for S and E), answers every
                       recall from the L1 as it stands after a set delay (4 cycles in the latency
                       test), applies random ready on the response and recall channels, or
                       takes every response a set number of cycles after its request was accepted
AXI4 memory            sparse memory, read latency (20 cycles in the throughput test) plus random
                       extra, random ready on AW, W and AR, random gaps between response beats,
                       one beat per cycle, responses of different IDs reordered, injected SLVERR
                       and DECERR, DECERR outside memory, writes committed at the response, a
                       longer read latency for chosen address ranges
DMA master             INCR, WRAP and FIXED bursts, narrow, unaligned and sparse-strobe transfers,
                       exclusive accesses, W ahead of AW, random B and R ready, per-ID order of
                       responses, expected response per burst (SLVERR before DECERR, DECERR for
                       any beat outside memory or in a state region)
APB driver             one transfer at a time, optional idle cycles, PSLVERR reported to the test
=====================  ==========================================================================

The interfaces carry the protocol assertions: valid held until ready with
a stable payload on every channel, legal AXI4 bursts (WRAP length and
alignment, no 4 KiB crossing, exclusive size and alignment), WLAST and
RLAST on the right beat, no response without a transaction, no valid or
ready during reset, known control after reset, the APB4 setup and
access phases, exactly one wait state per transfer, and no ``PSEL`` while
the block is in reset.

Reference model
---------------

For every line the model keeps the set of states the line may be in now.
A state is a value of the line, the writes in flight that it already
contains and, for each AMO among them, the old value the AMO read. The set
has one member except while a DMA write, an AMO or an SC is in flight,
because those are ordered somewhere between acceptance and response, and
the set then holds every state that applying them in any order can give.
A load is checked against every value the set held between its acceptance
and its completion, so a read accepted after a core's store was performed
must return that store or a later one. A load that fails is reported with
the last write performed before its acceptance. A Read-Write grant, an AMO old value, an SC result and
the final memory image remove the states they rule out.

An AMO is a read and a store at one place of the line's store order,
somewhere between its request and its response, and the model computes
the stored value with its own AMO arithmetic from the RISC-V A extension
(32-bit operations sign-extend for the comparisons and write four bytes).
An AMO's response keeps only the states in which it read the returned old
value, so two AMOs can never both be placed where one of them was. An SC
that succeeds is a store at one place in the same interval, and a failed
SC writes nothing. Orders that reach the same state are merged.

Concurrent AMOADDs of many cores would still give one state per order.
We call two AMOs twins when they do the same operation with the same
operand on the same bytes. Twins change the line alike, so the model
applies them in slot order only, and a twin's response may take the place
of an applied twin that read its old value. That trade is allowed only if
each of the two was already in flight at the other's place. Eight
AMOADDs of one value in flight together then give 9 states instead of
109,601. AMOs of different operations or operands get no such help, which
is why ``amo_add_counter`` runs its mixed operations four at a time.

An AMO, LR or SC that is misaligned, outside memory or in a home's state
region must end in ``Error``, and the model opens no write for it. Any
other ``Error`` is a violation unless the test allows it. A request that
ends in ``Error`` read and wrote nothing, and the line keeps its value and
is checked on as before. After a memory read error that is plain, because
only a home that owns the line reads it from memory, and memory then holds
its value. A fill timeout in these tests comes from latency alone, since
no test loses a message on the ring, and the cluster must stay coherent
whatever the latencies are (Interface document, Environment limits). So
when the timed-out fill carried an owner's stores, those stores are still
the line's value, and a later load that returns what memory held before
them is a violation.
A successful atomic must be answered with ``Done`` and state I.

A cluster reset in the middle of a test drops every request in flight in
the core models, the memory models and the reference model, and each line
the model knew starts again from what its memory holds. Operations that a
test had queued end as lost.

Observation points
~~~~~~~~~~~~~~~~~~

=========================  =======================================================  =================================
event                      port and cycle                                           in the store order
=========================  =======================================================  =================================
core store                 performed by the core model in an L1 line it holds E/M   at that cycle
AMO, SC success            request handshake to response handshake                  once, anywhere in that interval
DMA write                  AW handshake to B handshake, per line of the burst       once, anywhere in that interval
load                       request handshake to fill handshake (whole line)         returns a value held in between
L1 hit                     the cycle of the hit                                     returns the current value
AMO old value, LR value    request handshake to response handshake                  returns a value held in between
DMA read                   AR handshake to the last R beat of each line             returns a value held in between
grant of E or M            fill or grant handshake                                  data must be the current value
loss of a line             recall handshake or L1 eviction                          ends the core's hold
memory write               commit in the memory model                               must be a value the line held
=========================  =======================================================  =================================

Checks
~~~~~~

=============================================  ================================================================================
check                                          how
=============================================  ================================================================================
load returns the latest store                  value held by the line at some cycle of the load's interval
exclusive ownership                            an E or M grant finds no other core holding the line E or M, and no S fill
                                               lands beside an E or M holder
sharers are invalidated                        a core whose S copy stops being current, or that holds the line when another
                                               is granted E or M, must lose it by recall within the recall bound
AMO and SC atomicity                           an AMO old value must equal the line's value where the AMO is placed, two
                                               AMOs cannot return the same old value, a failed SC writes nothing
LR/SC reservation                              an SC succeeds only after an LR of the same core and line, with no write by
                                               another agent wholly between them
nothing lost or applied twice                  every memory write is a value the line held, and the final image equals the
                                               end of the store order
every request completes                        each core request within the escalation bound below, each DMA line
                                               operation within the DMA line limit below
reissues stay bounded                          each request's nacks, counted on the ring, at most the bound below
escalation holds the request                   no unescalated reissue after more nacks than the retry limit
nacked Upgrade becomes ReadUnique              no Upgrade reissued as Upgrade
responses match requests                       response IDs, kinds and states legal for the request: ReadShared
                                               Fill S or I, ReadUnique Fill M, Upgrade Grant or Fill M (the L1 is
                                               never given E), CleanLine and FlushLine Done, AMO, LR and SC Error
                                               with the line unchanged
DMA per-ID order and responses                 B and R in issue order per ID, RLAST placement, expected response per burst
no protocol error                              ``ERROR_STATUS`` bits 3:0 and the error counters stay zero
=============================================  ================================================================================

Ring monitor
~~~~~~~~~~~~

A monitor is bound into every ``lnc_ring_stop`` of the design under test
(``lnc_ring_bind.sv``, which only the cluster bench compiles). It watches
the stop's link in (``slot_i``) and the link leaving it (``slot_o``), as the
ring specification describes them, and needs no other name inside the
design. A stop removes its own probe when it comes back and never refills
that slot, so a valid probe of the stop's own source on the leaving link
has just been inserted. The answer is read from the link in, in the
trailing slot three cycles after the probe came back, after every other
stop has had its turn. Per stop and transaction tag, the monitor counts
the nacks (and probes with neither or both bits) since the tag's first
issue, and an ack ends the request. From these it checks the reissue
bound, the escalation rule and the conversion of a nacked ``Upgrade`` in
every test, and it keeps the figures of the measurement tests: probe and
notice occupancy of every leaving link, block occupancy, first issues,
reissues, escalated probes, notices, acks and nacks per stop.

Every stop's monitor reports its two links at each clock edge, in reset
or not, and the monitor uses them only once all stops have reported. It
first takes the inserts and answers at every stop, then what arrived at
every stop, so a probe that leaves one stop and is on the link into the
next in the same cycle is known as sent whatever order the simulator runs
the per-stop processes in.

Three more rules are checked on the links in every test. Each probe is
timed from the cycle it leaves its source to the cycle it is on the link
into every stop, and the delay must be the one that the Ring document's
order gives, two cycles a stop: the I/O stop, home 0, the first half of
the nodes, home 1 and the second half. The monitor computes the order from
the configuration and never asks the design for it. A response field that
arrives empty at a stop and leaves it with an answer was written by that
stop, so the monitor knows who acked or nacked every probe. An ack of a
probe from one source, 6 to ``3 x 3F - 6`` cycles after an escalated probe
of another source to the same line passed the stop, breaks that
escalation record. The six cycles at each end cover the exact cycles in
which a record is written and expires. A home with its four records in
use records nothing new, so the monitor checks a home's record only if
fewer than four other escalated probes passed it in the last three loops
and six cycles. At a node, every probe whose trailing slot passes 1 to
``3F`` cycles after the node's own ``WriteBack``, ``EvictNotice`` or
``DataReply`` with ``update_home`` last passed it must be nacked (rules 4
and 9), unless the field already carries an answer.

For single tests the monitor also keeps the acks of one watched line with
their cycles, the longest wait of each node's owner reply from its ack to
its insert, and the longest stretch in which no empty, unreserved block
slot left each stop.

Bounds
~~~~~~

The reissue bound is the formula of the protocol specification (section
Reissue bound). ``dv/common/lnc_reissue_bound_pkg.sv`` holds it as the
function ``reissue_bound``, with plain integer arguments so that the
cluster proofs can call it too. The environment takes the configuration,
the retry limit that the test has written and the limits that its models
keep at that moment, and evaluates the function every cycle. The
state-cache term counts the four merge reads of a partly known entry once
a memory model has answered a read of the state region with an error,
and from then on until the end of the test. The ring
monitor gives each request the largest value in force from its first
issue to its ack and fails a request whose nacks exceed it.

The models hold to their limits as follows, so that no limit is taken from
what the design did:

=====================  ==================================================================
limit                  how the model keeps it
=====================  ==================================================================
fill acceptance        the response ready of the core model is low for at most its stall
                       limit (16 cycles unless a test sets another), so a response is
                       taken within that limit plus one
recall answer          recall ready as above, then the answer is valid within the
                       largest answer delay of the model
L1 lines               the L1 size of the core model plus its requests in flight
memory read latency    each burst gets a deadline from the first cycle of its address
                       valid. Near a deadline the memory model answers the burst with
                       the earliest deadline among the oldest of each ID, without gaps,
                       ready or not
memory write           the same from the write address, with W ready forced high
acceptance
=====================  ==================================================================

Cycles in which the design holds a ready low, or has not sent the write
data, move the deadline on. A burst answered after its deadline is an
error of the memory model and fails the test. A core limit that a test
lowers stays in force for as many cycles as it was long, and a memory
limit while a burst taken under it is open. A model held without limit
(a home's write channels held shut in three of the model tests) gives no
finite bound, and the monitor counts the requests that ran during the
hold and prints their number instead of checking them. The DMA master's
pace does not enter the bound, because the bridge sends a write's probe
only once all its beats are in.

With the core models at their defaults and ``random_mixed``'s memory
timing the bound is about 100 for the product and 71 at ``FormalCfg``.
The Test&Test&Set target of 16 reissues is checked separately by
``tts_lock``.

The escalation bound on a request's wait, from its request handshake to
its response handshake, is built from the retry limit and the grant rules
with ``P = 3F`` cycles per loop, ``E`` escalated nacks of the formula, ``M``
MSHRs per node, ``B`` bridge operations in flight and ``R`` stops that
can request the grant (the nodes and the bridge):

=====================================================  ===============================  =======  =========
part                                                   cycles                           product  FormalCfg
=====================================================  ===============================  =======  =========
``L + 1`` flights before the request starves, each     ``(L + 1)((L + 2)P + 3)``        1,365    153
waiting at most ``L + 1`` loops for a free probe slot
(past ``L`` loops it asks for the grant instead) and
flying one loop and a frame
the starving bit reaches the master and its window     ``2P``                           48       24
ends
a turn of the grant for each held request of this      ``max(M, B) R (2(E + 1) + 3)P``  694,656  13,536
stop, with a turn of every other requesting stop
between two of them. A turn escalates one request of
each parity, each sent ``E + 1`` times two loops
apart, and takes three loops to end
the acked fill, after which the request ends in an     ``FILL_TIMEOUT``                 4,096    512
error
memory latency, recall answers and the models'         1,000                            1,000    1,000
response backpressure
total                                                                                   701,165  15,225
=====================================================  ===============================  =======  =========

The figures take ``E`` as 98 for the product with the core and memory
models at their defaults and 68 at ``FormalCfg`` with the timing of
``random_mixed``, and the environment computes the bound again whenever
the models' limits change. The bound is loose because it takes every turn
of the grant as long as ``E`` allows, so it catches a request that is never
served, not a slow one. A stop that kept the grant for a long stream of
held requests stays under it for as long as the stream is shorter, so the
D5 tests check the turns themselves (see `Directed tests of the design
review`_).


The recall bound (``+recall_grace``, 2,000 cycles) exists because the
ring serializes a write before the sharers' cores have answered their
recalls. A sharer may read its old copy until its recall is taken, and
such reads are counted as stale hits rather than flagged.

Tests
-----

=============================  ===============================================  ==============================  ======================================
test                           stimulus                                         covers                          cover points
=============================  ===============================================  ==============================  ======================================
``smoke``                      each core stores and reloads a private line,     ring end to end                 fills M and S, DMA read and write
                               all read one shared line, 20 DMA bursts
``random_mixed``               per core 50% private, 50% over 16 KiB shared,    loads, ownership, atomics,      Upgrade answered with data, stale
                               loads, stores of 1 to 8 bytes, AMOs, LR/SC,      nothing lost, completion,       (I) fills, SC failures, recalls of
                               clean, flush, evictions, 16-line L1s; DMA        backpressure, DMA errors        every kind, DMA
                               bursts with FIXED and state-region targets;                                      FIXED and decode errors
                               70% ready on every channel
``random_mixed_formal``        ``random_mixed`` at ``FormalCfg``                as above at proof size          as above
``smoke_full_memory``          ``smoke`` at ``DefaultCfg`` with 4 GiB memory    initialization of the product   262,144 state writes per home
``dma_coherence``              cores and DMA on the same 16 KiB                 DMA coherence, partial writes   DMA write beside an M owner
``home_pins_dma_formal``       three cores on 16 lines over all 8 state         home 0 under state-cache        DMA decode errors
                               entries: loads, stores, evictions, cleans and    pressure with pinned sets
                               flushes, 10 requests open; DMA bursts at 6% a
                               cycle, 80% writes, up to 171 beats, 10% into
                               the state region; 40-cycle memory, retry
                               limit 1
``home_pins_dma_31_formal``    as above at a retry limit of 31                  as above                        as above
``mem_error``                  SLVERR and DECERR on memory reads of 9 lines,    error path to cores and DMA     error fill, DMA SLVERR
                               then a random stream
``c2c_latency``                every ordered node pair, owner holds the line    latency target, 64 cycles       L1 M with recall, L1 empty
                               M with and without its L1 copy, idle ring,
                               4-cycle recall answer
``snoop_filter``               every node streams consecutive new lines from    filtering target, 30% at        bank reads per node
                               a random start line in a 1 MiB region of its     every node
                               own for 90% of its requests and reads or writes
                               one of 64 shared lines for the rest, 80% loads
                               (ReadShared) and 20% stores (ReadUnique), 10
                               requests open per core; nodes 1 and 3 start at
                               the offsets of nodes 0 and 2, so their streams
                               walk the same sets in step; counters cleared
                               after 30,000 cycles and frozen 20,000 later
``throughput``                 uniform random over 4 MiB, 70% loads, 16         utilization 80%, nacks 10%      MSHRs all busy, block-slot occupancy
                               requests per core, 20-cycle memory reads,                                        on the links leaving the homes
                               measured after warm-up until a core runs dry
``throughput_correctness``     ``throughput`` with ``+report_utilization``:     the same run's data, reissue    as ``throughput``
                               the utilization is printed, not checked          bound and nacks, in CI
``tts_lock``                   Test&Test&Set on one lock by every core: the     progress target, 16 reissues    escalation grants
                               set is an AMOSWAP, a core that finds the lock    and the whole
                               taken spins on loads until it reads zero, the    ``NODE_MAX_REISSUES``
                               release is a store; counter increment in the
                               critical section, 20 rounds per core
``corner_upgrade_race``        two sharers; one stores (Upgrade) while a third  write-on-clean losing to a      Upgrade answered with data
                               core stores (ReadUnique), offsets -9 to 9        write miss
                               cycles, every pair
``corner_third_probe``         owner M; a second core writes, a third reads or  third probe passing the old     (none at the ports)
                               writes 0 to 30 cycles later                      owner
``corner_wb_cross_read``       owner M flushes the line or evicts it from its   write-back crossing a read      (none at the ports)
                               L2 set, another core reads, offsets -6 to 12     miss at the home
``corner_notice_cross_probe``  first reader holds E, then flushes or evicts     E eviction notice crossing a    S fill of a fresh line (the node
                                                                                                                holds it E)
                               it from its L2 set while another core reads or   probe
                               writes, offsets -6 to 12
``corner_power_down``          node 2 holds 16 M lines and 8 misses when        power-down with dirty lines     drained, flushed, windows closed,
                               ``POWER_REQUEST`` is set; others use its lines;  and probes outstanding          cold done
                               wake; node 2 reads them back
=============================  ===============================================  ==============================  ======================================

The measurement tests print their figures beside the target and fail when
the target is missed. ``throughput`` takes its figures from the ring
monitor between warm-up (an eighth of the requests issued) and the cycle
in which the first core has nothing left to issue, so every MSHR is busy
while it measures. Probe-slot utilization is the mean over all eleven
stops of the fraction of probe slots on the link leaving the stop that
hold a probe, a reissue or a notice; it is printed with and without
notices. Block-slot occupancy is printed for the link leaving each home.
The nack rate is the nacks counted on the ring over the probes issued
(first issues and reissues, notices excluded); a rate over probes seen
would count every probe once at each node and be eight times too small.
The master's counters (``PROBE_BUSY`` and the others) are printed beside
these for comparison, because they see each slot at one place only.
Cache-to-cache latency runs from the request handshake to the first cycle
in which the fill is valid.

``tts_lock`` first reads ``CONFIG`` as it comes out of reset and fails if
the reissue bound at that retry limit, ``L + (N - 1) + 3``, is above the
target of 16. At the end it reads ``NODE_MAX_REISSUES`` of every node as a
whole word.
The word must not exceed 16, its reserved bits 31:5 must read zero, and it
must equal the largest count the ring monitor saw at that node. The
interface specification gives the field as bits 4:0 but no rule for a
count that does not fit, so the test takes saturation at 31 as the rule:
a count of 31 or more must read 31, never a wrapped value.

``tts_lock``, ``dir_r7_starving_stops_hold`` and ``evict_upgrade_stress``
read or freeze the node counters only once every core has taken the
responses of all its requests and has nothing left to send.
``NODE_MAX_REISSUES`` takes a request's count when the request completes,
and a read includes the events up to the cycle before its setup cycle, but
the Interface document does not say how long after the core takes a
response the node counts that completion. In Verilator,
``evict_upgrade_stress_seed5007`` reads 6 in node 0's register where the
ring monitor counted 8 nacks, in a read set up in the second cycle after
core 0 took its last response, and a read set up one cycle later returns
8. It is listed in ``dv/known_failures.list`` for Verilator until the
document gives that time.

The L2 set of a line is taken as the low bits of its line address, so the
set-pressure variants of the two eviction corner tests load 9 lines at a
stride of ``l2_sets`` lines. If the L2 indexes its sets another way, those
variants still run but may not evict the line.

Directed tests of the design review
-----------------------------------

Each row of the design review table has a directed test of the name given
there, in ``lnc_directed.sv`` and ``lnc_system_tests.sv``. The ``dir_c``
tests, of faults found at the cluster's ports, are in
``lnc_fault_sweeps.sv`` and ``lnc_port_fault_tests.sv``. A test drives a
concrete case into the collision the row describes, usually swept over a
range of offsets between the two requests, and checks the outcome through
the reference model, the ring monitor and checks of its own. A test whose
collision depends on an event it can see (an escalation grant, a fill from
another node) fails when the event never happened. Node positions are
those of the product: the master, the I/O stop, home 0, nodes 0 to 3,
home 1 and nodes 4 to 7, so a probe from nodes 4 to 7 reaches home 0
before nodes 0 to 3.

.. list-table::
   :header-rows: 1
   :widths: 28 46 26

   * - test
     - stimulus
     - explicit checks
   * - ``dir_r1_sharer_downstream_of_home``
     - nodes 1 and 3 hold a home-0 line S, node 6 writes it by ReadUnique,
       by Upgrade, by FlushLine, or the DMA port writes the whole line; the
       same on home 1 with nodes 5 and 7 and writer node 2
     - both sharers' next loads miss and return the new value
   * - ``dir_r2_read_fill_passed_by_write``
     - node 0 reads a fresh home-0 line and node 4 writes it 0 to 26 cycles
       later; then the same on home-1 lines that nodes 2 and 6 share, with
       the write sent -8 to 40 cycles after the read, so that home 1 acks
       the read with S and node 4's ReadUnique passes node 0 before it
       reaches home 1
     - node 0 reads the written value; at least one home-1 read returns
       use-once
   * - ``dir_r3_clean_keeps_shared``
     - an M owner cleans, another node reads and writes, three node pairs
     - the cleaner reads the other node's value
   * - ``dir_r4_partial_write_sharers_and_e``
     - an 8-byte DMA write to a line held S by two nodes, held E by a node
       whose L1 dropped it, held M, and held by the home
     - the sharers' loads miss; loads and a DMA read by the reference model
   * - ``dir_r5_notice_under_grant``
     - retry limit 1, six nodes write one line for 12 rounds while nodes 6
       and 7 flush 16 E lines each
     - at least 16 notices from each, ``GRANT_CHANGES`` nonzero
   * - ``dir_r6_upgrade_against_escalation``
     - retry limit 1, all eight nodes hold a line S and all write it, 10
       rounds
     - an escalated probe was sent; reissue bound on every request
   * - ``dir_r7_starving_stops_hold``
     - retry limit 2, all eight nodes write one line for 24 rounds
     - an escalated probe was sent; ``NODE_MAX_REISSUES`` checked whole
       against the bound
   * - ``dir_r8_reset_then_first_access``
     - cluster reset in mid-traffic, a request waiting on every core port
       from the first cycle after it and an APB read in the first cycle
       after the internal reset
     - the read returns ``ID``; no core port is ready at or before the last
       ``HOME_INIT`` poll that read not done; the memory ports carry only
       state-region writes until then; no request is lost
   * - ``dir_r9_lost_fill_times_out``
     - ``FILL_TIMEOUT`` set to 8 with 120-cycle memory reads, one load (the
       ports give no place to flip a header bit, so the freed slot itself is
       left to the ring test ``parity``)
     - the load ends in ``Error``; the ``FILL_TIMEOUT`` status bit and
       counter set, and no block counted as unmatched, since the E grant's
       late reply is written back; the line then reads as memory holds it
       and takes a new store
   * - ``dir_r10_filter_gates_bank_read``
     - 24 loads of fresh lines by nodes 0 to 5 with the filter on, then off;
       then node 7 writes a line and the others read it
     - node 7 reads no bank with the filter on and one per probe seen with
       it off; the others read node 7's value
   * - ``dir_r11_block_slots_from_home0``
     - all eight nodes read 48 fresh home-0 lines each at once
     - the link leaving home 0 carries the highest block-slot occupancy of
       the ring; probes of every node were timed at every stop by the ring
       monitor's order check
   * - ``dir_d1_partial_write_to_exclusive_l1``
     - an 8-byte DMA write to a line node 3 holds E with its L1 holding it
       modified, and with its L1 holding it clean
     - node 3's next load misses; the stored and DMA bytes both survive
   * - ``dir_d2_home_buffers_drain``
     - every node writes and flushes 12 home-0 lines while others read
       home-0 lines, with 60 to 120-cycle memory and 30% ready
     - reference model, completion
   * - ``dir_d3_recall_before_fill``
     - a reader holds line X S and answers recalls slowly, the writer stores
       X and then a flag line, the reader reads the flag and then X
     - a reader that sees the flag reads the new X; the flag was seen at
       least once
   * - ``dir_d4_block_slot_starvation``
     - node 0 holds 16 lines M, six nodes stream home-0 reads, node 4 reads
       node 0's lines
     - ``NODE_C2C_FILLS`` of node 4 nonzero; no fill timeout
   * - ``dir_d5_escalated_probe_state_cache``
     - retry limit 2; nodes 4 and 5 read 384 home-0 lines of the three
       entries that share a state-cache set with the written lines, each
       line once per node, two reads open per node; nodes 0 to 3 write 64
       fresh lines of the fourth entry of the set, four at a time
     - an escalated probe was sent; home 0 nacked probes for state-cache
       misses (``HOME_NACKS_STATE_MISS``); neither reading node starts more
       than four escalations while one writer asks for the probe grant;
       reissue bound
   * - ``dir_d5_escalated_probe_state_cache_limit1``
     - as ``dir_d5_escalated_probe_state_cache`` with a retry limit of 1,
       so that nearly every read escalates and the writes wait for the
       probe grant
     - as ``dir_d5_escalated_probe_state_cache``
   * - ``dir_d5_escalated_probe_state_cache_dma``
     - as ``dir_d5_escalated_probe_state_cache_limit1``, and the bridge
       makes 384 reads of lines of the same three entries, over all 16 AXI
       IDs
     - as ``dir_d5_escalated_probe_state_cache``, for the bridge as well;
       the bridge escalated a read
   * - ``dir_d5_escalated_probe_state_cache_slow_fill``
     - as ``dir_d5_escalated_probe_state_cache`` with a retry limit of 12,
       40-cycle memory and nodes 4 to 7 reading, eight reads open each. A
       state-cache fill then outlasts the two loops between escalated
       passes, and the reads keep missing the set's other entries without
       being held, so only the pin keeps the written entry until an
       escalated write's next pass
     - as ``dir_d5_escalated_probe_state_cache``
   * - ``dir_d5_escalated_probe_state_cache_slow_fill_limit20``
     - as ``dir_d5_escalated_probe_state_cache_slow_fill`` with a retry
       limit of 20
     - as ``dir_d5_escalated_probe_state_cache``; no fill timeout
   * - ``dir_d5_escalated_probe_state_cache_slow_fill_limit31``
     - as ``dir_d5_escalated_probe_state_cache_slow_fill`` with a retry
       limit of 31
     - as ``dir_d5_escalated_probe_state_cache``; no fill timeout. Two
       escalation records pin the set while home 0's block buffers wait for
       entries of it, and home 0 deadlocks unless the buffers take turns at
       the state-cache lookup
   * - ``dir_d6_home_nacks_only_by_rule``
     - 256 loads warm the state cache, then 256 loads of other lines in the
       same entries, 32 per node at once; then 64 warmed home-0 lines read
       by all eight nodes at once with 200-cycle memory
     - ``HOME_NACKS`` and the ring's nacks are zero; more than 16 misses
       were open at once
   * - ``model_notice_returns_at_window_end``
     - an E owner flushes while node 2 reads or writes, offsets -6 to 12 in
       single cycles, beside a home-0 read stream; then with home 0's write
       channel held until a block comes round, node 5 flushes its E line
       and nodes 2, 0 and 6 probe it 0 to 23 cycles later, for four loops
     - no probe returns without an answer (``BAD_RESPONSE`` and the ring
       monitor); a probe was answered at node 5 one loop after its notice
       last passed (the ring monitor's window check)
   * - ``model_request_inside_own_window``
     - node 3 writes a line, flushes it or evicts it from its L2 set, and
       reads it at once; then the same flush and read with the home's write
       channel held for 20 loops, so that the WriteBack comes round
     - node 3 reads its own value, after the write channel reopens; no
       probe returns without an answer
   * - ``model_record_outlives_reissue``
     - retry limit 1, four nodes write one line while four read it, 16
       rounds; then ``RESV_WINDOW`` 255, node 3 holds a home-1 line M under
       an LR, node 0 reads it until it escalates, and nodes 1, 2, 5 and 7
       read it 0 to 45 cycles (step 3) after the escalated probe passed
       home 1
     - an escalated probe was sent; reissue bound; every read returns node
       3's value; a read passed home 1 in a record's third loop (the ring
       monitor's record check)
   * - ``model_upgrade_after_acked_flush``
     - nodes 1 and 4 hold a line S, node 1 flushes it and node 4 writes it,
       offsets -12 to 12 in single cycles, on home-0 lines and then on
       home-1 lines, where the flush is acked before it passes node 4
     - node 4's value survives; no Upgrade granted without a copy
   * - ``model_drain_with_circulating_writeback``
     - node 4 writes 16 lines and is powered down at once, beside a read
       stream; others read the lines, node 4 wakes and reads them; then 8
       home-0 lines with home 0's write channel held through the drain, so
       that the WriteBacks come round, and two waves of reads two loops
       apart
     - every read returns node 4's values; no probe returns without an
       answer
   * - ``dir_a1_release_during_recall``
     - node 2 holds a line M in its L1 and writes it back while node 5
       writes the line, offsets -8 to 16
     - node 2's value survives
   * - ``dir_a2_core_store_during_owner_reply``
     - node 1's L2 holds a line M without its L1; node 1 stores while node
       6 writes another word, offsets -40 to 20; then node 1's store sent 0
       to 30 cycles after the ring monitor sees node 6's ``ReadUnique``
       leave node 6
     - both values survive
   * - ``dir_a3_fill_held_behind_recall``
     - node 3 holds line B S and answers recalls slowly, node 0 writes B,
       node 3 writes fresh line A while node 6 writes A, offsets 0 to 40
       with a 120-cycle recall stall and 20 to 140 with a 200-cycle stall;
       then node 3 reads A instead, so that its held fill is an E grant
     - both values of A survive; no two M holders; node 3 acks no probe of
       A before its core has taken the fill (rule 5, from the ring
       monitor's log of acks)
   * - ``dir_a4_forced_invalidations_recall_blocked``
     - node 3 holds 48 home-0 lines S and holds its recall channel for
       1,500 cycles at a time; nodes 5 to 7 write all of them
     - node 3 reads every new value
   * - ``dir_a5_owner_reply_behind_home_stream``
     - retry limit 1, node 0 holds a line M while nodes 1 to 3 stream home-0
       reads and all eight nodes write the line, 8 rounds; then node 0 holds
       8 lines M, with 2-cycle memory nodes 1 to 3 keep eight home-0 reads
       each in flight and nodes 4 to 7 write and flush home-1 lines, nodes
       4 to 7 read and write node 0's lines, the bridge keeps 16 DMA reads
       of home-0 lines in flight, and ``FILL_TIMEOUT`` is twice the block
       grant's bound
     - reissue bound, no fill timeout, node 0's values read; the stream
       outlasts the fill timeout after the owned lines are requested, and
       no block slot leaves home 0 free and unreserved for longer than the
       fill timeout and a loop
   * - ``dir_f1_escalation_in_busy_ring``
     - retry limit 1, every node stores one line three times a round and
       the bridge writes 8 bytes of it three times, while every node keeps
       loads and stores of its own on 16 shared lines in flight; 24 rounds
       over both homes and parities, in the product and (``_formal``) in
       the proof configuration
     - an escalated request goes out again within two loops of its last
       send (ring monitor); reissue bound; an escalated probe was sent
   * - ``dir_b3_notice_starved``
     - node 3 holds four L2 sets of even E lines, then loads new lines of
       those sets between even misses of its own, so its evictions stage
       notices while its request engine takes the free even slots; nodes 0
       to 2, upstream of it, keep even misses of their own in flight
     - each notice of node 3 is inserted within the retry limit plus four
       loops of being staged; a notice went out in the node's reserved
       slot after asking for the grant; no other stop held the grant and
       node 3 sent no escalated probe meanwhile
   * - ``dir_f3_fill_against_waiting_upgrades_formal``
     - node 0 holds both lines of one L2 set Read-Only in its L1, shared
       with node 1; with 200-cycle memory it misses on a third line of the
       set and then on another line, which takes the second MSHR, and
       stores to both lines of the set; four trials. Only the proof
       configuration reaches this, because in the product the eight ways
       and eight MSHRs need more requests than a core may have open
     - every request completes within the wait bound; node 1 reads node
       0's stores; a store was sent as an ``Upgrade``
   * - ``dir_f3_fills_in_one_set_formal``
     - as ``dir_f3_fill_against_waiting_upgrades_formal``, but the second
       MSHR's miss falls into the same set, so both fills need a victim
       there and neither can stand in for the other while it sleeps
     - as ``dir_f3_fill_against_waiting_upgrades_formal``
   * - ``dir_upgrade_meets_victim_recall_formal``
     - node 0 holds both lines of one L2 set Read-Only in its L1, with
       120-cycle memory it misses on a line of another set, then 0 to 23
       cycles later on a third line of the set, and 8 cycles after that
       stores to the first line, which waits for an MSHR
     - node 1 reads node 0's store; an ``Upgrade`` was answered with data;
       a store whose last probe on the ring (ring monitor) was an
       ``Upgrade`` saw no ``RecallInvalidate`` of its line at the core port
       meanwhile, because the victim recall of a waiting ``Upgrade`` turns
       it into a ``ReadUnique`` and an ``Upgrade`` in an MSHR keeps its way
   * - ``dir_c7_error_fill_drops_shared_copy_formal``
     - nodes 0 and 1 hold a line S, core 0 gives its copy back and sends
       ``ReadUnique``, whose memory read the home's memory answers with
       SLVERR; core 2 then reads, stores and writes the line back into its
       L2, and core 0 reads it again. Line ``0xa7`` and two fresh lines
     - core 0's ``ReadUnique`` ends in ``Error``; core 0's last read returns
       core 2's store
   * - ``dir_c6_second_read_after_write``
     - cores 1 and 2 share a fresh home-0 line and core 5 holds another
       line S; core 0 writes that line and core 5 holds its recall back
       (at most 400 cycles), so node 5's fills wait. Core 5 reads the first
       line, core 1 stores to it 0 to 44 cycles later (step 4), and core 5
       reads it again 0 to 9 cycles (step 3) after core 1's store was
       performed
     - a second read accepted after the store returns the stored value (the
       reference model checks every load against the values its line held
       from its acceptance on); a second read was accepted while the first
       was still open
   * - ``dir_c9_state_pressure_dma_limit1``,
       ``dir_c9_state_pressure_dma_limit1_seed44``,
       ``dir_c9_state_pressure_dma_limit1_seed76``,
       ``dir_c9_state_pressure_dma_limit1_seed87``,
       ``dir_c9_state_pressure_dma_limit31``
     - proof configuration, retry limit 1 or 31, 40-cycle memory reads and
       writes; for 60,000 cycles the three cores keep up to 10 loads,
       stores, evictions, cleans and flushes open on 16 lines, two in each
       of the 8 state entries, and a DMA burst starts in 6% of the cycles
       (80% writes, up to 171 beats, INCR inside its 4 KiB page). One burst
       in 20 is aimed at the state region, which the bridge answers with
       DECERR, and one in five starts within 8 lines below it. Stimulus
       seed 76 has a read of node 1 that waits 6,384 cycles for its MSHR
       and its node's escalation turns. In stimulus seed 44 another node's
       escalated ``ReadUnique`` passes node 1 in the cycle that an S fill is
       installed for a waiting read, and seed 87 has a first write burst of
       52 lines whose B response comes after its 52 operations have shared
       the bridge's two slots with later read bursts
     - no core request stays open past the wait bound that the reference
       model holds it to, and no DMA line past its DMA line limit, timed
       like the reference model from its burst's address handshake. The
       cluster assertion ``sequence_progress_response`` holds every core
       request to the same wait bound at the core port. A watchdog of the
       test checks it every 64 cycles, prints the late requests and home
       0's state-cache and busy-nack counters, and ends the test, because a
       hung cluster never drains
   * - ``dir_own_recall_meets_dma_write_formal``
     - proof configuration. Node 2's L2 holds line ``0x325`` M and its L1
       nothing. Core 2 sends ``ReadUnique`` of the line and, one cycle
       later, ``ReadShared``, and stores once the first fill arrives. The
       DMA port writes the whole line from 6 cycles before the
       ``ReadUnique`` to 24 cycles after it, and core 2 answers recalls 0,
       6, 12 or 20 cycles after taking them, 124 trials
     - both requests and the DMA write end within the wait bound of the
       reference model; two loops after they end, core 2 holds no copy of
       the line that is not one of its latest values, so a copy that the
       write made stale has been recalled; cores 2 and 1 then read the line
       (reference model); a recall of the line was taken while the DMA
       write and a request of core 2 were open
   * - ``dir_own_recall_pairs_formal``,
       ``dir_own_recall_pairs_formal_seed3``
     - proof configuration, 200 random trials. A random core holds a
       random line M in its L2 only, M in its L1, or S beside another
       node, then sends two requests to it, each ``ReadShared``,
       ``ReadUnique``, ``Upgrade``, ``CleanLine`` or ``FlushLine``, 0 to 3
       cycles apart, and answers recalls 0, 6, 12 or 20 cycles after
       taking them. The DMA port writes the whole line from 6 cycles
       before the first request to 24 cycles after it
     - as ``dir_own_recall_meets_dma_write_formal``
   * - ``dir_state_entry_always_fails_formal``
     - proof configuration. The memory answers SLVERR to every read of
       home 0's state entry 1 (lines ``0x80`` to ``0xFF``), and core 0
       sends ``ReadShared`` of line ``0x80``. Then the entry reads well
       again. Core 1 reads line ``0xC3`` and the DMA port reads line
       ``0xA1`` while the given-up entry is cached. Core 0 then reads a
       line of entries 3 and 5, which share its state-cache set, and core 2
       reads line ``0xFE``
     - core 0's request ends in ``Error`` within the wait bound after
       exactly four reads of the entry; ``ERROR_STATUS.HOME_READ`` is set,
       ``HOME_ERROR_ADDR`` records a read of the entry and the interrupt is
       high; core 1's read ends in ``Error`` and the DMA read gets SLVERR
       with zero data on both beats, with no read of the entry in between;
       the reads of entries 3 and 5 end without ``Error``; core 2's read
       ends with a fill checked by the reference model after exactly one
       more read of the entry; no probe comes back without exactly one
       answer
   * - ``dir_failing_entries_spare_other_fills_formal``
     - proof configuration. Every read of home 0's state entries 1 to 4
       fails, and the cores send one ``ReadShared`` to a line of each. 300
       cycles later core 2 reads line ``0x325`` of entry 6, which reads
       well and is not in the state cache
     - core 2's read ends without ``Error`` and the four requests end,
       ``Error`` allowed, all within the wait bound; status, record and
       interrupt as in ``dir_state_entry_always_fails_formal``
   * - ``dir_given_up_writeback_formal``
     - proof configuration, home 0's state entry 1. Core 2 takes a line of
       it M and stores, and ``CleanLine`` of unheld lines of entries 3 and
       5 evict the entry, written back dirty. Every read of the entry then
       fails. Core 2 writes the line back and flushes it, a miss makes the
       home give the entry up, the memory recovers, the entry is evicted,
       and core 1 reads the line
     - the hand-back is taken while the entry is given up; the eviction
       reads the entry once and writes it once; core 1 gets a fill with
       core 2's data within the wait bound; no protocol error
   * - ``dir_given_up_clean_line_formal``
     - as ``dir_given_up_writeback_formal``, but core 2 hands the line back
       with ``CleanLine`` of its M line and keeps S
     - as ``dir_given_up_writeback_formal``
   * - ``dir_given_up_evict_notice_formal``
     - as ``dir_given_up_writeback_formal``, but core 2 holds the line E and
       drops it with ``FlushLine``, which sends an ``EvictNotice``
     - as ``dir_given_up_writeback_formal``, with the memory's initial data
   * - ``dir_given_up_owner_reply_formal``
     - as ``dir_given_up_writeback_formal``, but the hand-back is the M
       owner's ``DataReply`` with ``update_home`` to a ``ReadShared`` whose
       probe passes the owner before the home, chosen by ring order
     - as ``dir_given_up_writeback_formal``
   * - ``dir_given_up_merge_fails_formal``
     - as ``dir_given_up_writeback_formal``, but the entry's reads still fail
       when it is evicted, and recover afterwards. Cores then read and store
       lines ``0x25`` and ``0x27`` of the entry, which share the handed-back
       line's byte, and read line ``0x61``
     - the eviction reads the entry four times and writes it once, with
       ``HOME_READ`` set; the handed-back line's reads get its data; the two
       lines of its byte end in ``Error``, each answered by an error reply
       with ``keep_shared``; line ``0x61`` is served with its data
   * - ``dir_given_up_late_notice_formal``
     - proof configuration. Node 0 holds a line of entry 1 M, downstream of
       the home on node 2's probe. The entry is written back dirty and given
       up, then memory answers the entry's reads again but takes 240 cycles
       per line read. Core 2 sends ``ReadUnique`` of the line, the entry is
       evicted and read well again before core 2's reply arrives, and
       core 1 then reads the line
     - core 2 gets ``Error`` from an error reply with ``keep_shared`` and
       node 2 sends no ``EvictNotice``; core 1 gets node 0's data, and
       node 0 keeps the line until it gives it up
   * - ``dir_given_up_upgrade_error_formal``
     - proof configuration. Cores 0 and 1 hold a line of entry 1 S, the
       entry is written back and given up, and core 0 stores (``Upgrade``).
       The memory recovers and the line is read and written again. Last, a
       store whose line data read fails
     - the ``Upgrade`` ends in ``Error`` with a ``keep_shared`` error reply
       and no notice; later reads and writes see correct data; the failed
       data read's reply has no ``keep_shared`` and the line comes back with
       one ``EvictNotice``
   * - ``dir_c1_dma_write_during_local_grant``
     - node 2's L2 holds a fresh line E with the L1 S (the store goes out
       as ``Upgrade``), E with the L1 empty, or M with the L1 empty (both
       ``ReadUnique``), so the node answers from its own L2. Core 2 takes
       the response 28, 30, 32, 64 or 151 cycles after its request was
       accepted, and the DMA port writes the whole line 0 to 12 cycles
       after the acceptance, 195 trials
     - the DMA write's B response comes after core 2 took its response,
       because the ``WriteFull`` may be acked only then; 100 cycles after
       the write core 2 no longer holds the line, and cores 2 and 5 read
       the DMA data
   * - ``dir_c3_owner_data_after_fill_timeout``
     - ``FILL_TIMEOUT`` at its reset value. Core 0 holds a line M with two
       stores, core 1 stores to it and core 0 answers the recall 6,000
       cycles after taking it; line ``0x1ff`` and a fresh line of each
       home
     - 500 cycles after core 0's answer, core 2 reads core 0's stores, or
       core 1's where its store completed; a fill of core 1 timed out
   * - ``dir_c4_probe_meets_power_down_flush``
     - each node with a node upstream of it (1, 2, 3, 5, 6 and 7) in turn
       is the owner. Its core holds a fresh line M (the target) and a line
       of the first L2 set S in its L1, and lines S in every other way of
       the target's set, the last, so that the flush walk reaches the
       target last and its reply is the node's only message. The core
       answers recalls 8 cycles after taking them. An unhindered
       power-down of each owner first gives the times at which the walk
       recalls the two L1 lines. In each trial home 0's writes are held,
       and DMA writes and write-backs of the nodes outside the trial fill
       every block slot but one. Software then sets the owner's
       ``NODE_RESET`` or ``DOWN`` bit, the node upstream stores to the
       target halfway between the two recall times, and the owner's core
       answers that recall 0 to one loop minus one cycle after the walk
       would have reached the target. Every answer time is used with both
       bits, 48 trials, and the owner is back on before the next trial
     - the owner acks the store's probe after its walk has begun, and its
       stop goes into bypass within two loops after the reply left and
       never with the reply unsent (ring monitor); the store ends without
       ``Error`` and the storing core then reads the owner's data and its
       own store; the node goes off, or comes back on after the reset
   * - ``dir_c8_probe_after_fill_error``
     - core 1 reads a fresh home-0 line whose memory read the memory
       answers with SLVERR, and core 2 reads it 0 to 110 cycles later
     - no probe comes back with neither ack nor nack (ring monitor), and
       ``BAD_RESPONSES`` reads zero; core 1's read ended in ``Error`` in
       at least one trial
   * - ``dir_c5_late_blocks_for_bypassed_stop_formal``
     - proof configuration, ``FILL_TIMEOUT`` 150, memory reads of one
       cycle except 240 for the late lines. Node 0 reads each late line
       first and the other of nodes 1 and 2 then reads it from node 0, so
       that the home grants the late read S. Nodes 1 and 2 read two late
       lines each, and software powers both down while they wait; then
       node 1 alone with one line. Last, core 0 holds a line M and answers
       its recall 600 cycles late while node 1 reads the line and powers
       down, so that the owner's reply, which the home must also take,
       reaches node 1's stop in bypass
     - the late reads end in ``Error`` and the nodes are off before the
       memory or core 0 answers them; node 0's four reads of other lines
       that follow end without ``Error`` within 3,000 cycles;
       ``BLOCK_BUSY`` does not rise over 40 loops of an idle ring while
       the nodes are off, and ``UNMATCHED_BLOCKS`` then reads the number
       of late replies; after the wake cores 2 and 1 read core 0's store
       from the home
   * - ``dir_c2_state_entry_read_error_formal``
     - proof configuration. The memory answers SLVERR once to home 0's
       read of the state entry that covers line ``0x81``; core 0 reads
       line ``0x81``, then the three cores read and store to lines
       ``0x81``, ``0xa3`` and ``0xc1`` of that entry and read back the
       stores
     - every request is answered, ``Error`` included, within the wait bound
       of the reference model; no probe comes back without exactly one
       answer (ring monitor) and ``BAD_RESPONSES`` reads zero

Protocol model counterexamples M1 to M5 have the tests above. M6, the
reissue bound with eight nodes, is checked by ``tts_lock`` and
``dir_r7_starving_stops_hold`` and by the ring monitor in every test.

Tests of the reissue bound
~~~~~~~~~~~~~~~~~~~~~~~~~~

Each test meets one cause of the formula's table with an escalated
request, with the retry limit at 1 so that requests escalate early, and
the ring monitor holds every request to the formula with the limits in
force. A test also requires that it reached its cause, and reports the
escalated probes, the requests nacked after their first escalated send
and the most reissues beside the bound. The tests are in
``dv/tb/lnc_bound_tests.sv``.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
     - reached when
   * - ``bound_transfer_slow_memory_and_core``
     - 12 pairs of nodes store to a fresh line 6 to 15 cycles apart, with
       200-cycle memory reads, 180-cycle writes, responses taken 32 cycles
       after their valid and recalls answered 64 cycles after theirs; in
       the product and (``_formal``) in the proof configuration
     - an escalated store was nacked
   * - ``bound_reply_places_full``
     - node 2 holds 8 lines M in its L1 and takes recalls only every 151
       cycles; the other nodes read or write 7 of them, then one more node
       writes the eighth, 4 rounds
     - node 2 nacked, and the last store was nacked after it escalated
   * - ``bound_notice_behind_upstream_traffic``
     - node 5 flushes an E line while the other nodes but 7 keep 12 misses
       each of the line's parity in flight, and node 7 stores to the line 0
       to 2 cycles later, 8 rounds
     - a store sent before node 5's notice escalated. The notice never
       waited more than 5 cycles, because a stop that removes its own probe
       leaves the slot to the next stop, and an owner's replies never wait
       behind a notice
   * - ``bound_staggered_upgrades``
     - every node reads a line, then every node stores to it one after the
       other, 1 to 25 cycles apart, as at the release of a Test&Test&Set
       lock, 32 rounds; also ``_formal``
     - an escalated request was nacked
   * - ``bound_lr_spin``
     - node 1 owns a line and keeps taking LRs of it with a 255-cycle
       reservation window while node 6 stores to it, 6 rounds
     - every store escalated. The window may not nack an escalated probe,
       so no escalated nack is needed

Tests of the probe grant's turns
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The probe grant is shared by every starving requester, and a turn ends
only through the holder's rest (Ring document, Probe grant). Two tests in
``dv/tb/lnc_progress_tests.sv`` load the two requesters that the turn rule
does not spell out: a node whose notices starve, and the I/O bridge with
many held operations. A watcher bound to the ring master's ports sees the
grant (``grant_valid_o``, ``grant_stop_o``) and the starvation bits of the
link into the master, which carry every stop's request of the loop that
the slot has just made. The ring monitor adds each stop's escalations, its
nacked requests and the starvation bit on the link leaving it. The
reference model checks the data and the reissue bound stays in force.

The limits come from the turn rules and from ``E``, the escalated nacks of
the reissue bound (Ring protocol, section Reissue bound), which the
environment evaluates with its models' limits. ``P`` is a loop, ``L`` the
retry limit, ``A`` the stops that may ask (the eight nodes and the bridge),
``h`` the requests that the stop may hold (its core's requests in flight, or
the bridge's 16 slots) and ``B`` the bridge's slots:

=====================  ===========================================  =========================
limit                  value                                        product, ``L`` = 1 (2)
=====================  ===========================================  =========================
one turn ``T``         ``(2E + 8) P``                               4,752 (4,800) cycles
holder, once another   at most ``T`` more                           4,752 (4,800) cycles
stop asks
a stop's wait for the  ``2P + (A - 1) T``                           38,064 (38,448) cycles
grant
rest after a turn      no starvation bit from 8 to ``2P - 8``       8 to 40 cycles
                       cycles after the last escalation of the
                       turn is acked
nacked request         ``L((L + 2)P + 3) + 2P + hAT`` from the      42,891 (43,446) cycles
                       first nack to the ack                        for ``h`` = 1
escalations of one     ``B - 1 + floor(L((L + 2)P + 3) / 3P) + 1``  17
parity that the
bridge starts while
one of its nacked
operations waits
request or DMA         ``(L + 1)((L + 2)P + 3) + 2P + hAT`` plus    689,582 cycles for the
operation ``W``        ``FILL_TIMEOUT`` and 1,000 cycles, from      bridge
                       handshake to response
DMA line               ``(floor((Q + k) / B) + k + 1) W`` from its  ``W`` for the first line
                       burst's address handshake                    of a read burst with up
                                                                    to 15 lines ahead
=====================  ===========================================  =========================

A DMA line also waits for a slot behind the ``Q`` line operations that
were still open when its burst's address was accepted, and behind the
``k`` earlier lines of its own burst. Before each of those ``k`` lines,
every slot can also go to a line of a later burst of the other kind:
reads and writes take turns on a contested slot, and reads take the slots
that free while a write gathers the beats of its next line. Every slot
finishes its operation within ``W``, so after ``floor((Q + k + kB) / B)``
rounds of ``W`` the line has a slot, and it then needs one more ``W``. The
testbench sees a write line complete only at its burst's B response,
which follows the burst's last line, so every line of a write burst of
``n`` lines is held to ``k = n - 1``. In the proof configuration (``B`` =
2) at ``L`` = 1, ``W`` is 13,230 cycles. With stimulus seed 87 of
``dir_c9_state_pressure_dma`` at that limit, the first DMA burst writes 52
lines. Its B response comes 14,469 cycles after its address handshake,
once its 52 operations and 46 lines of three read bursts accepted after it
have passed the two slots, and its first line is allowed 77 times ``W``.

A turn starts when the master grants the stop. The reserved slot reaches
it within two loops, and a starving notice of a parity may go out ahead of
that parity's escalation, for which we allow one loop. The escalation is
sent ``E + 1`` times, two loops apart, its last answer is read within two
loops, and the grant ends at most three loops after the stop stops asking.
A stop that asks is granted after at most one turn of every other stop that
asks, and a stop with ``h`` held requests escalates one of each parity a
turn, so a held request waits for at most ``h`` rounds of ``A`` turns. The
rest is checked in ``progress_notice_rest`` and ``progress_dma_held``, and
in its middle only, because the node's and the bridge's bits were seen to
drop within 6 cycles of the ack in these tests. An escalation that a stop
sends within those 8 cycles was decided before it read the ack, so the
turn goes on until that one ends.

The bridge limit assumes a fair choice among held operations, which is
the change under way in the bridge. An operation waits behind at most the
other ``B - 1`` slots, one escalation of its parity a turn. It may be
reissued for up to ``L((L + 2)P + 3)`` cycles after its first nack before it
is held, and the bridge's escalations of one parity start at least three
loops apart (a turn holds the grant for a loop and the bridge then rests for
two), which adds the last two terms. The I/O bridge document now picks the
lowest slot number first and gives no such bound.

.. list-table::
   :header-rows: 1
   :widths: 22 48 30

   * - test
     - stimulus
     - reached when
   * - ``progress_notice_stream``
     - retry limit from ``+retry_limit``; node 3 fills four L2 sets with E
       lines and then loads lines of those sets in turn, twice as many as
       the ways, so that every load evicts an E line and stages a notice. Each such load is followed by a load of
       a line that nodes 0, 1, 2 and 4 share, which keeps node 3's request
       engine on the free slots, and the loads are spaced 6 to 24 cycles
       apart. Nodes 0, 1, 2 and 4 keep reading those shared lines, which
       fill four L2 sets of their own, so that every read misses. Nodes 5
       to 7 store to one of four lines in rounds, one store each at a time.
       ``+one_parity`` puts every line but the stored ones on the even
       parity
     - a notice of node 3 that had waited past the retry limit went out in
       its reserved slot, node 3 held the grant while another stop asked,
       a store of nodes 5 to 7 escalated, and with ``+notice_turns`` node 3
       had a turn with notices in its reserved slots and no escalation
   * - ``progress_dma_held``
     - retry limit 1; every core keeps two stores open to six lines, and
       the bridge keeps 14 operations in flight on free AXI IDs: 64-byte
       reads of four of the lines and 8-byte writes of the other two, one
       write a line at a time, 200 operations in all
     - the bridge started at least 32 escalations, and a nacked operation
       waited behind another escalation of its parity

Each test fails when a limit of the table is broken, and the checks run
while the test measures, so that a request that is never served fails as
soon as its limit has passed and the watchdog of 400,000 cycles ends the
run. The contending stores of ``progress_notice_stream`` and the stores
and DMA operations of ``progress_dma_held`` are also held to the
request limit with their own ``h``.

``progress_notice_rest`` runs the stimulus of ``progress_notice_stream``
and also checks the rest of every stop. The retry limits are 2 and 0
because at 1 node 3's own misses escalate so soon that its notices hardly
ever starve (at most 5 of about 800 in our runs). Whether a notice has
starved is read from the notice watcher that ``dir_b3_notice_starved``
binds into each node.

=================================  ====  =====  ==========================================
test                               seed  limit  result on the RTL of this tree
=================================  ====  =====  ==========================================
``progress_notice_stream``         121   2      passes
``progress_notice_stream_limit0``  125   0      passes
``progress_notice_rest``           132   2      fails (known issue)
``progress_notice_rest_limit0``    129   0      fails (known issue)
``progress_dma_held``              131   1      passes
=================================  ====  =====  ==========================================

The results of the first four tests are the same in the simulator
(``make test-sim`` for the two that pass, ``make test-known`` for the
rest) and in Verilator, where they were run alone with the runner's
Verilator backend and the build of ``make test-verilator-top``. In
``progress_notice_stream`` in the simulator node 3 sent 799 notices, 44 of
them after they had starved and 12 of those in its reserved slots, and had
9 turns with notices alone, none longer than 96 cycles. No stop kept the
grant more than 168 cycles after another stop asked, none waited more than
497 cycles for it, and the contending stores took at most 596 cycles. At a
retry limit of 0 the figures are 216, 642 and 674 cycles.

Node 3 breaks its rest in both ``progress_notice_rest`` runs. When one of
its notices has starved as its last escalation of a turn is acked, or
starves during the two loops that follow, its starvation bit stays up or
comes back (first 17 cycles after the ack in the simulator and 35 in
Verilator at a retry limit of 2, 20 and 8 at 0). The Ring document's rule
that a stop lets its bit fall for two loops at the end of each turn
therefore does not hold for starving notices, and the master can keep the
grant with that node for another turn. The specification does not say
whether a notice may ask during the rest. No other stop was left waiting
beyond the limits in these runs. Node 3's bit also came up inside a rest in
``progress_notice_stream`` (78 cycles in all), where the rest is not checked.

``progress_dma_held`` failed on the bridge's earlier lowest-slot-first
choice. In the simulator a read waited while the bridge started 34
escalations of its parity, against the limit of 17, and took 35,390 cycles
of the test's 36,864, in the simulator and in Verilator alike. With the
bridge's held operations escalated in turn (design review row F18) it
passes in the simulator.

Each test was shown to fail on a copy of the tree with a planted fault, by
hand and not by a make target. With the node's starvation bit kept up for
good once a notice of the node has starved, ``progress_notice_stream``
fails at both retry limits. Node 3 kept the grant longer than a turn
(4,800 and 4,752 cycles) after another stop asked, the other stops then
waited past their limit for the grant and their held requests past theirs,
and the watchdog ended the run. With the bridge's rest taken out,
``progress_dma_held`` fails on the rest check (23 times) besides the slot
choice. Its stream ended within one turn, so the turn limit was not
reached. Each of the five runs takes 12 to 15 CPU seconds in the
simulator and 6 to 20 in Verilator.

Stress tests
~~~~~~~~~~~~

Two tests in ``dv/tb/lnc_stress_tests.sv`` load the places where a node
may stop or lose data when several requests of one line meet. Each runs in
the product and (``_formal``) in the proof configuration, and is checked by
the reference model, the ring monitor's reissue bound and the watchdog.

.. list-table::
   :header-rows: 1

   * - test
     - stimulus
   * - ``evict_upgrade_stress``
     - every core loads and stores the lines of two L2 sets (two more than
       the ways in each), node 0 twice as often. Each cycle every L1 gives
       up each copy of a line it has no request of open or queued, S copies
       with ``ReleaseEvict`` and M copies with a write-back, at a chance of
       2 to 12% drawn for the core. Give-ups therefore land right before
       and after the core's requests and responses of the same line and
       beside its open requests of the same set, and the test fails unless
       each kind was seen. The first version gave up S copies under an open
       ``Upgrade``, which found a ``Grant`` offered after the node had taken
       the give-up, a lost record of the L1's new M copy after a give-up and
       a ``Fill`` of M, and a hang at the proof size. The Interface document
       (Core port) has since forbidden that give-up
   * - ``owner_reply_stress``
     - the last node holds three lines M and keeps storing to them, while
       the other nodes load or store one of them within 12 cycles, with
       slow recall answers, owner write-backs and DMA reads in the round.
       The L1 copies are checked after each round

``evict_upgrade_stress`` passes in the simulator with seeds 1001 to 1020
and ``evict_upgrade_stress_formal`` with seeds 2001 to 2020, as do their
listed seeds and the seed regressions ``evict_upgrade_stress_seed20`` and
``evict_upgrade_stress_formal_seed4``, which now run the new stimulus.
Each run gave up between 283 and 576 copies, and no node reissued a
request more than 10 times (bound 125) or, at the proof size, 8 times
(bound 82). ``owner_reply_stress_formal`` at 400 rounds passes with seeds
3001 to 3020. ``owner_reply_stress_formal_seed48`` failed on the RTL
before the L2 put the owner replies of one line in command order, and now
passes.

Fix removals
~~~~~~~~~~~~

A directed test shows something only if it fails without the fix it
covers. For every review row whose fix is in the RTL we take the fix out of
a copy of the tree with a one-line change and run the row's covering test
on the copy. The changes are listed in ``dv/review/fix_removals.tsv`` in the
format of the mutant table, and ``make fix-removals`` applies each one to
its own copy and runs the test there. It is not part of CI. Where a fix
spans several lines, the change disables its key condition. A run fails
when the test or a design assertion reports an error or the testbench's
cycle watchdog expires, and the runner stops a run at its first error
line. A build error or a wall-clock time-out would not count as a failure,
and neither happened. The target ends with an error while any row does not
fail. The whole table took 13 minutes with two simulator jobs on the
shared machine before the reworked tests lengthened several runs, and it
has not been run whole since. Rows E and P are left out because unit tests and the
protocol model cover them.

.. list-table::
   :header-rows: 1
   :widths: 6 20 44 30

   * - row
     - test
     - change in the copy
     - outcome
   * - R1
     - ``dir_r1_sharer_downstream_of_home``
     - a sharer invalidates only when it writes the empty response field
       itself (``invalidate_taken`` built from ``take``)
     - fails, core 1 still holds the written line in its L1
   * - R2
     - ``dir_r2_read_fill_passed_by_write``
     - a passing invalidating probe never marks a ``ReadShared`` MSHR stale
     - fails in the home-1 trials, core 0 reads its old S copy after node
       4's store (on the design all 25 of those reads returned use-once)
   * - R3
     - ``dir_r3_clean_keeps_shared``
     - the home ignores ``keep_shared`` and leaves ``cached`` clear
     - fails, core 2 reads its own old value after another node's store
   * - R4
     - ``dir_r4_partial_write_sharers_and_e``
     - the ``WritePartial`` branch of an M owner is disabled, so the owner
       acks and invalidates
     - fails, the reference model sees memory written with a value the
       line never held
   * - R5
     - ``dir_r5_notice_under_grant``
     - the probe grant reserves the probe slots of every frame
     - fails only by the master's assertion ``mst_reserve_probe``
   * - R6
     - ``dir_r6_upgrade_against_escalation``
     - a nacked ``Upgrade`` is reissued as ``Upgrade``
     - fails, the ring monitor sees the nacked ``Upgrade`` come back
       unchanged
   * - R7
     - ``dir_r7_starving_stops_hold``
     - a held request may also leave unescalated in any free slot
     - fails, the request engine's assertion fires first, and run to the
       end the ring monitor counts 550 reissues past the retry limit
   * - R8
     - ``dir_r8_reset_then_first_access``
     - the home's memory port gets no command before initialization ends
     - fails, ``HOME_INIT`` still reads 0 after 9,216 cycles
   * - R9
     - ``dir_r9_lost_fill_times_out``
     - the fill timeout never fires
     - fails, a fill 120 cycles late completes without error under an
       8-cycle timeout
   * - R10
     - ``dir_r10_filter_gates_bank_read``
     - the bank is read for every probe whatever the filter says
     - fails, node 7 reads its banks for lines it never held
   * - R11
     - ``dir_r11_block_slots_from_home0``
     - ``stop_at_position`` places home 1 after all eight nodes
     - fails, the ring monitor sees a probe of node 7 on the link into
       home 1 in the cycle it left node 7, where the ring order puts 14
       cycles between them
   * - D1
     - ``dir_d1_partial_write_to_exclusive_l1``
     - a core write that hits an E line in the L2 is answered without the
       dual-tag change to M
     - fails, memory is written with a value the line never held
   * - D2
     - ``dir_d2_home_buffers_drain``
     - the home takes an incoming block only while none of its request
       trackers is busy, so blocks wait on trackers again
     - fails, a read completes with an error at cycle 8,960, the interrupt
       is raised, and requests then wait past the escalation bound
   * - D3
     - ``dir_d3_recall_before_fill``
     - a fill no longer waits for ``fill_clear``
     - fails, core 5 sees the flag set and then the old data
   * - D4
     - ``dir_d4_block_slot_starvation``
     - the block grant reserves no block slot
     - fails only by the master's assertion ``mst_reserve_block``
   * - D5
     - ``dir_d5_escalated_probe_state_cache_slow_fill``
     - escalation records pin no state-cache entry
     - fails, an escalated write of node 2 is nacked 115 times against a
       bound of 114. Seeds 1 and 2 fail the same way, and with seed 3 the
       copy passes (at most 63 reissues against 114), so the kill depends
       on the seed.
       ``dir_d5_escalated_probe_state_cache`` passes on the copy (at most 7
       reissues of a read against 99), we think because with a retry
       limit of 2 the reads are soon held for the grant and the set stops
       missing
   * - D6
     - ``dir_d6_home_nacks_only_by_rule``
     - ``DefaultCfg`` has 16 home trackers instead of 80
     - fails, with 64 misses open at once home 0 nacks 204 probes (none on
       the design)
   * - M1
     - ``model_notice_returns_at_window_end``
     - a node's transfer window lasts one loop less a cycle, which is
       the window before the fix (see below)
     - fails, the ring monitor sees node 5 leave probes unanswered 6 and
       15 cycles after a pass of its notice that no longer renewed the
       window
   * - M2
     - ``model_request_inside_own_window``
     - the snoop unit reports no MSHR inside a window
     - fails in the trials with the home's write channel held, where the
       error interrupt is raised
   * - M3
     - ``model_record_outlives_reissue``
     - the home's escalation records live two loops
     - fails, the ring monitor sees home 1 ack a probe of node 2 to a line
       48 cycles after an escalated probe of node 4 to it passed
   * - M4
     - ``model_upgrade_after_acked_flush``
     - an acked ``FlushLine`` opens no window at the home
     - fails in the home-1 trials, where the error interrupt is raised
   * - M5
     - ``model_drain_with_circulating_writeback``
     - a window restarts when its message is inserted but not when the
       message passes the node again
     - fails in the drain with home 0's write channel held, where the error
       interrupt is raised
   * - M6
     - ``tts_lock``
     - the retry limit resets to 8
     - fails, ``CONFIG`` reads a retry limit of 8 after reset, which allows
       18 reissues with eight nodes
   * - A1
     - ``dir_a1_release_during_recall``
     - a release of a line whose owner reply is parked is not taken and is
       admitted again later, like a parked core request (the release branch
       of the compare stage runs only without ``slot_hit``)
     - fails, core 7's read of the line ends in a fill-timeout error with
       memory's old value, and the error interrupt is raised
   * - A2
     - ``dir_a2_core_store_during_owner_reply``
     - none (see below); with the L2 seeing no snoop lock the test still
       passes
     - no change removes the protection
   * - A3
     - ``dir_a3_fill_held_behind_recall``
     - an MSHR whose fill the L2 has taken no longer counts as owning
     - fails, node 3 acks node 6's probe of A 84 cycles before its core
       takes the fill (rule 5)
   * - A4
     - ``dir_a4_forced_invalidations_recall_blocked``
     - a mark that finds no free recall entry sets no bit for the scan
     - fails, core 3 still holds the line S 2,000 cycles after core 6 was
       granted M
   * - A5
     - ``dir_a5_owner_reply_behind_home_stream``
     - a node never asks for the block grant
     - fails, node 0's owner replies find no block slot, and core 7's
       ``ReadUnique`` of a line node 0 owns ends in ``Error`` at the fill
       timeout, which also raises the interrupt
   * - F1
     - ``dir_f1_escalation_in_busy_ring_formal``
     - the probe grant's reserved frame moves on by one frame every loop
       (``dv/review/f1.patch``, which puts the removed register back)
     - see below
   * - F2
     - ``dir_f1_escalation_in_busy_ring_formal``
     - held requests of one parity take turns in the reserved slot
     - fails, an escalated request of node 2 waits 48 cycles (four loops)
       between two sends
   * - F3
     - ``dir_f3_fills_in_one_set_formal``
     - an ``Upgrade`` waiting for an MSHR keeps its copy from a fill
     - fails, core 0's two misses and two ``Upgrade`` requests stay open,
       and the cluster harness's progress assertion fires for each of them
       about 6,300 cycles after they were accepted. Run to its end, each is
       reported past the reference model's wait bound (16,185 cycles).
       ``dir_f3_fill_against_waiting_upgrades_formal`` passes on the copy
       since row F15, whose fill swap offers the other set's fill in the
       sleeping fill's place and so frees an MSHR for an ``Upgrade``
   * - F8
     - ``dir_upgrade_meets_victim_recall_formal``
     - the L2 never passes a fill's victim recall decision to the request
       table and the request engine
     - fails, with a gap of 10 cycles core 0's store leaves node 0 as an
       ``Upgrade``, core 0 takes a ``RecallInvalidate`` of the line 34
       cycles later, and the store is answered with a ``Fill``. The data
       checks pass on the copy, because row F15's fill swap lets the
       grant past the sleeping fill and the L2 answers from its own copy
   * - F17
     - ``dir_d5_escalated_probe_state_cache_limit1``
     - a node never ends its turn of the probe grant
     - fails, node 4 starts 382 escalations while node 0 asks for the
       grant, against the four that two turns allow
   * - F17
     - ``dir_d5_escalated_probe_state_cache_dma``
     - the bridge never ends its turn of the probe grant (row ``F17b``)
     - fails, the bridge starts 187 escalations while node 0 asks for the
       grant
   * - F19
     - ``dir_d5_escalated_probe_state_cache_slow_fill_limit20``
     - the master never passes a reservation on to the next block slot
     - fails, the master's assertion that a reservation on a block that
       came round untaken is passed on fires after 42 seconds of the run,
       before any read has timed out

Every row but A2 and A6 has its change. Other parts of the L2 now give
the protection of A2 (see below), and the A6 fix changed the throughput
budget and the test's report, not the RTL. The D2 fix is a unit of its own, the
home's block buffers with their own room check and memory path, so its
copy ties the blocks back to the trackers in the strongest form: a block is
taken only while no tracker is busy. The weaker form, a block refused while
a ``DataReply`` waits for a block slot, passes the test, because its traffic
never keeps a reply waiting long (37 blocks were refused and the reply
waited 12 cycles at most). The F1 fix took out a register, so its row is a
patch that puts the register back (kind ``patch`` in the table). On the
master before the fix both ``dir_f1`` tests failed, with an escalated
request of the I/O stop waiting 45 cycles between two sends in the proof
configuration and one of node 7 waiting 162 cycles in the product.

The first run of the table left twelve covering tests that did not fail
with their fix removed, because their stimulus never reached the collision
of the row. We reworked ten of them from the failing case in the design
review, keeping every earlier check, and ran each reworked test on the
design and on its row's copy with ``make fix-removals`` restricted to the
row. The outcome column gives those runs. Every reworked test passes on the
unchanged design.

Some collisions leave no trace at the ports, so the ring monitor checks
their rules on the links in every test (see `Ring monitor`_). The R11 copy
fails by the ring order, the M3 copy by the escalation record and the A3
copy by rule 5, which the monitor's log of acks lets the test check. The
window check fails the M1 copy.

Three means reach most of the collisions. Holding a home's AW and W
channels keeps its block buffers full, and the tests flush M lines of other
nodes one at a time until the ring monitor sees a block on the link leaving
the home, which only a block the home has left behind can be. The owner's
WriteBack or notice then comes round again (M1, M2, M5). A hold of a few
loops keeps the nacks of waiting probers inside the reissue bound. Home-1
lines put home 1 between nodes 0 to 3 and nodes 4 to 7, so a probe from a
node of the first half is acked before it passes the second half (M4), and
a ``ReadUnique`` from node 4 passes node 0 before it reaches the home (R2).
Slow memory keeps all 64 misses of the cluster open at one home (D6).

- ``model_notice_returns_at_window_end`` passed on the copy whose window
  lasts one loop, although the ring monitor's window check sees the
  collision (117 probes answered exactly one loop after node 5's notice
  last passed, every one nacked). The window counter is loaded at the
  clock edge after the message passes, and the node sees the ring one
  register behind the link, so a window of ``ring_stages(Cfg)`` cycles
  still has a count of 1 in the cycle the notice comes round, and the pass
  renews it. That is the one loop and one cycle that the review asks for,
  and the ``+ 1`` of the design is a spare cycle. The row's copy therefore
  takes the window to one loop less a cycle, which closes before the
  notice returns. On that copy the pass saw a count of 0 and did not renew
  the window, and the ring monitor reported node 5 leaving probes
  unanswered after it.
- ``dir_a2_core_store_during_owner_reply`` passes with the L2 seeing no
  snoop lock, because two later parts of the L2 cover the same hazard.
  The L2's request table lets every core request but a plain read reach
  the compare stage only in the cycle after a hand-over cycle of its
  line's parity, so a store arrives at t+1, t+4 and so on after a snoop
  decision at t, never at the decision or the commit (t+2 and t+3) that
  the lock covers. By t+4 the snoop command is in the L2's first stage,
  and the ordinary snoop hazard holds the store. And an owner reply that
  finds the L1 holding the line dirty in its own compare pass parks until
  the L1 gives the line back. With the lock taken out of a copy, node 1's
  store reached the compare stage inside the lock's cycles six times, each
  at t+4, and was held each time. With the alignment also taken out it
  was answered at t+2 and t+3, and each time the owner reply then parked
  behind the L1's dirty copy and no value was lost. No one-line change
  removes the protection, so the row has none. The lock is redundant and
  stays in the design.
- ``dir_a3_fill_held_behind_recall`` reached its collision before, but its
  data checks passed on the copy. The ring monitor now logs the acks of
  line A with their cycles, and the test checks rule 5 itself: node 3
  acks no probe of another stop to A before its core has taken the fill.
  On the copy node 3 acked node 6's probe 78 to 84 cycles before that in
  the first trials.
- ``dir_a5_owner_reply_behind_home_stream`` did not fail while home 0's
  replies and the write-backs of nodes 4 to 7 left about one free block
  slot every 165 cycles on the link into node 0, which let node 0's
  replies out without the grant. The bridge now keeps 16 DMA reads of
  home-0 lines in flight beside them, and their replies pass every node
  on their way round. On the design no block slot left home 0 free and
  unreserved for 5,568 cycles, node 0's longest wait from an owner ack to
  its ``DataReply`` was 175 cycles, and the test requires the stretch to
  exceed the fill timeout and a loop. On the copy the replies wait until
  the requesters' fill timeout.
- ``dir_r11_block_slots_from_home0`` cannot fail at the ports, because
  the ring order changes no value, order or latency there: a probe and the
  reply it causes together always travel one loop, and the block-slot
  occupancies of the two orders differ by fractions of a percent, with no
  figure in the specification to hold them to. The ring monitor's order
  check (see `Ring monitor`_) runs in every test, so the copy fails in
  every test with traffic, and the test requires that probes of every
  node were timed at every stop.
- ``model_record_outlives_reissue`` could not show the short record at
  the ports. With records of two loops, a plain read acked in the gap
  costs the escalated request one more nack, and the test would have to
  repeat that gap for one request often enough to pass the reissue bound.
  The ring monitor's record check sees the ack itself, and it fired on the
  copy in the first part of the test, where four nodes contend for one
  line with a retry limit of 1. The second part makes the gap on purpose.
  Node 3 holds a home-1 line M under an LR with a 255-cycle reservation
  window, so node 0's read is nacked until it escalates. Node 3 acks the
  escalated read and sends the line to home 1, the next stop, which then
  owns the line again with ``cached`` set and can only nack by the
  record. Reads of four other nodes follow 0 to 45 cycles after the
  escalated probe passed home 1. On the design 45 of them passed home 1
  in a record's third loop, and home 1 acked none of them.
- ``dir_r5_notice_under_grant`` and ``dir_d4_block_slot_starvation`` pass
  their own checks when run to the end on the copy. The first counted 62
  grant changes and 16 notices from each of nodes 6 and 7, and in the
  second node 4 took 16 fills from node 0 with no fill timeout.

Atomics, power and resets
-------------------------

.. list-table::
   :header-rows: 1
   :widths: 28 46 26

   * - test
     - stimulus
     - explicit checks
   * - ``amo_add_counter``
     - every core adds one to a 64-bit counter 8 times, and 2\ :sup:`31` to
       a 32-bit word; then every AMO kind from four cores at a time on one
       word, 32- and 64-bit
     - the old values are exactly 0 to 63, once each; the counters read 64
       and 0
   * - ``lr_sc_counter``
     - every core increments one word by LR/SC until it has succeeded 6
       times
     - the word reads 48; no core needs more than 384 attempts
   * - ``sc_fail_intervening_store``
     - LR, then another core's store, another core's AMO, or a DMA write
       to the line, then SC
     - the SC fails
   * - ``resv_window_expires``
     - LR, four reservation windows of waiting, another core's store, SC;
       then the store and the SC 0 to 88 cycles apart
     - the first SC fails and the store's value stays
   * - ``amo_modified_and_dma``
     - an AMO to a line another node holds M; AMOs beside full and partial
       DMA writes to one line
     - the old value is the owner's store and the owner reads the sum
   * - ``amo_escalated_probe_breaks_reservation``
     - retry limit 1 and ``RESV_WINDOW`` 255; a node stores to a line, takes
       it with LR, and another node stores to the line at once; then the LR
       node's SC. Nodes 2 and 6 on a home-0 line, nodes 5 and 1 on home 1
     - the store is nacked by the window once, escalates, and completes
       before the LR's request handshake plus 255 cycles; the SC fails, and
       the line holds both stores but not the SC's value;
       ``NODE_RESV_NACKS`` reads 1 and ``NODE_SC_FAILURES`` 1
   * - ``amo_errors``
     - misaligned AMO, LR and SC, and AMO, LR and SC outside memory and in
       the state region
     - each ends in ``Error`` and the line keeps its value
   * - ``amo_reset_in_flight``
     - 160 AMOs in flight when the cluster is reset, then 32 more
     - the counter after reset equals memory; the 32 adds are exact
   * - ``power_sequence``
     - 40 random accesses per core over the shared window; nodes 1, 3 and
       5 powered down and woken one after another, then 2 and 6 overlapping
     - every status bit reached, every access completes
   * - ``power_down_grant_holder``
     - retry limit 1, all nodes write one line; the first node seen sending
       an escalated probe is powered down and woken
     - a node was escalated; reissue bound

A cluster reset in mid-traffic with an access in the first cycle after it
is covered by ``dir_r8_reset_then_first_access`` and
``amo_reset_in_flight``. A node-local reset happens only inside a
power-down and wake, and ``power_sequence`` has requests waiting at the
node's port when it wakes, so they are taken in the first cycle the node
accepts them.

Self-tests of the testbench
---------------------------

The testbench checks itself without the design (``dv/tb_selftest``). A
behavioural stand-in with the ports of ``lnc_cluster`` (one request at a
time against a directory, recalls before every grant, write-through to the
memory models, atomics on its own copy with an LR reservation) lets the
cluster tests run end to end. Four planted faults in the stand-in must be
reported by the reference model or by a test's own checks.

=====================================  ===========================================================================
test                                   checks
=====================================  ===========================================================================
``ref_model_histories``                50 hand-written histories, 19 legal and 31 illegal, each judged as the
                                       specification says, illegal ones by the expected check
``loopback``                           2,000 random DMA bursts straight into the memory model, data checked by the
                                       reference model, memory image compared at the end
``loopback_commit_early``              as above, with writes committed before the response
``loopback_backpressure``              as above, 30% ready on every channel
``loopback_corruption_caught``         one line corrupted behind the model's back must be reported, and nothing else
``stand_in_*``                         the cluster tests that need no counters, run on the stand-in
``stand_in_fault_*_caught``            sharers not invalidated, L1 write-backs dropped, reads served without
                                       recalling the owner, every SC succeeding: each must be reported
=====================================  ===========================================================================

Running the tests
-----------------

``make test-sim`` runs every test list in the simulator except the tests
below, and ``make test-full`` runs all of them. The simulator compiles each
bench once a run: the first test of a bench fills the bench's compile
folder, and the other tests of that bench start once it has ended. Tests
start longest first, by the CPU times in ``dv/test_times.list``, which the
runner writes with ``--record-times`` from a run of ``make test-full``. A
test that is not in that file counts as long.

Four top-level tests run only outside CI, in ``make test-full``, because
together they would add about a third to the simulator's share of CI. Each
is listed with its reason in ``dv/outside_ci.list``:

===========================  ==================================================================
test                         why it runs outside CI
===========================  ==================================================================
``smoke_full_memory``        ``smoke`` again on the product's full memory; its 262,144
                             state-region writes per home take about 160 CPU seconds, and every
                             other test runs the same initialization on 1,024 writes per home
``corner_upgrade_race``      a sweep over every node pair at the product size, about 150 CPU
                             seconds; CI runs the same corner at the proof size
                             (``corner_upgrade_race_formal``)
``dma_coherence``            a random workload of about 100 CPU seconds; DMA beside the cores
                             also runs in CI in ``random_mixed`` and the directed DMA cases
                             ``dir_r1``, ``dir_r4`` and ``dir_d1``
``corner_wb_cross_read``     a sweep at the product size, about 70 CPU seconds; CI runs the
                             same corner at the proof size (``corner_wb_cross_read_formal``)
===========================  ==================================================================

The tests listed in ``dv/known_failures.list`` fail anyway, so CI leaves
them out too. Each entry gives the error lines that its failure prints,
with ``*`` for any text. ``make test-known`` runs them alone, each for at
most ``KNOWN_TIMEOUT`` seconds (600). A run counts as the listed failure
when it printed the first of its lines and every error line it printed
matches one of them, and the runner then reports it with its reason. A
run that prints another error, ends by time-out or leaves no error line
fails, and so does one that passes, so that it comes off the list.
``make test-full`` runs them with the same limit and the same rule. Every directed case of
the design review, every corner case (two of them at the proof size only)
and the measurements ``c2c_latency``, ``tts_lock`` and ``snoop_filter``
run in CI. ``throughput`` misses its utilization target, so it is a known
failure and runs in ``make test-known``. Its workload runs in CI all the
same, as ``throughput_correctness`` with the same seed. That test keeps the
reference model, the reissue bound, the memory compare at the end and the
nack target, and prints the utilization beside its target without failing
on it.

``make test-verilator`` runs the unit lists in Verilator in CI, with C++
at ``-O0``, because for these small benches the build costs far more than
the run. Every test starts from random register state
(``+verilator+rand+reset+2`` with the test's seed, and ``--x-assign`` and
``--x-initial unique``). A build costs about 30 CPU seconds against under
two for a run, so where a unit's list has several sizes of one block,
CI builds only the size with the most tests in Verilator. The other sizes
are named in ``dv/outside_ci.list`` and run in CI in the simulator and in
``make test-verilator-all`` in Verilator. The testbench's self-tests run in
Verilator only outside CI too, because they hold no RTL that a random start
could disturb.

``make test-verilator-top`` runs the CI selection of the top-level list and
the cluster harness list in Verilator, in CI, and ``make
test-verilator-all`` every list. Both build with C++ at ``VL_CLUSTER_OPT``
(``-O1``). The runner compiles each generated file on its own
(``--output-groups 0``). Verilator otherwise joins the files of a build
into one file per build job. The runner used to give each bench one or two
jobs, so the cluster bench went to one or two compiler runs of tens of
megabytes each, which is the likely reason why the earlier ``-O1`` and
``-O2`` builds never finished. The constructors and initial blocks stay at
``-O0`` (``OPT_SLOW``), and the builds take their compile jobs from one
make jobserver of ``--jobs`` slots.

The table gives the CPU seconds of each build, Verilator's own pass
included, from the runner on the shared 8-core machine, at ``-O2`` under a
load of 50 to 90 and at ``-O1`` under 15 to 70. Under one load the C++
compile of ``tb_cluster`` alone took 863 CPU seconds at ``-O2`` and 618 at
``-O1``. ``-O1`` runs the tests as fast as ``-O2`` (two runs of
``c2c_latency`` took 10.0 CPU seconds each at ``-O1``, and 11.2 and 9.5 at
``-O2``), so it is the default.

============================  ==========  =====  ============  ============
bench                         C++         files  ``-O2``       ``-O1``
============================  ==========  =====  ============  ============
``tb_cluster``                86 MB       180    926, 923      551
``tb_cluster_formal``         33 MB       121    486, 540      not measured
``lnc_cluster_formal_tb``     31 MB       40     254, 260      130
============================  ==========  =====  ============  ============

A test then runs about ten times faster than in the simulator (``smoke``
takes 3.4 CPU seconds against 41), so the build is most of the cost. The 51
tests of the CI selection took 309 CPU seconds at ``-O2``, and the 50 that
CI now runs took 293 at ``-O1``. CI leaves
``tb_cluster_formal`` out in Verilator (``dv/outside_ci.list``), because
its build costs as much as all those runs for two tests of under two CPU
seconds, which run in CI in the simulator. ``smoke_full_memory`` is marked
``+simulator_only`` and never runs in Verilator.

A random start needs care in the cluster, because some of its resets are
made inside it and can start low without ever falling. These are the reset
synchronizer's output, each node's reset (that output and the power
manager's node-local reset) and the node's flops behind its clock gate,
whose latched enable can start low. In silicon an asynchronous reset held
low holds its flops whatever they start with, and a four-state simulator
sees an X-to-0 edge on each of these nets when ``rst_ni`` falls. Verilator
sees no edge, so the flops take the reset only at their first clock edge.
For a node whose clock gate starts closed that is the second edge of
``clk_i``, because the power manager's clock enable is reset at the first
edge and the gate's latch opens while the clock is low.

The testbenches therefore drive ``rst_ni`` high at time 0 and low one time
unit later in every simulator, so each reset taken from the port sees an
edge, and hold it for ten clock edges (three in the cluster harness). By
the end of the second edge every flop has taken its reset. The core port's
check ``a_reset_quiet`` starts at the third edge of the first reset, and
the AXI ports' check, whose agents run on the ungated clock, at the second.
A later reset falls from high and is checked from its first edge. A
build without ``--x-initial-edge`` whose testbench held reset low from time
0 and checked from the second edge stopped ``smoke`` there, on the core
port's check, for three of four seeds.

From this start, with C++ at ``-O2``, every test of the top-level list that
runs in Verilator passed but two: ``throughput`` misses its target as in
the simulator (70.2% probe-slot utilization), and ``random_mixed_formal``
fails the ring monitor's reissue bound.

===========================  ==========================================================
test                         first error in Verilator (seed 12)
===========================  ==========================================================
``random_mixed_formal``      at 25,865: stop 10 (the I/O stop) tag 0 line 0x23c0
                             reissued 8 times, over the bound of 7
===========================  ==========================================================

Verilator draws other random values than the simulator from the same seed,
so the stimulus differs. ``random_mixed``, which failed the same bound from
the earlier start (a request of the final flush of stop 7 reissued 18 times
against 16), passes from this one, and passed in Verilator on the RTL just
before the fixes of review rows F1 to F3 and again with them (at most 8
reissues against 16), so the run that failed was not traced. Its stop 7 is
the stop at which ``dir_f1_escalation_in_busy_ring`` shows the fault of row
F1, an escalated request waiting 162 cycles between two sends on the master
before the fix. The four ``formal/cluster`` tests pass.

``dir_a5_owner_reply_behind_home_stream`` ran without end in Verilator
at first. Its DMA stream ran in a forked process that read a flag declared
in the test's task, and in Verilator the process never saw the flag drop,
so the stream and the test's wait for it went on. The flag and the count
are now members of the test class, as in the other tests that fork, and
the test takes about 10 CPU seconds in Verilator.

An L2 unit test, ``l2_recall_stall``, failed in Verilator with seed 1234 in
the ordinary build and with seed 7193 in the coverage build, on the L2's
assertion on a release of a line it does not hold (review row E11). The
fix is in this release, and ``l2_recall_stall_2`` runs the test with seed
1234. It failed before the fix in Verilator only, because the simulator
draws other values from that seed.

Coverage
--------

CI measures coverage on its own Verilator runs rather than running the
tests again for it. ``make test-verilator`` and ``make test-verilator-top``
build every bench with Verilator's line and user coverage, and each test
writes its counts to ``build/coverage/data``, beside a marker written when
it starts. At the end of ``make ci``, ``dv/coverage.py`` merges the files
and checks them. ``make coverage`` runs the same two Verilator steps and
the same check outside CI, and ``COVERAGE=0`` builds the Verilator benches
without coverage.

A coverage build costs little. On the L2 bench at ``-O0`` the two builds
took 73 CPU seconds against 58 for plain ones, and the tests ran in the
same time. The product bench's coverage build at ``-O1`` took 612 CPU
seconds in CI, against 551 for the plain build in the table above, under
another load.

The check fails CI on any of these:

==============  ==========================================================================
check           fails when
==============  ==========================================================================
lines           under 90% of the RTL's lines were run
branches        under 90% of the RTL's branches were taken (``if`` and ``else`` arms,
                case items and both sides of a conditional operator)
cover points    a labelled ``cover property`` in ``dv/`` or ``rtl/`` is missing from the
                data or was never hit, or a ``cover property`` has no label
RTL files       a file of ``rtl/cluster.f`` that holds a module has no line in the data
data            a test that started left no coverage file, a line of the merged file
                cannot be read, or the merge fails
==============  ==========================================================================

A line or branch counts as covered when any instance of its module hit
it. Three things are left out, and the report lists them:

==============================================  ==============================================
left out                                        because
==============================================  ==============================================
lines between ```ifndef SYNTHESIS`` and         they hold assertions, cover points and their
its ```endif``                                  helpers, which are not built into the chip
files outside ``rtl/``                          testbenches, models and proof harnesses are
                                                not part of the design
cover points under ```ifdef FORMAL``            only the cluster proofs build them
                                                (``make formal-full``), no simulation does
==============================================  ==============================================

The cover points at the cluster's ports sit in ``tb_cluster.sv``: fills in
each state, Upgrades answered with data, SC failures, error responses,
each recall and release kind, every core waiting, DMA reads, writes, FIXED
bursts and error responses, memory read errors and the interrupt. The
cluster harness adds its own (agents ready, requests, fills, answers,
nacks and the four corner cases of the requirements) and the ring proof
bench its grant and reservation cases. The report reads them from the coverage data rather
than from the testbench's own counters. Because the check finds the
cover points in the sources, one in a bench that CI no longer builds in
Verilator fails it. Verilator counts no line of a continuous assignment or
an instance, so the RTL file check asks only for files that hold a process.

In CI on this release the unit lists and the product-size top-level list
in Verilator covered 98.8% of the RTL's lines and 97.4% of its branches,
and all 31 cover points that the simulations build were hit.
``cover_fill_exclusive`` was removed, because the core port never gives
an L1 the E state, and the L2's ``cover_fill_exclusive_install`` covers an
E install instead. ``cover_reserved_refused`` is built for the ring proofs
only, where the cover task reaches it.

Status
------

On the RTL of this release the CI selection of the top-level list passed
in the simulator before the reissue bound became a formula. Since then the
tests listed below were run again in the simulator, and all passed but
``throughput`` (probe-slot utilization, as before):
``smoke``, ``random_mixed``, ``tts_lock``, ``mem_error``, ``c2c_latency``,
``random_mixed_formal``, every ``bound_`` test, and the directed tests that
set the retry limit, hold a home's writes, slow the memory or check the
escalation record. The tests of ``dv/outside_ci.list`` were not run again.

``random_mixed_formal`` passes with its listed seed and with seeds 100 to
115 but 103 and 110, at most 9 reissues against a bound of 71. In those
two a node stops answering its core on one line and nacks every probe to
it, so the escalated requester of the line passes the bound. They are
kept as ``random_mixed_formal_seed103`` and ``random_mixed_formal_seed110``
and were listed in ``dv/known_failures.list`` with their cases until the
victim recall fix of review row F8 ended that hang. Both pass now and are
no longer listed. With the memory model of the previous release, which
answers at other times and does not keep a latency limit, neither seed
hangs, and they reissue a request at most 8 and 9 times against the old
bound of 7.

In Verilator from random register state CI runs the cluster harness list.
``dir_r11_block_slots_from_home0`` passes there with its listed seed, now
that the ring monitor takes every stop's links at an edge before it uses
any, and is no longer listed. ``random_mixed_formal`` in Verilator passes
with its listed seed and with seeds 100 to 115.

``random_mixed_formal_seed102`` failed in Verilator on the RTL before the
``Upgrade`` conversion, from zero register state as well as from random
state, so the start state was not the cause. Each simulator draws other
stimulus from one seed, and only Verilator's reached the case. Node 1
parked the I/O stop's ``ReadOnce`` reply and node 0's ``ReadUnique`` reply
of line 0x2040 on one recall entry. The entry's answer settled both and
carried data for the younger only, so the older one, at the head of the
reply buffer, never left. An answer now settles only the oldest reply
riding on its entry (Node document, Recalls), and an assertion of
``lnc_l2_recall`` checks that an answer settles at most one reply. The
seed passes in both simulators on this RTL, also without the fix, because
the core models have drawn other stimulus since. Without the fix that
assertion failed in Verilator from random state with seeds 1, 13 and 18
of 1 to 60, and every other seed passed. ``random_mixed_formal_seed13``
keeps seed 13 with its stimulus seed. The simulator's run of it passes
with and without the fix, so only the Verilator run checks the fix. The L2
test ``l2/l2_two_replies_on_one_recall_entry`` builds the case directly. It
parks an owner fetch and an owner give-up of one line on the recall entry
of a ``FlushLine``, and without the fix the assertion fails in both
simulators.

Two runs made while ``dir_d5_escalated_probe_state_cache`` was reworked
kept requests open past the wait bound of that time on the design, with
the state cache's pins in place. In both, nodes 0 to 3 wrote fresh lines
of one home-0 state-cache entry with a retry limit of 1 while other nodes
read lines of the three other entries of its set. With nodes 4 to 7
keeping eight reads open each, eight of node 7's reads and the four writes
were still open after 27,062 cycles. With nodes 4 and 5 keeping two reads
open each, the four writes were. We repeated the second run on the RTL of
that time with prints at home 0 and the master. Each write was nacked once
for a state-cache miss, was then held, and was never sent again, because
it never got the probe grant. With a retry limit of 1 nearly every read
escalates, so node 4 always had a held read, kept its ``starving`` bit up
and kept the grant from cycle 4,703 to 27,863, and node 5 kept it after
that. The state cache was not at fault, and the wait was the design's
(review row F17). On this release's RTL before the fix the same stimulus
passed, because the wait bound had since become looser than the stream:
the first round of writes waited 54,357 cycles. The first run was not
traced again. ``dir_d5_escalated_probe_state_cache_limit1`` now runs the
second stimulus and checks the turns of the grant directly.
After the fix a round of writes waits at most 830 cycles in the first
three D5 tests, and a reading stop starts at most two escalations while it
waits.

``dir_d5_escalated_probe_state_cache_slow_fill`` was added because none of
the other D5 tests failed with the pin taken out. On the design with seed
60 its longest round of writes took 2,634 cycles, node 4 started four
escalations in one round, which is the most the turn check allows, and a
request was reissued at most 26 times against a bound of 114. In
Verilator from random register state with seed 60 it failed on the design
before row F19's fix: the fill of core 6's ``ReadShared`` of line 0xa03240
did not arrive within the fill timeout, and the read ended in ``Error`` at
cycle 19,518 with the interrupt raised. It was therefore listed in
``dv/known_failures.list`` for Verilator only, and with the fix it passes
there, as does the limit-20 form below. The same stimulus with a
retry limit of 20 failed in the simulator too, and we kept it as
``dir_d5_escalated_probe_state_cache_slow_fill_limit20``. Node 7, the E
owner of line 0x603240, acked node 6's ``ReadShared`` of it at cycle 14,991
of the ring monitor, and core 6's read ended in ``Error`` at cycle 19,110
with the interrupt raised. We traced it with prints bound into the nodes,
the stops, the homes and the master. Node 7 queued the reply behind two
others, and it reached the head of the reply buffer at cycle 16,647 and
the staging register at 17,438, because node 7's staged block ahead of it
waited 1,559 cycles for a slot. For 1,488 of those cycles node 7 held the
block grant, and its reserved slot came round every loop holding a dirty
reply from node 6 to node 5 for home 0, which node 5 had taken and which
home 0 left on the ring because its block buffers were full (in 95% of the
cycles from 12,000 to 19,500). Node 7 inserted the reply to node 6 at
cycle 19,429, 4,438 cycles after its ack and after node 6's MSHR had timed
out, so the reply matched nothing and was counted as unmatched. Nothing
was dropped or misrouted. Review row F19 has the fix, and the test passes
with it.

After the fix the turn check failed on the same seed: node 5 started five
escalations during one round of writes. Three came in turns before any
writer asked for the grant, because at a retry limit of 20 a write is
reissued for about 700 cycles first, and two while the writers asked. The
check's two-turn argument holds only while a writer asks, so it now counts
the escalations that each reader starts within one asking period of each
writer, from the writer's starving bit as the ring monitor sees it. The
old per-round count is still printed. Runs of the stimulus with 50-cycle
memory had failed before the fix, with 4 reads ended by the fill timeout
at a retry limit of 20 and 14 at 31, and at 31 with requests of nodes 2 to
7 still open 815,000 cycles later. With the fix both pass (seed 60, from
a copy of the test with the limit and latency as plusargs, which is not
kept). A retry limit of 31 with 40-cycle memory still fails, with and
without the fix, and it looks like a deadlock at home 0. With the fix,
from cycle 27,000 on all four of home 0's block buffers held written lines
whose bits they could not update, because each state-cache lookup of a
buffer missed. Home 0 held two live escalation records (lines 0x380dc and
0x180dd) whose pins, as far as we can tell, held both ways of that set, so
the buffers' entries could not be filled. Home 0 had no room in any cycle,
every block slot that passed it was occupied, node 7 held the block grant
with every reserved slot taken by blocks for home 0, and 16 reads of nodes
4 to 7 ended by the fill timeout from cycle 28,238. The escalated requests
behind the two records could not be answered while no block slot came
free, so their records, and the pins, were renewed. We did not confirm
which ways the pins held or follow the two escalated requests (see the
README's Known issues).

In these runs the writes of nodes 0 to 3, to lines that no other agent
uses, were nacked on up to 14 escalated passes on the design, with the pin
in place. The Protocol document's reissue bound gives a state-cache miss
one refill (2 passes here), and the Home state cache document lists misses
that start no fill (both ways pinned or reserved, no free fill slot),
which the term leaves out. We did not trace which cause the home met. No
request came near the bound as a whole.

The cluster harness's core model once sent a request of a line while its
own ``ReleaseEvict`` of that line still waited on the release channel, and
could start an eviction and a request of one line at the same edge.
``formal/cluster/random_dma`` with seed 5012 met both: node 2 sent a
``ReadUnique`` of line 0 that the node took before the eviction, and the
L2's assertion on dirty L1 data fired, followed by ``data_fill_latest``,
the symptom that the Interface document (Core port) gives for a core that
breaks its rules. The model now holds every request until each release of
its line has been taken, including a recall answer queued at the same
edge, and starts no eviction of a line whose request is open or starting.
The harness checks both rules at every core port on the watched lines
(``port_request_after_release`` and ``port_no_give_up_while_open``), so
they also check the top-level bench's core model in the ``_formal`` tests.
A request is checked in the first cycle it is offered, because a request
that is already offered when a recall of its line arrives cannot be
withdrawn, and a recall that the core has taken but not yet answered
counts as a waiting release. With the old core model the checks fail at
cycle 775 of that run. The seed is kept as
``formal/cluster/random_dma_seed5012``. The proof tasks that keep one group
of assertions leave the new checks out.
