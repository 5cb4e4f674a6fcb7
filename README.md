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

## Status

Every unit is built and runs at the top level: the ring master with its
probe and block-slot grants, eight nodes with the pipelined L2 controller
and the atomics unit, two homes, the I/O bridge, the power manager and the
register block. All top-level tests pass in the simulator but the
throughput test, which is listed under Known issues with the other open
points.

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
| top | `lnc_cluster` | builds in every tool; see Known issues for the failing tests |

## Measured results

The first four figures come from the top-level tests named, run in the
simulator on the RTL of this release. `tb/throughput` is a listed known
failure, so CI leaves it to `make test-known`, and its figures come from a
run of that test to its end. The synthesis figure comes from `make synth`,
and `syn/README.rst` describes the flow and the run.

| target (requirements) | test | result |
|---|---|---|
| cache-to-cache latency at most 64 cycles, every node pair | `tb/c2c_latency` | 52 to 63 cycles over every node pair, with and without the owner's L1 holding the line: met |
| bank reads at most 30% of probes, 90% private streams | `tb/snoop_filter` | 6.0% to 19.2% of the probes passing each node: met |
| probe-slot utilization at least 80%, nacks at most 10% | `tb/throughput` | 70.1% utilization (61.8% probes alone) and 2.9% nacks: utilization missed, nacks met |
| at most 16 reissues under Test&Test&Set | `tb/tts_lock` | at most 8 reissues counted on the ring, 8 read from `NODE_MAX_REISSUES`: met |
| 450 MHz on ASAP7 | `make synth` | 3 of 13 units miss, worst netlist slack −116 ps in the L2, layout estimate −149 ps: missed (see Known issues) |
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
a copy of the RTL and runs its covering test, and `make synth` synthesizes
the full-size design. The tools behind each step are listed in
`tools/README.rst`.

`make ci` took 23.3 minutes on a clean build folder of the 8-core machine,
measured under load. Other engineers' jobs kept the load average between
53 and 117 during the run (78 on average), and CI ran at `nice -n 5`. An
earlier run, with the mutant proofs after the other steps rather than
beside them, took 21.7 minutes under a load of 44 to 110. The longest path was the product-size top-level list in
Verilator, whose coverage build took 20 minutes of wall time (657 CPU
seconds), while the other steps ended after 21 minutes. In that run 289
simulator tests, 173 Verilator unit tests and 50 top-level and cluster
harness tests in Verilator passed, 27 mutants were killed, the two
equivalent mutants and the ring invariants were proved, and coverage came
to 98.6% of lines and 97.2% of branches. Two of the 32 cover points were
not hit (`cover_fill_exclusive` in `dv/tb/tb_cluster.sv` and
`cover_reserved_refused` in the ring proof bench), so CI failed on the
coverage step alone and ended with `517 passed, 1 failed`.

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
assertions on. Every list also runs in Verilator in CI from random
register state, except the benches and tests named in the table above. The
testbenches let reset fall after time 0 and hold it until the resets made
inside the cluster have reached every flop, as `doc/test_plan_top.rst`
explains. A run of `make test-verilator-top` from random state, on the
release's RTL less the last L2 fix, was stopped with one of its 51 tests
left. Of the others all passed but `tb/dir_r11_block_slots_from_home0`
(see Known issues).

Every top-level test checks each load against the reference model's
per-line store order, each request's reissues against the bound of the
protocol specification, and each request's wait against a bound derived
from the retry limit and the grant rules. The reference model keeps each
line as a set of states with the old value each pending atomic read, so
eight concurrent AMOs on one line stay exact. The directed tests named in
`doc/design_review.rst` drive each case of the design review and the
protocol model to its collision. The fix-removal table takes each fix
out of a copy of the RTL, with one changed line or, for row F1, a patch,
and runs its covering test there (`make fix-removals`). Run whole on this
release (7 minutes with three jobs), it showed 29 of the 30 rows with a
change failing their test. The D5 test passed on its copy in that run,
because since the fix of review row F1 its escalated requests won before
the state-cache entry that the fix pins was needed. It has been reworked
since and fails on its copy. Two rows have no change. The snoop lock of row A2 is
now redundant, because other parts of the L2 keep a core store out of the
owner reply's window, and the A6 fix changed a budget, not the RTL. What
each test saw is in the "Fix removals" section of `doc/test_plan_top.rst`.

`make coverage` measured 98.5% of lines and 97.5% of branches over the
unit lists and the CI selection of the top-level list, against the
requirements' 90%, with the assertion sections left out, while the cluster
benches started from zero state. A later run of the same steps from random
state, with the cluster benches at `-O1`, measured 98.6% of lines and
97.4% of branches over 277 tests. It left out the atomics unit's three
tests, whose build failed on a precompiled header that an interrupted
earlier build had left behind, and `l2/l2_recall_stall` failed in it (seed
7193, the L2's assertion on an L1 release of line 0x37 that the L2 does not
hold, at 136,615), although the same test passes in CI's Verilator build.
Two cover points were never hit (`cover_fill_exclusive`, since removed
because the core port never gives E, and the ring bench's
`cover_reserved_refused`).

The mutant table `dv/mutants/mutants.tsv` holds 30 rows across the units.
One row is waived with its reason in `dv/mutants/waivers.tsv`, and two
survivors are proved equivalent by `make mutants-prove`, outside CI.

The protocol is checked by two rumur models (`make model`, outside CI):
the ring protocol with three nodes, one home, the I/O bridge and two lines,
with LR and SC and the owner's clean write-back, and the snoop pipeline of
one node cycle by cycle with the owner lock, the reply room and the
registered hand-over. To stay under five minutes, `make model` runs two of
the ring model's seven scenarios and one of the pipeline model's two
counter cases; the others were run by hand and passed. What each model
leaves out is written in `doc/protocol.rst` and `doc/snoop_pipeline.rst`.

The ring's invariants, the block-starvation mask and the block reservation
included, are proved in SymbiYosys on the proof size by `make formal`, in
CI, unbounded by k-induction at depth 16. The six protocol invariants of
the requirements are written for the three-node cluster in
`dv/formal/cluster/`, each also as concurrent SVA bound into the
formal-configuration cluster bench, where it runs in every simulation of
that bench. None of the cluster proofs has finished. For the proofs the
line-wide RAM arrays are replaced by models that keep the two data bits
the environment drives, and flops proved constant by induction are
removed, which leaves 18,399 latches in place of about 112,000 state
bits. The deepest bounded run, all of the probe, block, owner and data
assertions in one model, found no failure in its first 64 cycles (5.3 ring
loops). The first probe answer and the first nack come at cycle 42, and no
fill and none of the four corner cases of the requirements was reached by
cycle 60. Each step past cycle 50 takes minutes. The runs are listed in
`dv/formal/cluster/README.rst` (`make formal-full`, outside CI).

## Known issues

Failing tests. Each is listed in `dv/known_failures.list`, runs in `make
test-known` and stays out of CI.

| test | reason |
|---|---|
| `tb/throughput` | probe-slot utilization misses the target (below) |
| `tb/random_mixed_formal`, in Verilator only | a request is reissued 8 or 9 times against the proof configuration's bound of 7; diagnosed below under forward progress. In the simulator the listed seed stays at 7 since the L2's same-line fixes changed the run, which does not remove the cause |
| `tb/dir_r11_block_slots_from_home0`, in Verilator only | the ring monitor's order check saw no probe of node 0 pass node 1; the monitor times a probe at a stop only after the sender's own call has marked it sent in that cycle, and Verilator may call the stops in another order than the simulator; not confirmed |

Missed targets:

- Probe-slot utilization is 70.1% against 80% (`tb/throughput`). The
  block slots leaving both homes are about 90% occupied and bind first, as
  the architecture's budget of 74 to 75% predicts.
- 450 MHz: `make synth` finds 3 of 13 units short of the clock, the L2
  by 116 ps (compare-stage line through stage C's decision into a recall
  entry count), the request engine by 14 ps and the snoop unit by 1 ps.
  The layout estimate misses by 149 ps. The L2's tag compare path and the
  ring stop path of the last release were fixed, and the ring stop now has
  193 ps to spare. The L2's other misses all wait for
  stage C's decision. The same RTL moves by up to about 200 ps between
  runs, because synthesis stops pushing once the clock is out of reach.
- Layout: `make pnr` places single units, not the cluster. The home's
  detailed route leaves 2,066 DRC violations on M4 beside its state cache
  macros in both runs tried, so it has no routed netlist and no sign-off
  timing. The node's layout (16 KiB L2) predates the L2's reservation
  clear change. Hold repair adds about 168,000 buffers to the node, because
  60 ps of hold uncertainty after the clock tree exceeds many short paths.
- Forward progress: in the proof configuration `tb/random_mixed_formal`
  breaks the reissue bound of the Ring protocol document (8 or 9 reissues
  against 7 in 10 of 17 seeds). The four runs traced failed the same way.
  A transfer of the line that began just before the escalation record was
  set kept nacking the escalated request, the home while its reply waited
  for memory and the new owner until its core took the fill. The bound
  counts such a transfer as one nack, which holds only while the transfer
  ends within one escalated period of two loops (24 cycles at the proof
  size, 48 in the product). Neither the home nor a node bounds that time,
  so the bound as stated needs a protocol decision, which has not been
  made. The product's `random_mixed` (seeds 11 and 31 to 33) and
  `tts_lock` stay within their bound of 16. Three causes of over-bound
  reissues found on the way are fixed (review rows F1 to F3). The earlier
  Verilator failure of `tb/random_mixed` (18 reissues against 16) was not
  reproduced from the testbench's new reset start, so it was not traced.

Not built or not run:

- None of the cluster proofs has finished (`make formal-full`). The
  deepest bounded run found no failure in 64 cycles (5.3 loops), past the
  first probe answers but short of the first fill, and none of the four
  corner cases of the requirements was reached.
- Place and route (`make pnr`), the equivalence check of the routed
  netlist and the netlist simulations have not been run. Coverage is not
  gated in CI.

Known weaknesses:

- `lnc_l2.sv` and `lnc_l2_decide.sv` have about 600 lines of logic each,
  the size at which a module is to be split.
- The request engine offers the L2 one fill at a time, so a slow fill
  delays the one behind it, whose MSHR meanwhile nacks probes under rule 5.
- The I/O bridge always sends its lowest-index held request, so a newly
  held request with a lower index can take the reserved slot from one
  already being escalated.
- A node's transfer window is one cycle longer than rule 9 needs, because
  its counter is loaded after the message passes and the node sees the
  ring one register behind the link. The one-cycle extension of review row
  M1 is therefore a spare cycle, which costs some probes a nack.
- With a retry limit of 1 and other nodes reading lines of the three
  other entries of one home-0 state-cache set, escalated writes to lines
  of the fourth entry stayed open past the wait bound, with the records'
  pins in place. Not traced; see the Status section of
  `doc/test_plan_top.rst`.
- The L2 keeps the snoop lock of review row A2, although its aligned
  admission of core requests and the parking of owner replies behind a
  dirty L1 copy now cover that case.
- An L1 eviction that crosses a sent `RecallShare` or `RecallFetch`,
  followed by a snoop invalidation of the line, could leave the L2's way
  matching no `ReleaseAck`, as review row E11 did for `RecallInvalidate`.
  No test has shown it.
- The ring monitor checks transfer windows of nodes only, not those of the
  homes or the bridge's `DmaWrite`, and checks node escalation records
  without an entry limit, since the documents give none.
- The L2 bench's reservation model lets an SC go either way when a probe
  takes the line of an LR still in flight, so it would miss an L2 that
  orders the two wrongly.
- The snoop unit met the clock by 66 ps on the last synthesis run, inside
  the 200 ps that runs of the same RTL move by. Its worst path is now the
  fan-out of the stage-2 probe line.
- The cluster proofs' RAM models keep only the two low bits of each
  line-wide word and assume that nothing else is written there. Nothing
  checks that assumption, and the models take the 512-bit line width as a
  constant.
- The L2 runs atomics to one line at a time, and each atomic holds the
  admission of other core requests for about three cycles. Parked core
  requests and fills wake on broad events and retry often.
- An owner that gives a clean line up sends a clean `WriteBack`, which
  costs a block slot and a memory write where a notice would have done.
- The snoop unit's registered window hold assumes that a window opens
  several cycles before a miss of that line can reach an MSHR. The
  argument is in `doc/snoop_pipeline.rst`. An assertion checks it in
  simulation, and no proof covers it.
- The snoop unit restarts a transfer window only for messages that carry
  ownership, by remembering the line of the last data reply it handed to
  the node. This relies on the node staging one block at a time, which an
  assertion checks.
- An escalated owner reply that finds a normal reply place free takes it,
  which costs ordinary probes some nacks. The cost was not measured.
- The block-slot grant's bound of 1,344 cycles is measured by the ring
  testbench, not proved, and leaves out blocks that a home keeps on the
  ring while its buffers are full.
- With the home's AXI write channel held, a directed test saw home 0 take
  at least seven blocks, where `doc/home.rst` gives four buffers that each
  hold a block until its data is in memory. Not diagnosed.
- The state cache testbench did not catch a stalled update queue during
  the timing work; only the assertion added then catches it.
- The cluster checks compare few fills under heavy DMA traffic (44 for the
  two watched lines in one run), so their data property is weak there.
- `dv/l2/tb_lnc_l2_crossing.sv` repeats about 60 lines of the L2 bench's
  set-up.
- The random numbers of the DMA master and the memory models still come
  from their threads' generators, so they shift when the code in those
  threads changes. Each core's stimulus has generators of its own.
- In Verilator a reset made inside the cluster that starts low reaches a
  node behind a closed clock gate only at the second clock edge, so the
  core port's reset check skips the first two edges of the first reset.
