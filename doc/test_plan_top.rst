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

Every test first reads ``ID`` and then polls ``HOME_INIT`` until every
home is done, for at most one ring loop plus 8 cycles per state-region
write of a home plus 1,000 cycles. The APB driver starts no transfer
before the block's internal reset has ended, two edges after ``rst_ni``
rises.

Every test ends the same way. The cores give back their L1 lines, one core
after another issues a FlushLine for every line the test touched, the
memory ports go quiet, and then the memory image is compared with the
reference model line by line. ``ERROR_STATUS`` and the error counters are
read last. A test passes when none of this, no reference model check and
no protocol assertion has failed, and it then prints ``TEST PASSED``.

Models
------

=====================  ==========================================================================
model                  behaviour
=====================  ==========================================================================
core and L1            holds lines I, S, E or M, goes E to M on a store without telling the node,
                       issues ReadShared, ReadUnique, Upgrade, CleanLine, FlushLine, AMO, LR and
                       SC, evicts to a capacity (WriteBack for M, Evict for S and E), answers every
                       recall from the L1 as it stands after a set delay (4 cycles in the latency
                       test), applies random ready on the response and recall channels
AXI4 memory            sparse memory, read latency (20 cycles in the throughput test) plus random
                       extra, random ready on AW, W and AR, random gaps between response beats,
                       one beat per cycle, responses of different IDs reordered, injected SLVERR
                       and DECERR, DECERR outside memory, writes committed at the response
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

For every line the model keeps the set of values the line may hold now.
The set has one member except while a DMA write, an AMO or an SC is in
flight, because those are ordered somewhere between acceptance and
response, and the set then holds every value that applying them in any
order can give. A load is checked against every value the set held between
its acceptance and its completion. A Read-Write grant, an AMO old value, an
SC result and the final memory image remove the members they rule out.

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
every request completes                        request watchdog per core request and DMA line operation
responses match requests                       response IDs, kinds and states legal for the request: ReadShared
                                               Fill S or I, ReadUnique Fill M, Upgrade Grant or Fill M (the L1 is
                                               never given E), CleanLine and FlushLine Done, AMO, LR and SC Error
                                               with the line unchanged
DMA per-ID order and responses                 B and R in issue order per ID, RLAST placement, expected response per burst
no protocol error                              ``ERROR_STATUS`` bits 3:0 and the error counters stay zero
=============================================  ================================================================================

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
                               loads, stores of 1 to 8 bytes, AMOs, LR/SC,      nothing lost, completion,       (I) fills, atomics answered with
                               clean, flush, evictions, 16-line L1s; DMA        backpressure, DMA errors        Error, recalls of every kind, DMA
                               bursts with FIXED and state-region targets;                                      FIXED and decode errors
                               70% ready on every channel
``random_mixed_formal``        ``random_mixed`` at ``FormalCfg``                as above at proof size          as above
``smoke_full_memory``          ``smoke`` at ``DefaultCfg`` with 4 GiB memory    initialization of the product   262,144 state writes per home
``dma_coherence``              cores and DMA on the same 16 KiB                 DMA coherence, partial writes   DMA write beside an M owner
``mem_error``                  SLVERR and DECERR on memory reads of 9 lines,    error path to cores and DMA     error fill, DMA SLVERR
                               then a random stream
``c2c_latency``                every ordered node pair, owner holds the line    latency target, 64 cycles       L1 M with recall, L1 empty
                               M with and without its L1 copy, idle ring,
                               4-cycle recall answer
``snoop_filter``               90% private and 10% shared streams, counters     filtering target, 30%           bank reads per node
                               cleared and frozen around the run
``throughput``                 uniform random over 4 MiB, 70% loads, 16         utilization 80%, nacks 10%      MSHRs all busy, block-slot occupancy
                               requests per core, 20-cycle memory reads
``tts_lock``                   Test&Test&Set on one lock by every core, the     progress target, 16 reissues    escalation grants
                               set a swap done by the L1 on its M copy (the
                               cluster answers AMOs with Error), counter
                               increment in the critical section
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
the target is missed. Probe-slot utilization is ``PROBE_BUSY`` plus
``NOTICE_BUSY`` over ``PROBE_SLOTS``, the nack rate is the sum of
``NODE_NACKS_RECEIVED`` over the sum of ``NODE_PROBES_SEEN``, and
cache-to-cache latency runs from the request handshake to the first cycle
in which the fill is valid.

The L2 set of a line is taken as the low bits of its line address, so the
set-pressure variants of the two eviction corner tests load 9 lines at a
stride of ``l2_sets`` lines. If the L2 indexes its sets another way, those
variants still run but may not evict the line.

Protocol model counterexamples
------------------------------

Each counterexample found by the protocol models becomes a directed
sequence in ``lnc_workloads`` and a row of the test table above, named
after the counterexample in the protocol models' test plan, with the
counterexample in its covers column. None had been published when this
plan was written.

Self-tests of the testbench
---------------------------

The testbench checks itself without the design (``dv/tb_selftest``). A
behavioural stand-in with the ports of ``lnc_cluster`` (one request at a
time against a directory, recalls before every grant, write-through to the
memory models) lets the cluster tests run end to end. Three planted faults
in the stand-in must be reported by the reference model.

=====================================  ===========================================================================
test                                   checks
=====================================  ===========================================================================
``ref_model_histories``                36 hand-written histories, 14 legal and 22 illegal, each judged as the
                                       specification says, illegal ones by the expected check
``loopback``                           2,000 random DMA bursts straight into the memory model, data checked by the
                                       reference model, memory image compared at the end
``loopback_commit_early``              as above, with writes committed before the response
``loopback_backpressure``              as above, 30% ready on every channel
``loopback_corruption_caught``         one line corrupted behind the model's back must be reported, and nothing else
``stand_in_*``                         the cluster tests that need no counters, run on the stand-in
``stand_in_fault_*_caught``            sharers not invalidated, L1 write-backs dropped, reads served without
                                       recalling the owner: each must be reported
=====================================  ===========================================================================

Status
------

The self-tests pass in the simulator and in Verilator. The cluster tests
run on the design. The measurement
tests and ``corner_power_down`` need the counters and power registers, so
they fail on the stand-in, which has neither.
