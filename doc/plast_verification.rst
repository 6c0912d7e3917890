==============================================
Phoebe-SNN plasticity engine: verification
==============================================

.. sectnum::

The plasticity engine is verified at its own ports, and beside the neuron
engine in a one-tile system. Every expected value comes from the
transaction-level reference model ``dv/model/pb_plast_model.py``, which is
written from the interface specification (Phoebe-SNN plasticity engine:
interface) and never from the RTL, and in the tile also from the neuron
engine's model. The suites run under cocotb 2.1 in the simulator of record
with the bound checkers of ``rtl/chk/pb_plast_chk.f`` compiled in, from a
random start state of every register and memory under the top, on a fixed
seed per suite. A failed assertion stops the run.

Reference model
===============

Calls and results
-----------------

The testbench calls the model in the order in which events happen at the
ports. The calls are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 30 46

   * - Call
     - Takes
     - Gives
   * - ``reset_engine``
     - A reset of ``rst_n``
     - N zero, every register at its reset value, counters, ERROR, flags and
       the staging register cleared. Rows, traces and slots are kept.
   * - ``write_register``
     - A register write that the block takes
     - The new CTRL, STEP, MODULATOR, rule, window or SYN_ADDR. CLEAR and
       COUNTER_CLEAR act at once. A PLASTIC_COUNT above 16,384 is refused.
   * - ``read_register``
     - A register name
     - The value of every register except STATUS and STEP_CYCLES
   * - ``window_write_row``, ``window_write_elig``, ``set_x``, ``set_y``
     - Table window writes
     - The staging register, the committed row and the traces
   * - ``beat``
     - A pre or post beat (unit and tag) in its handshake cycle
     - Its outcome, the flag of its tag and the counters
   * - ``take_request``
     - The request of step N, with ENABLE, LEARN and M as sampled
     - The whole step: ``e'`` of every row below PLASTIC_COUNT, the traces
       after the trace pass and the updates in row order, each with its
       row, index, slot address, ``d``, WMIN, WMAX and a mark on the first
       update of the step
   * - ``step_done``
     - The first cycle with ``step_done`` high
     - N incremented, the flags of P dropped, CNT_STEPS
   * - ``expected_write``
     - An update and the slot as read
     - The slot to be written
   * - ``apply_update``
     - An update with its R and B responses
     - The slot written and CNT_WRITES, or the AXI_READ or AXI_WRITE error
       and its counter
   * - ``slot``, ``set_slot``
     - A slot address
     - The content the memory must hold, by default the memory model's
       initial content

A step is computed whole in the cycle in which its request is taken, in
vector form over every row, because every row of a step sees the same flags
and traces. The updates of the step are then expected at the port in row
order. The model also reports the corners that a step or a slot write
reaches (a rail, a rounding half, a clamp, a window that wraps), which feed
the cover points of section 6.

Beat classification
-------------------

Each beat is classified with N and ENABLE as the model holds them in the
handshake cycle, and with a closed flag that is set when the request of step
N is taken and cleared when ``step_done`` rises. With ENABLE clear the beat
is ignored. A beat tagged N is recorded. A beat tagged P is recorded while
the flag is open and late once it is closed. Any other tag is out of window.
The testbench takes the request after the taps of the same cycle, so a beat
tagged P in the request cycle is recorded, and it handles ``step_done``
before the taps, so a beat in the first cycle of ``step_done`` is judged
against the incremented N. The flags are kept per tag, not per bank. A
recorded beat sets its flag at once, every beat counts, a STEP write or
CLEAR drops every flag, and ``step_done`` drops the flags of every tag other
than the new N and P.

What the model leaves out
-------------------------

The model holds no cycle timing. The items below are left to the testbench
or the checkers.

- The drain, the length of the sweep and the trace pass, STATUS, PHASE,
  STEP_CYCLES and APB wait states.
- The one-cycle delay between a handshake and its flag, which the tap
  checker asserts.
- The rule for taking a request, which the testbench applies from the pins.
- The refusal of APB accesses by state. Each test states which accesses it
  expects to be refused, and the model refuses only a PLASTIC_COUNT above
  16,384 by itself. STEP_PROTOCOL errors are added by the tests that break
  the handshake.
- The order, limits and timing of AXI4 transfers, the drops of a port reset
  and the stale beats of an engine reset, which the scoreboard handles.
- The content of a word that was being written when an engine reset
  arrived.
- Whether the memory stores a write answered with an error. The model
  leaves the slot unchanged, as the memory model does.
- EXOKAY, which the model would take as OKAY and the memory model does
  not send.

Self-tests
----------

``dv/model/test_pb_plast_model.py`` holds 123 self-tests, which
``make selftest`` runs. They cover every worked example of the interface
specification (section 5.5), worked examples with a full rule, rounding of
the decay, the weight change and the traces at every half and against exact
fractions for every LR_SHIFT, both eligibility rails and every kind of
weight clamp including WMIN above WMAX, a window that wraps at 65,536 and
addresses that wrap at 2^32, a 16,384-row step against the scalar rule,
duplicate, late and out-of-window beats, classification by cycle around a
request and across the step wrap, steps with ENABLE or LEARN clear, the
flags across a STEP write and CLEAR, read and write errors, counter wrap
and the packing of the rule registers. The register header is checked in
simulation instead (section 4.7).

Testbench
=========

Environment
-----------

Every suite except ``plast_tile`` places ``pb_plast`` at the top with its
default parameters (``AXI_ID_W`` 4, ``AXI_ADDR_W`` 32). The environment
``dv/tb/plast_env.py`` runs one loop at each rising edge of ``clk``. The loop
samples every pin, follows both resets, feeds the model and the scoreboard
and drives the inputs of the next cycle. Every failed comparison is
recorded with its cycle, and the test fails at its end if any was recorded.
The parts of the environment are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 30 44

   * - Part
     - File
     - Stands for
   * - APB host
     - ``dv/tb/plast_env.py``, ``dv/tb/ports.py``
     - Software, one access at a time
   * - Tap drivers
     - ``dv/tb/plast_env.py``
     - The neuron engine's event and spike streams
   * - Step barrier
     - ``dv/tb/plast_env.py``
     - The barrier controller
   * - AXI4 memory model
     - ``dv/tb/plast_memory.py``
     - The synapse memory, with its own latency, stalls and errors
   * - Protocol monitor
     - ``dv/tb/plast_env.py``
     - An AXI4 checker on the master port
   * - Scoreboard
     - ``dv/tb/plast_env.py``
     - Expected transfers, state and registers from the model
   * - Register map
     - ``dv/tb/plast_regs.py``
     - Offsets, fields and windows as the interface specification gives
       them
   * - Suite helpers
     - ``dv/tb/plast_checks.py``
     - Set-up, independent beat classification, slot checks after resets,
       control cover points, a write or beat in a chosen cycle, guarded
       writes retried until taken, and the valid rises seen at the port

Clock and resets
----------------

``clk`` runs at 400 MHz (2.5 ns). Both resets are low from time zero. A
reset is asserted just after a rising edge, held for a number of edges (5 by
default) and released just after an edge, so every reset is asserted and
released at a clock edge as the interface specification requires. The
testbench resets the engine alone, the port alone or both together. In
every case the loop checks the quiet outputs listed below while the reset is
low and in the first cycle after it.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Reset
     - Outputs that must be low
   * - ``rst_n``
     - ``s_axis_pre_tready``, ``s_axis_post_tready``, ``step_done``,
       ``s_apb_pready``
   * - ``axi_rst_n``
     - ``m_axi_arvalid``, ``m_axi_awvalid``, ``m_axi_wvalid``,
       ``m_axi_rready``, ``m_axi_bready``

From the second cycle after a port reset, RREADY and BREADY must be high in
every cycle in which a beat is offered. An engine reset returns the model to
its reset state, ends the handshake and marks every update in flight as
stale. A port reset clears the memory model and the monitor and drops the
updates that had left the queue (section 2.8).

The random start state is loaded by the simulator from the suite's seed.
Tests that need known tables run CLEAR and load them. The random suite reads
the random tables back into the model and learns from them.

APB host
--------

The APB host drives one access at a time, a setup phase and then an access
phase until PREADY, and records the setup cycle, the wait states, the data
and PSLVERR. It fails the test on a PSLVERR that it was not told to expect,
or on one that is missing. It does not start a setup phase while ``rst_n``
is low, so the first-cycle tests drive the APB pins directly. A register
write reaches the model in the cycle after its access phase. Reads of
STATUS, ERROR and the counters are delayed until their setup phase starts 8
cycles after the last write, as the interface specification requires
(section 8.1). Rows are loaded through the staging register, and ROW is
written only when the staged axon and neuron change.

Tap drivers
-----------

One driver sits on each tap. A driver offers beats from a queue of (unit,
tag) pairs, from a queue of units with the tag given as P, N or N + 1 and
resolved against the model's N when the beat is first offered, or from a
generator called in each cycle. It can leave random gaps and fill the
reserved bits of each beat with random values. Each handshake is classified
by the model in its own cycle and logged with its cycle and outcome. TREADY
is read in every cycle in which a beat is offered, and it must be high from
the second cycle after reset.

Step barrier
------------

The barrier raises ``step_req`` after a given delay, once no CLEAR runs,
waits up to 60,000 cycles for ``step_done``, holds ``step_req`` for a given
number of cycles more and lowers it. ``step_done`` must then fall within 8
cycles. The environment decides the cycle in which a request is taken from
the pins, by the rule of the interface specification (section 4.1):
``step_req`` high, ``step_done`` low, no CLEAR running, and no holding APB
access in its setup or access phase. It calls the model in that cycle and
records the request, done and fall cycles of each step. It fails if
``step_done`` rises with no request taken, if ``step_done`` is still high
one cycle after ``step_req`` is sampled low, and if a step with ENABLE clear
is answered more than 4 cycles after its request.

AXI4 memory model
-----------------

The memory model is the slave side of the master port. It holds 32-bit
slots, two to a 64-bit beat, and applies byte strobes. The initial content
of every slot is a fixed function of its address and the seed, which the
reference model shares. The settings below are chosen per test.

.. list-table::
   :header-rows: 1
   :widths: 22 16 62

   * - Setting
     - Default
     - Behaviour
   * - Read latency
     - 2 cycles
     - Cycles from the AR handshake to RVALID, drawn per read from a range.
       R beats return in request order.
   * - Write latency
     - 1 cycle
     - Cycles from the later of the AW and W handshakes to BVALID, drawn per
       write from a range. B beats return in request order.
   * - Stalls
     - none
     - A probability per channel. Each stall is a run of 1 to 8 cycles of
       ARREADY, AWREADY or WREADY low, or of RVALID or BVALID held back.
   * - Joint write
     - off
     - WREADY follows AWREADY, so the address and data of a write are taken
       together whenever both are offered
   * - Error injection
     - none
     - SLVERR or DECERR on chosen addresses, or at a given rate on each
       channel with the response drawn at random. An R error carries random
       data, and a write answered with an error is not stored.
   * - Held responses
     - off
     - Every B beat is held back while set
   * - Stray beats
     - none
     - Queued R or B beats with OKAY or an error response. A stray R is sent
       only with no read outstanding, and a stray B only with no write open
       on AW, W or B. ARREADY, or AWREADY and WREADY, stay low while one
       waits.

Every ID returned is zero and RLAST is always high. EXOKAY is not
returned. A port reset clears every transfer that the memory holds.

Protocol monitor
----------------

The monitor checks the master side of the port in every cycle in which
``axi_rst_n`` is high, engine resets included. A raised ARVALID, AWVALID or
WVALID must stay high with its payload until its handshake. Every read and
write must be one beat of 4 bytes at a slot address with ID 0 and INCR, and
WLAST must be high. At most 16 reads may be outstanding and at most 16
writes may await their response, stray beats not counted. The monitor also
records the cycle of every AR, R, AW and B handshake for the performance
figures, and every valid and ready of the port must be known.

Scoreboard
----------

The scoreboard expects the updates of a step, in row order, from the cycle
in which the request is taken. Its checks are listed below.

.. list-table::
   :header-rows: 1
   :widths: 24 28 48

   * - Check
     - When
     - Against
   * - Read address
     - Each AR handshake
     - The next expected update. After a port reset the head of the queue
       may have been dropped and may be missing.
   * - First read of a step
     - ARVALID rises for the step's first update
     - No read of an earlier step outstanding, no returned read without its
       write, and no write pending at the port. The first read after an
       engine reset must find no write pending.
   * - Read data
     - Each R handshake
     - The model's slot at that address. An error response drops the
       update in the model.
   * - Write address
     - Each AW handshake
     - The address of the oldest update whose data has returned
   * - Write data
     - Each W handshake
     - The new slot from ``expected_write`` in the half that the address
       names, zero in the other half, WSTRB 0xF0 or 0x0F
   * - Write response
     - Each B handshake
     - None. An OKAY response updates the model's slot and CNT_WRITES, an
       error response AXI_WRITE and its counter.
   * - Transfers cut by an engine reset
     - After the reset
     - Every transfer that was offered completes, its response is
       discarded without an error, and a write that had started lands with
       the data it was built with
   * - Drops of a port reset
     - After the reset
     - CNT_ERR_BUS_RESET against the updates that had left the queue
   * - Rows and traces
     - After a step, once the writer is idle
     - The model, read back through the table windows (section 2.9)
   * - Memory
     - After a step, once the writer is idle
     - Every slot that the memory or the model has written
   * - Counters, ERROR and registers
     - At the end of each test and after each phase of the control suites
     - The model

The control suites also check each beat against the handshake table of the
interface specification (section 3.2) with a classifier of their own in
``dv/tb/plast_checks.py``, and check that CNT_UPDATES equals the sum of
CNT_WRITES, CNT_ERR_AXI_WRITE, CNT_ERR_AXI_READ and CNT_ERR_BUS_RESET once
the writer is idle.

Sampling
--------

Reading every trace back through APB after every step takes too long, so
the state check samples the traces. After a step it compares every row below
PLASTIC_COUNT, the traces of the axons and neurons of up to 64 random rows,
up to 64 units that fired in the step (16 in the random suite) and as many
random units, and every slot written. Every trace is compared where a test
asks for it: at the end of every random run, after chosen steps of the mode
tests and at the end of the tile test. The exceptions below are stated
in the docstrings of their tests.

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Test
     - What is compared
   * - ``random_steps_joint_writes``
     - Rows, sampled traces and memory only after the steps whose writer has
       drained (about two in three, and the last), every trace at the end
   * - ``corner_count_full``
     - Every row's ``e'`` through its weight change, because M 1 and
       LR_SHIFT 0 make ``d`` equal to a non-zero ``e'`` within ±255. The
       read-back covers 1,024 random rows and the first and last 64.
   * - ``clear_rows_and_traces``
     - 16 rows and 8 traces at each end of each table and a random sample
       between (64 rows, 48 traces of each kind)
   * - ``tile_learning``, ``tile_learning_step_wrap``
     - Every eligibility after each step, the traces of the units that the
       rows use or that fired plus 16 random ones, and every row and trace
       at the end

Bound checkers
==============

The checkers of ``rtl/chk/pb_plast_chk.f`` are bound by
``rtl/chk/pb_plast_binds.sv`` into the top level and each unit, and are
compiled into every suite. Five of them also carry cover properties
(section 6). The checkers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 60 22

   * - Checker
     - Asserts
     - Disabled while
   * - ``pb_plast_chk`` in ``pb_plast``
     - Taps not ready in reset and in the first cycle after, ready from the
       second. ``step_done`` known, low in reset and the first cycle after,
       rising only on a request, held while ``step_req`` is high, falling in
       the cycle after ``step_req`` is sampled low and high for one cycle
       after an early drop. N increments as ``step_done`` rises and changes
       otherwise only after a STEP write. The port quiet in its reset and
       the first cycle after, RREADY and BREADY high after. AR, AW and W
       held with their payload until their handshake. One 4-byte INCR beat
       with ID 0 at an aligned address, WLAST high, WSTRB 0x0F or 0xF0 with
       zero in the other half. At most 16 reads and 16 writes outstanding.
       The n-th W beat in the half named by the n-th AW address.
     - ``rst_n`` low for the taps and handshake, ``axi_rst_n`` low for the
       port
   * - ``pb_plast_tap_chk`` in ``pb_plast_tap``
     - Ready rules as above and no count pulse in the first cycle after
       reset. The outcome of each beat, recomputed from the port, N, the
       closed state and ENABLE, against the recorded, late and
       out-of-window pulses two cycles later. A clear empties its bank
       whatever is recorded in its cycle. A recorded beat's flag is set by
       the end of the cycle after its handshake unless a clear came in that
       cycle. Flags rise only from recorded beats and fall only on a clear.
       The bank of P is left alone once the request is closed and drained.
       Sweep lookups and trace-pass group reads return the flags.
     - ``rst_n`` low
   * - ``pb_plast_seq_chk`` in ``pb_plast_seq``
     - Quiet after reset. STEP write and CLEAR only while idle and never
       together. A request taken when allowed and at no other time, ENABLE,
       LEARN and M sampled then and held. ``step_done`` two cycles after a
       request with ENABLE clear and no sweep or trace pass in such a step.
       Handshake as above, STEP_PROTOCOL flagged for an early fall and for a
       rise while ``step_done`` is high, and for nothing else. Legal phase
       order, STEPPING and CLEARING against PHASE, the drain waiting for the
       tap, sweep and trace pass started only from their phase. The bank of P
       cleared in the cycle before ``step_done`` rises, the bank of N left
       alone during a step. N incremented once per step, loaded by a STEP write
       with both banks cleared. CLEAR starting both clears and clearing both
       banks. The value of STEP_CYCLES.
     - ``rst_n`` low
   * - ``pb_plast_sweep_chk`` in ``pb_plast_sweep``
     - Quiet after reset, start and CLEAR only while idle, count at most
       16,384. Rows issued in order, done only after every row, a sweep of
       0 rows done at once. Lookup and write-back timing. One user per table
       macro, reads and writes of a macro apart. Credits, rows holding a
       credit and queued updates add up to the queue depth of 32, credits
       spent only while learning. Pushes only while learning, with ``d``
       not zero and within ±255, the first mark on the first push, indices
       inside the window and rising. Window accesses only while idle, held
       until their acknowledge two cycles after issue.
     - ``rst_n`` low
   * - ``pb_plast_trace_chk`` in ``pb_plast_trace``
     - Quiet after reset, macro controls known, one source per cycle. The
       trace pass reads and then writes every macro in turn, 515 cycles from
       start to done. CLEAR writes zero to every word, 257 cycles. Every
       word written before done. Lookups read one X and one Y macro, window
       accesses acknowledge two cycles after issue. The pass result, lookup
       data and window data are compared with a shadow of the macros, the
       pass result by the trace rule from the stored word and the flags.
       Words never written with known data are skipped.
     - ``rst_n`` low. The shadow ignores resets, as the macros keep their
       content.
   * - ``pb_plast_wb_chk`` in ``pb_plast_wb``
     - Port quiet in the first cycle after its reset, RREADY and BREADY high
       after. AR, AW and W held with their payload across an engine reset.
       Fixed fields, at most 16 reads and 16 writes outstanding. The first
       read of a step taken with no write outstanding, no AWVALID or WVALID
       and no AW ahead of W. The first read of a step, or after an engine
       reset, issued with no update live and no write owed. Each write to
       the slot and lane of the read whose OKAY data it carries. No push into
       a full update queue and no pop from an empty one.
     - ``axi_rst_n`` low, and ``rst_n`` low for the queue
   * - ``pb_fifo_chk`` in every ``pb_fifo``
     - No push when full or pop when empty, count, full and empty flags,
       count steps, a stable head and a push into an empty FIFO seen at its
       head
     - ``rst_n`` of the FIFO low
   * - ``pb_plast_regs_chk`` in ``pb_plast_regs``
     - APB setup then access, access held until PREADY, PREADY only in an
       access and for one cycle, low in reset and the first cycle after, no
       unknown values. No wait state on registers, at most 16 on table windows,
       one macro access per window access, no window access while stepping or
       clearing. The request hold set for the holding accesses and no others.
       PSLVERR from a decode of the refusal table written apart from the
       design, zero read data on a refused read, an access phase whose setup
       was not seen refused, and a refused access with no effect. STEP write
       and CLEAR pulses for taken writes only, the rule, window, ENABLE, LEARN
       and M changed only by a taken write. SYN_ADDR aligned and PLASTIC_COUNT
       at most 16,384. Each error flag set by its error, sticky until written
       with one, set by nothing else. Every counter stepped by the events of
       the cycle before, modulo 2^32, or zeroed by COUNTER_CLEAR.
     - ``rst_n`` low

The properties that check an output while its reset is low are never
disabled. In the tile testbench, two further assertions check that the table
port switches owner only while the side giving it up has nothing offered or
outstanding, and that no engine address lies beyond the 20 bits of the table
port.

Suites
======

Overview
--------

The suites of the engine are listed below. Each runs in ``make test``, which
uses the simulator of record. ``plast_tile`` also runs in Verilator with
``make test SIM=verilator``. Every suite starts from a random state of every
register and memory.

.. list-table::
   :header-rows: 1
   :widths: 18 34 8 10 30

   * - Suite
     - Test modules
     - Seed
     - Random start
     - Simulators
   * - ``plast_random``
     - ``test_plast_random.py``
     - 23
     - yes
     - simulator of record
   * - ``plast_corners``
     - ``test_plast_corners.py``, ``test_plast_extra_clear.py``
     - 11
     - yes
     - simulator of record
   * - ``plast_modes``
     - ``test_plast_modes.py``
     - 23
     - yes
     - simulator of record
   * - ``plast_errors``
     - ``test_plast_errors.py``
     - 11
     - yes
     - simulator of record
   * - ``plast_reset``
     - ``test_plast_reset.py``
     - 5
     - yes
     - simulator of record
   * - ``plast_regs``
     - ``test_plast_regs.py``
     - 17
     - yes
     - simulator of record
   * - ``plast_perf``
     - ``test_plast_perf.py``
     - 5
     - yes
     - simulator of record
   * - ``plast_protocol``
     - ``test_plast_protocol.py``
     - 13
     - yes
     - simulator of record
   * - ``plast_tile``
     - ``test_plast_tile.py``
     - 1
     - yes
     - simulator of record, Verilator (``-Og``)

Most control tests (``plast_modes``, ``plast_errors``, ``plast_reset``,
``plast_regs``, ``plast_protocol``) reset the block, run CLEAR, place the
window at a random base with SYN_ADDR 0x40000, and load their rows from a pool
of 48 axons and 40 neurons with random traces.

Random runs
-----------

Each test of ``plast_random`` places the window at a random base with a
random SYN_ADDR, reads the random tables into the model, rewires rows onto a
busy set of 192 axons and 96 neurons and sets a random rule. The taps offer
beats tagged N or P, sometimes N + 1 or a random tag, mostly on the busy
units. In the first two tests the base may also be one that wraps at
65,536, 60 % of the rows are rewired, and in each step M is drawn (mostly of
the sign opposite to the last step's, sometimes 0, 127 or -128), ENABLE is
clear in about 8 % of steps and LEARN in about 10 %. Their taps offer a beat
in most cycles, and in every cycle from before each request until
``step_done`` falls. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Drives
     - Checks
   * - ``random_steps_joint_writes``
     - 30 steps over 384 rows, the rule redrawn about every 9 steps and N
       written to 0xFFFE half way. Read latency 1 to 30 cycles, write latency 1
       to 12, stalls at 0.25 with AWREADY and WREADY together, 2 % error
       responses on both channels. About one step in three is followed at once
       by the next, with write responses held across its request.
     - Every transfer. Rows, sampled traces and memory after each drained
       step. Every trace, counter and ERROR at the end.
   * - ``random_steps_all_channels``
     - 30 steps over 512 rows, every channel stalled on its own at 0.3, no
       error responses
     - As above, after every step
   * - ``random_steps_held_responses``
     - 12 steps over 256 rows, every row rewired, M never zero, read latency
       1 to 8 cycles, write latency 1 to 4, stalls at 0.1. Every write
       response is held back for 50 to 400 cycles of each step. A stray R or
       B, OKAY or SLVERR, comes while the port is idle after every fourth
       step.
     - Rows, sampled traces and memory after every step, three stray beats
       sent, every trace, counter and ERROR at the end
   * - ``random_cover_report``
     - Nothing
     - Every bin of ``plast.beat``, ``plast.axi`` and ``plast.step`` hit,
       except ``engine_reset``, ``port_reset`` and ``clear``

Corners
-------

The corner tests run CLEAR, load a few rows and traces per case and use a
memory with read latency 1 to 12 cycles, write latency 1 to 6 and stalls
at 0.2. Many use a rule with DE 0 and AP and AM 16, under which a row's
``e'`` is ``x[a]`` or ``-y[n]`` of the unit that fired. Most tests end with
the state, the counters and ERROR against the model. The tests are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Drives
     - Checks
   * - ``corner_worked_elig``
     - Each eligibility example of the interface specification (section
       5.5), one row and one step each
     - ``e'`` of the example, in the model and the block
   * - ``corner_worked_delta``
     - The weight change examples, one step per M and LR_SHIFT
     - ``d`` of each example at the port
   * - ``corner_worked_slot``
     - The slot examples, one step per pair of weight limits
     - Each slot written as the example gives it
   * - ``corner_elig_rails``
     - 64 rows at, near and past both rails over three steps, M 127, -128
       and 64
     - Both rails reached
   * - ``corner_weight_clamps``
     - 48 updates for each of six pairs of limits (full, narrow, equal,
       both negative, both positive, WMIN above WMAX), weights at and
       beside the limits, other slot bits random
     - Slots against the model
   * - ``corner_rounding_half``
     - Decay and weight change exactly at one half in both signs for every
       LR_SHIFT from 1 to 15, and decay at DE 1024
     - All four half corners reached
   * - ``corner_pre_post_same_step``
     - 128 rows over 32 axons and 16 neurons, four steps with duplicate
       beats
     - A row with both terms reached
   * - ``corner_count_zero``
     - PLASTIC_COUNT 0 with LEARN set and M 127, two steps with activity
     - No read, rows unchanged, traces updated
   * - ``corner_count_one``
     - One row at base 31,000 over three steps
     - Three writes, row 1 unchanged
   * - ``corner_window_wraps``
     - A window across index 65,536, then SYN_ADDR 0xFFFFFF00 so that
       addresses wrap at 2^32, with slots in both halves of the data
     - Indices and addresses wrap as the model gives them
   * - ``corner_modulator_every_step``
     - 12 steps with M through both signs, zero and both extremes
     - State after every step
   * - ``corner_count_full``
     - All 16,384 rows, most loaded with one ELIG write each, one step
     - More than 15,000 updates, every ``e'`` through its ``d``, sampled
       rows (section 2.9)
   * - ``corner_cover_report``
     - Nothing
     - Every bin of ``plast.corner`` hit
   * - ``clear_rows_and_traces``
     - Non-zero rows and traces at both ends of each table and in between,
       then CLEAR
     - Eligibility and traces zero, axon and neuron of every row kept

Modes
-----

The tests of ``plast_modes`` change ENABLE, LEARN, STEP, CLEAR and M and
check the state, counters and ERROR after each phase. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Drives
     - Checks
   * - ``enable_stale_flags``
     - Beats of step 10, step 11 with ENABLE clear and beats on every cycle,
       beats of step 12 on other units, step 13. Then ENABLE cleared while a
       step runs.
     - Step 11 answered within 4 cycles, step 12 sees no activity, step 13
       (same bank as step 10) checked with every trace. The step that was
       running completes with ENABLE as sampled.
   * - ``step_write_clears_both_banks``
     - Flags in both banks, then a STEP write with a beat on both taps in
       every cycle across it
     - STEP, counters, the two steps after it with every trace
   * - ``learn_cleared_and_set``
     - Three steps with LEARN clear, LEARN set again, LEARN cleared during
       a step
     - No transfer with LEARN clear while ``e'`` still changes. The
       predicted writes when set, and in the step that was running.
       CNT_UPDATES against the sum of outcomes.
   * - ``clear_between_and_during_steps``
     - CLEAR with flags in both banks, a request raised during CLEAR, beats
       on both taps in every cycle across a CLEAR write, CLEAR written
       during a step
     - Every trace after CLEAR. The request waits with STATUS showing the
       clear phase. Activity after CLEAR reaches the next step. CLEAR in a
       step refused and CTRL kept.
   * - ``modulator_sign_changes``
     - 10 steps with M changing sign and at its extremes, M written from 3
       cycles before to 3 cycles after the request, M written during a step
     - Each step uses M as sampled at its request
   * - ``writes_outstanding_at_done``
     - Three rounds of a step with its write responses held, followed by a
       step of the same rows
     - WB_BUSY with STEPPING clear after ``step_done``, no read of the next
       step while writes await their response, its first AR after the last
       B of the step before

Errors
------

The tests of ``plast_errors`` drive each error of the interface
specification (section 9) and are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Drives
     - Checks
   * - ``late_beats_around_request``
     - Beats of one fixed tag (P on both taps, or P on one and N on the
       other) in every cycle from before a request until after
       ``step_done`` falls
     - Every beat by its handshake cycle against the handshake table, the
       late, out-of-window and recorded counts, ERROR.LATE cleared alone
   * - ``out_of_window_beats``
     - Tags N + 1, N + 2, N - 2 and far ones while idle, during a step and
       with ENABLE clear, with random reserved bits
     - Outcome of every beat, counters, no count with ENABLE clear, exact
       steps afterwards
   * - ``step_protocol_early_drop``
     - ``step_req`` dropped in the drain, the sweep and the trace pass, and
       in a step with ENABLE clear
     - Each step completes with ``step_done`` high for one cycle,
       CNT_ERR_STEP_PROTOCOL
   * - ``step_protocol_waiting_request``
     - ``step_req`` dropped while its request waits for CLEAR and while
       back-to-back CTRL writes hold it
     - No ``step_done``, N unchanged, one protocol error each
   * - ``step_protocol_rise_while_done``
     - ``step_req`` rising in the single cycle of ``step_done`` after an
       early drop, with ENABLE clear and set
     - The rise counted and ignored, the request still high taken in the
       first cycle with ``step_done`` low again
   * - ``axi_read_error_drops_update``
     - SLVERR and DECERR on eight chosen reads, then 25 % of reads in two
       steps
     - No write for those updates, other slots written, CNT_ERR_AXI_READ,
       CNT_WRITES, the sum of outcomes
   * - ``axi_write_error_counted``
     - SLVERR and DECERR on eight chosen writes, then 25 % of writes in two
       steps
     - CNT_ERR_AXI_WRITE, CNT_WRITES, other slots, the sum of outcomes
   * - ``stray_beats``
     - Six stray R and B beats while idle, twelve stray R beats during a
       learning step
     - CNT_ERR_STRAY, the step exact, ERROR.STRAY cleared
   * - ``bus_reset_drops_in_flight``
     - ``axi_rst_n`` for 2 to 9 cycles with 30 reads issued and 4
       outstanding, then a port reset while idle
     - No slot read twice, CNT_ERR_BUS_RESET against the updates neither
       finished nor served, slots old or new, nothing dropped while idle
   * - ``apb_unmapped``
     - Reads and writes of every unmapped gap and its edges with random low
       address bits
     - PSLVERR, zero data, registers unchanged, the last word of each window
       mapped
   * - ``apb_window_refused``
     - Every kind of window access during a step and during CLEAR
     - Refused, no change, staging register kept
   * - ``apb_guarded_writes_refused``
     - STEP, rule and window writes during a step and CLEAR, rule and window
       writes with write responses held
     - Refused, while MODULATOR, CTRL without CLEAR, STEP and window reads
       are taken when allowed
   * - ``apb_clear_refused``
     - CTRL writes with CLEAR during a step and during CLEAR
     - Refused whole, ENABLE and LEARN kept
   * - ``apb_count_above_max``
     - PLASTIC_COUNT writes above 16,384, with reserved bits, and legal ones
     - Refused or taken as the interface specification says

Resets
------

The tests of ``plast_reset`` reset the engine, the port or both in the
middle of a learning step of 600 to 1,500 rows. After an engine reset the
test waits for the port to finish, then sets the block up again with CLEAR
and runs two learning steps checked against the model. The tests are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Drives
     - Checks
   * - ``engine_reset_reads_outstanding``
     - ``rst_n`` alone, three times, with 8 or more reads outstanding and
       ARVALID waiting under AR stalls of 0.4, read latency 20 to 40
     - RREADY and BREADY high through the reset, every R taken, no stray
       count and no error, slots old or new, recovery exact
   * - ``engine_reset_write_half_done``
     - ``rst_n`` alone with writes whose AW was taken and W not, then the
       reverse, then under random stalls on every channel
     - The waiting valid still high 30 cycles after the reset, each write
       finished whole, slots old or new
   * - ``port_reset_mid_step``
     - ``axi_rst_n`` alone for 3 cycles, then for 600 cycles, so that the
       update queue fills and holds the sweep
     - Drops counted, the queued updates served, and in the long case
       ``step_done`` only after the port is back
   * - ``whole_reset_mid_step``
     - Both resets with reads and writes outstanding, twice
     - Nothing outstanding afterwards, no stray or drop count, STEP zero,
       slots old or new
   * - ``reset_random_traffic``
     - Nine resets, three of each kind, at a random point of random traffic
       with random latency and stalls, and with 5 % error responses in about
       half of the engine and whole resets
     - Memory against the model, counters and ERROR, two exact steps after
       each
   * - ``first_cycle_after_engine_reset``
     - In the first cycle after ``rst_n`` alone: an APB access phase whose
       setup fell in reset, or a setup phase, a beat on each tap,
       ``step_req`` and stale R beats
     - PSLVERR and zero data in the second cycle for the unseen setup, the
       write taken with no wait state for the seen one, the beats taken in
       the second cycle, and with the STEP read the request taken in the
       first cycle with ENABLE clear
   * - ``first_cycle_after_port_reset``
     - Stray R and B beats, an APB read, a beat on each tap and ``step_req``
       in the first cycle after ``axi_rst_n`` alone
     - Strays taken in the second cycle and counted, the others taken in
       the first cycle
   * - ``first_cycle_after_whole_reset``
     - An APB setup phase in reset, a beat on each tap, ``step_req`` and a
       stray R in the first cycle after both resets
     - PSLVERR, beats in the second cycle, the request in the first with
       ENABLE clear, the stray counted

Registers
---------

The tests of ``plast_regs`` are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Drives
     - Checks
   * - ``regs_reset_values``
     - Reset from the random start, an engine reset of a block that has
       run, a port reset alone
     - Every reset value, traces and rows kept across the engine reset, the
       staging register cleared, registers kept across the port reset
   * - ``regs_fields``
     - Walking and random values into every RW register, CTRL, the read-only
       registers, ERROR, unaligned addresses
     - Writable bits, W1 bits reading zero, read-only registers unchanged
       with no error, W1C with zero and reserved bits, address bits [1:0]
       ignored
   * - ``regs_table_windows``
     - Every trace of both windows, 1,500 rows through the staging register
     - Read-back, a ROW write alone changes no row, staging kept after a
       commit, no wait state on registers and at most 16 on windows
   * - ``regs_counters_after_run``
     - Two steps with recorded, late and out-of-window beats and 5 % error
       responses, stray beats, refused accesses, an early drop and a port
       reset, then COUNTER_CLEAR
     - Every counter non-zero and exact, every ERROR flag set, the sum of
       outcomes, counters zeroed with the flags and CTRL kept
   * - ``regs_status``
     - STATUS read at each offset from the request, through a step held at
       done, during CLEAR and with write responses held
     - Phases in order, STEPPING with each phase, STEP_CYCLES against the
       ports for each kind of step
   * - ``regs_header``
     - Nothing
     - Every offset, field, window macro and constant of
       ``include/pb_plast_regs.h`` against the register map, and the reset
       values of ID, STATUS and RULE_WEIGHT against the header

Performance
-----------

The tests of ``plast_perf`` are described in section 7.

Protocol cases
--------------

The tests of ``plast_protocol`` are described in section 8.

Tile system test
================

``dv/plast/tb_plast_tile.sv`` wires a neuron engine and a plasticity engine
into one tile, as the interface specification describes it (section 3.1).
The event stream of the neuron engine and its spike stream feed the two taps
through a broadcast that hands each beat to its tap in the first cycle in
which it is offered, and only once. The engine's master reaches the neuron
engine's table port through a one-owner switch shared with a host AXI4
master (cocotbext-axi AxiMaster), which loads and reads the tables. The
switch is not an arbiter. The test gives the port to the host only while the
engine's writer is idle, and the testbench assertions of section 3 hold it
to that. Both blocks share ``step_req``, each has its own APB host and
``step_done``, and the three resets (``core_rst_n``, ``plast_rst_n``,
``plast_axi_rst_n``) are driven together. The file list holds both blocks
and both sets of checkers.

The tile is loaded with neuron profiles and states, synapse lists laid end to
end with the plastic window starting and ending inside a list, and plastic
rows whose axon and neuron match the synapse table. Each step's events are
sent once the engine's writer is idle for that step, and the next request
rises once the neuron engine is idle, so every list fetch falls between two
steps' writes. A held request rises while the ingress is full and the last
event of the step before is still offered, so the engine sees that event
only through the broadcast. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 44 30

   * - Test
     - Drives
     - Checks
   * - ``tile_filelist``
     - Nothing
     - The tile file list holds both blocks and their checkers once each, in
       order
   * - ``tile_learning``
     - Eight learning steps with M 40, -24, 56, 17, -60, 33, -9 and 48,
       the requests after the third and sixth steps held
     - As listed below, and the step time and update rate (section 7)
   * - ``tile_learning_step_wrap``
     - Five learning steps from N 0xFFFD across the step wrap, one request
       held
     - As listed below

Both learning tests check the following:

- Every first-offered beat reaches its tap in that cycle and no other beat
  does, and every tap beat is recorded.
- The activity the engine learns from at each step equals the axons driven
  and the neurons fired at step P by the neuron engine's model.
- Every engine transfer against the engine's model, the read data against
  the model's slot, and the first read of each step after every earlier
  update has had its write response.
- After each step, every eligibility, the traces of the units in use or
  that fired and 16 random ones, STEP, and the slots of the window and 8
  on either side, plastic slots against the engine's model and the others
  against the neuron engine's model.
- At the end, every counter, ERROR and STEP of both blocks, every row and
  trace, the weights, every neuron state and the ring values of the neurons
  in use.

Cover points
============

The testbench has eight cocotb-coverage points. Each test that uses the
environment writes them to ``cover_points.yml`` beside the results file of
its suite. The points, where they are sampled and which test fails on a
missing bin are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 44 36

   * - Point
     - Sampled
     - Failed if a bin is missing
   * - ``plast.corner``
     - By the environment, from the model's corners at each request and
       each slot write, and a change of the sign of M
     - ``corner_cover_report`` for every bin, ``perf_cover_report`` for
       ``count_zero`` and ``count_full``
   * - ``plast.beat``
     - By the environment at each tap handshake
     - ``random_cover_report``
   * - ``plast.axi``
     - By the monitor and the scoreboard
     - ``random_cover_report``, and ``perf_cover_report`` for
       ``reads_16_outstanding``
   * - ``plast.step``
     - By the environment at each request, ``step_done``, reset and CLEAR
     - ``random_cover_report`` except ``engine_reset``, ``port_reset`` and
       ``clear``, ``perf_cover_report`` for ``enabled_step`` and
       ``step_with_updates``
   * - ``plast.error_case``
     - By the tests of ``plast_errors``
     - None, the missing bins are logged
   * - ``plast.mode``
     - By the tests of ``plast_modes``
     - None, the missing bins are logged
   * - ``plast.reset``
     - By the tests of ``plast_reset``
     - None, the missing bins are logged
   * - ``plast.register``
     - By the tests of ``plast_regs``
     - None, the missing bins are logged

The bins of each point are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Point
     - Bins
   * - ``plast.corner``
     - ``elig_rail_high``, ``elig_rail_low``, ``elig_half_positive``,
       ``elig_half_negative``, ``delta_half_positive``,
       ``delta_half_negative``, ``delta_limit_high``, ``delta_limit_low``,
       ``weight_clamp_wmin``, ``weight_clamp_wmax``, ``trace_saturates``,
       ``pre_post_same_row``, ``count_zero``, ``count_one``,
       ``count_full``, ``window_wraps``, ``modulator_positive``,
       ``modulator_negative``, ``modulator_sign_change``
   * - ``plast.beat``
     - ``pre_recorded``, ``post_recorded``, ``pre_late``, ``post_late``,
       ``pre_out_of_window``, ``post_out_of_window``, ``pre_ignored``,
       ``post_ignored``, ``tag_p_in_request_cycle``,
       ``tag_p_after_request_cycle``, ``tag_n_during_step``,
       ``beat_in_done_cycle``, ``both_taps_one_cycle``, ``duplicate_beat``
   * - ``plast.axi``
     - ``read_slverr``, ``read_decerr``, ``write_slverr``,
       ``write_decerr``, ``stray_r``, ``stray_b``,
       ``reads_16_outstanding``, ``writes_16_outstanding``, ``b_held``,
       ``first_read_waits_for_response``, ``upper_slot``, ``lower_slot``,
       ``ar_stalled``, ``aw_stalled``, ``w_stalled``
   * - ``plast.step``
     - ``enabled_step``, ``disabled_step``, ``learn_off_step``,
       ``modulator_zero_step``, ``step_with_updates``, ``step_wraps``,
       ``engine_reset``, ``port_reset``, ``clear``
   * - ``plast.error_case``
     - ``late_pre``, ``late_post``, ``late_both_taps``,
       ``late_after_drain``, ``p_in_request_cycle``, ``old_p_after_done``,
       ``out_of_window_ahead``, ``out_of_window_behind``,
       ``out_of_window_far``, ``out_of_window_while_idle``,
       ``ignored_while_disabled``, ``reserved_bits_ignored``,
       ``protocol_drop_in_drain``, ``protocol_drop_in_sweep``,
       ``protocol_drop_in_trace``, ``protocol_drop_disabled``,
       ``protocol_drop_waiting_clear``, ``protocol_drop_waiting_apb``,
       ``protocol_rise_while_done``, ``axi_read_slverr``,
       ``axi_read_decerr``, ``axi_read_random``, ``axi_write_slverr``,
       ``axi_write_decerr``, ``stray_r_idle``, ``stray_b_idle``,
       ``stray_in_traffic``, ``bus_reset_drop``, ``bus_reset_queue_kept``,
       ``apb_unmapped_read``, ``apb_unmapped_write``,
       ``apb_window_in_step``, ``apb_window_in_clear``,
       ``apb_guarded_in_step``, ``apb_guarded_in_clear``,
       ``apb_guarded_wb_busy``, ``apb_clear_in_step``,
       ``apb_clear_in_clear``, ``apb_count_above_max``,
       ``apb_taken_in_step``, ``apb_taken_wb_busy``
   * - ``plast.mode``
     - ``enable_stale_flags``, ``disabled_step_at_once``,
       ``beats_while_disabled``, ``step_write_both_banks``,
       ``step_write_beat_in_access``, ``learn_off_traffic``,
       ``learn_on_again``, ``clear_between_steps``, ``clear_holds_request``,
       ``clear_refused_in_step``, ``clear_beat_in_access``,
       ``modulator_sign_change``, ``modulator_extremes``,
       ``modulator_written_in_step``, ``step_done_writes_outstanding``,
       ``first_read_after_last_b``, ``enable_cleared_in_step``
   * - ``plast.reset``
     - ``engine_reads_outstanding``, ``engine_aw_before_w``,
       ``engine_w_before_aw``, ``engine_arvalid_held``, ``engine_stale_r``,
       ``engine_stale_b``, ``port_mid_step``, ``port_queue_full``,
       ``both_mid_step``, ``first_cycle_apb_setup_in_reset``,
       ``first_cycle_apb_setup``, ``first_cycle_beats``,
       ``first_cycle_step_req``, ``first_cycle_axi``, ``random_traffic``,
       ``random_start``
   * - ``plast.register``
     - ``reset_values``, ``rw_fields``, ``reserved_bits``,
       ``read_only_ignored``, ``w1_reads_zero``, ``w1c_error``,
       ``w1c_zero_keeps``, ``address_low_bits``, ``x_window``,
       ``y_window``, ``row_staging``, ``row_commit``, ``row_write_alone``,
       ``staging_after_reset``, ``window_wait_states``,
       ``counters_after_run``, ``counter_clear``, ``status_idle``,
       ``status_stepping``, ``status_clearing``, ``status_wb_busy``,
       ``status_phase_drain``, ``status_phase_sweep``,
       ``status_phase_trace``, ``status_phase_done``,
       ``status_phase_clear``, ``step_cycles``, ``header``

Several bins of the control points are hit only when the case happened, for
example ``step_write_beat_in_access`` and ``clear_beat_in_access``, which
record a beat in the access cycle of the write, and ``bus_reset_queue_kept``.
Others are hit by the test that drives the case whether or not the case
occurred, for example ``engine_arvalid_held``.

The checkers also carry the cover properties listed below. No target counts
them for this block yet.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Checker
     - Cover properties
   * - ``pb_plast_tap_chk``
     - ``c_both_late``, ``c_both_out_of_window``, ``c_beats_back_to_back``,
       ``c_ignored_while_disabled``, ``c_drain_waits``,
       ``c_clear_meets_pre_set``, ``c_clear_meets_post_set``,
       ``c_flag_already_set``, ``c_lookup_hit``
   * - ``pb_plast_seq_chk``
     - ``c_disabled_step``, ``c_enabled_step_done``,
       ``c_drain_two_cycles``, ``c_sweep_done_at_start``, ``c_early_drop``,
       ``c_rise_while_done``, ``c_request_held_by_apb``,
       ``c_request_waits_for_clear``, ``c_request_after_done_falls``,
       ``c_step_write``, ``c_clear_done_together``
   * - ``pb_plast_sweep_chk``
     - ``c_credit_stall``, ``c_stall_released``, ``c_delta_max``,
       ``c_delta_min``, ``c_elig_max``, ``c_elig_min``, ``c_empty_sweep``,
       ``c_full_sweep``, ``c_pop_and_return``, ``c_window_read``,
       ``c_window_write``, ``c_clear_done``
   * - ``pb_plast_trace_chk``
     - ``c_pass_done``, ``c_pass_saturates``, ``c_pass_all_fired``,
       ``c_clear_done``, ``c_lookup_every_cycle``,
       ``c_win_write_then_read``, ``c_win_y``
   * - ``pb_plast_wb_chk``
     - ``c_reads_max``, ``c_writes_max``, ``c_stray_read``,
       ``c_stray_write``, ``c_drop_by_port_reset``,
       ``c_engine_reset_aw_without_w``, ``c_engine_reset_reads_out``

Performance measurements
========================

Each figure of the interface specification's performance section (section
11) is measured at the ports and registers, compared with its target and
printed as a ``figure:`` line. A missed target fails the test. The figures
themselves are given in the README, and ``make test SUITE=plast_perf`` and
``make test SUITE=plast_tile`` reproduce them. The measurements are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 26 24 50

   * - Figure
     - Test
     - Measurement
   * - Each tap
     - ``perf_taps``
     - Both taps offered a beat in every cycle through reset. No beat may be
       taken in the first cycle after reset, and the beats taken in each of
       the next 1,000 cycles are counted.
   * - Trace pass
     - ``perf_sweep_and_trace_pass``
     - STEP_CYCLES of a step with PLASTIC_COUNT 0 and M zero
   * - Step of 2,048 rows and of 16,384 rows
     - ``perf_sweep_and_trace_pass``
     - STEP_CYCLES with PLASTIC_COUNT 2,048 and 16,384, M zero. Each
       STEP_CYCLES read must equal the cycles from the request to
       ``step_done`` seen at the ports.
   * - Sweep
     - ``perf_sweep_and_trace_pass``
     - 16,384 divided by the difference of the STEP_CYCLES of 16,384 rows
       and of 0 rows. No read may be issued with M zero.
   * - Updates
     - ``perf_updates``
     - Every axon fires at one step and every neuron at the next, with a
       rule under which all 16,384 rows give ``d`` = 255. The memory answers
       each read 16 cycles after its AR handshake and takes a beat in every
       cycle on every channel. Cycles from the first AR handshake to the
       last B handshake, inclusive, and B handshakes per cycle over them.
       Every write is checked against the model.
   * - Tile step time
     - ``tile_learning``
     - The longest time from ``step_req`` rising to the later
       ``step_done`` among the steps whose request found the table port
       with the engine. Reported, no target.
   * - Tile update rate
     - ``tile_learning``
     - Updates of all learning steps divided by the sum, over those steps,
       of the cycles from the first AR handshake to the last B handshake.
       Reported, no target.

The measurements of ``plast_perf`` start from the random start state, on
which they do not depend. ``perf_cover_report`` fails if any of the five
bins that the figures rely on (an empty and a full window, an enabled step,
a step with updates and 16 reads outstanding) was not reached.

Protocol model counterexamples
==============================

The counterexamples of the plasticity engine's protocol model (Phoebe-SNN:
protocol models, section 4.5) and the tests that cover them are listed
below. L-1, L-3, L-4, L-5 and L-6 each have a directed test in
``plast_protocol``, which drives the stimulus of the case at the cycle the
model gives. L-2, L-7 and L-8 are covered by tests of the other suites.

.. list-table::
   :header-rows: 1
   :widths: 8 30 62

   * - Case
     - Test
     - What the test covers
   * - L-1
     - ``write_pending_across_engine_reset`` (``plast_protocol``)
     - A write whose AWVALID and WVALID are up while AWREADY and WREADY are
       held low, across an engine reset. AW and W are taken 200 cycles
       after the reset and B is held 150 cycles more. Software sets the
       block up again, retrying each guarded write until it is taken, and
       runs a step that updates the same slot. Checks that every guarded
       write is refused until the old B, that the held write lands whole
       with its own data, that the new ARVALID rises after the old B, and
       that the slot holds both updates.
   * - L-2
     - ``step_write_clears_both_banks`` (``plast_modes``)
     - A STEP write with a beat on both taps in every cycle, the access
       cycle included, and the steps after it checked with every trace. The
       write gives N a new value of the same parity, not the current value.
   * - L-3
     - ``request_after_step_write`` (``plast_protocol``)
     - A STEP write with ``step_req`` raised in its setup phase, so the
       request is taken in the cycle after the access phase, and one pre
       beat tagged P in exactly that cycle. Checks the request cycle, the
       beat recorded against the new N, CNT_PRE, and every row and trace
       after the step.
   * - L-4
     - ``disabled_step_clears_access_beat`` (``plast_protocol``),
       ``enable_stale_flags`` (``plast_modes``)
     - A CTRL write that clears ENABLE, with a pre beat tagged P in its
       access cycle and the request taken in the next cycle, then ENABLE
       set and two steps. Checks the beat recorded with the old ENABLE, the
       disabled step, and the rows and traces of both later steps, every
       trace after the second, which shares the beat's bank.
   * - L-5
     - ``port_reset_one_cycle`` (``plast_protocol``),
       ``port_reset_mid_step`` (``plast_reset``),
       ``bus_reset_drops_in_flight`` (``plast_errors``),
       ``reset_random_traffic``
     - ``axi_rst_n`` low for one edge in three rounds (reads outstanding,
       ARVALID waiting, writes waiting on W). In each round at least 8
       updates wait in the update queue, as shown by CNT_UPDATES read
       beside the pulse. Checks the drop count, at most three updates
       dropped without an AR handshake, every queued update served once,
       no write after the pulse for a dropped update, no stray count, and
       every slot. A slot whose read never returned must keep its old
       value. The other tests hold the port reset for 2 to 600 cycles.
   * - L-6
     - ``read_error_before_next_step`` (``plast_protocol``),
       ``writes_outstanding_at_done`` (``plast_modes``)
     - Two steps over the same two slots, with write responses held and the
       first step's read of one slot answered with SLVERR. This runs once
       with the error on the first update and once on the second. Checks
       that the second step makes no read while B is held, that its first
       ARVALID rises after the first step's last B, and that both slots
       match the model.
   * - L-7
     - ``engine_reset_reads_outstanding`` (``plast_reset``)
     - Engine reset asserted at the edge after a cycle in which ARVALID
       waits for ARREADY, under random AR stalls. The monitor and the
       checkers require ARVALID to stay up, and the R beat is discarded
       with no error.
   * - L-8
     - ``engine_reset_reads_outstanding`` (``plast_reset``),
       ``first_cycle_after_engine_reset``
     - Engine reset with 6 or more reads outstanding. Every R beat taken,
       CNT_ERR_STRAY and ERROR zero, the steps after it exact.

Every counterexample now has a test that drives its stimulus. L-1 is not
reached in the form the model gives, because an engine reset leaves
PLASTIC_COUNT at zero and the window writes are refused while STATUS.WB_BUSY
is set. No update can therefore be queued before the old write's B, and the
test checks those refusals as well as the order at the port.

Mutants
=======

Rows m63 to m92 of the mutant table ``mutants/mutants.tsv`` hold the
engine's 30 one-line faults, 15 in control lines and 15 in data lines. They
are deliberate test bugs, applied only to copies of the repository to show
that the tests catch them, and never part of the product.
``make mutants`` applies each fault to its own copy of the repository and
runs the test named in its row, and the fault counts as caught only when
that test fails. A failed assertion of a bound checker and the testbench's
cycle limit both fail a test, while a build error or the suite's time-out
does not. Each row names the test of its unit's suite that catches the fault
in the shortest run, found by running the suite's tests against the fault
one at a time, shortest first.

The outcome for each unit is listed below.

.. list-table::
   :header-rows: 1
   :widths: 16 16 16 10 22 20

   * - Unit
     - Suite
     - Rows
     - Caught
     - Proved equivalent
     - Waived
   * - ``plast_tap``
     - ``plast_modes``
     - m63 to m67
     - 5
     - none
     - none
   * - ``plast_seq``
     - ``plast_modes``
     - m68 to m71
     - 4
     - none
     - none
   * - ``plast_trace``
     - ``plast_corners``
     - m72, m73
     - 2
     - none
     - none
   * - ``plast_sweep``
     - ``plast_corners``
     - m74 to m80
     - 5
     - m74, m75
     - none
   * - ``plast_wb``
     - ``plast_reset``
     - m81 to m86
     - 4
     - m84, m85
     - none
   * - ``plast_regs``
     - ``plast_regs``
     - m87 to m92
     - 5
     - none
     - m87

The 30 rows take about 7 minutes with three jobs, most of it in the whole
``plast_reset`` suite, which the equivalent rows m84 and m85 run. Most faults
of the taps and the sequencer stop the run through a bound checker within
``writes_outstanding_at_done``. Mutant m77 counts the sweep's
CLEAR address down, so that CLEAR zeroes only the first and the last word of
each plastic table bank. No corner test read the table back after CLEAR, so
``clear_rows_and_traces`` (section 4.3) was added to ``plast_corners``. It
checks CLEAR against the model as the interface specification gives it
(Phoebe-SNN plasticity engine: interface, section 8.4). Mutant m87 is waived
for the reason given in Phoebe-SNN: known issues, section 3.

The proofs of the four equivalent faults are listed below, with their run
times in ``make mutants-equiv`` on two cores.

.. list-table::
   :header-rows: 1
   :widths: 10 30 44 16

   * - Mutant
     - Design under proof
     - Reason for equivalence
     - Run time
   * - m74, m75
     - ``pb_plast`` with the fault, its taps, trace unit, writer and macros
       cut, in SymbiYosys
     - The sweep's busy signal is read only by the table window's issue,
       where it meets the window request. A window access is refused while
       a step runs and holds step requests in its setup and access phases,
       so a window request never meets a row in the sweep pipeline and the
       terms that the faults drop are zero whenever they could be seen.
     - a few seconds each
   * - m84
     - ``pb_plast_wb`` with its port, in eqy
     - The clamp gives WMAX for a floored sum above WMAX, and the mutant
       also for a sum equal to WMAX, where the sum taken as a weight is WMAX
       as well.
     - about 1 min
   * - m85
     - ``pb_plast_wb`` with its port, in eqy
     - A flight entry's skip flag is read only while the entry is done. The
       read issue that sets the mutant's flag also clears the done flag, and
       the returning read writes both.
     - about 1 min

Each proof is unbounded. For m84 and m85 eqy splits the RTL and the mutant
at the signals whose names match and proves each part by induction. The
done and skip flags of m85 differ on entries that are not done, so they are
left unmatched, and the two parts that read them are proved by PDR. PDR
starts from initial values, so both flag arrays start at zero, their reset
value. eqy cannot prove m74 and m75, because it cuts every matched flop and
the invariant they need links the register file, the sequencer and the
sweep. They are proved with SymbiYosys on the mutant alone. An assertion
bound into the sweep states that no window request meets a row in the sweep
pipeline, with the busy terms taken from the flops rather than from the
faulty signal, and PDR proves it from a reset in the first cycle with every
other input free.

``python3 mutants/equiv.py --control`` also runs each proof on a control,
which must be refuted. For m74 and m75 the fault is kept and window accesses
are no longer refused during a step. For m84 the clamp compares against one
below WMAX. For m85 the fault is kept and the done flag is also set when the
read is issued.

Not verified
============

The following is not verified for this block.

- EXOKAY responses. The memory model does not return them.
- Line and branch coverage, which ``make coverage`` does not yet measure
  for this block. The cover properties of its checkers are not counted and
  the four control cover points fail no test.
- Formal proofs. None are written for this block.
- Netlist simulation and equivalence of the synthesized or routed netlist.
- Parameters other than the defaults (``AXI_ID_W`` 4, ``AXI_ADDR_W`` 32).
- Stray B beats during traffic. The memory model sends a stray B only while
  no write is open on AW, W or B, and a stray R only while no read is
  outstanding, so the stray beats in traffic are R beats between reads.
- A write answered with an error that the memory stores anyway, since the
  memory model does not store such a write.
- The bound on updates dropped without an AR handshake at a port reset,
  outside ``port_reset_one_cycle``. That test allows three (one whose
  ARVALID has risen and two behind it). The other port reset tests allow up
  to four updates at the head of the queue to be dropped, and check the drop
  count against the updates that were neither finished nor served.
- The content of the tables kept across an engine reset in mid-step. After
  every such reset the tests run CLEAR and load the tables again.
- In the tile, a list fetch of the neuron engine that meets an update of
  the same slot, error responses, resets after the start, and sharing of
  the table port by an arbiter.
