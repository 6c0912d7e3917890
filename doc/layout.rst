=================
Phoebe-SNN layout
=================

.. sectnum::

Both blocks, the neuron engine (pb_core) and the mesh spike router
(pb_mesh_router), are laid out whole and at full size on ASAP7 by the stock
OpenROAD-flow-scripts flow. ``make pnr`` lays out pb_core first and then the
router, each in its own folder and from its own settings and constraints.

Neuron engine
=============

Floorplan
---------

pb_core is laid out from the full-size synthesis netlist of ``make synth``.
The settings are in ``syn/config.mk`` and the macro placement is in
``syn/pnr_macros.tcl``.
The die is 600 um by 400 um, and the core is inset by 5 um on every side.

Every macro of the ASAP7 kit has its pins on its left edge, on M4. Macros
are therefore placed in mirrored pairs (MY, then R0), so that the pin edges
of two macros face one channel of cells and the backs of neighbouring pairs
abut. The macro groups are listed below.

.. list-table::
   :header-rows: 1
   :widths: 22 18 8 52

   * - Group
     - Macro
     - Count
     - Place
   * - Synapse table, bank 0
     - fakeram7_2048x39
     - 12
     - row along the bottom edge, channels of 8 um
   * - Synapse table, bank 1
     - fakeram7_2048x39
     - 12
     - row along the top edge, channels of 8 um
   * - Axon table
     - fakeram7_2048x39
     - 2
     - one at the inner end of each row, facing the router band
   * - Delay ring
     - fakeregfile_128x64
     - 68
     - per bank, slots 0 to 8 in a left column and 9 to 16 in a right
       column, round a channel of 24 um
   * - Neuron state
     - fakeram_256x128
     - 4
     - per bank, under slots 9 to 16

The synapse fetch, ingress, table port and registers fill the 55 um band
between the two rows of tables and the channels between them. A band of
58 um between the tables and the first ring bank holds the bank router. Each
ring bank and its neuron lane sit in their own channel.

The banks are placed 51.12 um apart, a multiple of 0.144 um, which is the
least common multiple of the M3 and M5 track pitches. Every bank's pins then
lie at the same offset to the tracks as those of bank 0. At a pitch of
51 um, the pins of alternate columns fell at another offset, and the router
ended with some 7,200 violations on M4 at the pins of those columns.

The flow's automatic macro placer was tried first, on the same die and the
netlist before the ring read buffer and the reset ready flops. The router
ended with 7,421 violations, nearly all on M4, and with unrouted nets.

Constraints
-----------

The layout reads the synthesis constraints (``syn/pb_core.sdc``) at the
400 MHz clock, with a minimum and a maximum delay on every data port. It is
timed at two corners, listed below.

.. list-table::
   :header-rows: 1
   :widths: 12 16 14 14 44

   * - Corner
     - Cells
     - Supply
     - Temperature
     - Use
   * - WC
     - SS, RVT
     - 0.63 V
     - 100 C
     - setup, recovery, and hold
   * - BC
     - FF, RVT
     - 0.77 V
     - 25 C
     - hold, removal, and setup

The macros have a single Liberty view, which serves at both corners.

The reset input (``rst_n``) drives every control flop as one net until the
flow buffers it in the placement resize step. Its paths stay cut through
floorplan and placement, as in synthesis, so that the timing repair of those
stages does not chase a recovery slack that no gate sizing can mend. The
clock tree step takes the cut back (``syn/pnr_reset.tcl``) before it builds
the tree and repairs timing, so recovery and removal are repaired at both
corners from then on. The constraints that the flow writes after that step,
the final ones included, hold no exception on ``rst_n``, and the report
checks this.

Results
-------

The figures below were measured by ``make pnr`` on the RTL of this release,
at 4 cores.
``syn/pnr_report.py`` prints them from the flow's reports, and the run fails
unless every target is met.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18

   * - Figure
     - Target
     - Measured
   * - Worst setup slack, WC
     - 0 ps or more
     - +524.5 ps
   * - Worst setup slack, BC
     - 0 ps or more
     - +1,232.2 ps
   * - Worst hold slack, WC
     - 0 ps or more
     - +58.3 ps
   * - Worst hold slack, BC
     - 0 ps or more
     - +13.3 ps
   * - Total negative slack, setup and hold, both corners
     - 0 ps
     - 0 ps
   * - Reset recovery paths, WC and BC
     - 0 ps or more
     - +633.4 ps, +1,248.6 ps
   * - Reset removal paths, WC and BC
     - 0 ps or more
     - +509.9 ps, +244.1 ps
   * - DRC violations of the detailed router
     - 0
     - 0
   * - Unrouted nets
     - 0
     - 0
   * - Cells, without fill and tap cells (of which registers)
     -
     - 121,306 (16,874)
   * - Macros
     - 98
     - 98
   * - Core area
     -
     - 229,850 um2
   * - Utilization, cells and macros over the core
     -
     - 55.8 %

Slack is taken from the flow's extracted parasitics after detailed routing.
The cells include the buffers and inverters added by timing repair, most of
them for hold. In a layout of an earlier netlist of the same design, 11,733
hold buffers were counted, 3,155 of them on paths from input ports, whose
minimum delay of 40 ps is referred to the clock at the port while the flops
see the clock 270 ps to 420 ps later. The causes on internal paths have not
been analysed. The whole flow takes 4 to 17 minutes of wall time on 4 cores,
depending on the load of the shared machine, and at most 2.9 GB.

Mesh router
===========

Floorplan
---------

The router is laid out from the full-size synthesis netlist of
``make synth-mesh``. The settings are in ``syn/mesh_config.mk`` and the
macro placement is in ``syn/pnr_mesh_macros.tcl``. The die is 190 um by
200 um, and the core is inset by 5 um on every side.

The five macros (fakeram7_2048x39, 20.33 um by 166.6 um) all belong to the
injection unit. They stand in one row along the bottom edge of the core, at
exactly the places and turns of the first five synapse macros of pb_core.
Those places are known to put the pins on the track grid in a way the
detailed router routes without a violation, and the two dies share the core
origin, so the grid offsets are the same. The record macros of each pair
face one channel of 8 um, and the neuron table faces the open core on the
right.
The placements are listed below, with the lower left corner of each macro.

.. list-table::
   :header-rows: 1
   :widths: 46 14 14 14

   * - Instance
     - Turn
     - x (um)
     - y (um)
   * - ``u_inject.g_pair[0].g_half[0].u_record_ram.u_macro``
     - MY
     - 6.00
     - 6.00
   * - ``u_inject.g_pair[0].g_half[1].u_record_ram.u_macro``
     - R0
     - 34.33
     - 6.00
   * - ``u_inject.g_pair[1].g_half[0].u_record_ram.u_macro``
     - MY
     - 56.66
     - 6.00
   * - ``u_inject.g_pair[1].g_half[1].u_record_ram.u_macro``
     - R0
     - 84.99
     - 6.00
   * - ``u_inject.u_neuron_ram.u_macro``
     - MY
     - 107.32
     - 6.00

The row takes 122 um by 167 um in the lower left corner. The link inputs,
the switch, the link outputs, ejection, the barrier and the registers are
placed in the band of 55 um on the right of the row and the band of 22 um
above it. The flow places the 932 ports, most of them on the right edge
beside the logic. The height of the die is set by the macros and its width
by the logic band. A die 220 um wide routed as cleanly, but its cells took
less than half of the band, so the die was narrowed to 190 um. The settings
that differ from the flow's defaults for ASAP7 are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 30 36

   * - Variable
     - Value
     - Reason
   * - ``DIE_AREA``
     - 0 0 190 200
     - macro row and logic band
   * - ``CORE_AREA``
     - 5 5 185 195
     - same inset as pb_core
   * - ``MACRO_PLACE_HALO``
     - 2 2
     - as pb_core
   * - ``MACRO_PLACEMENT_TCL``
     - ``syn/pnr_mesh_macros.tcl``
     - places known to route cleanly
   * - ``PLACE_DENSITY``
     - 0.60
     - as pb_core
   * - ``CORNERS``
     - WC BC
     - setup and hold at both corners
   * - ``PRE_CTS_TCL``
     - ``syn/pnr_reset.tcl``
     - reset timed from the clock tree on
   * - ``POST_FINAL_REPORT_TCL``
     - ``syn/pnr_figures.tcl``
     - figures for the layout report

Constraints
-----------

The layout reads the synthesis constraints of the router
(``syn/pb_mesh_router.sdc``). They budget the ports exactly as pb_core's
do, with a maximum delay of 750 ps and a minimum delay of 40 ps on every
data port and on ``rst_n``, and the router is timed at the same two corners.
The reset paths are cut until the clock tree step and timed from then on,
by the same hook as in pb_core, and the final constraints hold no exception
on ``rst_n``. No other timing exception is set.

Results
-------

The figures below were measured by ``make pnr-layout-mesh``, which
``make pnr`` runs, on the RTL of this release, at 3 cores. No RTL change
was needed to meet them.

.. list-table::
   :header-rows: 1
   :widths: 46 18 18

   * - Figure
     - Target
     - Measured
   * - Worst setup slack, WC
     - 0 ps or more
     - +768.3 ps
   * - Worst setup slack, BC
     - 0 ps or more
     - +1,328.7 ps
   * - Worst hold slack, WC
     - 0 ps or more
     - +72.6 ps
   * - Worst hold slack, BC
     - 0 ps or more
     - +14.1 ps
   * - Total negative slack, setup and hold, both corners
     - 0 ps
     - 0 ps
   * - Reset recovery paths, WC and BC
     - 0 ps or more
     - +940.2 ps, +1,374.1 ps
   * - Reset removal paths, WC and BC
     - 0 ps or more
     - +161.1 ps, +77.9 ps
   * - DRC violations of the detailed router
     - 0
     - 0
   * - Unrouted nets
     - 0
     - 0
   * - Cells, without fill and tap cells (of which registers)
     -
     - 30,986 (6,061)
   * - Macros
     - 5
     - 5
   * - Core area
     -
     - 34,152 um2
   * - Utilization, cells and macros over the core
     -
     - 62.2 %
   * - Cell density outside the macros
     -
     - 25.0 %

The layout adds 7,548 cells to the 23,438 of synthesis, most of them hold
buffers. The whole flow takes 1 to 10.5 minutes of wall time on 3 cores of a
shared machine, and at most 0.8 GB.

Limits
======

The detailed router's own check is the only DRC that was run, because the
kit has no sign-off deck beyond it. No LVS, crosstalk or electromigration
analysis was run. The flow's static IR drop analysis of the supply nets runs
at the WC corner only. The equivalence of the routed netlists and their
simulation are sign-off steps of their own and are not described here.
