# Lancelet-CRI

Lancelet-CRI is a snooping, cache-coherent slotted-ring subsystem for an
eight-core cluster, written in SystemVerilog. Eight private 128 KiB L2
nodes, two memory homes and an I/O-coherent stop share one unidirectional
ring with a 512-bit data field. The ring carries three-cycle frames of an
even probe slot, an odd probe slot and a block slot, and every coherence
transaction completes within one traversal. The protocol is the slotted-ring
snooping protocol of the "Slotted Ring Multiprocessors" thesis (chapter 2),
extended with an Exclusive state, clean-eviction notices, starvation
escalation, DMA coherence and node power-down.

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

The whole ring runs end to end at the top level: the ring master, eight
nodes, two homes and the I/O bridge carry core and DMA traffic, and the
top-level smoke, Test&Test&Set and three of the five corner-case tests pass
against the reference model. The atomics unit and the power manager are not
built yet, and several top-level tests still fail (see Known issues).

| unit | module | state |
|---|---|---|
| shared definitions | `lnc_pkg`, `lnc_node_pkg` | in use by every unit |
| wrappers | `lnc_sram_1p`, `lnc_sram_1r1w`, `lnc_clock_gate`, `lnc_reset_sync`, `lnc_sync`, `lnc_fifo`, `lnc_rr_arbiter` | unit tests pass |
| ring | `lnc_ring_stop`, `lnc_ring_master` | unit tests pass at both sizes |
| node | `lnc_node`, `lnc_l2`, `lnc_node_req`, `lnc_node_snoop` and the L2 storage units | unit and node tests pass; the L2 controller is one sequencer and too slow (known issue) |
| home | `lnc_home`, `lnc_home_state`, `lnc_mem_port` | unit tests pass |
| I/O bridge | `lnc_io_bridge`, `lnc_io_axi` | AXI front end tests pass; 5 of 14 ring-side tests fail |
| registers | `lnc_regs` and `sw/lnc_regs.h` | unit tests pass |
| top | `lnc_cluster` | builds in every tool; 9 of 17 top-level tests pass |
| atomics | `lnc_node_amo` | not built: AMO, LR and SC are answered with an error |
| power manager | `lnc_power` | not built |

## Measured results

Figures come from the top-level tests named, run by `make test` in the
simulator. A figure that is not listed has not been measured yet.

| target (requirements) | test | result |
|---|---|---|
| cache-to-cache latency at most 64 cycles, every node pair | `tb/c2c_latency` | 65 to 66 cycles: missed |
| bank reads at most 30% of probes, 90% private streams | `tb/snoop_filter` | not measured: the test does not finish |
| probe-slot utilization at least 80%, nacks at most 10% | `tb/throughput` | 55% utilization, 0.3% nacks, in a run that fails on an assertion: not valid |
| at most 16 reissues under Test&Test&Set | `tb/tts_lock` | passes; the largest count is checked against 16 by the test |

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
`dv/mutants/`). `make model` runs the two protocol
models, outside CI. The tools behind each step are listed in
`tools/README.rst`.

## Documents

| document | content |
|---|---|
| `doc/interface.rst` | ports, registers and interrupt |
| `doc/protocol.rst` | the ring protocol |
| `doc/snoop_pipeline.rst` | the node's snoop pipeline |
| `doc/ring.rst` | ring stop and ring master |
| `doc/node.rst` | node units and their interfaces |
| `doc/design_review.rst` | faults found in the plan and where each is covered |

## Verification

Unit testbenches sit in `dv/<unit>/` and the top-level testbench, its
bus-functional models and the transaction-level reference model in
`dv/tb/`. Every test list runs in the simulator with assertions on, and every unit
list also in Verilator. The cluster benches take several minutes in
Verilator, so CI runs them in the simulator only and `make
test-verilator-all` adds them, outside CI. There they start from zero
(`+zero_start`), and `tb/smoke_full_memory` runs in the simulator only,
because it takes a million cycles.

The mutant table `dv/mutants/mutants.tsv` holds 26 of the 30 rows: the
units not built yet (atomics and power manager) and the I/O bridge's ring
side, whose own tests do not all pass, draw theirs when they do. One row is
waived with its reason in `dv/mutants/waivers.tsv`, and two survivors are
proved equivalent with eqy by `make mutants-prove`, which runs outside CI.

The protocol is checked by two rumur models (`make model`, outside CI):
the ring protocol with three nodes, one home, the I/O bridge and two lines,
and the snoop pipeline of one node cycle by cycle. What each leaves out is
written in `doc/protocol.rst` and `doc/snoop_pipeline.rst`.

The ring's invariants are proved in SymbiYosys on the proof size (three
nodes, one home, the I/O stop, four frames) by `make formal`, in CI:
slots are never created or destroyed and keep their stamps, a message
changes or leaves only by an agent's command, the response field changes
only by a response write, no stop fills a slot reserved for another, and
parity and ring-ready hold. Every property is proved unbounded by
k-induction at depth 16, and the same properties run as concurrent SVA in
`dv/formal/ring/`. The conditions assumed are listed in
`dv/formal/ring/README.rst`.

## Known issues

Failing tests (each is listed in `dv/known_failures.list` and runs in CI
without failing it):

| test | reason |
|---|---|
| `tb/random_mixed`, `tb/dma_coherence`, `tb/mem_error`, `tb/throughput`, `tb/corner_wb_cross_read` | the snoop unit's command queue overflows, because the L2 controller takes 5 to 14 cycles a command while commits arrive every frame; stale values and a missed sharer invalidation follow |
| `tb/snoop_filter` | requests with high core ids wait over 20,000 cycles; not diagnosed |
| `tb/c2c_latency` | 65 to 66 cycles against the 64-cycle target |
| `tb/corner_power_down` | the power manager is not built |
| `tb/random_mixed_formal` (Verilator only) | a presence-filter counter underflows; not diagnosed |
| `io_bridge/transient_owner`, `reset_mid_burst`, `mixed`, `small_table`, `small_reset` | ring-side failures of the I/O bridge (a node probe left unanswered, memory image after a reset); not diagnosed |

Missed or unmeasured targets:

- Cache-to-cache latency is 65 to 66 cycles against 64 (`tb/c2c_latency`).
- Snoop filtering, throughput and nack rate have no valid measurement yet.

Not built:

- The atomics unit: AMO, LR and SC are answered with an error.
- The power manager: node drain, L2 flush walk, stop bypass, clock enables
  and cold-tag wake. `lnc_cluster` holds every stop out of bypass.
- Proofs of the protocol invariants over nodes and homes (three nodes, one
  home, two lines); only the ring's are written. The coverage target,
  synthesis of the full design (`make synth`) and place and route (`make
  pnr`). `syn/lnc.sdc` is written but has not been run.

Known weaknesses:

- The L2 controller is one sequencer doing one operation at a time, which
  the throughput requirement rules out.
- The snoop unit's command queue has no flow control.
- The reference model opens a pending write for an AMO or SC that the
  design answers with an error, so a read returning such a value is not
  flagged until the final memory check.
- The snoop unit acks an `Upgrade` that it sees as a node owner, where
  the protocol specification says a node owner nacks it and counts a
  protocol error. The protocol model shows the case cannot arise.
- The directed tests that the test plan derives from the design review and
  the protocol model counterexamples are written down but not implemented.
- Synthesis warns of two reads past the end of a three-entry array in
  `lnc_node` and of subroutines in `lnc_node_snoop_half` that read module
  variables directly.
