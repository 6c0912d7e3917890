====================
Phoebe-SNN: coverage
====================

.. sectnum::

Measurement
===========

Code coverage is measured in Verilator, which runs the same cocotb testbench
as the simulator of record. ``make coverage`` builds every suite of
``dv/suites`` with line and branch coverage and runs it on its own seed.
Each block is then measured on its own suites, whose data are merged with
``verilator_coverage``, over the files of ``rtl/`` and ``rtl/common/`` that
its file list names. The blocks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 28 48

   * - Block
     - File list
     - Suites
   * - Neuron engine
     - ``rtl/pb_core.f``
     - ``top_*``, ``unit_*``
   * - Mesh spike router
     - ``rtl/pb_mesh_router.f``
     - ``mesh_*``

The plasticity engine (``rtl/pb_plast.f``) is not yet measured. Its suites
are not built for coverage, each report says so, and the
files that only its file list names are left out of the check that every RTL
file belongs to a measured block.

``pb_fifo.sv`` and ``pb_ram_sp_2048x39.sv`` are in both lists and get a
figure in each block. The system suites of the router also run the neuron
engine, which they do not count for. A file of ``rtl/`` or ``rtl/common/``
that no list names fails the run. The checkers in ``rtl/chk`` and the
testbench files are compiled but not counted.

Points that Verilator places on the same file, line and column are summed
over instances first, so the four banks and lanes add to the same lines. The
two figures are defined as follows.

* A line is counted when a coverage point spans it, and it is covered when
  any point that spans it was reached. Continuous assignments carry no
  point, so a purely structural file such as ``pb_core.sv`` has no figure.
* A branch is one arm of an ``if``, a ``case`` or a conditional operator,
  the implicit ``else`` included. It is covered when it was taken at least
  once.

The cover points are the cocotb-coverage points named in the Cover points
tables of each block's verification documents. Each suite writes its
database into its run folder (``cover_points.xml``, or a YAML file for the
ring bank and one-router testbenches), and the hits of every bin are added
over the block's suites. For the router, every ``cover property`` of
``rtl/chk/pb_mesh_*_chk.sv`` is a cover point as well, with its hits summed
over instances. Each such property must have exactly one point in the merged
data, so a property that was not built fails the run.

Several suites share one C++ model, so the run compiles through ccache where
it is installed, and the runner starts one suite of every distinct model
before the suites that repeat a build. Without ccache every suite compiles
its model in full. A mesh model of 9 or 16 routers takes about ten minutes
to compile at ``-Os``, several times longer than its tests run. The router
suites therefore build with ``verilator_opt = "-Og"``, which compiles such a
model about three times faster and runs it at about the same speed. ``-O0``
compiles hardly faster than ``-Og`` and runs four times slower.

Checks
======

The run makes the three checks listed below for each block and closes
with the count of all six checks passed and failed.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Passes when
   * - Line coverage
     - at least 90 % of the counted lines are covered, over all files of
       the block
   * - Branch coverage
     - at least 90 % of the counted branches are covered, over all files
       of the block
   * - Cover points
     - every point of the test plan was exported by some suite, every bin
       was hit at least as often as its point requires, and every cover
       property of the block's checkers was reached

The suite ``mesh_grid8`` is not run on Verilator, and every report says so.
It repeats the idle barrier test of ``mesh_grid4`` on an 8 by 8 mesh for its
figure, and the Verilator build of 64 routers takes over six minutes. The line
and branch checks of a block also fail when any other of its suites does not
list Verilator, when one of its suites wrote no coverage data in the
run, when one of its files with procedural code has no coverage point, and
when an exclusion in its files holds no coverage point. A malformed
exclusion and a file outside both lists fail the line and branch checks of
both blocks. A suite that does not list Verilator or wrote no data also
fails the cover point check, and so does a cover property without its point.
Test failures in the Verilator runs are printed but fail no check, because
``make test`` counts them in the simulator of record.

The run writes ``runs.log`` (the suite runner's output) into ``build/cov``
and, for each block, ``coverage.dat`` (merged data) and ``uncovered.txt``
into ``build/cov/pb_core`` and ``build/cov/router``. ``uncovered.txt`` lists
every uncovered line and branch with its source text, every exclusion with
the lines it removes, the hits of every bin and of every cover property.

Note that the runs write into ``build/sim/<suite>/verilator``, which any
other Verilator run of the same suite also uses. A run started there while
``make coverage`` is running removes its data, and the check then fails.

Exclusions
==========

Two kinds of code are excluded: code that no legal stimulus can reach, such
as the defensive default of a fully decoded case, and points that Verilator
cannot count. Code that a missing test would reach is never excluded.

Each entry of ``dv/coverage_exclusions.txt`` gives a file, a line or range
and the reason. Every point that starts on those lines leaves both figures.
Because line numbers move with edits, an entry whose range holds no coverage
point fails the run.

Verilator 5.052 never counts an ``if`` arm whose body returns from a
function, although the arm is taken. The saturating functions of
``pb_pkg.sv`` and ``pb_ring_bank_rmw.sv`` are written that way, so their
return arms are excluded. That the arms are taken can be read from the merged
data, where the count of the function body exceeds the count of the ``else``
arm.

The router has two exclusions. ``port_subtree`` of ``pb_mesh_input.sv`` is
a constant function that runs at elaboration only, like ``make_bit_masks``
of ``pb_spike_egress.sv``. The default arm of the handshake case in
``pb_mesh_barrier.sv`` serves the fourth encoding of a three-state variable,
which is never entered after reset. Verilator counts that arm as taken, but
only in the random start state before the first reset, so it is excluded
rather than counted as covered.

Results
=======

Neuron engine
-------------

The figures below were measured by ``make coverage`` on the RTL of this
release, with 10 suites and 127 tests on Verilator, all of which passed.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``rtl/common/pb_fifo.sv``
     - 20 of 20
     - 14 of 14
   * - ``rtl/common/pb_ram_1r1w_128x64.sv``
     - 9 of 9
     - 4 of 4
   * - ``rtl/common/pb_ram_sp_2048x39.sv``
     - 11 of 11
     - 4 of 4
   * - ``rtl/common/pb_ram_sp_256x128.sv``
     - 11 of 11
     - 4 of 4
   * - ``rtl/common/pb_skid.sv``
     - 11 of 11
     - 12 of 12
   * - ``rtl/pb_bank_router.sv``
     - 50 of 50
     - 16 of 16
   * - ``rtl/pb_ingress.sv``
     - 42 of 42
     - 20 of 20
   * - ``rtl/pb_neuron_lane.sv``
     - 137 of 137
     - 58 of 58
   * - ``rtl/pb_pkg.sv``
     - 8 of 8
     - none left
   * - ``rtl/pb_regs.sv``
     - 105 of 105
     - 44 of 44
   * - ``rtl/pb_ring_bank.sv``
     - 26 of 26
     - 10 of 10
   * - ``rtl/pb_ring_bank_issue.sv``
     - 34 of 34
     - 24 of 24
   * - ``rtl/pb_ring_bank_rmw.sv``
     - 134 of 134
     - 38 of 38
   * - ``rtl/pb_spike_egress.sv``
     - 44 of 44
     - 18 of 18
   * - ``rtl/pb_step_seq.sv``
     - 134 of 134
     - 48 of 48
   * - ``rtl/pb_syn_fetch_mem.sv``
     - 30 of 30
     - 14 of 14
   * - ``rtl/pb_syn_fetch_pack.sv``
     - 86 of 86
     - 32 of 32
   * - ``rtl/pb_syn_fetch_req.sv``
     - 78 of 78
     - 20 of 20
   * - ``rtl/pb_table_port.sv``
     - 25 of 25
     - 12 of 12
   * - ``rtl/pb_table_port_arb.sv``
     - 18 of 18
     - 20 of 20
   * - ``rtl/pb_table_port_dec.sv``
     - 50 of 50
     - 18 of 18
   * - ``rtl/pb_table_port_rd.sv``
     - 106 of 106
     - 38 of 38
   * - ``rtl/pb_table_port_wr.sv``
     - 122 of 125
     - 56 of 60
   * - Total
     - 1,291 of 1,294 (99.8 %)
     - 524 of 528 (99.2 %)

Every bin of the 15 cover points of the test plan was hit (225 bins). The
uncovered code is listed below with the stimulus that reaches it.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Code
     - Stimulus that reaches it
   * - ``pb_table_port_wr.sv``, stale neuron pair read
     - Partial AXI4 writes to neuron states whose read-modify-write is
       overtaken by the start of a phase, both while the read is
       outstanding and after it has returned

Mesh spike router
-----------------

The figures below were measured by the same run, with 14 suites and 116
tests on Verilator, all of which passed. Every line and branch of the
router that is not excluded was reached, so no test was added for coverage.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - File
     - Lines
     - Branches
   * - ``rtl/common/pb_fifo.sv``
     - 20 of 20
     - 14 of 14
   * - ``rtl/common/pb_ram_sp_2048x39.sv``
     - 11 of 11
     - 4 of 4
   * - ``rtl/pb_mesh_barrier.sv``
     - 65 of 65
     - 36 of 36
   * - ``rtl/pb_mesh_eject.sv``
     - 50 of 50
     - 26 of 26
   * - ``rtl/pb_mesh_inject.sv``
     - 112 of 112
     - 64 of 64
   * - ``rtl/pb_mesh_input.sv``
     - 74 of 74
     - 40 of 40
   * - ``rtl/pb_mesh_output.sv``
     - 28 of 28
     - 18 of 18
   * - ``rtl/pb_mesh_regs.sv``
     - 177 of 177
     - 70 of 70
   * - ``rtl/pb_mesh_switch.sv``
     - 25 of 25
     - 14 of 14
   * - Total
     - 562 of 562 (100.0 %)
     - 286 of 286 (100.0 %)

``pb_mesh_pkg.sv`` and ``pb_mesh_router.sv`` hold no procedural code. Every
bin of ``mesh.router`` was hit (10 bins), and so was every one of the five
cover properties of the ejection checker (a beat waiting when TILE_EN clears
and when FLUSH is set, a marker consumed and an event sunk around a waiting
beat, and a beat taken with TILE_EN clear).

Run time
--------

A run that started without a compiler cache and without a model left from
an earlier run, as in CI, took 17 minutes on three parallel jobs, on a shared
machine that carried a load of about three from other work. The run of the
figures above took 16 minutes on four parallel jobs. The router suites that take longest are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 22 22 22

   * - Suite
     - Build (s)
     - Run (s)
     - Model
   * - ``mesh_grid4``
     - 273
     - 128
     - own
   * - ``mesh_system4``
     - 245
     - 153
     - own
   * - ``mesh_grid``
     - 181
     - 75
     - own
   * - ``mesh_system``
     - 132
     - 51
     - own
   * - ``mesh_modes``
     - 20
     - 78
     - from the cache
   * - ``mesh_reset``
     - 19
     - 53
     - from the cache
