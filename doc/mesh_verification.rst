=================================================
Phoebe-SNN mesh spike router: verification
=================================================

.. sectnum::

The router is verified at its own ports, alone and wired into meshes, and
beside the neuron engine in a two-tile system. Every expected value comes
from the transaction model ``dv/model/pb_mesh_model.py``, which is written
from the interface specification (Phoebe-SNN mesh spike router: interface)
and never from the RTL, or from the neuron engine's model for the system
test. The suites run under cocotb 2.1 in the simulator of record with the
bound checkers of ``rtl/chk/pb_mesh_chk.f`` compiled in, from a random start
state of every register and memory, on a fixed seed per suite.

Testbench
=========

Model
-----

The model takes the mesh size, each tile's neuron and record tables and each
tile's spikes per step, and gives each tile's events per step as a multiset,
the order of events per source and destination tile, the flits and markers
each router sends on each link output, and every counter and error flag.
It also holds the ejection queue and event port register cycle by cycle,
the beat left waiting at a tile that does not take events, STATUS.EMPTY and
EVT_WAITING, and the rule that refuses a STEP write while the router is not
empty. Its self-tests (``make selftest``) are worked examples of the specification
and a check of the register map against the C header.

Environments
------------

The environments and what they stand in for are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Environment
     - Content
   * - One router
     - ``pb_mesh_router`` at the top, with an AXI4-Stream spike source and
       event sink that stall at random, an APB master, and four link models
       that act as neighbour routers. Each link model returns credits with
       the latency of the specification's credit loop, holds flits at
       random, drives a live level, and checks every flit it receives
       (fields, mask inside the output's region, marker order, nothing on an
       edge port or to a receiver that is not live). The event sink fails
       the test on a beat withdrawn or changed before its handshake,
       whatever CTRL.TILE_EN and CTRL.FLUSH do.
   * - Mesh grid
     - ``dv/mesh/tb_mesh_grid.sv`` wires ``MESH_X`` by ``MESH_Y`` routers as
       the specification says, with one reset per router and one tile model
       per tile. The tile models behave like the neuron engine at its stream
       and step ports and check its barrier contract with immediate
       assertions. A link checker on every link checks credits and masks,
       and an event port checker on every tile fails on a beat withdrawn or
       changed before its handshake, until the router's own reset.
   * - System
     - ``dv/mesh/tb_mesh_system.sv`` pairs each router with a neuron engine
       on a 2 by 1 or 2 by 2 mesh. Both blocks are loaded through their own
       ports, and the spikes and final membranes of every engine are
       compared bit for bit with the neuron engine's model fed with the
       events the router model gives. The event port checker of the mesh
       grid is placed on every tile.

Checkers
--------

The bound checkers assert the handshakes of every port and internal
bundle, the input buffers and credit counters, one grant per output per
cycle and pops only on the last copy, the hold (no grant to a holding input),
one marker per output per barrier, the four-phase step handshake and ARMED,
the APB rules and wait bounds, and at the top the marker order on every link
output and the event port and the credit bound of every link that is not an
edge. The order is no longer followed after FLUSH, a neighbour's live drop,
a flit out of step from a link or a STEP write with traffic inside, until a
STEP write is taken with the router empty. A failed assertion stops the run.

Suites
======

The suites of the router are listed below. Each runs in ``make test``, and
all but ``mesh_grid8`` in Verilator in ``make coverage``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Suite
     - Content
   * - ``mesh_router``
     - One router of an 8 by 8 mesh at the centre, the corners and the
       edges: unicast to each output, every input to every output it may
       reach, multicast to all five outputs, contention and round robin,
       barrier holds with marker(S + 1) waiting, a marker at an output with
       no credit, a record list wrapping at the table end, table accesses
       in traffic, random runs over many steps with and without stalls,
       TILE_EN clear, the spike window, neighbours not live and reset in
       mid-traffic, stray credits, random live, credit, valid and flit levels
       on the edge ports, the first cycle after reset on every port
   * - ``mesh_line``, ``mesh_row``
     - The same positions and random runs on 1 by 4 and 4 by 1 meshes
   * - ``mesh_perf``
     - The performance figures of the specification, each failed if missed
   * - ``mesh_errors``, ``mesh_errors_small``
     - Every error with its action, flag and counter, and every PSLVERR case,
       on 8 by 8 and 3 by 2 meshes, including STEP writes refused while
       marker(S) waits behind a beat the tile does not take or flits are
       held in an input buffer. A STEP write that keeps S is swept one cycle
       at a time across the marker wave, and a write taken while marker(S)
       is still on its way to ejection must leave the local sent flag clear.
   * - ``mesh_regs``, ``mesh_regs_small``
     - Reset values and fields of every register, the table windows and the
       staging register, a table write meeting a lookup, APB wait states,
       every counter after a known run, STATUS through a barrier, and
       STATUS.EVT_WAITING and EMPTY with a beat waiting across TILE_EN
   * - ``mesh_grid``, ``mesh_grid4``, ``mesh_grid8``
     - Random and multicast traffic, hot destinations, a slow tile with a
       neighbour a step ahead, throughput across hops, and the idle barrier
       length, on 3 by 3 and 4 by 4 meshes, and the idle barrier length on
       the 8 by 8 mesh (simulator of record only, because the Verilator
       build of 64 routers takes over six minutes)
   * - ``mesh_modes``
     - RUN cleared in a step and in a barrier, STOP, TILE_EN changes and
       refusals, an unused tile, FLUSH with recovery, one router at another
       step, the counterexamples of the protocol model, and a tile whose
       tready stays low with a beat waiting while TILE_EN is cleared, FLUSH
       is set or its router is reset
   * - ``mesh_reset``
     - Each router reset alone at a corner, an edge and the centre in
       mid-traffic and inside its tile's step, a 4-cycle reset of the centre's
       north neighbour swept one cycle at a time across the marker wave so
       that marker(S) is lost both from the output towards it and from the
       input from it, the recovery procedure, a reset of the whole mesh, and
       the first cycle after reset
   * - ``mesh_system``, ``mesh_system4``
     - Two and four tiles of neuron engine and router, spikes crossing both
       ways over several steps and across the step wrap

Cover points
============

The router has one cocotb-coverage point, sampled by the one-router
environment. Each suite that uses that environment writes it to
``cover_points.xml`` beside its results file, and ``mesh_cover_report`` in
``mesh_router`` fails if a bin is never hit. The point is listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Point
     - Bins
   * - ``mesh.router``
     - the cases of the table below

The bins of ``mesh.router`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Bin
     - Case
   * - ``head_granted_over_cycles``
     - A multicast head granted some outputs in one cycle and the rest later
   * - ``marker_meets_full_output``
     - A marker requested on an output with no credit
   * - ``marker_behind_hold``
     - Marker(S + 1) waiting at a holding input
   * - ``record_list_wraps``
     - A record list running from record 4,095 to record 0
   * - ``multicast_five_outputs``
     - One head granted to all five outputs in one cycle
   * - ``contention_N`` to ``contention_L``
     - Several inputs waiting for the same output, for each output

Every ``cover property`` of the router's checkers is counted as well. Line
and branch coverage, both kinds of cover point and their figures are
described in Phoebe-SNN: coverage, section Mesh spike router.

Netlist checks
==============

After the router's layout, ``make pnr-signoff-mesh`` checks its synthesized
and routed netlists against the RTL in three steps, as the neuron engine's
sign-off does (Phoebe-SNN neuron engine: verification, section Netlist
checks). The target fails if any step fails or cannot run.

Equivalence
-----------

The equivalence checker proves the netlist of ``make synth-mesh`` and the
routed netlist equal to the RTL with ``PB_MACROS`` defined. The five table
macros are compared at their pins, and the inner stages of the synthesis run
guide the proof. Only a proof passes.

Netlist simulation
------------------

The synthesized netlist runs in the simulator of record with the platform's
standard cell models, without their timing checks, and with the macro models
of ``dv/gate``. The bound checkers are left out, and both suites start from
unknown values in every register and memory. The one-router environment
reads the flit of each link on its own, because the flit register of a link
that has not sent yet holds unknown values in the netlist. The suites are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Suite
     - Test
     - Checks
   * - ``gate_mesh_random``
     - ``mesh_random_steps``
     - Forty steps of random tables, spikes and link events at the centre of
       an 8 by 8 mesh, with every flit, event and counter against the model.
   * - ``gate_mesh_reset_x``
     - ``mesh_reset_from_x``
     - The control outputs low at each of 8 reset cycles and in the first
       cycle after reset, and PRDATA zero in reset. Every control output
       known in each cycle after reset, and the event data, PRDATA and the
       flit of a link known while their valid is high. A CONFIG read set up
       in the first cycle after reset and answered in the second, then three
       steps of traffic through every port against the model.

The control outputs are ``s_axis_spk_tready``, ``m_axis_evt_tvalid``,
``link_tx_valid``, ``link_rx_credit``, ``link_live_out``, ``step_req``,
``s_apb_pready`` and ``s_apb_pslverr``. The routed netlist is not simulated,
and its equivalence proof stands in for its simulation.

Netlist results
---------------

``make pnr-signoff-mesh`` ran on the netlist of ``make synth-mesh`` and on a
routed netlist laid out from that same netlist. The outcome is listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 20 28 22

   * - Step
     - Netlist
     - Outcome
     - Run time
   * - Equivalence
     - synthesized
     - proved equal
     - 13 s
   * - Equivalence
     - routed
     - proved equal
     - 14 s
   * - ``gate_mesh_random``
     - synthesized
     - passed
     - 56 s
   * - ``gate_mesh_reset_x``
     - synthesized
     - passed
     - 10 s

In ``gate_mesh_random`` the netlist ran forty steps in 2,603 cycles and
delivered 1,008 events to its tile, all as the model predicted.

Proofs and mutants
==================

The router's formal proofs, their harnesses and depths are described in
Phoebe-SNN: formal proofs, sections Mesh spike router and Mesh router units.
Their properties also run as assertions in the bound checkers of every
router suite. The mutants of the router's units run in ``make mutants``.
