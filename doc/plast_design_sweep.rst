Sweep
=====

The sweep unit (``pb_plast_sweep``) holds the plastic table. Once per step it
reads rows 0 to PLASTIC_COUNT - 1 in order, one a cycle, looks up the flags
and traces of each row, computes the new eligibility ``e'`` and the weight
change ``d`` in a fixed pipeline, writes the row back and pushes an update to
the writer for every row with ``d`` not zero while learning. It also zeroes
every eligibility on CLEAR and serves the PTAB window. Its control state is
reset by ``rst_n``, and the macros keep their contents through a reset.

Storage
-------

The table is held in eight 2,048 x 39 macros, with row ``k`` in bank
``k mod 8`` at word ``k / 8`` as given in `Macros`_. Every macro access comes
from one of the sources below. The sequencer and the register block keep the
sweep, CLEAR and the window apart in time, and the window also waits in the
unit until the sweep pipeline and CLEAR are idle.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Source
     - When
     - Access
   * - Row read
     - S0 of each issued row
     - Read of one word in bank ``k mod 8``
   * - Write-back
     - S6 of each issued row
     - Write of ``(a, n, e')`` to the same word
   * - CLEAR
     - Cycles 1 to 4,096 after ``seq_sweep_clear_start``
     - Read or write of one word in all eight banks
   * - Window
     - ``regs_sweep_win_req``
     - Read or write of one word in one bank

Pipeline
--------

At ``seq_sweep_start`` the unit copies LEARN, M, DE, AP, AM, LR_SHIFT,
PLASTIC_BASE and PLASTIC_COUNT into its own flops, and every multiplier starts
from a flop. A row issued in cycle ``t`` then passes through the stages below.
Every stage takes one cycle, and no stage stalls, because the macro read data
is valid for one cycle only.

.. list-table::
   :header-rows: 1
   :widths: 10 12 78

   * - Stage
     - Cycle
     - Work
   * - S0
     - ``t``
     - A row is issued when the sweep is active and, while learning, a credit
       is free. Word ``k / 8`` of bank ``k mod 8`` is read.
   * - S1
     - ``t + 1``
     - The read data is selected by bank and registered.
   * - S2
     - ``t + 2``
     - ``sweep_lookup_valid``, ``_axon`` and ``_neuron`` are driven from the
       registered row. ``e * DE`` (16 x 12, signed) is registered.
   * - S3
     - ``t + 3``
     - The decay is rounded to 16 bits.
   * - S4
     - ``t + 4``
     - ``tap_sweep_pre``, ``tap_sweep_post``, ``trace_sweep_x`` and
       ``trace_sweep_y`` arrive. ``AP * x`` and ``AM * y`` (8 x 8) are
       formed with each trace forced to zero when its flag is clear.
   * - S5
     - ``t + 5``
     - The decay and both terms are summed in 18 bits and clamped to 16.
   * - S6
     - ``t + 6``
     - Row ``k`` is written back with ``e'``. ``M * e'`` (8 x 16, signed) is
       registered.
   * - S7
     - ``t + 7``
     - The product is shifted right by LR_SHIFT and the round bit is picked.
   * - S8
     - ``t + 8``
     - The round bit is added and the result is clamped to -255 to 255. The
       push is decided and the index PLASTIC_BASE + ``k`` is formed.
   * - Out
     - ``t + 9``
     - ``sweep_wb_push`` with ``sweep_wb_update``, or the return of the
       row's credit.

Both rounding steps add one half and then shift right, and the pipeline
adds the first dropped bit after the shift instead, which gives the same
result with a shorter add. For LR_SHIFT of zero no bit is added.

A row is written back six cycles after its read. Any row read in that cycle
is one to six rows later in the table and therefore lies in another bank,
also when issue pauses for credits, so no bank sees a read and a write in one
cycle.

``first`` is set on the first push after each ``seq_sweep_start``. The last
row carries a mark down the pipeline, and ``sweep_seq_done`` pulses in
cycle ``t + 10`` of that row, one cycle after its push or credit return.
With no credit shortage a sweep of PLASTIC_COUNT rows therefore takes
PLASTIC_COUNT + 10 cycles from the start pulse to done. With PLASTIC_COUNT
of zero, no row is read and ``sweep_seq_done`` pulses in the cycle after the
start pulse.

Credits
-------

The sweep holds one credit for each of the UPDATE_DEPTH (32) places of the
update queue, all free after reset. While learning, a row takes a credit when
it is issued and gives it back either through ``wb_sweep_pop``, once its
update has left the queue, or in its own ``t + 9`` cycle when it pushes
nothing. A push therefore always finds a place, so the pipeline needs no
stall. Without learning no credit is used.

The credit count is a registered 6-bit counter, and a row is issued only
while it is not zero. When the writer takes each update soon after its push,
a credit comes back a few cycles after the ``t + 9`` cycle of its row, well
within 32 cycles, so the sweep keeps one row a cycle. Against a slower writer
the sweep issues one row for each credit that comes back.

CLEAR
-----

``seq_sweep_clear_start`` starts a walk over the 2,048 words, with all eight
banks in step. Word ``w`` is read in cycle ``1 + 2w`` and written in cycle
``2 + 2w`` with ``e`` zero and ``a`` and ``n`` taken straight from the read
data. ``sweep_seq_clear_done`` is a one-cycle pulse in cycle 4,097. A reset
during CLEAR stops it at once, and the word being written in that cycle may
be lost.

Table window
------------

The register block reaches one row with ``regs_sweep_win_req``, ``_we``,
``_index`` and ``_wdata`` and holds them until ``sweep_regs_win_ack``. A write
stores the whole row given. The access timing is listed below, with cycle
``r`` the first cycle in which the request is seen while the sweep pipeline,
CLEAR and the window are idle.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Cycle
     - Read
     - Write
   * - ``r``
     - Macro read
     - Macro write
   * - ``r + 1``
     - Row registered
     -
   * - ``r + 2``
     - ``sweep_regs_win_ack`` with ``sweep_regs_win_rdata``
     - ``sweep_regs_win_ack``

No new access starts in the acknowledge cycle, so the register block must
drop the request at the end of that cycle.

Timing
------

Each multiplier sits alone in its stage between two registers. Synthesis of
the unit alone with the slow-corner cells, with 30 % of the period kept
outside every port, meets 2.5 ns with about 200 ps to spare by the estimate
of the layout. The latest path is the ``e * DE`` multiply from the copy of DE
into the S3 register, and the next is the flag gate and 8 x 8 multiply from
``tap_sweep_post`` into the S5 register. Inside the engine the flags and
traces come from flops of the taps and traces, which leaves most of the port
share as margin on the second path. The paths into the macro controls and out
of the macro read data, including the CLEAR path from read data to write
data, had more than 1 ns of slack in the same run.

Checker
-------

``pb_plast_sweep_chk`` asserts that rows are issued in order from 0 to
PLASTIC_COUNT - 1, once each per sweep, and only inside a sweep, and that
``sweep_seq_done`` follows the last row with the pipeline empty. It checks
that no bank is read and written in one cycle, that each macro has at most one
source, and that each write-back goes to the row read six cycles earlier.
The credit count is checked to stay within 0 to UPDATE_DEPTH and to add up,
with the rows holding a credit and the entries in the queue, to UPDATE_DEPTH
in every cycle. A push must come while learning, with ``d`` not zero and
within -255 to 255, in row order inside the window, and with ``first`` on the
first push of the sweep only. The window and CLEAR rules are checked as well.
Cover properties record a stall on credits and its release, ``d`` at both
limits, ``e'`` at both rails, sweeps of no rows and of all 16,384 rows, and
window and CLEAR accesses.
