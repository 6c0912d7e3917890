==============================================
Phoebe-SNN neuron engine: ring bank testbench
==============================================

.. sectnum::

The ring bank is the one unit in which the read-modify-write pipeline, the
wrap stage, the Clear walk, the sweep and ring reads all meet on the same
macro words, so it has a testbench of its own. The testbench drives one
``pb_ring_bank`` with its bound checker compiled in. Each test draws the bank
index (0 to 3) whose neurons it sends, because the bank must ignore the low
two bits of the neuron number. Expected values come from the bank model
``dv/unit/ring_bank/bank_model.py``, which is written from the interface
specification and the design document and never from the RTL.

Testbench
=========

Components
----------

The bench replaces every unit around the bank. Its components are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 20 30 50

   * - Component
     - Signals
     - Behaviour
   * - Router head driver
     - ``router_bank_valid``, ``router_bank_head``, ``bank_router_pop``
     - A 32-entry queue fed from the stimulus at up to four entries a cycle.
       It shows the four oldest entries contiguous from entry 0, fills the
       invalid places with random bits and removes what the bank pops in the
       same cycle. Each test sets the refill rate, and some starve the queue
       for random stretches.
   * - Sequencer stub
     - ``seq_bank_step``, ``seq_bank_phase_start``, ``seq_bank_step_inc``,
       ``seq_bank_sweep_start``
     - Counts contributions of epoch ``(N - 1) mod 2`` with the bank's own
       retirements and starts the phase one to three cycles after the last
       one, most often in the very next cycle. Raises the step increment 4
       to 40 cycles after the last charge word, with ``seq_bank_step`` moving
       in the same cycle. Changes N by a STEP write only while the datapath
       is empty, and starts a sweep only then.
   * - Lane monitor
     - ``bank_lane_charge_valid``, ``bank_lane_charge``
     - Expects one word per Clear, in word order, and compares it with the
       model.
   * - Table-port driver
     - ``tport_ring_req``, ``tport_ring_addr``, ``ring_tport_gnt``,
       ``ring_tport_rvalid``, ``ring_tport_rdata``
     - Holds each request until it is granted. Issues random reads at a rate
       set by the test, and reads every word of the ring at chosen points.
   * - Retire counter
     - ``bank_seq_retire``
     - Sums the retirements of each epoch.

Every output is sampled in the read-only phase of each cycle. The events of a
cycle reach the model in a fixed order: the sequencer pulses, the Clear due in
that cycle, then the entries popped, head first. The inputs of the next cycle
are driven just after the rising edge.

Stimulus rules
--------------

The stimulus keeps to the order that the ingress and the router give the
bank, so that the model's outcome is the only one the specification allows.
The model refuses a contribution that breaks these rules, which makes a wrong
test fail rather than pass.

* Every contribution carries tag N-1 or N against the N of the cycle in which
  the bank takes it.
* Since N last changed, no contribution of tag N-1 follows one of tag N,
  because an event tagged N-1 is late once one tagged N has been accepted.
* No contribution of tag N-1 reaches the bank after the phase of step N has
  started.
* STEP is written only while the wrap stage is empty.

Reference model
===============

The model holds 16 slots and the wrap stage, each 128 words of four 16-bit
charges, together with N mod 16 and the clear pointer. Every contribution is
applied when the bank pops it, as one saturating addition, in pop order. A
contribution with delay 16 and epoch ``N mod 2`` goes to the stage while the
clear pointer has not passed its word, and to its slot otherwise. The Clear of
word ``w`` is due in cycle ``P + 1 + 4w``, where ``P`` is the cycle of
``seq_bank_phase_start``. It hands the lane the slot word, moves the stage word
into the slot and zeroes the stage word. The step increment returns the clear
pointer to zero and requires the stage to be empty. The sweep zeroes all 17
macros. Combined groups need no model of their own, because the
specification requires exactly the result of applying the members one at a
time.

The specification leaves two outcomes free, and the checks accept every
allowed outcome and no other.

* A ring read returns the content of its word at some cycle between the
  request and the read data. The model keeps the history of every word and
  accepts any value the word held from 16 cycles before the request to the
  read data. The 16 cycles cover the time from a pop to its macro write.
* A delay-16 contribution that meets the Clear of its own word may land in
  the stage or in the slot. Both give the same charge word and the same slot
  content after the Clear, so only a ring read can tell them apart. The model
  therefore also accepts, as slot content at the Clear, every value the stage
  word held in the 16 cycles before it.

The self-tests run with ``python3 -m pytest dv/unit/ring_bank`` outside the
simulator. They check the field layout of ``pb_contrib_t``, the composed clamp
triples of the architecture against the chain of saturating additions for
20,000 random groups, the stage and Clear rules, the cases of the design
review, the stimulus rules, the read window, and 40 random steps against an
oracle that sums charge by neuron and due step.

Checks
======

The checks and their limits are listed below. The limits of 16 and 32 cycles
are the bench's own bounds, set well above the pipeline length to catch lost
or stuck work. The others are the specification's.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Check
     - Rule
   * - Pop
     - Never more than the valid entries. None from the cycle after reset
       until the sweep has ended, and none during a commanded sweep. A
       delay-16 entry of epoch ``N mod 2`` is never taken in the cycle of a
       Clear issue, because an accumulate to the stage or to slot ``N mod 16``
       waits one cycle for the Clear (decision R2 of the protocol models).
   * - Reset
     - While ``rst_n`` is low there is no pop, grant, read data, charge word or
       retirement.
   * - Sweep
     - ``bank_seq_sweep_busy`` rises within two cycles of the reset release
       or of ``seq_bank_sweep_start``, stays high for 128 to 130 cycles and
       is never high otherwise.
   * - Charge words
     - One word per Clear, in word order, equal to the model, at the same
       latency from its Clear for every Clear of the run, and within 32
       cycles of it.
   * - Ring reads
     - A request is granted within 8 cycles, or within 8 cycles of the end of
       a sweep that it met. No grant during a sweep. Reads rank below
       accumulates, so a read is granted in a cycle in which the head could
       issue only from the seventh cycle of its request on. The seventh is
       allowed because a Clear of the read's slot can take the eighth. Read
       data arrive in grant order and match the model within the read
       window.
   * - Retirement
     - Per epoch, never more retired than popped, and every contribution
       retired within 16 cycles of its pop. When the datapath is empty, the
       retirements of each epoch equal the contributions pushed.
   * - Whole ring
     - When the datapath is empty, every word of the 16 slots is read and must
       equal the model exactly.
   * - Rates
     - Contributions retired per cycle, from the first retirement of the
       measured stream to the last, with the head kept full: at least 1 for a
       hot neuron and for every forwarding stream, and at least 0.84 while
       reads are requested in every cycle during a phase. The last figure is
       the 7 in 8 issue cycles left by reads, less the rare Clear conflicts.

The bound checker ``pb_ring_bank_chk`` runs in every test, and the simulator
fails the run at its first failed assertion. A test fails at its start when
the checker instance is missing from the build.

Tests
=====

The tests of suite ``unit_ring_bank`` are listed below. Every test starts
with a reset and the sweep that follows it.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Test
     - Stimulus
   * - ``test_sweep_after_reset``
     - The whole ring read after the reset sweep from a random start state.
       A second reset with four entries and a read offered in the first
       cycle after it, then a step, so that a stage not cleared by the sweep
       would show in the slot.
   * - ``test_sweep_on_command``
     - Two random steps, delay-16 charge left in the stage, a commanded sweep
       with entries and reads offered throughout it, then the whole ring and
       a step.
   * - ``test_reset_mid_traffic``
     - Reset asserted between clock edges while the queue is full, once
       before a phase and twice at random points of the Clear walk, each
       followed by a first-cycle access, a random step and the whole ring.
       Then a reset in the middle of a sweep.
   * - ``test_random_streams``
     - Twenty steps from an N near a wrap, with random targets, weights at
       both extremes, all delays, tags N-1 then N before each step, tag N
       during each walk and random reads.
   * - ``test_backpressure``
     - Twelve random steps with the queue starved and refilled at random
       rates.
   * - ``test_step_write``
     - Random steps between STEP writes of random values.
   * - ``test_forwarding_distances``
     - Streams of 96 pairs at distances 1 to 3 with the partner on the same
       neuron, the same word in another lane, or another word of the same
       slot or stage. A run of five entries of one key gives distance 1 on
       one neuron, because four of them combine. Each stream is measured.
   * - ``test_hot_neuron``
     - 512 contributions to one neuron in one slot, with random delays, in
       two slots alternately, and in one slot during a phase. Each is
       measured.
   * - ``test_combining_saturation``
     - A neuron driven to each rail, then groups of four entries of one key
       whose chain clamps before the group ends, so that one clamp of the
       plain sum would differ. In a slot, in the stage and in a slot read by
       the next phase.
   * - ``test_combining_patterns``
     - Six streams of 400 entries over two neurons of one word and two
       slots, so that the head shows every run and break of keys, including
       a match behind a mismatch.
   * - ``test_adjacent_epoch_pairs``
     - Tag N-1 delay 1 and tag N delay 16 on one neuron, one to three of
       each, adjacent behind a backlog, and tag N-1 delay ``d`` with tag N
       delay ``d - 1``. Forty steps, each checking the charge words.
   * - ``test_back_to_back_steps``
     - Ten steps, each phase starting in the cycle after its drain, with the
       increment 4, 5 or 30 cycles after the last charge word and tag N
       traffic during every walk.
   * - ``test_clear_and_stage``
     - Six steps with delay-16 contributions of tag N before the phase, at
       8 cycles before to 8 cycles after the Clear of their word, after the
       walk, and in the 12 cycles after the increment. Each phase also takes
       a burst of 48 delay-16 contributions on one neuron, its word and the
       next word that spans the Clear of that word. Reads of the slot being
       cleared run near the clear pointer, and random reads follow each step.
   * - ``test_ring_reads``
     - Four steps with a read requested every cycle, half of them of the word
       last accumulated, then a phase with a saturated head and reads in
       every cycle, whose accumulation rate is measured. Last, a step with
       reads of the slot being cleared against a saturated head.
   * - ``test_protocol_*``
     - The counterexamples of the protocol models (section 5).
   * - ``test_cover_points``
     - Writes the cover points beside the results file and fails on any bin
       not hit by the tests before it.

Protocol model counterexamples
==============================

Each counterexample of the protocol models that reaches the bank is a
directed test, and so is decision R7, which lets a phase start earlier than
the sequencer stub does. The tests keep the cycle numbering of the protocol
models document, in which an entry that enters the bank queue in cycle ``c``
can issue in ``c + 1``. A test first checks that the bank took each entry in
the cycle the case needs, so that a changed issue timing shows as a case not
reproduced rather than as a pass. Neuron ``n`` is lane 0 of word 0 unless a
case needs the last word. The tests are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 24 66

   * - Case
     - Test
     - Adaptation to the full bank
   * - R-1
     - ``test_protocol_r1``
     - As stated, then the rest of the walk.
   * - R-2
     - ``test_protocol_r2``
     - As stated.
   * - R-3
     - ``test_protocol_r3``
     - The entry reaches the stage two cycles before the Clear of word 127,
       and N increments five cycles after that Clear issues, which is the
       first cycle after its write.
   * - R-4
     - ``test_protocol_r4``
     - As stated, checking one entry taken in each of cycles 1 and 2.
   * - R-5
     - ``test_protocol_r5``
     - As stated, then a step that hands +2 to the lane.
   * - R-6
     - ``test_protocol_r6``
     - As stated, checking that the entry is taken in cycle 2.
   * - R7
     - ``test_protocol_r7``
     - The Clear of word 0 issues four cycles after the last entry of tag N-1,
       while that entry is in its write stage, and the lane must receive its
       weight.
   * - S-2
     - ``test_protocol_s2``
     - The three entries enter the bank queue together, then 17 steps. The
       lane receives the delay-1 sum at step N and the delay-16 weight at
       step N+16 only.
   * - S-3
     - ``test_protocol_s3``
     - The entry goes to slot ``(N - 1) mod 16`` with the stage empty, and the
       lane receives it at step N+15 only.
   * - S-4
     - ``test_protocol_s4``
     - The entry is last behind 60 entries of tag N-1, and the phase starts
       in the cycle after the last retirement.

Case S-1 concerns the tag window of the ingress and is tested at the top
level.

Cover points
============

The cover points are cocotb-coverage points, sampled from what the bank
actually popped and granted. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 74

   * - Point
     - Bins
   * - ``ring_bank.pop_size``
     - 1, 2, 3 and 4 entries popped in one cycle
   * - ``ring_bank.forward``
     - an operation 1, 2 or 3 pops after one on the same macro, for the same
       neuron, the same word in another lane, and another word
   * - ``ring_bank.wrap``
     - delay-16 contribution of epoch ``N mod 2`` taken before the phase,
       more than 3 cycles before the Clear of its word, 1 to 3 cycles before
       or after it (one bin per cycle), more than 3 cycles after it, after
       the walk, within 16 cycles after the increment, and held at the head
       by a Clear issue and taken in the next cycle
   * - ``ring_bank.rail``
     - a contribution clamped at each rail, and a combined group crossing
       each rail so that a plain sum would differ
   * - ``ring_bank.read_during``
     - read granted while idle, while accumulating, during the Clear walk,
       and after waiting for a sweep
   * - ``ring_bank.grant_wait``
     - read granted in its first cycle, and later
   * - ``ring_bank.head``
     - head starved with stimulus waiting, refilled from empty to four,
       partly valid, full, and held with no pop
   * - ``ring_bank.event``
     - sweep after reset, commanded sweep, reset in mid-traffic, access in the
       first cycle after reset, adjacent entries of different epochs on one
       neuron and slot

Design review findings
======================

The findings of the design review that concern the bank map to the tests
below.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Finding
     - Tests
   * - 1
     - ``test_clear_and_stage``, ``test_hot_neuron``
   * - 2
     - ``test_adjacent_epoch_pairs``
   * - 3
     - ``test_clear_and_stage``
   * - 4
     - ``test_sweep_on_command``
   * - 6
     - ``test_hot_neuron``, ``test_ring_reads``
   * - 7
     - ``test_ring_reads``

Running
=======

``python3 dv/run.py --suite unit_ring_bank`` runs the suite in the simulator
and in Verilator, from a random start state, on the suite's seed. Every test
logs the seed of its bench, which follows from the suite's seed, and
``--seed`` runs the suite on another one.

Results
=======

The suite passes in the simulator and in Verilator on its own seed, and in
the simulator on twelve further seeds and from an unknown (X) start state.
The figures measured on the suite's seed are listed below, and they are the
same in both simulators.

.. list-table::
   :header-rows: 1
   :widths: 50 25 25

   * - Figure
     - Measured
     - Limit
   * - Hot neuron, one slot (per cycle)
     - 4.00
     - at least 1
   * - Hot neuron, random delays (per cycle)
     - 1.06
     - at least 1
   * - Hot neuron, two slots alternately (per cycle)
     - 1.00
     - at least 1
   * - Hot neuron, one slot during a phase (per cycle)
     - 4.00
     - at least 1
   * - Forwarding streams, distances 1 to 3 (per cycle)
     - 1.00 to 2.50
     - at least 1
   * - Accumulation with a read in every cycle during a phase (per cycle)
     - 0.868
     - at least 0.84
   * - Longest wait for a read grant (cycles after the first)
     - 7
     - at most 7
   * - Sweep busy (cycles)
     - 128
     - 128 to 130
   * - Charge word after its Clear (cycles)
     - 3
     - constant, at most 32
   * - Retirement after the pop (cycles)
     - 4
     - at most 16

