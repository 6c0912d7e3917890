==========================================
Phoebe-SNN neuron engine: coverage
==========================================

.. sectnum::

Measurement
===========

Code coverage is measured in Verilator, which runs the same cocotb testbench
as the simulator of record. ``make coverage`` builds every suite of
``dv/suites`` with line and branch coverage, runs it on its own seed, merges
the data of all runs with ``verilator_coverage`` and computes the figures
over the files in ``rtl/`` and ``rtl/common/``. The checkers in ``rtl/chk``
and the testbench files are compiled but not counted.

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
tables of the verification documents. Each suite writes its database into
its run folder (``cover_points.xml``, or a YAML file for the ring bank
testbench), and the hits of every bin are added over all suites.

The top-level suites share one C++ model, so the run compiles through ccache
where it is installed. Without it every suite compiles its model in full,
which adds about two minutes a suite.

Checks
======

The run makes the three checks listed below and closes with the count of
checks passed and failed.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Passes when
   * - Line coverage
     - at least 90 % of the counted lines are covered, over all files
   * - Branch coverage
     - at least 90 % of the counted branches are covered, over all files
   * - Cover points
     - every point of the test plan was exported by some suite, and every
       bin was hit at least as often as its point requires

The line and branch checks also fail when a suite does not list Verilator,
when a suite wrote no coverage data in the run, when a file with procedural
code has no coverage point, and when an exclusion is malformed or holds no
coverage point. The first two also fail the cover point check. Test failures
in the Verilator runs are printed but fail no check, because ``make test``
counts them in the simulator of record.

The run writes ``build/cov/coverage.dat`` (merged data), ``runs.log`` (the
suite runner's output) and ``uncovered.txt``. The last lists every uncovered
line and branch with its source text, every exclusion with the lines it
removes, and the hits of every bin.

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

Results
=======

The figures below were measured by ``make coverage`` on the RTL of this
release, with 10 suites and 127 tests on Verilator, all of which passed. The
run took 10.9 minutes on two parallel jobs without a compiler cache.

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
     - 47 of 47
     - 24 of 24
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
     - 1,296 of 1,299 (99.8 %)
     - 528 of 532 (99.2 %)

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
