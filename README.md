# Phoebe-SNN

Phoebe-SNN is one tile of an event-driven inference chip. This repository
holds three of its blocks, each usable alone: the neuron engine (`pb_core`),
the mesh spike router (`pb_mesh_router`) that sits beside it in every tile,
and the synaptic plasticity engine (`pb_plast`). All are hand-written
SystemVerilog for one 400 MHz clock on ASAP7 with its SRAM macros.

This is release 1.1 of the project: the neuron engine at its release 1.0 and
the mesh spike router, both laid out at full size and signed off. The
plasticity engine is built with every feature of its specification and
tested at its top level and in a tile with the neuron engine, and is
synthesized at full size. It is not yet part of a release: its coverage,
proofs and layout have not been run.

## Neuron engine

The neuron engine holds 2,048 leaky integrate-and-fire neurons, 64K synapses
and a 16-step delay ring. It turns axon events from the mesh into delayed,
weighted charge, steps every neuron once per timestep on a barrier handshake,
and sends the resulting spikes back to the mesh.

This is release 1.0. The whole block is laid out at full size and meets
timing at both corners, and its routed netlist is proved equal to the RTL
(`make pnr`). The known issues hold no data corruption or hang.

```
 s_axis_evt --> pb_ingress --> pb_syn_fetch --> pb_bank_router --> pb_ring_bank x4 --> pb_neuron_lane x4 --> pb_spike_egress --> m_axis_spk
                event queue,   16K x 96 rows,   4x4 crossbar,      16 slots x 512,     leak, integrate,     2,048-bit map,
                axon table,    two row banks,   per-bank queues    read-modify-write,  threshold, reset,    ascending order
                step window    4 entries/cycle                     forwarding, wrap    refractory
 step_req/step_done <--> pb_step_seq          APB <--> pb_regs          AXI4 <--> pb_table_port
```

### Features

- AXI4-Stream event ingress and spike egress (32 bits), an AXI4 slave
  (64 bits) for the axon, synapse, neuron-state and ring tables, and APB
  registers.
- Four synaptic accumulations per cycle: a synapse fetch that reads two
  96-bit rows a cycle with two lists in flight, a 4x4 bank router, and four
  ring banks with a five-stage read-modify-write pipeline, same-address
  forwarding and combining of up to four contributions.
- A 16-step delay ring with a wrap stage per bank, so that accumulation for
  later steps continues while the current slot is read and cleared.
- Four neuron lanes with a 12-bit fixed-point leak, 24-bit membranes, two
  reset modes, refractory periods and 16 parameter profiles.
- A step sequencer with per-epoch in-flight counters, so that no slot is read
  before every contribution due to it has been added.
- Event counters, sticky error flags and atomic profile updates.

The specification is in `doc/interface.rst` (Phoebe-SNN neuron engine:
interface) and the microarchitecture in `doc/design.rst`. The C register
header is `include/pb_regs.h`.

### Results

The measured figures are listed below with the make target that measured
them. Accumulation rates are contributions added to the ring per cycle,
measured as the specification's Performance section states, on the fixed
seed of each suite in the simulator of record.

| Figure | Target | Measured | Target measured by |
|---|---|---|---|
| Accumulation, lists of 64 to 256, random targets | at least 3.2 per cycle | 3.755 | `make test SUITE=top_perf` |
| Accumulation, targets striped across banks | at least 3.9 per cycle | 3.956 | `make test SUITE=top_perf` |
| Accumulation, 256-entry list on one neuron | at least 1 per cycle | 4.000 | `make test SUITE=top_perf` |
| Neuron phase, 2,048 neurons (PHASE_CYCLES) | at most 560 cycles | 522 | `make test SUITE=top_perf` |
| Accumulation for later slots during a phase, random targets | at least 2 per cycle | 3.424 | `make test SUITE=top_perf` |
| Same, all lists delay 16 tagged N | at least 2 per cycle | 2.436 | `make test SUITE=top_perf` |
| Hot neuron during a phase, one slot | at least 1 per cycle | 3.442 | `make test SUITE=top_perf` |
| Hot neuron during a phase, random delays | at least 1 per cycle | 1.064 | `make test SUITE=top_perf` |
| Ring read, one beat, AR handshake to RVALID, under accumulation or in a phase | at most 17 cycles | 17 | `make test SUITE=top_step` |
| Worst setup slack, 400 MHz, slow corner, before layout | 0 ps or more | +230 ps | `make synth` |
| Worst setup path before layout | | neuron lane threshold compare (`u_neuron_lane.threshold_s3` to `next_state_s4`), +230 ps | `make synth` |
| Cells (of which registers), synthesis | | 92,588 (16,874) | `make synth` |
| Macros (2 axon, 24 synapse, 68 ring, 4 neuron state) | 98 | 98 | `make synth` |
| Line coverage of the RTL | at least 90 % | 99.8 % | `make coverage` |
| Branch coverage of the RTL | at least 90 % | 99.2 % | `make coverage` |
| Mutants killed (of 30, at most two waived) | 28 | 28 killed, 2 proved equivalent, none waived | `make mutants`, `make mutants-equiv` |

The whole block is laid out at full size with its 98 macros, from one
configuration and one set of constraints (Phoebe-SNN layout, section 1).
The routed figures are listed below.

| Figure | Target | Measured | Target measured by |
|---|---|---|---|
| Worst setup slack, slow corner (WC) | 0 ps or more | +525 ps | `make pnr` |
| Worst setup slack, fast corner (BC) | 0 ps or more | +1,232 ps | `make pnr` |
| Worst hold slack, slow corner (WC) | 0 ps or more | +58 ps | `make pnr` |
| Worst hold slack, fast corner (BC) | 0 ps or more | +13 ps | `make pnr` |
| Reset recovery slack, WC and BC | 0 ps or more | +633 ps, +1,249 ps | `make pnr` |
| Reset removal slack, WC and BC | 0 ps or more | +510 ps, +244 ps | `make pnr` |
| Router DRC violations, unrouted nets | 0, 0 | 0, 0 | `make pnr` |
| Cells (of which registers), after layout | | 121,306 (16,874) | `make pnr` |
| Macros | 98 | 98 | `make pnr` |
| Core area, utilization with macros | | 229,850 um2, 55.8 % | `make pnr` |
| Synthesized and routed netlists equal to the RTL | proved | proved | `make pnr-signoff` |
| Synthesized netlist, random step run and reset from unknown values | pass | pass | `make pnr-signoff` |

## Mesh spike router

One router sits in each tile of a mesh of up to 8 by 8 tiles. It looks up
the destinations of each spike of its tile, carries them across the mesh as
multicast flits under X-first routing, hands every copy to the destination
tile's event port as an axon event, and runs the tile's timestep barrier, so
that a tile starts step N only once every event of step N-1 due to it has
been delivered.

The router is released with the project's release 1.1. It is laid out whole
at full size and meets timing at both corners, its synthesized and routed
netlists are proved equal to the RTL (`make pnr`), every line and branch of
its RTL is covered, and its link credits, hold, barrier completion and
arbitration bound are proved unbounded and its flit flow and marker order to
a stated depth (`make formal`). The known issues hold no data corruption or
hang.

```
                                    link N
                                      |
 link W/E/S/N --> pb_mesh_input x4 ---+                  +--> pb_mesh_output x4 --> link N/E/S/W
                  8-entry buffers,    +- pb_mesh_switch -+    credit counters, live levels
                  split, hold         |  5x5 multicast   |
 s_axis_spk --> pb_mesh_inject --> local pb_mesh_input   +--> pb_mesh_eject --> m_axis_evt
                neuron table,                                 event queue, marker at the head
                record table
 step_req/step_done <--> pb_mesh_barrier (S, ARMED, markers, holds)     APB <--> pb_mesh_regs
```

### Features

- AXI4-Stream spike port and event port in the neuron engine's formats, APB
  registers, and four mesh links of 93-bit flits with credit flow control and
  live levels.
- A neuron table of 2,048 entries and a record table of 4,096 records (a
  64-bit destination mask and an axon each) on five single-port macros,
  walked at one record a cycle with no gap between lists.
- A five-port switch with per-output round-robin allocation and partial
  multicast grants, so one head flit can leave on all five outputs in one
  cycle, and 8-entry link buffers that cover the six-cycle credit loop.
- A marker wave for the timestep barrier, with holds that keep step S + 1
  flits behind marker(S), an ARMED flag that starts each step once, STOP,
  RUN, a sink for unused tiles, and FLUSH with a recovery procedure for a
  reset of one router.
- Sticky errors with a counter each, traffic counters and the length of the
  last barrier.

The specification is in `doc/mesh_interface.rst` (Phoebe-SNN mesh spike
router: interface), the microarchitecture in `doc/mesh_design.rst` and the
testbench and suites in `doc/mesh_verification.rst`. The C
register header is `include/pb_mesh_regs.h`. The link and barrier protocol is
model-checked in Murphi on a 2 by 2 mesh (`make model`, Phoebe-SNN: protocol
models).

### Results

The measured figures are listed below with the make target that measured
them, on the fixed seed of each suite in the simulator of record. The
targets are the router's design targets.

| Figure | Target | Measured | Target measured by |
|---|---|---|---|
| Every output, five inputs streaming unicast flits to five outputs | at least 0.98 flits per cycle | 1.000 | `make test SUITE=mesh_perf` |
| Five-way multicast head, cycles to leave its input | 1 | 1 | `make test SUITE=mesh_perf` |
| Injection, one record per spike and many records per spike | at least 0.95 flits per cycle, no gap | 1.000 and 1.000, no gap | `make test SUITE=mesh_perf` |
| Ejection into a tile that is always ready | at least 0.95 events per cycle | 1.000 | `make test SUITE=mesh_perf` |
| One hop at zero load | at most 3 cycles | 3 | `make test SUITE=mesh_perf` |
| Spike handshake to event valid on the same tile, zero load | at most 10 cycles | 7 | `make test SUITE=mesh_perf` |
| Throughput across four hops of a 3 by 3 mesh | | 1.000 events per cycle | `make test SUITE=mesh_grid` |
| Barrier on an idle 4 by 4 mesh, last `step_done` of S to last `step_req` of S + 1 | at most 48 cycles | 37 | `make test SUITE=mesh_grid4` |
| Barrier on an idle 8 by 8 mesh, last `step_done` of S to last `step_req` of S + 1 | at most 80 cycles | 69 | `make test SUITE=mesh_grid8` |
| Worst setup slack, 400 MHz, slow corner, before layout | 0 ps or more | +295 ps | `make synth-mesh` |
| Worst setup path before layout | | switch region register through the allocation into a link output register (`u_switch.region_q` to `u_output.tx_flit_q`), +295 ps | `make synth-mesh` |
| Cells (of which registers), synthesis | | 23,438 (6,061) | `make synth-mesh` |
| Macros (1 neuron table, 4 record table) | 5 | 5 | `make synth-mesh` |
| Line coverage of the router RTL | at least 90 % | 100.0 % (562 of 562) | `make coverage` |
| Branch coverage of the router RTL | at least 90 % | 100.0 % (286 of 286) | `make coverage` |
| Cover points and cover properties of the router | all hit | all hit | `make coverage` |
| Proofs of the router: flow and order on a 2 by 2 mesh | proved | bounded, 12 and 14 cycles | `make formal` |
| Proofs of the router: arbitration bound, credits, hold, barrier completion | proved | unbounded (k-induction) | `make formal` |
| Mutants killed (of 30, at most two waived) | 28 | 29 killed, 1 waived | `make mutants` |
| Synthesized and routed netlists equal to the RTL | proved | proved | `make pnr-signoff-mesh` |
| Synthesized netlist, random step run and reset from unknown values | pass | pass | `make pnr-signoff-mesh` |

The whole router is laid out at full size with its five macros, from its own
configuration and constraints (Phoebe-SNN layout, section 2). The routed
figures are listed below.

| Figure | Target | Measured | Target measured by |
|---|---|---|---|
| Worst setup slack, slow corner (WC) | 0 ps or more | +768 ps | `make pnr` |
| Worst setup slack, fast corner (BC) | 0 ps or more | +1,329 ps | `make pnr` |
| Worst hold slack, slow corner (WC) | 0 ps or more | +73 ps | `make pnr` |
| Worst hold slack, fast corner (BC) | 0 ps or more | +14 ps | `make pnr` |
| Reset recovery slack, WC and BC | 0 ps or more | +940 ps, +1,374 ps | `make pnr` |
| Reset removal slack, WC and BC | 0 ps or more | +161 ps, +78 ps | `make pnr` |
| DRC violations of the detailed router, unrouted nets | 0, 0 | 0, 0 | `make pnr` |
| Cells (of which registers), after layout | | 30,986 (6,061) | `make pnr` |
| Macros | 5 | 5 | `make pnr` |
| Core area, utilization with macros | | 34,152 um2, 62.2 % | `make pnr` |

## Plasticity engine

The plasticity engine learns the weights of a window of up to 16,384 plastic
synapses from the activity of its tile. It watches the tile's axon events and
spikes, keeps an 8-bit trace per axon and per neuron and a 16-bit eligibility
per plastic synapse, and on steps with a non-zero modulator writes each weight
change into an external synapse memory as a read-modify-write over AXI4. In a
tile that memory is the neuron engine's synapse table, reached through its
table port.

```
 s_axis_pre  --> pb_plast_tap --> fired flags, two banks by step parity
 s_axis_post -->      |
                      v
 step_req/step_done <--> pb_plast_seq --> pb_plast_sweep --(index, d)--> pb_plast_wb --> m_axi (64 bits)
                      |                  plastic table,      ^          update queue,
                      |                  8 banks             |          reads and writes
                      +------------> pb_plast_trace ---------+          in flight, own reset
                                     x 4,096, y 2,048
 APB <--> pb_plast_regs (control, rule, window, table windows, counters, errors)
```

### Features

- Two AXI4-Stream taps in the neuron engine's event and spike formats,
  always ready and taking one beat a cycle each, with a step window that
  drops late and out-of-window beats.
- A learning rule of pre and post traces with rounded decay and saturating
  increments, an eligibility per plastic synapse with retention, potentiation
  and depression terms, and a weight change scaled by a signed modulator and
  clamped to WMIN and WMAX.
- A sweep of one plastic synapse a cycle over a table of eight single-port
  macros, with each multiplier in its own pipeline stage, and a trace pass
  over all 6,144 traces at eight x and four y traces a cycle.
- An AXI4 master with up to 16 reads in flight and 16 writes awaiting their
  response, counted apart, and the next step's first read held until the
  last write response of the step before. `step_done` does not wait for
  writes.
- Two resets: `rst_n` for the engine and `axi_rst_n` for the AXI4 port and
  its memory. A reset of the engine alone finishes every transfer that has
  started and discards stale responses, and a reset of the port drops the
  updates in flight and counts them.
- ENABLE, LEARN, CLEAR and STEP controls, table windows onto the plastic
  table and both traces, sticky errors with a counter each, event counters
  and the length of the last step.

The specification is in `doc/plast_interface.rst` (Phoebe-SNN plasticity
engine: interface), the microarchitecture in `doc/plast_design.rst` and the
testbench and suites in `doc/plast_verification.rst`. The C register header
is `include/pb_plast_regs.h`. The step sequence and the writer's transfers
across both resets are model-checked in Murphi (`make model`, Phoebe-SNN:
protocol models, section 4).

### Results

The measured figures are listed below with the make target that measured
them, on the fixed seed of each suite in the simulator of record. The
targets are the engine's design targets.

| Figure | Target | Measured | Target measured by |
|---|---|---|---|
| Each tap, beats every cycle | one beat a cycle, ready from the second cycle after reset | 1.000 and 1.000 | `make test SUITE=plast_perf` |
| Sweep, no writer backpressure | at least 0.95 plastic synapses a cycle | 0.999 | `make test SUITE=plast_perf` |
| Trace pass, 4,096 + 2,048 traces (STEP_CYCLES with no plastic synapse) | at most 1,600 cycles | 521 | `make test SUITE=plast_perf` |
| Step with 16,384 plastic synapses, M = 0 | at most 19,000 cycles | 16,914 | `make test SUITE=plast_perf` |
| Step with 2,048 plastic synapses, M = 0 | at most 3,900 cycles | 2,578 | `make test SUITE=plast_perf` |
| Updates, reads answered after 16 cycles, one beat a cycle on each channel | at least 0.9 a cycle | 0.940 | `make test SUITE=plast_perf` |
| All 16,384 updates, first AR to last B | at most 20,000 cycles | 17,428 | `make test SUITE=plast_perf` |
| Tile with the neuron engine, longest learning step, `step_req` to the last `step_done` | | 1,619 cycles | `make test SUITE=plast_tile` |
| Tile, updates through the neuron engine's table port | | 0.245 a cycle | `make test SUITE=plast_tile` |
| Worst setup slack, 400 MHz, slow corner, before layout | 0 ps or more | +134 ps | `make synth-plast` |
| Worst setup path before layout | | trace decay in the trace pass (`u_trace.pass_post_decay_q` to `u_trace.pass_word_s3`), +134 ps | `make synth-plast` |
| Setup slack after layout, synthesis's estimate (wires, clock tree, port buffers) | | +118 ps | `make synth-plast` |
| Cells (of which registers), synthesis | | 84,700 (17,686) | `make synth-plast` |
| Macros (8 plastic table, 6 trace) | 14 | 14 | `make synth-plast` |
| Mutants killed (of 30, at most two waived) | 28 | 25 killed, 4 proved equivalent, 1 waived | `make mutants`, `make mutants-equiv` |

The tile figures are those of the system test, in which the neuron engine
runs no events while the engine's writes of a step are in flight.

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, file lists `pb_core.f`, `pb_mesh_router.f` and `pb_plast.f` (synthesis) and `chk/pb_chk.f`, `chk/pb_mesh_chk.f` and `chk/pb_plast_chk.f` (bound checkers) |
| `dv/` | Reference models of the three blocks, cocotb testbench, suites, mesh and two-tile testbenches (`dv/mesh`), the tile testbench with the plasticity engine (`dv/plast`), coverage script |
| `doc/` | Specification, design, design review, verification plans, known issues |
| `murphi/` | Protocol models of the step protocol, the ring bank pipeline, the mesh link and barrier, and the plasticity engine's step and writer |
| `formal/` | SymbiYosys proofs at reduced size |
| `mutants/` | Mutant draw and run scripts, the mutant table and the equivalence proofs of the mutants that no test kills |
| `syn/` | Timing constraints, layout settings, macro placement and the layout report script |
| `tools/` | Everything that names the simulator, synthesis, layout and equivalence tools; see `tools/README.rst` |

## Use

CI runs `bash .ci/run`, which installs the Python packages into a venv under
`build/` and calls `make ci`. The make targets are listed below.

| Target | Runs |
|---|---|
| `make ci` | lint, model self-tests, test, elab and mutants, beside coverage and formal in a second lane, with one closing count |
| `make lint` | Verilator `-Wall` and slang on the synthesis and checker builds of the three blocks, and Verible's format check on every SystemVerilog file |
| `make selftest` | the self-tests of the reference models of the three blocks and of the ring bank model |
| `make test` | every suite of `dv/suites` on the simulator of record (`SUITE=name` for one) |
| `make elab` | synthesis read of each block: no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutants of the units listed in `MUTANT_UNITS` |
| `make coverage` | every suite of the neuron engine and the router on Verilator with line and branch coverage and the cover points, figures per block |
| `make formal` | the SymbiYosys proofs, side by side: the neuron engine's bank router, sequencer and accumulation path at reduced size, and the router's flit flow and marker order (bounded), arbitration bound, link credits, hold and barrier completion on a 2 by 2 mesh |
| `make model` | the Murphi protocol models (outside CI) |
| `make synth` | full-size synthesis of the three blocks at 400 MHz, slow corner, failing on a negative worst setup slack or a failing endpoint (`make synth-core`, `make synth-mesh`, `make synth-plast` for one; outside CI) |
| `make pnr` | synthesis, full-size layout of the neuron engine and then the mesh router at both corners, the layout report of each and its sign-off target, `make pnr-signoff` and `make pnr-signoff-mesh` (outside CI) |
| `make pnr-signoff` | equivalence of the synthesized and routed netlists with the RTL, a random step run on the synthesized netlist and its reset from unknown values (outside CI) |
| `make pnr-signoff-mesh` | the same checks on the mesh router, with its routed netlist from `build/pnr-mesh` or `PNR_MESH_NETLIST` (outside CI) |
| `make mutants-equiv` | equivalence proofs of the mutants that no test kills (outside CI) |

Synthesis, layout and equivalence run on the team's tools, which
`tools/README.rst` names with their versions.

## Known issues

The known issues, missed targets and features not yet built are listed in
`doc/known_issues.rst`.
