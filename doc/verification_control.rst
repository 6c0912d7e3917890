=====================================================
Phoebe-SNN neuron engine: register, reset and errors
=====================================================

.. sectnum::

Three top-level suites check what software and the system see of the block's
control: the APB registers, a reset of the block in mid-traffic, and every row
of the error table of the interface specification. They drive ``pb_core``
through its own ports with the testbench and the reference model described
in the verification document, and take every expected value from the model
or from the specification's own rules.

Testbench additions
===================

Drivers
-------

The suites replace or bypass two drivers of the top-level testbench, because
their checks need cycle-exact control of the ports. The additions are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 24 76

   * - Component
     - Behaviour
   * - APB host
     - Replaces the cocotbext-apb host with the same read and write calls.
       Records the wait states of every access. Every access other than a
       PROFILE_HI write must complete without a wait state. PSLVERR is
       checked against the expectation of each access. An access asked for
       in reset starts its setup phase in the first cycle after it.
   * - Raw AXI4 host
     - Builds bursts that the cocotbext master refuses (reserved burst type,
       malformed WRAP, sizes above the bus) and bursts cut by a reset. It
       takes the five channels by holding the master's channel drivers in
       reset, and hands them back afterwards.
   * - Scoreboard with allowed outcomes
     - A step may be given several models, one for each outcome that the
       specification allows. Its spikes must match one of them in full, and
       the scoreboard then follows that model.

Outcome of a reset
------------------

After a reset the registers must read their reset values while the sweep
runs, STATUS must read 0x2 at the first read, and SWEEP_BUSY must clear
between 124 and 144 cycles after the release (the specification gives 128
cycles). The ring must read zero. A table slot that no transfer was writing
must keep its value exactly.

A reset inside an AXI4 write burst or a neuron phase can leave a slot with
either its old value or, if its beat was accepted, its new value. Slots that
hold neither must lie in one memory word per memory (an axon pair, a synapse
row, or a neuron pair of one lane), and their reserved bits must read zero.
The model then takes the values read, because every one of them is allowed.

Register tests
==============

Suite ``top_regs`` runs the tests below, with a random start state.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``test_reset_values``
     - Every register and all 32 profile words at their reset values during
       the sweep, the sweep length, address bits [1:0] ignored on reads and
       writes. Every writable register, the counters and the error flags
       changed, then a second reset and the same checks.
   * - ``test_access_types``
     - Writes of ones, zeros and random values to every read-only register
       are ignored without PSLVERR. CTRL reads back ENABLE only (W1 fields
       and reserved bits read zero), STEP holds 16 bits, PROFILE_LO 32 and
       PROFILE_HI 13. A PROFILE_LO write alone leaves the committed profile,
       and the staging register is shared by all profiles.
   * - ``test_error_w1c``
     - Each ERROR flag set by its own cause in bit order, then writes of
       zero and of the reserved bits, each flag cleared alone in random
       order, and one flag set again.
   * - ``test_apb_unmapped``
     - Every unmapped word address from 0x000 to 0xFFC with random low
       address bits: a read returns zero with PSLVERR, a write of ones or
       random data answers PSLVERR. Every mapped register and profile is
       compared with the model after each batch of 96 addresses.
   * - ``test_counters``
     - 42 events queued while ENABLE is clear on striped lists, a hot neuron
       and four hot neurons in four banks, then CNT_RETIRED read every second
       cycle while they drain. 150 events back to back with every outcome,
       700 neurons firing in three steps (one with an early drop) under
       egress backpressure, and lists with end-of-list errors. Every counter
       is compared with the model.
   * - ``test_counter_clear``
     - COUNTER_CLEAR with ENABLE kept and with ENABLE clear. Only the seven
       counters change, PHASE_CYCLES, STEP, ERROR and the profiles keep their
       values, and counting goes on from zero.
   * - ``test_step_write``
     - STEP writes while idle move the event window, and a STEP read in the
       transfer right after a write returns the written value. A write while a
       request waits for ENABLE is taken, and the step then runs with the new
       N (spike beats carry 0xFFFF and N wraps to 0). A write in a phase is
       refused.
   * - ``test_phase_cycles``
     - A quiet step, a step with the egress held off and a step under
       traffic. STATUS is read every second cycle, and PHASE_CYCLES must lie
       within one cycle of the range that the samples of STATUS.PHASE
       allow. It ignores writes and holds its value between phases.
   * - ``test_status_over_step``
     - STATUS read every second cycle over a step with a long drain and the
       egress held off. PHASE only with STEPPING, never IDLE with STEPPING,
       one run of each, STEPPING from the request until ``step_done``
       falls, IDLE once the step is over, and IDLE clear while an event is
       queued with ENABLE clear. An accepted ring clear shows SWEEP_BUSY for
       the sweep length, and a ring read issued during it waits and returns
       zero.
   * - ``test_profile_commit_atomic``
     - A threshold change from 0x0FFFFF to 0x100000 on the profile of 25
       probe neurons, whose membranes make each mixture of the two halves
       fire a different set. The request rises from 10 cycles after the
       PROFILE_HI write starts to 2 cycles before it, then both halves are
       written in a phase, the high half alone in a phase, and both halves
       during a drain. The phase must use the old or the new profile in
       full, as STATUS.PROFILE_PENDING read after the write says, and the
       membranes must match.
   * - ``test_profile_second_commit_held``
     - With a commit pending in a phase and the egress held off, a
       PROFILE_LO write completes at once and a second PROFILE_HI write is
       held until the first commit. It must complete before ``step_done``
       rises, with STATUS showing neither PHASE nor PROFILE_PENDING. Both
       profiles then read the values written.

Reset tests
===========

Suite ``top_reset`` runs the tests below with a random start state, and
suite ``top_reset_x`` runs them again from unknown values. Each test loads
all neuron states, four profiles and 25 lists, asserts ``rst_n`` between two
clock edges at the point given, checks the outcome of section 1.2, and then
runs a normal step checked against the model. The port monitor checks that
every ready and valid output of the block is low in every reset cycle, and
that every ready is low in the first cycle after reset.

Every test other than the three held APB tests and the second reset in the
first cycle offers an event beat, an AXI4 write of a spare axon, an AXI4 read,
an APB access and ``step_req`` in the first cycle after its reset. The offers
are made in reset and held through the release, or made at the release, chosen
at random except where given below. Each stream and AXI4 valid is held until
an edge samples its ready high, which must not be the first edge after the
release. The APB setup phase is sampled at that first edge and its access
phase must complete at the second edge without PSLVERR. The event, the written
axon, the read data and the APB access are then checked against the model.
Unless the APB access writes ENABLE, the AXI4 read goes to the ring at random,
and must then wait for the sweep and return zero.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Test
     - Point of the reset
   * - ``test_reset_during_accumulation``
     - 80 events and a list of 3,000 synapses in flight, events offered
   * - ``test_reset_during_phase``
     - 0 to 500 cycles into a phase, ``step_req`` held high through the
       reset and taken as a request once ENABLE is set again
   * - ``test_reset_in_axi_write_burst``
     - Inside a 256-beat burst of neuron states and a 128-beat burst of
       synapse entries, with the next beat offered
   * - ``test_reset_in_axi_read_burst``
     - Inside a 256-beat read with RREADY stalls. No read data or write
       response may follow the reset.
   * - ``test_reset_in_apb_access``
     - In the setup cycle and in the access cycle of writes to STEP, CTRL
       and PROFILE_HI and of a read, with the access held for one reset
       cycle and the offers of the first cycle made in reset
   * - ``test_reset_apb_write_held``
     - A write of STEP, CTRL.ENABLE and PROFILE_HI whose setup phase is
       sampled at the one edge of a one-cycle reset, in the last cycle of a
       longer reset, earlier in it, and at the edge before it (the reset
       then arrives in the access phase), with PSEL and PENABLE held high
       after the release. It must end at the second edge after the release
       with PSLVERR, and a read of the register set up in the next cycle
       must complete normally with the model's value. A STEP write and read, and every register and profile
       after the sweep, must then match the model.
   * - ``test_reset_apb_read_held``
     - The same with reads of ID and STATUS, which must return zero with
       PSLVERR.
   * - ``test_reset_apb_commit_held``
     - In a phase, a PROFILE_HI write whose commit is pending and a second
       PROFILE_HI write held with PREADY low, when reset arrives. The held
       write must end at the second edge after the release with PSLVERR,
       and both profiles must read zero.
   * - ``test_reset_step_request``, ``test_reset_step_drain``,
       ``test_reset_step_done_high``, ``test_reset_step_req_dropped``
     - One cycle after ``step_req`` rises, during a drain, while
       ``step_done`` is high, and in the cycle after ``step_req`` falls
   * - ``test_reset_egress_backpressured``
     - With every neuron firing and ``m_axis_spk_tready`` low. No spike beat
       may follow the reset.
   * - ``test_first_cycle_after_reset``
     - Three resets with no traffic: offers held through the reset with an
       APB read of STATUS, then offers made at the release with an APB write
       of PROFILE_HI[15] and with an APB write of ENABLE. The request must
       wait for the end of the sweep.
   * - ``test_reset_in_first_cycle``
     - A second reset in the first cycle after a reset, with the offers made
       at the first release and held through both. The PROFILE_HI write
       whose setup phase was seen in that cycle must end with PSLVERR and no
       effect, and every other offer must complete after the second release.

Error tests
===========

Suite ``top_errors`` runs one directed test for each row of the error table,
with a random start state. Each checks its counter, its ERROR flag and the
ring against the model. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Test
     - Stimulus and checks
   * - ``test_late_events``
     - Tag N-1 behind tag N, again after a STEP write of the same N (which
       reopens the window), and after the drain of step N.
   * - ``test_out_of_window_events``
     - Tags N+1 to N+16, N+0x8000, N-2 to N-16 and N-0x7FFF at N = 0x0000,
       0xFFFF, 0x8000 and 0x7FF0, with the reserved beat bits [15:12] set on
       every second event.
   * - ``test_list_length_zero``
     - An empty list whose base points at another list, between events on
       that list, and as the only traffic before a step.
   * - ``test_end_of_list_errors``
     - End-of-list bit missing, set early, both, and on every entry, at all
       four alignments, and lists that share entries. 120 events.
   * - ``test_list_wraps``
     - Lists over synapse index 65,535 from bases 65,500 to 65,535.
   * - ``test_step_req_early_drop``
     - ``step_req`` dropped before it is acted on (no step may run), during
       a drain, during a phase and while the egress is held off. The step
       completes with ``step_done`` high for one cycle.
   * - ``test_step_req_rise_while_done``
     - ``step_req`` low for one edge while ``step_done`` is high, and a rise
       in the single ``step_done`` cycle after an early drop. A second step
       must follow.
   * - ``test_ring_clear_refused``
     - RING_CLEAR while enabled, in a phase (with ENABLE cleared by the same
       write), with events queued behind ENABLE and with a 3,000-synapse
       list in flight. The ring must keep its charge, then a normal step and
       an allowed clear.
   * - ``test_step_write_while_stepping``
     - STEP writes during a drain, a phase and with ``step_done`` high, then
       events classified against the N that the step left.
   * - ``test_step_write_delay16_in_flight``
     - A 4,095-entry list into bank 2 and behind it 24 delay-16 weights
       tagged N into the same bank, then a STEP write of N+2 within 100
       cycles of the first event. The write must be refused, STEP must read
       N in the next transfer and ERROR.STEP_WRITE must be set. Over the
       next 17 steps every charge and spike must match the model, with the
       delay-16 weights firing at step N+16.
   * - ``test_step_write_event_and_queue``
     - A STEP write of N+3 with a 4,095-entry list queued in bank 1, and from
       idle with one event accepted in the cycle after the access phase.
       Both writes must be refused, with N, the counters and the ring
       unchanged, and later events must be classified against the old N.
   * - ``test_step_write_idle``
     - A STEP write of N+7 with STATUS.IDLE read set and events offered so
       that the first is accepted in the second cycle after the access
       phase. The write must be taken, and these events must be classified
       against the new N.
   * - ``test_axi_slverr``
     - Ring writes of every size and burst type, WRAP of 3, 5 and 32 beats,
       WRAP from unaligned starts, the reserved burst type and sizes of 16
       to 128 bytes. Every beat answers SLVERR, reads return zero with
       RLAST on the last beat, and no neuron state or ring value changes.
   * - ``test_axi_decerr``
     - Reads and writes at both ends and in the middle of each unmapped
       range. The table slots that a decode ignoring high address bits
       would reach keep their values.
   * - ``test_apb_pslverr``
     - Reads and writes of ones at unmapped addresses, with every mapped
       register compared with the model after each.

Cover points
============

The three cover points below are sampled by these tests, next to the
top-level points of the verification document. The last test of each suite
prints every bin with its hit count and fails if a bin of its own point was
never hit.

.. list-table::
   :header-rows: 1
   :widths: 20 14 66

   * - Point
     - Suite
     - Bins
   * - ``control.register``
     - ``top_regs``
     - Reset value of each register, writes to read-only registers,
       reserved bits, low address bits, accesses without wait states, each
       CTRL field, each STATUS and ERROR field seen set, W1C, STEP written
       idle and with a request waiting and refused, PHASE_CYCLES bracketed,
       profile staging and each commit case, each counter counting, and
       CNT_RETIRED rising by more than one and more than three per cycle
   * - ``control.reset``
     - ``top_reset``
     - Each reset point of section 3, each port in the first cycle with the
       offers made in reset and at the release, a ring read in the first
       cycle, an APB read and write whose setup phase fell in reset or which
       was waiting when reset arrived, one whose access phase also began in
       reset, a write held by a pending commit, a normal access after such a
       cut one, and a second reset in the first cycle after a reset
   * - ``control.error``
     - ``top_errors``
     - Each case of section 4, with each unmapped AXI4 range and each
       point of an early drop, a refused ring clear and a refused STEP write

Results
=======

The last runs of the four suites, with the bound checkers compiled in, gave
the results below. Verilator starts ``top_reset_x`` from zeros, since it has
no unknown values. Expected failures are listed as such in their suite
files, with the reason. The run times of the register and reset suites are
cocotb's totals without the build, rounded up.

.. list-table::
   :header-rows: 1
   :widths: 22 18 12 12 18 18

   * - Suite
     - Simulator
     - Tests
     - Passed
     - Expected failures
     - Run time
   * - ``top_regs``
     - simulator of record
     - 12
     - 12
     - 0
     - 1 minute
   * - ``top_regs``
     - Verilator
     - 12
     - 12
     - 0
     - 1 minute
   * - ``top_errors``
     - simulator of record
     - 13
     - 13
     - 0
     - 2 minutes
   * - ``top_errors``
     - Verilator
     - 13
     - 13
     - 0
     - 3 minutes
   * - ``top_reset``
     - simulator of record
     - 16
     - 16
     - 0
     - 2 minutes
   * - ``top_reset``
     - Verilator
     - 16
     - 16
     - 0
     - 2 minutes
   * - ``top_reset_x``
     - simulator of record
     - 16
     - 16
     - 0
     - 2 minutes
   * - ``top_reset_x``
     - Verilator
     - 16
     - 16
     - 0
     - 2 minutes

The specification's section on reset now requires every ready to be low in
the first cycle after reset and an APB access set up in reset to answer
PSLVERR. Against the design before that change, every reset test failed on
the event, AW, W and AR readies high in the first cycle, and the held APB
accesses completed without PSLVERR. With the ready flops and the APB answer
in place, every reset test passes, and each first-cycle offer is taken at the
second edge after the release.

The measured sweep showed SWEEP_BUSY from the 4th to the 130th cycle after
the reset release or the ring clear write, and PHASE_CYCLES read 522 with
STATUS.PHASE allowing 521 to 523. In the raced profile commits the phase
used the old profile when the request rose one or more cycles before the
PROFILE_HI write started, and the new one otherwise, in full both times.

The following were not run. No counter was taken beyond its 32-bit range
and PHASE_CYCLES was not taken to its saturation at 65,535, because neither
is reachable in a suite of a few minutes. No AXI4 burst mixed OKAY and error
beats, because every region boundary is 4 KB aligned and a legal burst never
crosses one.

Running
=======

``python3 dv/run.py --suite top_regs`` runs one suite, and ``make test
SUITE='top_*'`` runs every top-level suite. The last test of each suite
prints its cover points.
