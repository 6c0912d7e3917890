==========================================
Phoebe-SNN neuron engine: verification
==========================================

.. sectnum::

The top-level testbench drives ``pb_core`` through its own ports only. Every
expected value comes from the transaction-level reference model
``dv/model/pb_model.py``, which is written from the interface specification
and never from the RTL. The testbench runs under cocotb 2.1 in the simulator
of record with the bound checkers of ``rtl/chk`` compiled in, from a random
start state of every register and memory, on a fixed seed per suite.

Testbench
=========

Drivers and monitors
--------------------

Each port has one driver from cocotbext-axi or cocotbext-apb. The drivers and
the stalls they can insert are listed below. Stalls are drawn from the seed of
the run, so a failing run repeats exactly.

.. list-table::
   :header-rows: 1
   :widths: 24 36 40

   * - Port
     - Driver
     - Stalls
   * - ``s_axis_evt``
     - AxiStreamSource
     - ``tvalid`` gaps of 1 to 8 cycles
   * - ``m_axis_spk``
     - AxiStreamSink
     - ``tready`` low for 1 to 16 cycles
   * - ``s_axi``
     - AxiMaster
     - gaps on AW, W and AR, ``bready`` and ``rready`` low
   * - ``s_apb``
     - ApbMaster
     - idle cycles between transfers
   * - ``step_req``, ``step_done``
     - barrier controller model
     - delay before raising and before dropping ``step_req``

A port monitor samples every rising edge of ``clk``. It records each accepted
event beat and each accepted spike beat, and the rising edge of
``step_done``. While ``rst_n`` is low it checks that no port is ready or valid,
and in the first cycle after reset that every ready is low.

Register offsets and fields, and the bases of the AXI4 regions, are read
from ``include/pb_regs.h`` by parsing its ``#define`` lines. The testbench
keeps the specification's own values for the model, so a wrong offset, field
or base in the header makes the checks fail.

Scoreboard
----------

The scoreboard feeds the model in the order seen at the ports. An accepted
event goes to the model in the cycle it is accepted, where it is classified
against N and expanded into its contributions. A rising edge of ``step_done``
runs the model's neuron phase, and the spike beats received since the last
step must equal the model's spikes for that step: the same neurons, in
ascending order, with the step number of the phase.

Neuron states and ring contents are compared bit for bit at chosen points,
once every event has been sent and STATUS.IDLE is set. The counters, ERROR and
STEP are compared at the same points. Reads go through the AXI4 port and
cover every neuron between the lowest and highest one a test names, so a
write to a wrong neuron is seen as well.

Timing rules of the stimulus
----------------------------

Some outcomes depend on the cycle in which N increments or the drain
completes, which the ports do not show. The stimulus avoids these cases, so
that every outcome the model gives is the only one the specification allows.

* Every event is sent, and the event source is idle, before ``step_req``
  rises. Events tagged N-1 are therefore never accepted after the drain
  unless a test says so.
* During a step only events tagged N, or tags that stay out of the window
  whether N has incremented or not (N+2 and beyond, N-2 and below), are sent.
  An event tagged N that is accepted after the increment gives the same ring
  contents as one accepted before it.
* Events tagged N+1 are sent only after ``step_done`` has risen.
* A test that needs the drain rule waits for STATUS.PHASE, after which an
  event tagged N-1 is late. The phase lasts at least 512 cycles, far longer
  than the few cycles the event needs to be accepted.
* STEP, CTRL and profile writes are made while no event is in flight, except
  where a test writes during a step on purpose or offers events across a
  STEP write. The testbench applies a STEP write to the model in the cycle in
  which the specification says N takes the written value.
* A STEP write that is meant to be taken follows a read of STATUS.IDLE set,
  or a start with no traffic. One that is meant to be refused for traffic
  follows the acceptance of a 4,095-entry list by fewer than 100 cycles, or
  has an event accepted in the cycle after its access phase, which the
  testbench sees at the port and counts as in flight in any case.
* A read of STATUS, ERROR or a counter starts at least eight cycles after
  the last register write, the latency the specification gives for the
  effect of a write.
* ``rst_n`` is asserted and released between clock edges, so that no sampled
  value races the release.

Barrier controller model
------------------------

The model raises ``step_req`` once no event tagged N-1 waits in the event
source, which is the barrier contract, waits for ``step_done``, drops
``step_req`` and checks that ``step_done`` falls within three cycles. Events
tagged N may still be queued when it rises. Its delays are drawn
per step from the ranges a test sets. Two misuses can be asked for. An early
drop lowers ``step_req`` before ``step_done`` has risen, and the model then
expects the step to complete with ``step_done`` high for exactly one cycle.
A rise while done raises ``step_req`` again in the cycle ``step_done`` rises
after an early drop, and expects a second step once ``step_done`` has
fallen. Both set ERROR.STEP_PROTOCOL in the model.

Ring reads under traffic
------------------------

The ring read tests drive the AXI4 read channels themselves, so that each
cycle is known. Cycle 0 is the cycle whose closing edge samples ARVALID and
ARREADY high, and RREADY is held high from before the AR handshake until the
read is complete. The specification bounds a one-beat read with no other read
outstanding by RVALID high in cycle 17, so every such read must show RVALID
by the 17th edge after the handshake, and RVALID must be low at the edge
after the last beat. A beat must carry RRESP OKAY, RLAST on the last beat
and the RID of the request.

A ring read may return the slot content of any cycle between the address and
the data, so the tests read slots whose expected value is known whatever
that cycle is. The cases are listed below.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Slot read
     - Allowed value of each neuron
   * - No contribution due to it in flight
     - The model's charge, exactly
   * - Slot being added to
     - Any value the model's slot takes in dispatch order, from the start of
       the traffic to the read's check
   * - Slot N during its phase
     - The charge before the phase, or any value the charge due at N+16
       takes in dispatch order
   * - Any slot during a sweep
     - Zero

The second and third cases cannot tell a value that was already stale when
the address was accepted, so they check only that a read never returns a
torn or foreign value. The tests log each condition's worst latency as a
``FIGURE`` line and the number of reads at each latency.

A read offered during the sweep after reset must wait for the sweep's end.
Its first RVALID may therefore not come before cycle 124 after the reset,
which is the 128 cycles of the specification less the slack the register
tests allow for SWEEP_BUSY.

Reference model
===============

The model holds the tables, the neuron states, the 16 profiles, the ring as
16 slots of 2,048 charges and the charge held aside for step N+16. Each
contribution is applied as one 16-bit saturating addition, in dispatch order.
A contribution due at N+16 is added to the held charge, which replaces slot
``N mod 16`` when the phase of step N has read it. The neuron phase is the
fixed-point equation of the interface specification, computed over all
neurons in 64-bit integers.

The caller supplies what the model cannot know: the acceptance order, whether
the drain of the current step has completed, whether a step is in progress
or traffic is in flight at a STEP write, whether a ring clear is allowed, and
whether a profile write falls inside a phase.

The self-tests run with ``python -m pytest dv/model`` outside the simulator.
They cover every worked example of the neuron model, half-up rounding of the
leak against exact rational arithmetic, saturation at both rails, dependence
of saturation on dispatch order, delay 16 against N+16, the window rules, list
errors and wrapping, profile staging and the table port regions.

Tests
=====

Accumulation
------------

The accumulation tests (suite ``top_accum``) load only the lists they use,
send events and compare the ring through the ring region between steps. They
are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 48 24

   * - Test
     - Stimulus and checks
     - Cover points
   * - ``accum_random_window``
     - 42 lists at random alignments, one of them past index 65,535, and 250
       events per window with tags N-1, N and out of window in random order,
       at N = 0xFFF9 and 0x1234. Stalls on every port.
     - late, out_of_window, list_length_zero, list_wraps, list_alignment_*
   * - ``accum_list_shapes``
     - Lengths 1 to 9 at all four alignments, length 0, a list of 4,095
       entries wrapping past 65,535, end-of-list bit missing, set early and
       both. ERROR.LIST_ERROR cleared by W1C. AXI4 write to the ring
       (SLVERR) and unmapped AXI4 accesses (DECERR).
     - eol_missing, eol_early, list_length_max, axi_ring_write, axi_unmapped
   * - ``accum_hot_neuron_saturation``
     - 64 contributions to one neuron and slot, neighbours in the same and
       the next ring word, 300 contributions of +127 and of -128 and then
       the other sign, all twice, the second time with stalls.
     - back_to_back_one_neuron, charge_saturates_high, charge_saturates_low
   * - ``accum_epoch_pair_backlog``
     - Tag N-1 delay 1 and tag N delay 16 on one neuron, one to four entries
       each, behind 768 contributions into bank 0, then a step. The step must
       see only the tag N-1 charge and leave the delay-16 charge in the slot.
     - late
   * - ``accum_reset_mid_traffic``
     - Reset while lists are being expanded, events offered during reset
       and in the first cycle after it, tables read back, counters and STEP
       at their reset values, then events on the swept ring.
     - reset_mid_traffic
   * - ``accum_ready_after_reset``
     - Every ready is checked low in the first cycle after a reset at
       power-up and after one in mid-traffic.
     -
   * - ``accum_case_r5_spacing``
     - Two contributions to one ring word separated by 0 to 7 operations of
       other banks (ring bank model case R-5).
     - back_to_back_one_neuron

Steps
-----

The step tests (suite ``top_step``) load all 2,048 neuron states, because a
phase updates every neuron, and run the barrier model. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 48 24

   * - Test
     - Stimulus and checks
     - Cover points
   * - ``step_random_run``
     - Ten steps with random profiles and states, 48 lists over all neurons,
       events tagged N-1, N and out of window between steps and tagged N
       during them, random barrier timing. Spikes per step, final states and
       the whole ring.
     - tag_n_during_step, step_with_spikes, threshold_in_refractory
   * - ``step_random_run_stalled``
     - As above, eight steps, with stalls on every port.
     - egress_backpressure
   * - ``step_delay16_wrap``
     - Lists of delay 16 only, random targets and a hot neuron, tagged N
       before and during three phases, then sixteen more steps that bring the
       held charge through the neurons.
     - delay16_onto_cleared_slot
   * - ``step_tag_n_mid_phase``
     - Events tagged N with delays 1, 2, 8 and 16 offered at random points of
       six steps.
     - tag_n_during_step
   * - ``step_next_tag_delay16``
     - Events tagged N+1 with delay 16 after ``step_done`` of N, and during
       the drain of N+1 while a long tag N list keeps it busy.
     - delay16_onto_cleared_slot
   * - ``step_refractory``
     - Six refractory periods from 0 to 9 steps, about 340 of charge per step
       on 64 neurons for fourteen steps.
     - threshold_in_refractory
   * - ``step_membrane_saturation``
     - Membranes near both rails with charge towards them, firing at
       T = MAX, a long refractory time holding a saturated membrane, and
       ``u - T`` past the upper rail in reset mode 1.
     - membrane_saturates_high, membrane_saturates_low
   * - ``step_quiet_and_busy_egress``
     - A quiet step, then quiet steps, steps with 300 spikes and a step in
       which every neuron fires, with ``tready`` low half of the time.
     - quiet_step, step_with_spikes, egress_backpressure
   * - ``step_ring_read_in_phase``
     - A 256-beat ring read of a slot that no traffic touches, issued during
       a phase with the ingress saturated. The burst must return the model's
       values within 8 x 256 + 200 cycles, and accumulation over the phase
       must hold 2 per cycle.
     - ring_read_in_phase
   * - ``step_ring_read_latency``
     - One-beat ring reads of 1, 2, 4 and 8 bytes at probe neurons of every
       bank, with RREADY high and no other read outstanding: 48 while idle,
       up to 128 under saturated accumulation (random, striped and hot
       lists), half of them beside four-beat axon table writes, and the
       rest of three phases with accumulation for later slots, a third of
       them of slot N, which the third phase also adds delay-16 charge to.
       Bursts of 32 beats of 8 bytes and 24 beats of 2 bytes in the first
       two phases.
       RVALID must be high within 17 cycles of the AR handshake, and each
       read is checked as section 1.5 states.
     - ring_read_in_accumulation, ring_read_in_phase
   * - ``step_ring_read_in_sweep``
     - A one-beat ring read offered from the first cycle after a reset, and
       a 16-beat burst offered during the sweep after a second reset, both
       over charged words. Every beat must be zero, and no RVALID may come
       before cycle 124 after the reset.
     - ring_read_in_sweep
   * - ``step_protocol_and_step_writes``
     - STEP write while idle, STEP write while a step is in progress, an
       event tagged N-1 after the drain, early drop, rise while done, a
       profile write during a phase with STATUS.PROFILE_PENDING, an unmapped
       APB read and write.
     - step_req_early_drop, step_req_while_done, step_write_while_stepping,
       profile_commit_pending, apb_unmapped
   * - ``step_write_boundary``
     - Events on axons 0 and 1, one a cycle, alternating between tags N and
       N+5 while STEP is written to N+5. Each beat is accepted in one window
       and out of the other, and beats must fall in the first and the second
       cycle after the access phase. The write must be refused, so every beat
       is classified against N.
     -
   * - ``step_case_s1_ahead_then_late``
     - Step protocol model case S-1: an event tagged N, then one tagged N-1,
       which is late.
     - late
   * - ``step_case_s2_epoch_pair``
     - Case S-2: two delay-1 entries tagged N-1 and one delay-16 entry tagged
       N for one neuron, then 17 steps. The neuron fires at steps 0 and 16
       only.
     - step_with_spikes
   * - ``step_case_s3_delay16_tag_n_minus_1``
     - Case S-3: one delay-16 entry tagged N-1. The neuron fires at step 15
       only.
     - step_with_spikes
   * - ``step_case_s4_drain_waits``
     - Case S-4: tag N-1 entries held behind 2,048 contributions into their
       bank when ``step_req`` rises. Their weight is in the charge of step N.
     -
   * - ``step_case_ring_clear_alignment``
     - Ring bank model cases R-1, R-2, R-3 and R-6: delay-16 contributions to
       lanes 0 and 1 of word 0 of bank 0, offered 0 to 45 cycles after
       ``step_req`` rises in 16 steps, so that they meet the first Clear of
       the phase at every offset, then 16 steps that bring them through the
       neurons.
     - delay16_onto_cleared_slot
   * - ``step_write_held_charge``
     - Two events on a list of 64 delay-16 entries tagged N, so their charge
       is held aside for N+16, then a taken STEP write of N + k with k of 1,
       7, 15, 17, 22, 31, 33 and 40, each followed by two steps, and 16
       steps at the end. Ring, membranes and counters are checked after
       every step, and the held charge must land in slot (N + k) mod 16.
     -

Design review findings
----------------------

The findings of the design review and the counterexamples of the protocol
models map to the tests below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Finding or case
     - Tests
   * - 1
     - ``step_delay16_wrap``, ``perf_phase_delay16``
   * - 2
     - ``accum_epoch_pair_backlog``
   * - 3
     - ``step_next_tag_delay16``
   * - 5
     - ``step_quiet_and_busy_egress``
   * - 6
     - ``perf_phase_random_targets``, ``perf_phase_hot_neuron``
   * - 7
     - ``step_ring_read_in_phase``
   * - S-1 to S-4
     - ``step_case_s1_ahead_then_late`` to ``step_case_s4_drain_waits``
   * - R-1, R-2, R-3, R-6
     - ``step_case_ring_clear_alignment``
   * - R-4
     - ``accum_epoch_pair_backlog``
   * - R-5
     - ``accum_case_r5_spacing``

Performance
===========

Accumulation rates are measured as the specification states, with the
ingress saturated and from the first contribution added to the last. The
testbench queues the events while CTRL.ENABLE is clear, so the ingress queue
is full when processing starts, and samples CNT_RETIRED through APB every two
or three cycles. The window runs from the last sample before the first
contribution to the first sample at the final count. It can only be longer
than the true window, so a figure errs low.

The phase figure is taken from CNT_RETIRED samples inside the phase, each
followed by a STATUS read that still shows PHASE, with the ingress still
offering events when the phase ends. PHASE_CYCLES is read after the step.

A hot neuron whose list alternates delay 16 and delay 1 cannot combine, so
its rate is bounded at one per cycle, and every conflict of a delay-16
accumulate with a Clear costs a cycle. Its figure during a phase is reported
but not judged against the target.

Each performance test prints one line ``FIGURE name value`` per figure and
fails below its target. The figures and targets are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 40 30

   * - Test
     - Figure
     - Target
   * - ``perf_random_targets``
     - ``accum_random_per_cycle``
     - at least 3.2
   * - ``perf_striped_targets``
     - ``accum_striped_per_cycle``
     - at least 3.9
   * - ``perf_hot_neuron``
     - ``accum_hot_neuron_per_cycle``, ``accum_hot_neuron_any_slot_per_cycle``
     - at least 1
   * - ``perf_phase_cycles_quiet``
     - ``phase_cycles_quiet``
     - at most 560
   * - ``perf_phase_random_targets``
     - ``phase_accum_random_per_cycle``, ``phase_cycles_under_traffic``
     - at least 2, at most 560
   * - ``perf_phase_delay16``
     - ``phase_accum_delay16_per_cycle``
     - at least 2
   * - ``perf_phase_hot_neuron``
     - ``phase_hot_neuron_one_slot_per_cycle``,
       ``phase_hot_neuron_any_slot_per_cycle``,
       ``phase_hot_neuron_alternating_per_cycle``
     - at least 1, the last reported only

Cover points
============

The cover points are cocotb-coverage points with one bin per case. They are
written to ``cover_points.xml`` beside the results file of each run, and each
test logs the bins still missing. The points are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Point
     - Bins
   * - ``top.corner``
     - back-to-back hits on one neuron and due step, delay 16 tagged N during
       a step, charge saturating at each rail, tag N during a step, threshold
       crossed during refractory time, membrane saturating at each rail
   * - ``top.error``
     - every row of the error table of the specification: late, out of
       window, list length 0, end-of-list bit missing and set early, list
       wrapping, early drop of ``step_req``, rise while ``step_done`` is high,
       refused ring clear, STEP write while stepping, AXI4 write to the ring,
       unmapped AXI4 and APB addresses
   * - ``top.register``
     - every register, every CTRL field written, every STATUS and ERROR field
       seen set
   * - ``top.traffic``
     - list alignments 0 to 3, a list of 4,095 entries, quiet step, step with
       spikes, egress backpressure, ring read under accumulation, during a
       phase and during a sweep, pending profile commit, reset in
       mid-traffic

Results
=======

The three suites were run on seed 1 in the simulator and in Verilator, with
the checkers compiled in and a random start state. The outcome is listed
below. Seeds 2 and 3 were also run in the simulator with the same outcome.

.. list-table::
   :header-rows: 1
   :widths: 20 14 14 26 26

   * - Suite
     - Tests
     - Passed
     - Simulator time
     - Verilator time
   * - ``top_accum``
     - 7
     - 7
     - 45 s
     - 47 s
   * - ``top_step``
     - 19
     - 19
     - 152 s
     - 166 s
   * - ``top_perf``
     - 7
     - 7
     - 56 s
     - 40 s

``accum_ready_after_reset`` found AW, W and AR ready low in the first cycle
after reset. The specification now requires every ready to be low in that
cycle, and the test checks that rule.

The measured figures of seed 1 are listed below. The ranges over seeds 1 to
3 are given where they differ.

.. list-table::
   :header-rows: 1
   :widths: 44 28 28

   * - Figure
     - Measured
     - Target
   * - ``accum_random_per_cycle``
     - 3.755 (3.732 to 3.755)
     - at least 3.2
   * - ``accum_striped_per_cycle``
     - 3.956 (3.955 to 3.965)
     - at least 3.9
   * - ``accum_hot_neuron_per_cycle``
     - 4.000
     - at least 1
   * - ``accum_hot_neuron_any_slot_per_cycle``
     - 1.067 (1.041 to 1.067)
     - at least 1
   * - ``phase_cycles_quiet``, ``phase_cycles_under_traffic``
     - 522
     - at most 560
   * - ``phase_accum_random_per_cycle``
     - 3.424 (3.424 to 3.818)
     - at least 2
   * - ``phase_accum_delay16_per_cycle``
     - 2.436 (2.126 to 2.647)
     - at least 2
   * - ``phase_hot_neuron_one_slot_per_cycle``
     - 3.442
     - at least 1
   * - ``phase_hot_neuron_any_slot_per_cycle``
     - 1.064 (1.033 to 1.074)
     - at least 1
   * - ``phase_hot_neuron_alternating_per_cycle``
     - 0.998
     - reported only

The ``top_step`` row is the cocotb test time of a later run on seed 1 with
``step_write_held_charge``, which takes 71 s of it in the simulator.

The ring read latency measured by ``step_ring_read_latency`` (``make test
SUITE=top_step``) is listed below, as cycles from the AR handshake to RVALID
of one-beat reads. The two simulators gave the same figures.

.. list-table::
   :header-rows: 1
   :widths: 40 12 24 24

   * - Condition
     - Reads
     - Worst (seed 1)
     - Bound
   * - Idle
     - 48
     - 10
     - 17
   * - Saturated accumulation
     - 64
     - 17
     - 17
   * - Saturated accumulation and table writes
     - 64
     - 17
     - 17
   * - Neuron phase with accumulation for later slots
     - 54
     - 17
     - 17

Under traffic, 167 of the 182 reads took exactly 17 cycles, so the design
meets the bound with no cycle to spare. Seeds 2 and 3 gave the same worst
figures. The 32-beat burst of 8-byte beats in
a phase took 265 cycles to its last beat (17 + 8 x 31), and the 24-beat burst
of 2-byte beats took 60. Reads offered during the sweep after reset had
their first RVALID in cycle 136 after the reset, with zero data.

Every bin of the four cover points is hit by at least one of the three
suites. No single suite hits them all.

Mutants
=======

The mutant table ``mutants/mutants.tsv`` holds 30 one-line faults of the RTL,
each with the test that must catch it. They are deliberate test bugs, applied
only to copies of the repository and never part of the product. ``make mutants`` applies every fault
to its own copy of the repository and runs its test in the simulator, and a
fault counts only when that test fails. Two faults survive every test of
their suite, and ``make mutants-equiv`` proves them equivalent to the RTL
with eqy. It runs outside CI.

The two proofs are listed below, with the run times of
``make mutants-equiv`` on two cores.

.. list-table::
   :header-rows: 1
   :widths: 8 34 40 18

   * - Mutant
     - Design under proof
     - Reason for equivalence
     - Run time
   * - m05
     - ``pb_syn_fetch`` at full size, row banks as a black box
     - The extra pass of the end-of-list check reads a fifth entry, which no
       row has. It can only flag a row whose offset and count reach past
       entry 3, and the requester never issues one.
     - about 3 min
   * - m20
     - ``pb_neuron_lane`` with the behavioural model of its state macro,
       ``PB_SMALL`` (8 words)
     - The padding bits above the odd state are written as ones, and every
       read of the macro, the table port's included, masks them.
     - about 1 min

Each proof is unbounded. eqy splits the two designs at the signals whose
names match and proves every part by SAT-based induction of at most three
cycles, where an undefined value of the RTL is a don't care. For m05 the
undefined entry that the mutant reads is made free before any optimization,
so the proof holds whatever that entry returns. The packer alone is then not
equivalent, so the requester's issue logic and the packer's first stage are
left unmatched and proved as one with the requester's list state. For m20
the macro model is mapped to flops and split into bits, and only the padding
bits above the odd state are left unmatched. A proof passes only when every
part is proved. A difference, an undecided part, an error or a time-out
(900 s a proof) fails.

``python3 mutants/equiv.py --control`` also runs each proof on a control
fault on the same path, which must be refuted. For m05 the end-of-list check
also tests the entry after the list. For m20 the fault is kept and the table
port's read is left unmasked, so that the padding bits reach a port.

Netlist checks
==============

After layout, ``make pnr-signoff`` checks the synthesized and the routed
netlists against the RTL in three steps. The target fails if any step fails
or cannot run, and a missing netlist, verdict or result fails its step.

Equivalence
-----------

The equivalence checker proves the synthesized netlist and the routed
netlist equal to the RTL with ``PB_MACROS`` defined. The 98 macros are
compared at their pins, and the inner stages that the synthesis run writes
guide the proof. Every power-up state of the netlist must act as one of the
RTL, and the netlist must agree with the RTL whatever an unknown value in the
RTL holds. Only a proof passes. A difference and a check that ends without
an answer both fail.

Netlist simulation
------------------

The synthesized netlist runs in the simulator of record with the platform's
standard cell models, without their timing checks, and with simulation
models of the three macro types in ``dv/gate``. The macro models are written
from the pin lists of the macros' Liberty and LEF views, so the register file
has its own read and write clocks, addresses and enables and a write mask. As
in the RAM wrappers of the RTL, read data is unknown except in the cycle after
a read, and a read of the word written at the same edge returns unknown
values. An unknown value on an enable, or on an address or write enable while
the macro is enabled, ends the run with an error.

The bound checkers are left out of these runs, because they name RTL signals
that the netlist does not keep, so the testbench sees the netlist at its
ports alone. Both suites start from unknown values in every register and
memory. They are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 22 60

   * - Suite
     - Test
     - Checks
   * - ``gate_step``
     - ``step_random_run``
     - ten steps with random profiles, lists and traffic, the spikes of every
       step, all 2,048 neuron states and every ring slot against the model
   * - ``gate_reset_x``
     - ``reset_from_x``
     - the outputs that must be low in reset, at each of 8 reset cycles; the
       readies low in the first cycle after reset; every control output known
       in each of the 400 cycles after reset; IDs and response codes known
       while their valid is high; a read of ID set up in the first cycle after
       reset and answered in the second; an AXI4 write and read of one axon;
       one event beat

The control outputs are ``s_axis_evt_tready``, ``m_axis_spk_tvalid``,
``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready``, ``s_axi_bvalid``,
``s_axi_rvalid``, ``s_apb_pready``, ``s_apb_pslverr`` and ``step_done``. The
400 cycles cover the ring sweep after reset and one transfer on each port.

The routed netlist is not simulated, and no run uses delays from the layout.
The equivalence proof of the routed netlist stands in for its simulation.

Netlist results
---------------

``make pnr`` ran ``make pnr-signoff`` on the synthesized netlist and on the
routed netlist of the released RTL. The outcome is listed below.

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
     - 47 s
   * - Equivalence
     - routed
     - proved equal
     - 45 s
   * - ``gate_step``
     - synthesized
     - passed
     - 657 s
   * - ``gate_reset_x``
     - synthesized
     - passed
     - 14 s

In ``gate_step`` the netlist ran ten steps in 19,879 cycles and sent 1,056
spikes, all as the model predicted.

Running
=======

``make test SUITE='top_*'`` runs the three top-level suites in the
simulator, and ``python3 dv/run.py --suite top_accum`` runs one of them. The
model's self-tests run with ``python3 -m pytest dv/model``.
``make pnr-signoff`` runs the netlist checks after layout, and
``python3 dv/run.py --suite-dir dv/suites/gate`` runs the netlist suites
alone once ``make synth`` has written the netlist.
