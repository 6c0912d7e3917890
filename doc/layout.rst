=================================
Phoebe-SNN neuron engine: layout
=================================

.. sectnum::

Floorplan
=========

pb_core is laid out whole and at full size on ASAP7, from the full-size
synthesis netlist, by the stock OpenROAD-flow-scripts flow. The settings are
in ``syn/config.mk`` and the macro placement is in ``syn/pnr_macros.tcl``.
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
===========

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
=======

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
   * - Router DRC violations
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
been analysed. The whole flow takes 4 to 6 minutes of wall time on 4 cores
and at most 2.9 GB.

Limits
======

The router's own check is the only DRC that was run, because the kit has no
sign-off deck beyond it. No LVS, crosstalk or electromigration analysis was
run. The flow's static IR drop analysis of the supply nets runs at the WC
corner only. The equivalence of the routed netlist and its simulation are
sign-off steps of their own and are not described here.
