# Lancelet-CRI

Lancelet-CRI is a snooping, cache-coherent slotted-ring subsystem for an
eight-core cluster, written in SystemVerilog. Eight private 128 KiB L2
nodes, two memory homes and an I/O-coherent stop share one unidirectional
ring with a 512-bit data field. The ring carries three-cycle frames of an
even probe slot, an odd probe slot and a block slot, and every coherence
transaction completes within one traversal. The protocol is the slotted-ring
snooping protocol of the "Slotted Ring Multiprocessors" thesis (chapter 2),
extended with an Exclusive state, clean-eviction notices, RISC-V atomics,
starvation escalation, DMA coherence and node power-down.

```
            +---------------------------------------------------------------+
            |                                                               |
            v                                                               |
   +--------+-----+   +-------+   +--------+   +--------+     +--------+    |
   | ring master  |-->| I/O   |-->| home 0 |-->| node 0 |-->..| node 3 |--+ |
   | (padding,    |   | stop  |   | AXI4 M |   | L2     |     | L2     |  | |
   |  stamps,     |   | AXI4 S|   +--------+   +--------+     +--------+  | |
   |  grant)      |   +-------+                                           | |
   +--------------+          +--------+   +--------+     +--------+       | |
                             | home 1 |<--------------------------------- + |
                             | AXI4 M |-->| node 4 |-->..| node 7 |---------+
                             +--------+   +--------+     +--------+

   APB4 registers, counters and interrupt sit beside the ring.
```

## Features

- Three-cycle frames of an even probe slot, an odd probe slot and a block
  slot, eight frames on a 24-stage ring, with header parity and the
  master's stamping at reset.
- Ownership-based write-invalidate with ReadShared, ReadUnique, Upgrade,
  ReadOnce, WriteFull, WritePartial, CleanLine, FlushLine, EvictNotice,
  DataReply, WriteBack and DmaWrite, an Exclusive state granted when the
  home's cached bit is clear, and dirty replies that update the home on
  the way.
- Nodes with 8 MSHRs, secondary-miss merging, a dual tag directory in even
  and odd banks behind a counting presence filter, and a pipelined,
  non-blocking 128 KiB 8-way L2 with a 4-entry write-back buffer, kept
  inclusive of the L1 by recalls. A core may keep several requests to one
  line open.
- RISC-V AMOs and LR/SC performed in the owning line, with a bounded
  reservation window.
- Retry counting and escalation: a probe grant with reserved probe slots
  for starving requesters and notices, and a block grant with a reserved
  block slot.
- Homes with dirty and cached bits in DRAM behind a 512-entry state cache,
  AXI4 256-bit masters with 16 outstanding transactions and hazard checks.
- An AXI4 256-bit DMA slave with 16 operations in flight, per-ID order and
  partial writes merged at the home.
- Node power-down and wake, APB4 registers, event counters and an error
  interrupt, and a C register header in `sw/lnc_regs.h`.

## Status

Every unit is built and runs at the top level: the ring master with its
probe and block-slot grants, eight nodes with the pipelined L2 controller
and the atomics unit, two homes, the I/O bridge, the power manager and the
register block. Every test that CI runs passes in the simulator and in
Verilator. `tb/throughput` measures a target that the design misses, so
it is listed under Known issues with the other open points.

| unit | module | state |
|---|---|---|
| shared definitions | `lnc_pkg`, `lnc_node_pkg` | in use by every unit |
| wrappers | `lnc_sram_1p`, `lnc_sram_1r1w`, `lnc_clock_gate`, `lnc_reset_sync`, `lnc_sync`, `lnc_fifo`, `lnc_rr_arbiter` | unit tests pass |
| ring | `lnc_ring_stop`, `lnc_ring_master` | unit tests pass at both sizes; ring proofs pass |
| node | `lnc_node`, `lnc_l2` (pipeline, waiting table, recall and eviction paths), `lnc_node_req`, `lnc_node_snoop` and the L2 storage units | unit and node tests pass |
| atomics | `lnc_node_amo` | unit tests pass; AMO, LR and SC pass at the top level |
| home | `lnc_home`, `lnc_home_state`, `lnc_mem_port` | unit tests pass |
| I/O bridge | `lnc_io_bridge`, `lnc_io_axi` | unit tests pass |
| power manager | `lnc_power` | unit tests pass; power-down and wake pass at the top level |
| registers | `lnc_regs` and `sw/lnc_regs.h` | unit tests pass |
| top | `lnc_cluster` | builds in every tool; every top-level test passes but `tb/throughput` |

## Measured results

The first four figures come from the top-level tests named, run in the
simulator on the RTL of this release. `tb/throughput` is a listed known
failure, so CI leaves it to `make test-known`, and its figures come from a
run of that test to its end. The synthesis figure comes from `make synth`
and the layout figure from `make pnr`, and `syn/README.rst` describes the
flow and the runs.

| target (requirements) | test | result |
|---|---|---|
| cache-to-cache latency at most 64 cycles, every node pair | `tb/c2c_latency` | 52 to 63 cycles over every node pair, with and without the owner's L1 holding the line: met |
| bank reads at most 30% of probes, 90% private streams | `tb/snoop_filter` | 6.0% to 19.6% of the probes passing each node: met |
| probe-slot utilization at least 80%, nacks at most 10% | `tb/throughput` | 71.3% utilization (62.5% probes alone) and 3.5% nacks: utilization missed, nacks met |
| at most 16 reissues under Test&Test&Set | `tb/tts_lock` | at most 8 reissues counted on the ring, 8 read from `NODE_MAX_REISSUES`: met |
| 450 MHz on ASAP7 | `make synth` | 5 of 13 units miss, worst netlist slack −142 ps in the request engine, layout estimate −120 ps: missed (see Known issues) |
| 450 MHz after layout at WC and BC, every net routed, no DRC violation | `make pnr` | 6 of 7 units met at both corners with every net routed and no DRC violation; the home left 2,066 DRC violations beside its RAM macros: missed (see Known issues) |

Probe-slot utilization is the mean over all stops of the fraction of probe
slots passing that stop that are occupied. The nack rate is nacks over
probes issued, reissues included.

## Checks

Run every check that CI runs with

```
make ci
```

which runs the steps below and ends with one line, `N passed, N failed`.
That line counts each simulator and Verilator test once and each other
step as one, and `make ci` exits non-zero when any of them failed. On a
failure make prints its own error line after it, on standard error.

| step | what it checks |
|---|---|
| `make lint` | Verilator `-Wall` and slang on every build of `rtl/lint.list` |
| `make elab` | synthesis reads each build and refuses latches, combinational loops, undriven and multiply driven nets |
| `make formal` | the ring invariants, proved in SymbiYosys |
| `make test-sim` | every test list in the simulator |
| `make test-verilator` | the unit lists in Verilator from random register state, C++ at `-O0` |
| `make test-verilator-top` | the product-size top-level list and the cluster harness list in Verilator from random register state, C++ at `-O1` |
| `make mutants` | the mutant table in `dv/mutants/` |
| `make mutants-prove` | the two surviving mutants proved equivalent to the RTL |
| `make coverage-report` | lines, branches and cover points of the Verilator runs |

Every Verilator run is a coverage build, so the last step gates the data
that the tests have already written. It fails below 90% of the RTL's lines
or branches, on a cover point that was not hit, and on coverage data that
is missing or cannot be read. `doc/test_plan_top.rst` (Coverage) lists what
the figures leave out and why. The ring proofs and the top-level lists in
Verilator start first and run beside the other steps, the Verilator lists
at a lower priority, because the product bench's optimized build is the
longest single step. The simulator compiles each bench once a run and
starts long tests first.

CI leaves out the tests below, each named with its reason in
`dv/outside_ci.list` or `dv/known_failures.list`.

| left out of CI | runs in | why |
|---|---|---|
| `tb/smoke_full_memory` | `make test-full` | `smoke` again on the full memory, about 160 CPU seconds of state-region writes |
| `tb/corner_upgrade_race`, `tb/corner_wb_cross_read` | `make test-full`, `make test-verilator-all` | product-size sweeps; the same corners run in CI at the proof size |
| `tb/dma_coherence` | `make test-full`, `make test-verilator-all` | a random workload of about 100 CPU seconds; DMA beside cores runs in CI in `random_mixed` and the directed DMA cases |
| the known failures | `make test-known`, `make test-full`, `make test-verilator-all` | they cannot fail CI; each runs for at most 600 seconds and is reported |
| further sizes of a unit bench, the proof-size top-level bench and the testbench's self-tests, in Verilator | `make test-verilator-all` | a build costs far more than the runs; they run in CI in the simulator |

Outside CI, `make model` runs the two protocol models, `make formal-full`
the cluster proofs, `make coverage` the Verilator steps and the coverage
gate alone, `make fix-removals` takes each fix of the design review out of
a copy of the RTL and runs its covering test, `make synth` synthesizes
the full-size design, `make pnr` lays out single units, `make pnr-eq-<unit>`
proves a routed unit equal to its RTL and `make gls` runs the synthesized
proof-size cluster through `tb/smoke`. The tools behind each step are
listed in `tools/README.rst`.

`make ci` took 10 minutes as `bash .ci/run` on a clean clone of this
release with an empty home folder, on the 8-core machine while one other
simulation ran beside it. In that run 324 simulator tests, 186 Verilator
unit tests and 63 top-level and cluster harness tests in Verilator passed,
27 mutants were killed and three waived or proved equivalent, the ring
invariants were proved, coverage came to 98.8% of lines and 97.4% of
branches with all 31 cover points hit, and CI ended with `579 passed, 0
failed`. No run on a 2-core machine was measured.

## Documents

| document | content |
|---|---|
| `doc/interface.rst` | ports, registers, interrupt and ordering outcomes |
| `doc/protocol.rst` | the ring protocol and its model |
| `doc/snoop_pipeline.rst` | the node's snoop pipeline and its model |
| `doc/ring.rst` | ring stop and ring master, probe and block grants |
| `doc/node.rst` | node units, the L2 pipeline and their interfaces |
| `doc/l2_storage.rst` | L2 data, tags, dual tags, filter, write-back buffer |
| `doc/home.rst`, `doc/home_state.rst`, `doc/memory_port.rst` | home agent, state cache, memory port |
| `doc/io_bridge.rst` | the I/O bridge |
| `doc/power.rst` | the power manager and node-local resets |
| `doc/design_review.rst` | faults found in the plan and the design, and where each is covered |
| `doc/test_plan.rst`, `doc/test_plan_top.rst` | unit and top-level test plans |
| `syn/README.rst` | synthesis flow and per-unit timing |

## Verification

Unit testbenches sit in `dv/<unit>/` and the top-level testbench, its
bus-functional models, the ring monitors and the transaction-level
reference model in `dv/tb/`. Every test list runs in the simulator with
assertions on, and in Verilator from random register state, except the
benches and tests named in the table above. The testbenches let reset fall
after time 0 and hold it until the resets made inside the cluster have
reached every flop, as `doc/test_plan_top.rst` explains. Each core model
draws its stimulus and its port timing from generators of its own, seeded
from the test seed and the core number.

Every top-level test checks each load against the reference model's
per-line store order and each request's reissues against the bound of the
Ring protocol document (Reissue bound). That bound is one formula of the
configuration and of the environment limits that the Interface document
states in cycles (core fill acceptance and recall answer, memory read
latency and write acceptance), written once in
`dv/common/lnc_reissue_bound_pkg.sv` and evaluated in every test from its
own models' limits, which the models keep to. The directed `bound_*` tests
drive an escalated request into each cause of the bound at its limit. The
same-line tests send every ordered pair of the eight request kinds from one
core to one line, 0 to 8 cycles apart, alone, with another node's write in
flight, and with the first fill held behind an older recall. The directed
tests named in `doc/design_review.rst` drive each case of the design
review and the protocol model to its collision.

The fix-removal table (`dv/review/fix_removals.tsv`, `make fix-removals`)
takes each fix of the design review out of a copy of the RTL, with one
changed line or, for row F1, a patch, and runs its covering test there.
The rows added in this release were run during its integration, and each
copy failed its test except those of rows B1, F11 and F13. Row F13's copy
now fails `l2/l2_two_replies_on_one_recall_entry`, in the simulator and in
Verilator. Taking out the park of row B1 changes nothing the core sees, so
that row is of kind `none`. Row F14 came later and was run on its own,
and its copy fails its test.
Row F11's copy failed the F11 sequence of
`l2/l2_same_line_pairs` until the fix of row F16 kept that order from
arising, and that row is now of kind `none` too. Row F16's copy fails
`l2/l2_same_line_pairs` in the simulator, and `dir_f16_read_behind_maintenance`
on that copy ends in the watchdog, after a request of its line was nacked
past the reissue bound.
Rows D5, F3 and F8 survived on this release, F3 and F8 because the
fill swap of row F15 also ends the hang that their tests showed. Each now
has a test that fails on its copy and passes on the design:
`dir_d5_escalated_probe_state_cache_slow_fill` keeps a state-cache set
missing between the passes of an escalated write,
`dir_f3_fills_in_one_set_formal` puts both MSHRs' fills into the set of
the waiting `Upgrade` requests, and `dir_upgrade_meets_victim_recall_formal`
now checks that a store that leaves as an `Upgrade` keeps its L1 copy. The
D5 copy fails with the listed seed, but not with every seed (see Known
issues).
The older rows were last run whole on the previous release, where 29 of
30 rows with a change failed their test. Rows A2, A6, B1, B2 and F11 have
no change to run, each with its reason in the table.

CI measures coverage on its own Verilator runs. On this release they
covered 98.8% of the RTL's lines and 97.4% of its branches, against the
requirements' 90%, and hit all 31 cover points that the simulations build.
`doc/test_plan_top.rst` (Coverage) says what is left out and why.

The mutant table `dv/mutants/mutants.tsv` holds 31 rows across the units.
Row 34 was written by hand rather than drawn. It lets a notice insert of
either parity restart both of the node's notice counts, and
`node/node_notice_parity` fails on it.
One row is waived with its reason in `dv/mutants/waivers.tsv`, and two
survivors are proved equivalent by `make mutants-prove`, which CI runs.

The protocol is checked by two rumur models (`make model`, outside CI):
the ring protocol with three nodes, one home, the I/O bridge and two lines,
with LR and SC and the owner's clean write-back, and the snoop pipeline of
one node cycle by cycle with the owner lock, the reply room and the
registered hand-over. To stay under five minutes, `make model` runs two of
the ring model's seven scenarios and one of the pipeline model's two
counter cases; the others were run by hand on an earlier release and
passed. What each model leaves out is written in `doc/protocol.rst` and
`doc/snoop_pipeline.rst`. The models were not extended for the changes of
this release.

The ring's invariants, the block-starvation mask and the block reservation
included, are proved in SymbiYosys on the proof size by `make formal`, in
CI, unbounded by k-induction at depth 16. The six protocol invariants of the
requirements are written for the three-node cluster in
`dv/formal/cluster/`, each also as concurrent SVA bound into the
formal-configuration cluster bench, where it runs in every simulation of
that bench. Property 6 uses the reissue formula. None of the cluster
proofs has finished, and the block grant's bound on the ring was left
undecided after 35 minutes (`make formal-full`, outside CI). `dv/formal/cluster/README.rst`
lists the runs, the proof configuration and what each run reached.

Synthesis (`make synth`), the unit layouts (`make pnr`), the equivalence
of each routed unit with its RTL (`make pnr-eq-<unit>`) and the netlist
simulation (`make gls`) run outside CI. `syn/README.rst` gives the flow,
the constraints and the results.

## Known issues

Failing tests. Each is listed in `dv/known_failures.list`, runs in `make
test-known` and stays out of CI.

| test | reason |
|---|---|
| `tb/throughput` | probe-slot utilization misses the target (below) |

Missed targets:

- Probe-slot utilization is 71.3% against 80% (`tb/throughput`).
  The block slots leaving both homes are about 91% occupied and bind
  first, as the architecture's budget of 74 to 75% predicts. Of the block
  slots that leave a home empty while it owes a reply, most were reserved
  for the block grant's holder. The master now leaves the reserved slot
  free on the pass after the holder has used it (review row B6), which
  took utilization from 70.1% to about 70.9%. Of the rest, about 60% are
  slots reserved for a holder that has not used them yet, and about 40%
  find no reply staged, because the home's eight reply buffers wait about
  30 cycles from ack to staged reply.
- 450 MHz: `make synth` on the merged RTL of this release finds 5 of 13
  units short of the clock, the request engine by 142 ps (the L2's victim
  recall line through the MSHR line compares into the issue pick), the L2
  by 73 ps (stage C's decision) and three units by under 10 ps, within the
  spread between runs. The layout estimate misses by 120 ps. Two rounds of
  fixes this release took the ring stop and the L2's tag compare off the
  failing list, and the victim recall added the request engine's path.
  `syn/README.rst` gives each path.
- Layout: `make pnr` places single units, not the cluster, whose 1.4
  million cells are far past what the flow handles whole. Six of seven
  units route with no DRC violation and positive setup and hold slack at
  WC and BC. The home's detailed route leaves 2,066 DRC violations on M4
  beside its state cache macros in both runs tried, so it has no routed
  netlist and no sign-off timing. The node's layout (16 KiB L2) was made
  from the RTL before the L2's same-line changes and the reservation clear
  change, and hold repair adds about 168,000 buffers to it, because 60 ps
  of hold uncertainty after the clock tree exceeds many short paths. The
  netlist simulation (`make gls`) runs `tb/smoke` at the reduced proof
  configuration only.

Not built or not run:

- None of the cluster proofs has finished (`make formal-full`). The proof
  configuration (`ProofCfg`) did not shrink the model, which keeps about
  21,300 latches after constant removal. The deepest bounded run found no
  failure in 64 cycles (5.3 loops). Of the four corner cases of the
  requirements only the Exclusive eviction notice crossing a probe was
  reached (frame 65). No fill and no escalated request's completion was
  reached, k-induction of properties 1, 2 and 5 stopped undecided at frame
  26, and property 6 was not run.
- The block grant's bound on the ring is not proved. The ring testbench
  measures it, and the proof stopped undecided.

Known weaknesses:

- The reissue bound of the Ring protocol document is loose. At the
  Interface document's limits it is 357 reissues for the product (127 at
  the proof size), mostly because a fill may wait for a recall of every
  line the L1 holds, so the check in every test is weak against the
  Test&Test&Set target of 16, which `tb/tts_lock` measures separately.
  Three tests that hold a home's writes shut have requests with no finite
  bound, which are counted and printed rather than checked.
- Taking the pin of row D5 out of a copy fails
  `dir_d5_escalated_probe_state_cache_slow_fill` with its listed seed 60
  (and with seeds 1 and 2), an escalated write nacked 115 times against a
  bound of 114. With seed 3 the copy passes, at most 63 reissues
  against 114. An escalated write's run of nacks ends at random on the
  copy, we think once enough of the reads that keep the set missing are
  held for the grant, which was not traced. The other D5 tests pass on
  the copy.
- On the design, escalated writes to lines that no other agent uses were
  nacked on up to 14 escalated passes in the slow-fill D5 test, with the
  state-cache pin in place, where the reissue bound's state-cache term
  allows 2. The bound as a whole held. The cause was not traced
  (Top-level test plan, section Status).
- The D5 tests' turn check used to count a reader's escalations over a
  whole round of writes, and its two-turn argument holds only while a
  write asks for the grant. At a retry limit of 20 a write is reissued for
  about 700 cycles before it asks, and after row F19's fix node 5 started
  five escalations in one round, three of them in turns before any writer
  asked. The check now counts from each writer's own starving bit, and
  prints the old count beside it. The per-round count is no longer
  checked.
- With a retry limit of 31 and 40-cycle memory the slow-fill D5 stimulus
  (seed 60, from a copy of the test with the limit and latency as
  plusargs) ends in fill timeouts with and without row F19's fix, and
  appears to deadlock home 0. All four of its block buffers waited for
  state-cache hits that never came, while two escalation records held
  their pins, the whole ring's block slots carried blocks for home 0, and
  the escalated requests behind the pins could not be answered. A block
  buffer needs its entry in the state cache to drain, so the Home document's
  claim that every taken block drains does not hold when pins fill the set.
  No test in the suite runs this case (Top-level test plan, section
  Status).
- A block that a home with full buffers leaves on the ring still delays the
  block grant's holder by about one loop per such block in its
  reservation's way (Ring document, Block grant). The bound of 1,344 cycles
  does not count these loops, and no test measures how many a holder can
  meet.
- Since row F16, the grant of state I that row F11 keeps from installing
  no longer finds its line back in any test, so row F11's fix is no longer
  covered and its fix-removal row is of kind `none`.
- The miss order of row F16 adds 256 registers to each node's request
  table, and the node's layout predates it (see Missed targets).
- The node's layout on `make pnr` was made from the RTL before this
  release's hang fixes (rows F14 to F16), the L2's split and the timing
  changes of the request engine, snoop unit and node, which were
  synthesized by `make synth` only.
- The core port's rule that the L1 gives up no copy of a line while a
  request of the core to that line is open (Interface document, Core
  port) is checked by the testbench only. A core that breaks it can be
  given a `Grant` for a copy it no longer holds, or make the node lose its
  record of a new M copy, as the first version of `evict_upgrade_stress`
  showed before the rule was written.
- A victim recall holds back every queued `Upgrade` of the node for one
  cycle, whatever its line, which can cost an unrelated `Upgrade` a slot.
- An owner reply that parks only behind an older reply of its line sends
  its own recall even when the L1 no longer holds the line, which costs a
  recall round trip.
- The split of the L2's compare stage was proved equal to the module
  before it with an open equivalence tool at three sizes, by a script that
  is not kept in the repository. The split of the I/O bridge rests on its
  tests, because the same proof gave no answer in ten minutes.
- The top-level testbench prints `TEST PASSED` when its own checks pass,
  even after an assertion of the design has fired. The test runner fails
  such a run on the assertion's error line.
- The request engine offers the L2 one fill at a time. While the L2 holds
  a fill to answer its waiting requests, the fill behind it waits, and its
  MSHR meanwhile nacks probes under rule 5. A fill that sleeps gives its
  place to the next ready one.
- The miss-ready path still runs from the L2's miss registers through the
  request engine's line compare back into the L2 in one cycle.
- A node's transfer window is one cycle longer than rule 9 needs, because
  its counter is loaded after the message passes and the node sees the
  ring one register behind the link.
- The reservation stays on the block slot for the rest of the loop after
  its holder has filled it, so a home downstream cannot refill the slot
  once the block is removed. Dropping it needs the ring stop and the ring
  proofs to change.
- With a retry limit of 1 and other nodes reading lines of the three other
  entries of one home-0 state-cache set, escalated writes to lines of the
  fourth entry stayed open past the wait bound. Not traced. The reworked
  D5 test therefore uses a retry limit of 2.
- At the proof size the fill timeout (512 cycles) is below a legitimate
  reply wait at the Interface document's limits, so it can fire without a
  fault there.
- A DMA read error leaves a count that a later core error on the same line
  would take as a read error in the reference model. No test does this.
- The L2 bench's reservation model leaves both SC outcomes open when the
  line is taken without data while the SC is in flight.
- The L2 keeps the snoop lock of review row A2, although its aligned
  admission of core requests and the parking of owner replies behind a
  dirty L1 copy now cover that case.
- The ring monitor checks transfer windows of nodes only, not those of the
  homes or the bridge's `DmaWrite`, and checks node escalation records
  without an entry limit, since the documents give none.
- The cluster proofs' RAM models keep only the two low bits of each
  line-wide word. An assertion in the proofs checks that nothing writes
  above them, and it more than doubles the proof model's gates.
- If software writes a fill timeout at or above the request timer's range,
  the timeout never fires. The Interface document says so.
- The L2 runs atomics to one line at a time, and each atomic holds the
  admission of other core requests for about three cycles. Parked core
  requests and fills wake on broad events and retry often.
- An owner that gives a clean line up sends a clean `WriteBack`, which
  costs a block slot and a memory write where a notice would have done.
- The snoop unit's registered window hold relies on a window opening
  several cycles before a miss of that line can reach an MSHR. An
  assertion checks it in simulation, and no proof covers it.
- The snoop unit restarts a transfer window only for messages that carry
  ownership, by remembering the line of the last data reply it handed to
  the node. This relies on the node staging one block at a time, which an
  assertion checks.
- An escalated owner reply that finds a normal reply place free takes it,
  which costs ordinary probes some nacks. The cost was not measured.
- The I/O bridge picks its insert header by the kind of the slot it sees,
  and the parity tree after that pick is the ring stop's longest path.
- The equivalence check of the power manager runs with the checker's clock
  and reset control rule off, so glitches on its reset and clock-gate
  outputs are not checked.
- The state cache testbench did not catch a stalled update queue during
  earlier timing work; only the assertion added then catches it.
- The cluster checks compare few fills under heavy DMA traffic (44 for the
  two watched lines in one run), so their data property is weak there.
- The random numbers of the DMA master and the memory models still come
  from their threads' generators, so they shift when the code in those
  threads changes.
- In Verilator a reset made inside the cluster that starts low reaches a
  node behind a closed clock gate only at the second clock edge, so the
  core port's reset check skips the first two edges of the first reset.
