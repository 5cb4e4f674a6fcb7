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
register block. Most top-level tests pass against the reference model. The
ones that fail, the missed targets and the open weaknesses are listed under
Known issues.

| unit | module | state |
|---|---|---|
| shared definitions | `lnc_pkg`, `lnc_node_pkg` | in use by every unit |
| wrappers | `lnc_sram_1p`, `lnc_sram_1r1w`, `lnc_clock_gate`, `lnc_reset_sync`, `lnc_sync`, `lnc_fifo`, `lnc_rr_arbiter` | unit tests pass |
| ring | `lnc_ring_stop`, `lnc_ring_master` | unit tests pass at both sizes; ring proofs pass |
| node | `lnc_node`, `lnc_l2` (pipeline, waiting table, recall and eviction paths), `lnc_node_req`, `lnc_node_snoop` and the L2 storage units | unit and node tests pass |
| atomics | `lnc_node_amo` | unit tests pass; AMO, LR and SC run in the L2 pipeline |
| home | `lnc_home`, `lnc_home_state`, `lnc_mem_port` | unit tests pass |
| I/O bridge | `lnc_io_bridge`, `lnc_io_axi` | unit tests pass |
| power manager | `lnc_power` | unit tests pass; power-down and wake pass at the top level |
| registers | `lnc_regs` and `sw/lnc_regs.h` | unit tests pass |
| top | `lnc_cluster` | builds in every tool; see Known issues for the failing tests |

## Measured results

The first four figures come from the top-level tests named, run in the
simulator. `make test` stops a listed known failure after 60 seconds, so
the figures of `tb/snoop_filter` and `tb/throughput` come from runs of the
same tests to their end (`python3 dv/run_tests.py --only tb/throughput
--known-timeout 600`). The synthesis figure comes from `make synth` on
the RTL of this release, and `syn/README.rst` describes the flow.

| target (requirements) | test | result |
|---|---|---|
| cache-to-cache latency at most 64 cycles, every node pair | `tb/c2c_latency` | 52 to 63 cycles over every node pair, with and without the owner's L1 holding the line: met |
| bank reads at most 30% of probes, 90% private streams | `tb/snoop_filter` | 6.1% to 18.8% of the probes passing each node: met (the test fails on its reissue check, see Known issues) |
| probe-slot utilization at least 80%, nacks at most 10% | `tb/throughput` | 70.3% utilization (61.6% probes alone) and 2.1% nacks: utilization missed, nacks met |
| at most 16 reissues under Test&Test&Set | `tb/tts_lock` | at most 9 reissues, read from `NODE_MAX_REISSUES` and counted on the ring: met |
| 450 MHz on ASAP7 | `make synth` | 8 of 13 units miss, worst slack −1,827 ps in the node: missed (see Known issues) |

Probe-slot utilization is the mean over all stops of the fraction of probe
slots passing that stop that are occupied. The nack rate is nacks over
probes issued, reissues included.

## Checks

Run every check that CI runs with

```
make ci
```

which runs `make lint` (Verilator `-Wall` and slang on every listed
build), `make elab` (synthesis reads each build and refuses latches,
combinational loops, undriven and multiply driven nets), `make test` (every
test list under `dv/` in the simulator, and the unit lists in Verilator),
`make formal` (the ring proofs) and `make mutants` (the mutant table in
`dv/mutants/`). Outside CI, `make model` runs the two protocol models,
`make formal-full` the cluster proofs, `make test-verilator-all` adds the
cluster benches in Verilator, and `make synth` synthesizes the full-size
design. The tools behind each step are listed in `tools/README.rst`.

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
assertions on. The unit lists also run in Verilator in CI. The cluster
benches run in Verilator only in `make test-verilator-all`, outside CI,
because their optimized build takes 13 minutes or more. There they start
from random register state.

Every top-level test checks each load against the reference model's
per-line store order, each request's reissues against the bound of the
protocol specification, and each request's wait against a bound derived
from the retry limit and the grant rules. The directed tests named in
`doc/design_review.rst` drive each case of the design review and the
protocol model to its collision.

The mutant table `dv/mutants/mutants.tsv` holds 30 rows across the units.
One row is waived with its reason in `dv/mutants/waivers.tsv`, and two
survivors are proved equivalent by `make mutants-prove`, outside CI.

The protocol is checked by two rumur models (`make model`, outside CI):
the ring protocol with three nodes, one home, the I/O bridge and two lines,
now with LR and SC, the owner's nack for lack of room and the end of rule 5
at the core, and the snoop pipeline of one node cycle by cycle with the
owner lock and the reply room. What each leaves out is written in
`doc/protocol.rst` and `doc/snoop_pipeline.rst`.

The ring's invariants, the block-starvation mask and the block reservation
included, are proved in SymbiYosys on the proof size by `make formal`, in
CI, unbounded by k-induction at depth 16. The six protocol invariants of
the requirements are written for the three-node cluster in
`dv/formal/cluster/`, each also as concurrent SVA bound into the
formal-configuration cluster bench, where it runs in every simulation of
that bench. None of the cluster proofs has finished: the runs and depths
reached are listed in `dv/formal/cluster/README.rst` (`make formal-full`,
outside CI).

## Known issues

Failing tests. Each is listed in `dv/known_failures.list` and runs in CI
without failing it.

| test | reason |
|---|---|
| `tb/snoop_filter` | two requests of the final flush are reissued 18 times against the bound of 16 (see the forward-progress gap below) |
| `tb/throughput` | probe-slot utilization misses the target (below) |
| `tb/random_mixed_formal` | the cluster checks' data property fails on a fill that the reference model accepts; not diagnosed |
| `tb/amo_add_counter`, `tb/amo_modified_and_dma` | the reference model gives up with more than 512 possible values from six to eight unresolved AMO writes of one line |
| `formal/cluster/random_1`, `formal/cluster/random_dma` | an L2 assertion reports an L1 release of a line that the L2 does not hold; not diagnosed |

Missed targets:

- Probe-slot utilization is 70.3% against 80% (`tb/throughput`). The
  block slots leaving both homes are about 90% occupied and bind first, as
  the architecture's budget of 74 to 75% predicts.
- Forward progress: in the snoop-filter workload's final flush an
  escalated request is nacked by an owner whose reply buffer waits behind
  an eviction notice that finds no free probe slot. The reissue bound of
  the protocol specification counts neither that wait nor a full reply
  buffer, and notices have no grant of their own.
- 450 MHz: `make synth` finds 8 of 13 units short of the clock. The worst
  paths are in the node, from the request engine's fill selection into
  the L2 tag compare and the snoop unit's transfer windows (−1,827 ps), and
  from the snoop unit's decision through the node's stop command into the
  ring stop (−1,218 ps). The I/O bridge's DMA port misses by 513 ps, the
  memory port by 246 ps, the state cache by 106 ps and the node glue by
  54 ps. The same RTL moves by about 200 ps between runs, because
  synthesis stops pushing once the clock is out of reach.

Not built or not run:

- None of the cluster proofs has finished (`make formal-full`). The
  bounded runs so far reach initialization and the first probes only.
- The coverage target (90% of lines and branches, `coverage`), place and
  route (`make pnr`), the equivalence check of the routed netlist and the
  netlist simulations have not been run.
- The cluster benches run in Verilator only outside CI. From random state
  they last stopped at the first clock edge on the reset checks of the
  memory port, the DMA port and the reset synchronizer, which now skip that
  edge. They have not been run in Verilator since.

Known weaknesses:

- `make ci` took 21.6 minutes on a clean clone on an 8-core machine,
  against the ten-minute aim for the per-landing checks. The top-level list
  in the simulator takes most of it (65 cluster tests of 30 seconds to 5
  minutes each).

- The L2 runs atomics to one line at a time, and each atomic holds the
  admission of other core requests for about three cycles. Parked core
  requests and fills wake on broad events and retry often.
- A core request for a line that the L1 may hold modified waits for the
  L1's write-back, so a core that sent two requests for one line at once
  could deadlock. The core models never do.
- The snoop unit restarts a transfer window only for messages that carry
  ownership, by remembering the line of the last data reply it handed to
  the node. This relies on the node staging one block at a time, which an
  assertion checks.
- An escalated owner reply that finds a normal reply place free takes it,
  which costs ordinary probes some nacks. The cost was not measured.
- The block-slot grant's bound of 1,344 cycles is measured by the ring
  testbench, not proved, and leaves out blocks that a home keeps on the
  ring while its buffers are full.
- `lnc_l2.sv` and `lnc_l2_decide.sv` are about 800 and 660 lines with
  their port lists, and `lnc_node_req.sv` has about 630 lines of logic.
- The write rates quoted in `doc/io_bridge.rst` were measured before the
  DMA port's same-ID write issue gained a cycle.
