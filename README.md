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

This tree is the candidate for release 1.0, and its figures were
measured on commit `178de5b` unless a figure names another commit. Later
commits change the node, the home, the ring stop, the register block and
the I/O bridge. Synthesis of the full-size design, the layouts and the
netlist test were made again on the RTL of commit `ca35fcb`, which is the
RTL of this tree but for one assertion, which synthesis does not read (the layouts of units that it did not change come from
earlier commits with the same RTL of those units). Every unit is built
and runs at the top level: the ring master with its probe and block-slot
grants, eight nodes with the pipelined L2 controller and the atomics unit,
two homes, the I/O bridge, the power manager and the register block.
Every test that CI runs passes in the simulator and in Verilator. The
tests listed under Known issues fail and stay out of CI: `tb/throughput`
measures a target that the design misses, and the others show a node's
starving notices asking for the probe grant during its rest, requests that
outlive the proof configuration's 512-cycle fill timeout under DMA and
state-cache pressure, an error response from random register state in
Verilator at a retry limit of 20, and a counter read in Verilator that
the documents leave unsettled. No test shows lost data or a hang. The
cases that we know of by reasoning are listed under Known weaknesses.

| unit | module | state |
|---|---|---|
| shared definitions | `lnc_pkg`, `lnc_node_pkg` | in use by every unit |
| wrappers | `lnc_sram_1p`, `lnc_sram_1r1w`, `lnc_clock_gate`, `lnc_reset_sync`, `lnc_sync`, `lnc_fifo`, `lnc_rr_arbiter` | unit tests pass |
| ring | `lnc_ring_stop`, `lnc_ring_master` | unit tests pass at both sizes; ring invariants and the block grant's bound proved |
| node | `lnc_node`, `lnc_l2` (pipeline, waiting table, recall and eviction paths), `lnc_node_req`, `lnc_node_snoop` and the L2 storage units | unit and node tests pass |
| atomics | `lnc_node_amo` | unit tests pass; AMO, LR and SC pass at the top level |
| home | `lnc_home`, `lnc_home_state`, `lnc_mem_port` | unit tests pass |
| I/O bridge | `lnc_io_bridge`, `lnc_io_axi` | unit tests pass |
| power manager | `lnc_power` | unit tests pass; power-down and wake pass at the top level |
| registers | `lnc_regs` and `sw/lnc_regs.h` | unit tests pass |
| top | `lnc_cluster` | builds in every tool; every top-level test passes but those listed under Known issues |

The bit synchronizer `lnc_sync` passes each bit through `Stages` flops on
its own, so during a change its output can take any mix of old and new
bits in any cycle. A value of several bits must change one bit at a time
or be held until it has been sampled. No unit of the cluster instantiates
it at present.

## Measured results

The first four figures come from the top-level tests named, run in the
simulator on the RTL of this tree. `tb/throughput` is a listed known
failure, so CI leaves it to `make test-known`, and its figures come from a
run of that test to its end. CI runs the same workload and seed as
`tb/throughput_correctness`, which prints the same figures and fails on
any data, reissue-bound, memory or nack check, but not on the utilization
target. `syn/README.rst` describes the synthesis and
layout flows, says which commit each unit was laid out from, and gives
every unit's figures. The layouts are of single units, with the L2
reduced to 16 KiB, as the requirements allow past 40,000 cells.

| target (requirements) | make target, test | result |
|---|---|---|
| cache-to-cache latency at most 64 cycles, every node pair | `make test-sim`, `tb/c2c_latency` | 52 to 63 cycles over all 112 ordered node pairs, with and without the owner's L1 holding the line: met |
| bank reads at most 30% of the probes passing each node, 90% private and 10% shared streams | `make test-sim`, `tb/snoop_filter` | 9.8% to 17.9% of the probes passing each node on private streams that miss in the L2 (seed 22), and 9.9% to 23.7% on seeds 5, 77 and 1234 (commit `b60b9c8`): met |
| probe-slot utilization at least 80%, nacks at most 10% | `make test-known`, `tb/throughput` | 71.3% utilization (62.5% probes alone) and 3.5% nacks: utilization missed, nacks met |
| at most 16 reissues under Test&Test&Set | `make test-sim`, `tb/tts_lock` | at most 8 reissues counted on the ring, 8 read from `NODE_MAX_REISSUES`: met |
| 450 MHz on ASAP7, full size | `make synth` | 1 of 13 units misses in the netlist, the home by 12.9 ps on one path from its stop's parity check into the reply buffers' free index, total negative slack −12.9 ps, every other unit met, the L2 by 6.5 ps (commit `ca35fcb`, same RTL but for one assertion); synthesis' layout estimate is 204 ps short on the L2's tag compare: missed by 12.9 ps in the home |
| 450 MHz after layout at WC and BC, every net routed, no DRC violation, routed netlist equal to the RTL | `make pnr`, `make pnr-eq-<unit>` | on the RTL of this tree (the home on commit `ca35fcb`, the node on `1e319ed` and the other five units on `a4bd9af`, each with this tree's RTL of that unit but for one assertion of the home), with port budgets that add up to one cycle across every link between units: all seven units routed with no DRC violation and every net routed, each proved equal to its RTL (the power manager with the checker's clock and reset rule off), setup slack at least +17.1 ps at WC (the home) and hold slack at least +9.7 ps at BC (the node): met |
| the synthesized netlist passes a top-level test from unknown state | `make gls` | `tb/smoke` passed on the proof-size cluster's netlist of commit `ca35fcb`, every control output known after reset: met |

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
| `make formal` | the ring invariants and the block grant's bound, proved in SymbiYosys |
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
| the known failures | `make test-known`, `make test-full`, `make test-verilator-all` | they fail as listed; each runs for at most 600 seconds, and a run that ends in any other way fails the step |
| further sizes of a unit bench, the proof-size top-level bench and the testbench's self-tests, in Verilator | `make test-verilator-all` | a build costs far more than the runs; they run in CI in the simulator |

Outside CI, `make model` runs the two protocol models, `make formal-full`
the cluster proofs, `make coverage` the Verilator steps and the coverage
gate alone, `make fix-removals` takes each fix of the design review out of
a copy of the RTL and runs its covering test, `make synth` synthesizes
the full-size design, `make pnr` lays out single units, `make pnr-eq-<unit>`
proves a routed unit equal to its RTL and `make gls` runs the synthesized
proof-size cluster through `tb/smoke`. The tools behind each step are
listed in `tools/README.rst`.

`make ci` took 26 minutes as `bash .ci/run` on a clean clone of commit
`385d90e` with an empty home folder, on an 8-core machine with nothing
else running. It ended with `746 passed, 0 failed`, and coverage passed
its gate.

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
review and the protocol model to its collision. The D5 tests run retry
limits of 1 to 20 with nodes and the bridge reading lines of one
state-cache set, and bound the escalations that each reading stop starts
while a waiting write asks for the probe grant.

The fix-removal table (`dv/review/fix_removals.tsv`, `make fix-removals`)
takes each fix of the design review out of a copy of the RTL, with one
changed line or, for rows F1 and C3, a patch, and runs its covering test there.
On the RTL of this tree all 68 rows with a change failed their test.
`make fix-removals` with three jobs took 6 minutes on commit `d3668a7`,
whose RTL is this tree's. Row D5 survived there, because that testbench
counted the merge reads of a partly known state entry in every test's
reissue bound, and its copy was run again on commit `ea19c25`, where the
bound counts them only after a failed state entry read, and failed (120
nacks against a bound of 119). Row P6's copy fails the home's own assertion
on the window before the bench's check, which fails on its own on the RTL
from before that fix. Rows D5, F3 and F8 had survived on earlier
RTL of this tree, F3 and F8 because the fill swap of row F15 also ends the hang that
their tests showed, and each now has a test that fails on its copy and
passes on the design: `dir_d5_escalated_probe_state_cache_slow_fill` keeps
a state-cache set missing between the passes of an escalated write,
`dir_f3_fills_in_one_set_formal` puts both MSHRs' fills into the set of the
waiting `Upgrade` requests, and `dir_upgrade_meets_victim_recall_formal`
now checks that a store that leaves as an `Upgrade` keeps its L1 copy. The
D5 copy fails with the listed seed, but not with every seed (see Known
issues). Row F16's copy fails `l2/l2_same_line_pairs` in the simulator, and
`dir_f16_read_behind_maintenance` on that copy ends in the watchdog.
Rows A2, A6, B1, B2 and F11 have no change to run, each with its reason
in the table.

CI measures coverage on its own Verilator runs. On this tree they
covered 98.9% of the RTL's lines and 97.6% of its branches, against the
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
with LR and SC, the owner's clean write-back, a given-up state entry with
its hand-backs and merge, and AXI read errors, and the snoop pipeline of
one node cycle by cycle with the owner lock, the reply room and the
registered hand-over. To stay under five minutes, `make model` runs two of
the ring model's seven scenarios and one of the pipeline model's two
counter cases; the others were run by hand on an earlier release and
passed. What each model leaves out is written in `doc/protocol.rst` and
`doc/snoop_pipeline.rst`.

`make formal`, in CI, proves the ring's invariants, the block-starvation
mask and the block reservation included, in SymbiYosys on the proof size,
unbounded by k-induction at depth 16. It also proves the block grant's
bound, that a staged block waits at most the Ring document's (6 + 5R) x L
cycles for a block slot (312 at the proof size), unbounded by k-induction
at depth 4 under the agent rules that the Ring document states, with nodes
going into bypass and back whenever they have no block waiting, and a
45-step cover shows the grant still reachable under those rules.
`dv/formal/ring/README.rst` gives the tasks, their helper invariants and
times.

The six protocol invariants of the requirements are written for the
three-node cluster in `dv/formal/cluster/`, each also as concurrent SVA
bound into the formal-configuration cluster bench, where it runs in every
simulation of that bench. `make formal-full` (outside CI) checks them by
bounded model checking on a proof build whose passes are exact rewrites,
after checking that the model and the simulator reach the same points on
one read. No assertion fails in the first 57 cycles (4.9 loops) with the
DMA port idle, nor in the first 44 cycles (3.5 loops) with DMA reads and
writes. Neither depth reaches a fill, and the other tasks were not run on
this build (see Known issues). `dv/formal/cluster/README.rst` lists the
runs, the proof configuration and what each run reached.

Synthesis (`make synth`), the unit layouts (`make pnr`), the equivalence
of each routed unit with its RTL (`make pnr-eq-<unit>`) and the netlist
simulation (`make gls`) run outside CI. `syn/README.rst` gives the flow,
the constraints and the results.

## Known issues

Failing tests. Each is listed in `dv/known_failures.list` with the error
lines that its failure prints, runs in `make test-known` and stays out of
CI. A listed test counts as failing as listed only when it printed the
first of its lines and every error line it printed matches one of them.
A run that passes, times out, crashes without an error line or prints
any other error fails `make test-known` and `make test-full` like any
other test.

| test | reason |
|---|---|
| `tb/throughput` | probe-slot utilization misses the target (below) |
| `tb/progress_notice_rest`, `tb/progress_notice_rest_limit0` | a node asks for the probe grant inside the rest that ends its turn when one of its notices has starved (below) |
| `tb/dir_d5_escalated_probe_state_cache_slow_fill_limit20`, in Verilator only | from random register state an interrupt is raised at cycle 22,469 in a test that injects no errors, most likely by a fill timeout of the kind that row F19 ended in the simulator; it passes in the simulator, where it runs in CI; not traced |
| `tb/dir_c9_state_pressure_dma_limit31` | at a retry limit of 31, with DMA bursts and state-cache pressure on home 0, four core requests and two DMA reads wait longer than the proof configuration's 512-cycle fill timeout and end in `Error`; no stale data and no broken reissue bound was seen; whether the test should set `FILL_TIMEOUT` above its wait bound is not settled |
| `tb/dir_given_up_upgrade_window_formal` | the sweep of an `Upgrade` racing another node's error answer for an unknown line never reaches its case: no point has the given-up entry read well again within the 12-cycle loop between that answer and the `Upgrade`'s pass of the home, and its reach count sees only `Upgrade`s that the home acked, so it could not count one that the window nacks; every data and protocol check passed; the case itself is covered by `make model` and by `home/unknown_window_refill` |
| `tb/evict_upgrade_stress_seed5007`, in Verilator only | `NODE_MAX_REISSUES`, read in the second cycle after the core took its last response, does not yet hold that request's count; the Interface document gives no latency for the counters, so the test waits for none |

Missed targets:

- The full-size design misses 450 MHz in the netlist by 12.9 ps in the
  home (`make synth`, commit `ca35fcb`), on one path from its stop's
  parity check (`parity_ok_q`) into the reply buffers' free index
  (`u_replies.free_index_q`). On commit `35a89ac` the home met the clock by
  40.3 ps and the L2 missed it by 94.1 ps on its tag compare, which now
  meets it by 6.5 ps. In synthesis a change in one unit can move the slack
  of another by over 100 ps. The home's own layout meets the clock by
  17.1 ps. Synthesis' layout estimate is 204 ps short on the L2's tag
  compare, which the node's layout, with the L2 reduced to 16 KiB, meets
  by 55.1 ps.

- Probe-slot utilization is 71.3% against 80% (`make test-known`,
  `tb/throughput`). The block slots leaving both homes are about 91%
  occupied and bind first, as the architecture's budget of 74 to 75%
  predicts. Of the block slots that leave a home empty while it owes a
  reply, about 64% are reserved for the block grant's holder (mostly
  nodes 0 and 4, right behind the homes) and about 36% find no reply
  staged, because the home's eight reply buffers wait about 30 cycles from
  ack to staged reply. Leaving the reserved slot free on the pass after
  the holder has used it (review row B6) took utilization from 70.1% to
  about 70.9%, and passing a reservation on past an untaken block (row
  F19) moved it to 71.3%. No change aimed at utilization was tried for
  this tree.

Not built or not run:

- The cluster proofs are bounded and shallow. On the sound proof build,
  `make formal-full` (outside CI) finds no failing assertion in frames 0
  to 58 of the `reach` task (57 design cycles, 4.9 loops, DMA idle) and in
  frames 0 to 45 of the `full` task (44 cycles, 3.5 loops, DMA reads and
  writes). The core ports open at cycle 27, and neither search reached a
  fill, an escalated request's completion or any of the four corner cases
  of the requirements. The tasks `slots`, `probes`, `blocks`, `owner`,
  `data`, `combined`, `cover` and `induction` were not run on the sound
  build, and property 6 (progress) is unproved. Earlier cluster results
  were withdrawn, because they were made on a model that read the
  register settings as zero.
- The two rumur models (`make model`) were not extended for this tree's
  changes, among them the probe grant's turn (review row F17), the
  bridge's held-operation order (F18) and the ring master's passed-on
  block-slot reservation (F19).
- Beyond CI's fixed seeds, 678 runs of new seeds (5000 upward) of the 11
  random top-level tests and the cluster harness's random tests, 202 in the
  simulator and 476 in Verilator, were made on commit `ef766df`, whose RTL
  lacks this tree's bridge held-operation order, RAM wrappers' row clamp
  and ring master reservation rule. 676 passed. The two failures were
  faults of the testbench. The cluster harness's core model sent a
  request for a line while its own eviction of the line waited, against
  the Interface document's Core port rules, which is fixed.
  `evict_upgrade_stress` read a node counter two cycles after its last
  response, which the documents leave unsettled (listed above). Both
  seeds are now in the test lists. The tests whose operations are fixed and only
  their timing follows the seed were not soaked.

Known weaknesses:

- The proof configuration's fill timeout reset value of 512 cycles is below
  waits that the reissue bound allows, so requests can end in `Error`
  without a fault, as in `tb/dir_c9_state_pressure_dma_limit31` at a retry
  limit of 31. A timed-out E or M grant keeps its line until the reply
  comes, so no data is lost. Other seeds of that test and of its
  retry-limit-1 form also end in `Error` this way, and their seeds are not
  in the lists.
- A reply lost after an E or M grant keeps the requester's MSHR busy for
  good, so the line stays unusable and the node can never drain for
  power-down. A later miss of such a line blocks the node's later misses
  behind it. The late write-back of a timed-out grant is always dirty.
- A state entry whose reads fail four times at a fill, then take a
  hand-back, and fail four more times when the entry is evicted is written
  back with only its bytes that hold a known line. Each byte holds four
  lines, so up to three other lines for each line handed back are stored
  with both bits set. They are answered with `Error` after every later read
  of the entry until an owner hands them back or the cluster is reset, and
  a line that no node owns stays so until the reset.
  `tb/dir_given_up_merge_fails_formal` runs this case.
- `tb/dir_given_up_late_notice_formal` needs the entry to be read well
  again before the requester's error reply arrives, and in the simulator
  that happens 30 cycles before it (42 in Verilator). A change of latency
  can move the case out of reach, which the test reports as a failure. A
  `DmaWrite` taken for an unknown line is tested only in the home-state
  bench, as an update like any other.
- Every merge of a partly known entry costs one more state-entry read when
  the entry is evicted, and lines stored as unknown make the entry partly
  known again after each later update. No test measures the cost.
- The node's request engine takes an MSHR whose reply granted nothing out
  of the snoop unit's owner check by changing its message to `ReadOnce`,
  because that check reads the message. Nothing reads the message after
  the ack today. The node bench's home model opens no window after its
  error answer, unlike the home.
- The ring model's give-up scenarios were run with `make model`'s two
  scenarios, with Dma alone and with Atomics at two give-ups, each to the
  end. TwoLines was stopped at 900 s and Core, CrossLines and PowerDown
  were not run with them, and the cluster proofs do not model given-up
  entries.
- An S fill holds the L2's fill channel until its waiting reads have passed
  the pipeline again, so other fills wait a few cycles behind it.
  `tb/throughput` was not run again since, and its figures predate this.
- The random L2 and node benches never make a mark join a recall entry
  already sent as `RecallShare`. Only the directed tests of row C11 reach
  that path.
- The testbench's limit for a DMA line rests on a model of the bridge's
  slots taken in turn by the lines of every open burst, not on a proof. It
  grows with the length of the line's burst, so for the product's bridge a
  line of a long write burst may take far longer than one request before
  the test fails, and a master that leaves gaps in its W beats is not
  modelled.
- While a locally answered fill of M or grant waits for the core, escalated
  probes to the line are nacked too, and the reissue bound has no term for
  that wait beyond the core's fill acceptance limit. The protocol models
  do not model such owed lines. The test of row C1 failed on the old RTL
  only with holds of 64 and 151 cycles.
- The home's eviction of a pinned state-cache entry when its block buffers
  are stuck is not counted in the reissue bound.
- The drain condition of row C4 leaves out a probe in the node's snoop
  pipeline before its decision, which we argue cannot owe a message, but
  this was not proved. The fix-removal row C4 takes out only the staged
  block part.
- The block grant's bound is proved under assumptions on nodes in bypass
  and on replies, and whether each is needed was not shown.
- The Interface document says an I/O bridge operation that has waited past
  the retry limit holds its probe slot, while the RTL only raises its
  starving request. At high retry limits the bridge's later queued slots may
  starve, which we found by reasoning only.
- The unit port budgets are taken from the ideal clock edge, the wires
  between units are not placed, the ring stop's layout is that of a node's
  stop, every agent's command port shares one budget and hold is not
  budgeted.

- `tb/snoop_filter` measures one layout of start lines per seed, with
  two pairs of streams walking the same sets in step, and was run on four
  seeds. Two streams whose tags agree in both the presence filter's fold
  and its spread still share counters in every set they walk together.
  For random start lines that is about one pair in 4,096, and no test
  builds such a pair (L2 storage document, Presence filter).
- The snoop-filter figures rest on the nodes' own counters
  (`NODE_PROBES_SEEN`, `NODE_BANK_READS`), which the Interface document
  defines as the measure, and the test does not count probes or bank
  reads independently.
- The reissue bound of the Ring protocol document is loose. At the
  Interface document's limits it is 394 reissues for the product (202 at
  the proof size), mostly because a fill may wait for a recall of every
  line the L1 holds, so the check in every test is weak against the
  Test&Test&Set target of 16, which `tb/tts_lock` measures separately.
  Three tests that hold a home's writes shut have requests with no finite
  bound, which are counted and printed rather than checked.
- Taking the pin of row D5 out of a copy fails
  `dir_d5_escalated_probe_state_cache_slow_fill` with its listed seed 60,
  an escalated write nacked 120 times against a bound of 119 (commit
  `ea19c25`). On earlier RTL it also failed with seeds 1 and 2 and passed
  with seed 3, at most 63 reissues against a bound of 114, and the
  margin of one nack leaves the kill fragile. An escalated write's run of nacks ends at random on the
  copy, we think once enough of the reads that keep the set missing are
  held for the grant, which was not traced. The other D5 tests pass on
  the copy.
- On the design, escalated writes to lines that no other agent uses were
  nacked on up to 14 escalated passes in the slow-fill D5 test, with the
  state-cache pin in place, where the reissue bound's state-cache term
  allows 2. The bound as a whole held. The cause was not traced
  (Top-level test plan, section Status).
- In `dir_d5_escalated_probe_state_cache_slow_fill` on the design a
  reading node started four escalations during one round of writes, the
  most that the test's turn check allows, and with a retry limit of 31 the
  check failed with five. The check's two-turn argument assumes that every
  write waits for the grant from the start of its round, which a high
  retry limit does not give.
- Since row F16, the grant of state I that row F11 keeps from installing
  no longer finds its line back in any test, so row F11's fix is no longer
  covered and its fix-removal row is of kind `none`.
- A node asks for the probe grant during the two-loop rest that ends its
  turn when one of its notices has starved, because the notices' requests
  join the node's starvation bit after the request engine's rest
  (`tb/progress_notice_rest`, `tb/progress_notice_rest_limit0`, listed
  above). The master can then keep the grant with that node for another
  turn. No other stop waited past its limit in these runs, and the longest
  turn with notices alone lasted 96 cycles, but no test shows that a
  denser stream of starving notices cannot hold the grant longer. The
  specification does not say whether a notice may ask during the rest.
- The forward-progress tests' limits are loose (4,800 cycles a turn
  against at most 216 seen), so they catch a stuck grant rather than a
  slow one. Their rest check allows a stop 8 cycles to drop its bit, a
  figure taken from the design because the documents give none.
- Since the bridge escalates its held operations in turn, a held
  operation waits for at most 15 escalations of its parity, each taking a
  turn of the grant. That bound is argued from the turn rule, and
  `io_bridge/escalation_rotation` checks only the order.
- A block that a home with full buffers leaves on the ring still delays
  the block grant's holder by about one loop for each such block in its
  reservation's way (Ring document, Block grant, row F19). The bound of
  1,344 cycles does not count these loops, and no test measures how many
  a holder can meet. A holder's own block that circulates in its reserved
  slot still loses it that reservation under the rule of row B6, found by
  reasoning only.
- The D5 tests' turn check counts a reader's escalations from each
  writer's own starving bit, because at a high retry limit a write is
  reissued for hundreds of cycles before it asks. The count over a whole
  round of writes is printed, not checked.
- The cluster harness's port checks watch the two watched lines only and
  see the release at the head of the channel, so a give-up queued behind
  another release inside a core shows only when it is offered. The
  top-level bench's core interface checks give-ups on every line.
- `tb/tts_lock` and `dir_r7` read `NODE_MAX_REISSUES` once every core is
  idle, which is still exposed to the counters' undocumented latency
  (listed above for `evict_upgrade_stress_seed5007`). They passed with
  their listed seeds, and `snoop_filter` was not checked for the same.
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
- The miss-ready path runs from the L2's miss registers through the
  request engine's line compare back into the L2 in one cycle. It meets
  the clock in `make synth`.
- A node's transfer window is one cycle longer than rule 9 needs, because
  its counter is loaded after the message passes and the node sees the
  ring one register behind the link.
- The reservation stays on the block slot for the rest of the loop after
  its holder has filled it, so a home downstream cannot refill the slot
  once the block is removed. Dropping it needs the ring stop and the ring
  proofs to change.
- At the proof size the fill timeout (512 cycles) is below a legitimate
  reply wait at the Interface document's limits, so it can fire without a
  fault there. The core then gets an error response, and the late reply's
  data is written back.
- A reply lost to a header parity error after an E or M grant keeps its
  requester's MSHR busy and nacking until a cluster reset, so that node
  never finishes a power-down drain. A later miss of that line is offered
  to the request engine and never taken, which holds every later miss of
  the node behind it. A late reply that does arrive holds them only until
  it is written back.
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
- Synthesis' own layout estimate for the full-size cluster is 84 ps short
  on the L2's tag compare (`make synth`), and the netlist slack of the
  request engine and the L2 is about 40 ps. A change in one unit can move
  another unit's slack by over 100 ps between runs: on runs of this tree's
  earlier RTL the L2 met the clock by only 0.2 ps, and on another the
  atomics unit's adder missed by 134 ps. Only the unit layouts of
  `make pnr` sign timing off, and there the node meets the clock by
  127.1 ps at WC with the port budgets.
- The unit layouts' port budgets start at the ideal clock edge, while each
  layout builds its own clock tree, so a link into a unit with a longer
  tree than the sender's (a stop's link view into a node) is credited with
  the difference. The wires between units lie in no layout, and the
  cluster is never placed whole.
- The cluster proof model starts the cluster's registers without reset at
  zero, its reduced search also the harness's, and takes undefined values
  as zero. Its check against the simulator covers one read with DMA idle.
  The proof build must run `async2sync` before any `opt`, because the
  synthesis tool's `opt` turns the idle register block's settings into
  latches that `async2sync` would leave reading zero, and the build
  raises the stack limit, since the tool overflowed its stack in two of
  five builds.
- Synthesis warns that the L2 recall unit's reply-slot rotation
  (`lnc_l2_recall.sv`, line 257) can read past the end of a four-entry
  array. The index is the head pointer plus a step, wrapped once, so it
  stays inside the array, but the warning stands.
- Inputs that go straight into registers gather long hold-buffer chains in
  layout, because the ports' 40 ps minimum delay starts at the ideal clock
  edge while the registers' clock arrives 250 to 360 ps later. On the node
  such a chain made a core input path miss setup by 2 ps once, which a
  50 ps setup margin in the layout's repair now covers. Port budgets that
  follow the clock tree's latency would remove the chains.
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
