# Phoebe-SNN neuron engine

Phoebe-SNN is the spiking-neuron engine of one tile of an event-driven
inference chip. It holds 2,048 leaky integrate-and-fire neurons, 64K synapses
and a 16-step delay ring, and it turns axon events from the mesh into delayed,
weighted charge, steps every neuron once per timestep on a barrier handshake,
and sends the resulting spikes back to the mesh. The block is hand-written
SystemVerilog for one 400 MHz clock on ASAP7 with its SRAM macros.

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

## Features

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

## Layout

| Folder | Content |
|---|---|
| `rtl/` | RTL, file lists `pb_core.f` (synthesis) and `chk/pb_chk.f` (bound checkers) |
| `dv/` | NumPy reference model, cocotb testbench, suites, coverage script |
| `doc/` | Specification, design, design review, verification plans, known issues |
| `murphi/` | Protocol models of the step protocol and the ring bank pipeline |
| `formal/` | SymbiYosys proofs at reduced size |
| `mutants/` | Mutant draw and run scripts, the mutant table and the equivalence proofs of two mutants |
| `syn/` | Timing constraints, layout settings, macro placement and the layout report script |
| `tools/` | Everything that names the simulator, synthesis, layout and equivalence tools; see `tools/README.rst` |

## Use

CI runs `bash .ci/run`, which installs the Python packages into a venv under
`build/` and calls `make ci`. The make targets are listed below.

| Target | Runs |
|---|---|
| `make ci` | lint, model self-tests, test, elab, coverage, formal and mutants, with one closing count |
| `make lint` | Verilator `-Wall` and slang on the synthesis and checker builds, and Verible's format check on every SystemVerilog file |
| `make selftest` | the self-tests of the reference model and the ring bank model |
| `make test` | every suite of `dv/suites` on the simulator of record (`SUITE=name` for one) |
| `make elab` | synthesis read of the whole design: no latch, loop, undriven or multiply driven net |
| `make mutants` | the mutants of the units listed in `MUTANT_UNITS` |
| `make coverage` | every suite on Verilator with line and branch coverage and the cover points |
| `make formal` | the SymbiYosys proofs, by k-induction at reduced size, of the router, the sequencer and the accumulation path (router and two ring banks) |
| `make model` | the Murphi protocol models (outside CI) |
| `make synth` | full-size synthesis at 400 MHz, slow corner (outside CI) |
| `make pnr` | synthesis, full-size layout at both corners, the layout report and `make pnr-signoff` (outside CI) |
| `make pnr-signoff` | equivalence of the synthesized and routed netlists with the RTL, a random step run on the synthesized netlist and its reset from unknown values (outside CI) |
| `make mutants-equiv` | equivalence proofs of the two mutants that no test kills (outside CI) |

## Results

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
configuration and one set of constraints (Phoebe-SNN neuron engine: layout).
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

Synthesis, layout and equivalence run on the team's tools, which
`tools/README.rst` names with their versions.

## Known issues

The known issues, missed targets and features not yet built are listed in
`doc/known_issues.rst`.
