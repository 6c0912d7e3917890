================================================
Phoebe-SNN plasticity engine: design
================================================

.. sectnum::

The engine records which axons and neurons fired in each step, and once per
step it sweeps the plastic table one row a cycle, updates each eligibility
from the traces and the recorded activity, and queues a weight change for
every row that learns. A writer turns each change into a read and a write of
one synapse slot on the AXI4 master. The traces are decayed after the sweep,
in a separate pass over the trace macros. The top level ``pb_plast``
instantiates the six units below and connects them by name. Shared types and
sizes live in ``pb_plast_pkg``.

.. code-block:: text

   s_axis_pre  --+
                 +--> pb_plast_tap ----------- flags of P ----------------+
   s_axis_post --+    step window,                                        |
                      flag banks 2 x 4,096 + 2 x 2,048                    v
                           ^                                 +--> pb_plast_sweep --(index, d)--> pb_plast_wb --> m_axi (AXI4)
                           | N, bank clears                  |    plastic table, 8 macros,        update queue,
   step_req/step_done <-> pb_plast_seq --- start/done -------+    rule pipeline                   pb_plast_wb_port
                          N, phases, CLEAR                   |         ^ x[a], y[n]               (axi_rst_n)
                                                             +--> pb_plast_trace
                                                                  x and y, 6 macros,
                                                                  trace pass
   APB <-> pb_plast_regs   control, rule, window, counters, errors, table windows into sweep and trace

Units
=====

The units, their jobs and their storage are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Module
     - Job
     - Storage
   * - pb_plast_tap
     - Two stream slaves that are always ready, step window check of each
       beat, flag set and bank clear, flag lookups for the sweep, flag group
       reads for the trace pass, drain signal
     - Flags in flops, 2 x 4,096 pre and 2 x 2,048 post
   * - pb_plast_seq
     - Step handshake, N, drain, sweep, trace pass and flag clear in order,
       CLEAR, ENABLE, LEARN and M sampled at the request, step length
     - Flops
   * - pb_plast_trace
     - ``x`` and ``y`` storage, one lookup of each a cycle for the sweep,
       trace pass, CLEAR of every trace, trace window
     - Six 256 x 32 macros
   * - pb_plast_sweep
     - Row read at one row a cycle, eligibility and weight change in a
       pipeline, row write-back, update push against credits, CLEAR of every
       eligibility, plastic table window
     - Eight 2,048 x 39 macros
   * - pb_plast_wb, pb_plast_wb_port
     - Update queue, step order of reads after writes, new weight from the
       returned slot, AXI4 master with its outstanding counts, stale and
       stray beats, drop count of a port reset
     - 32-entry update queue and in-flight updates in flops
   * - pb_plast_regs
     - APB slave, control, rule and window registers, counters, error flags,
       table window requests, request hold
     - Flops

The control, sweep and writer units and the traces are described in
`Taps and sequencer`_, `Sweep`_, `Writer`_ and `Traces`_.

Unit interfaces
===============

Every bundle between units is point to point and named
``source_destination_meaning``. The bundles are listed below by the units
they join.

.. list-table::
   :header-rows: 1
   :widths: 20 36 44

   * - Units
     - Signals
     - Meaning
   * - Sequencer to taps
     - ``seq_tap_step``, ``_closed``, ``_read_bank``, ``_clear[1:0]``,
       ``tap_seq_drained``
     - N, the window closed to beats tagged P, the bank of P, bank clears
       that win over flag sets of the same cycle, and the drain level
   * - Sequencer to sweep and traces
     - ``seq_sweep_start``, ``_learn``, ``_modulator``,
       ``seq_trace_pass_start``, ``seq_*_clear_start``, ``*_seq_done``,
       ``*_seq_clear_done``
     - Start pulses with the values sampled at the request, and done pulses
       back
   * - Sweep to taps and traces
     - ``sweep_lookup_valid``, ``_axon``, ``_neuron``, ``tap_sweep_pre``,
       ``_post``, ``trace_sweep_x``, ``_y``
     - One lookup a cycle into the flags of P and the traces. The results
       are valid two cycles after the lookup.
   * - Traces to taps
     - ``trace_tap_pre_rd``, ``_group``, ``tap_trace_pre_flags``, and the
       same for post
     - Flag reads of 16 axons or 8 neurons for the trace pass, two cycles
       from read to flags
   * - Sweep to writer
     - ``sweep_wb_push``, ``sweep_wb_update``, ``wb_sweep_pop``
     - Updates in row order with the first of each step marked, and one
       credit back per queue entry freed
   * - Registers to sequencer
     - ``regs_seq_enable``, ``_learn``, ``_modulator``, ``_clear``,
       ``_step_wr``, ``_step_wdata``, ``_hold``, ``seq_regs_*``
     - Control levels, the CLEAR and STEP pulses of a taken write, the
       request hold, and status, step length and event pulses back
   * - Registers to sweep, traces and writer
     - ``regs_rule``, ``regs_window``
     - Rule and window registers, the same flops for all three units
   * - Registers to sweep and traces
     - ``regs_sweep_win_*``, ``sweep_regs_win_*``, ``regs_trace_win_*``,
       ``trace_regs_win_*``
     - One window access at a time, the request held until a one-cycle
       acknowledge, read data with the acknowledge
   * - Units to registers
     - ``tap_regs_*``, ``wb_regs_*``, ``sweep_wb_push``
     - Event counts of the cycle, writer busy level

Three top-level connections are shared. ``regs_seq_enable`` also drives
``regs_tap_enable`` of the taps, ``sweep_wb_push`` also drives
``sweep_regs_update`` of the registers, and ``regs_rule`` and
``regs_window`` reach the traces, the sweep and the writer.

Reset domains
=============

The engine has one clock and two active-low asynchronous resets with
synchronous release. Each flop is reset by one of them, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Flops
   * - ``rst_n``
     - Taps, sequencer, trace and sweep control, the registers, and the
       engine side of the writer (update queue and in-flight updates)
   * - ``axi_rst_n``
     - The port side of the writer in ``pb_plast_wb_port`` (valids,
       payloads not yet taken, outstanding and stale counts, ``rready`` and
       ``bready``)

The engine side learns of a port reset through a two-flop synchronizer
(``pb_sync``), so the writer drops the updates in flight a few cycles after
``axi_rst_n`` falls. The port side keeps running through an engine
reset, so a valid already raised stays up with its payload. No flop relies on
its initial value, and the macros are not reset.

Registers
=========

The register unit decodes the APB address in the setup phase. PREADY,
PSLVERR and PRDATA are flops, set for the access phase that follows a register
setup phase or the acknowledge of a window access. A live flop, low in reset
and in the first cycle after it, marks an access phase seen in that first
cycle as one whose setup phase fell in reset. That access is decoded as a
refused access of its own and completes in the second cycle with PSLVERR.

Every refusal is decided in the setup phase from STEPPING, CLEARING and
WB_BUSY. The request hold ``regs_seq_hold`` is combinational from the APB
inputs and is high while an access to a table window, or a write of CTRL,
STEP, a rule, a window register or SYN_ADDR, is in its setup or access phase.
The sequencer takes no request while it is high, so a step cannot start
between the decision and the write. The CLEAR and STEP pulses are
combinational in the access phase of a taken write, and every other write
lands at the end of its access phase.

Each counter is a 32-bit flop with an adder that takes up to 127 events a
cycle (``wb_regs_dropped`` is 7 bits wide). COUNTER_CLEAR loads every counter
with the events of its own cycle. The error flags are set by the same event
counts and by each completion with PSLVERR, and a flag set in the cycle of its
W1C write stays set.

Table windows
-------------

A window access raises one request flop, to the sweep for PTAB and to the
traces for X and Y, in the cycle after its setup phase. The request, index,
write flag and data stay stable until the owner's one-cycle acknowledge, and
PREADY rises in the cycle after the acknowledge. An access therefore has one
wait state more than the owner takes to acknowledge. Read data is formatted
into PRDATA when the acknowledge arrives.

A ROW write needs no macro. It fills the staging register (``a`` and ``n``)
and completes with no wait state. An ELIG write sends the staged fields and
its own ``e`` to the sweep as one row write. ROW and ELIG reads both read the
row and return the fields of their word.

Macros
======

The engine uses fourteen single-port macros, each behind its RAM wrapper,
which instantiates the ASAP7 macro when ``PB_MACROS`` is defined and a
behavioural model otherwise. Read data is valid in the cycle after the read
only. The macros are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 12 22 48

   * - Array
     - Macros
     - Wrapper and macro
     - Layout
   * - Plastic table
     - 8
     - ``pb_ram_sp_2048x39``, ``fakeram7_2048x39``
     - Row ``k`` in bank ``k mod 8`` at word ``k / 8``, fields ``a``
       [11:0], ``n`` [22:12], ``e`` [38:23]
   * - ``x``
     - 4
     - ``pb_ram_sp_256x32``, ``fakeram7_256x32``
     - Trace ``a`` in macro ``a[3:2]``, word ``a[11:4]``, byte ``a[1:0]``
   * - ``y``
     - 2
     - ``pb_ram_sp_256x32``, ``fakeram7_256x32``
     - Trace ``n`` in macro ``n[2]``, word ``n[10:3]``, byte ``n[1:0]``

.. include:: plast_design_control.rst

.. include:: plast_design_trace.rst

.. include:: plast_design_sweep.rst

.. include:: plast_design_writer.rst
