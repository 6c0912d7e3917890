=======================================
Phoebe-SNN neuron engine: formal proofs
=======================================

.. sectnum::

Proofs
======

The formal proofs cover the parts of the accumulation path that simulation
reaches least easily: the order and ownership of contributions in the bank
router, the drain rule and the counters of the step sequencer, and the
landing of every weight in its slot. They run with SymbiYosys at the reduced
size of ``PB_SMALL`` (two banks, 32 neurons, 16 axons and 256 synapses), one
job per proof in ``formal/``, each with its own harness. Every property is
also written as concurrent SVA at the end of the unit's bound checker, in a
section titled "Formal properties", and runs in every simulation that binds
the checkers.

The three proofs are listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 30 18 20 18

   * - Proof
     - Design under proof
     - Method
     - Depth
     - Run time
   * - router
     - ``pb_bank_router``
     - k-induction
     - unbounded, induction depth 4
     - about 25 s
   * - step
     - ``pb_step_seq``
     - k-induction
     - unbounded, induction depth 4
     - about 35 s
   * - accumulate
     - ``pb_bank_router``, two ``pb_ring_bank``, sequencer stub
     - bounded model check
     - 13 cycles
     - about 5 min

``make formal`` runs every job, prints one line per proof and a closing
count, and takes about 6 minutes on two cores. A proof passes only when every
task of its job ends in PASS. A failed or undecided proof, an error and a
time-out (900 s a job) all fail. The results are left in ``build/formal``.

Bank router
===========

The harness drives the fetch side and the bank pops with free inputs. It
picks one contribution of an accepted group at a free moment and counts the
older entries of the same bank that are still ahead of it. It also rebuilds
the occupancy of every bank from the handshakes alone.

The properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Statement
   * - ``a_tracked_queued``
     - The tracked contribution is held by its bank until it is popped.
   * - ``a_tracked_at_head``
     - Once fewer than four older entries remain, the tracked contribution
       is the valid head entry at exactly that position of the bank that
       ``neuron[BANK_W-1:0]`` selects.
   * - ``a_head_bank``
     - Every valid head entry belongs to the bank that shows it.
   * - ``a_valid_from_model``
     - The head valid bits match the occupancy model, so no entry is lost or
       duplicated.
   * - ``a_model_in_range``, ``a_count_matches``, ``a_free_matches``
     - The occupancy never passes 32, and the unit's count and free count
       match the model, so the credit bookkeeping neither overflows nor
       underflows.

The inputs are constrained by their contracts only: valid lanes are
contiguous from lane 0 and a bank never pops more entries than are valid.
The group contents are otherwise free in every cycle, which covers every
fetch whose valid does not depend on ready. The induction also uses the
pointer and window invariants of the queues and a bound module
(``router_storage``) that reads the queue storage, because a queue entry
can wait there for any number of cycles.

Step sequencer
==============

The harness keeps, per epoch, the events accepted and not yet looked up and
the contributions looked up and not yet retired. The inputs follow their
contracts: a lookup takes a queued event, a bank retires at most four a cycle
and never more than have been looked up, the ingress drops tag N-1 once
``seq_ingress_drain_done`` is high, and the datapath never holds 2^18
contributions of one epoch.

The properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Property
     - Statement
   * - ``a_counter_matches``
     - Each in-flight counter, with an acceptance still registered, equals
       the model, so it never underflows.
   * - ``a_drained_at_phase_start``, ``a_drained_in_phase``
     - No phase starts, and none runs, while anything of epoch (N-1) mod 2
       is in flight.
   * - ``a_drained_while_flagged``
     - From the drain until N changes, the previous epoch stays empty.
   * - ``a_step_write_lands``, ``a_step_moves_on_change``
     - A STEP write taken in IDLE shows on ``seq_step`` in the next cycle,
       with ``seq_step_change`` high, and ``seq_step`` changes in no cycle in
       which ``seq_step_change`` is low.
   * - ``a_done_after_lanes_and_egress``
     - ``step_done`` rises only after every lane and the egress have
       reported done since the phase start.
   * - ``a_step_done_in_bound``
     - A request that is acted on with the tile enabled, no sweep and the
       previous epoch empty gets ``step_done`` within P + L + E + 3 cycles,
       while the lanes answer within L cycles of phase time, the egress
       within E cycles after the lanes, and a profile commit holds the
       phase off for less than P consecutive cycles.

The proof uses P = 2, L = 4 and E = 4, so the bound is 13 cycles. A bounded
check of the same property with a bound of 12 cycles fails, so 13 is tight. The
requests followed for progress are chosen freely, and while one is followed
the request, ENABLE and the previous epoch are held and no STEP write or
sweep arrives. All other requests keep every input free for the other
properties. The induction reads the state register by its encoding, in
declaration order.

Accumulation
============

The harness connects the router and two ring banks to a sequencer stub. The
stub keeps N, starts a phase only when nothing of epoch (N-1) mod 2 is in
flight, ends it after the last Clear has written, and pulses
``seq_bank_step_inc``. The fetch groups are built from a free neuron,
weight, delay and tag per lane, with tag N-1 allowed only before the drain.
Ring reads are free. A neuron and a slot are picked freely in reset and
tracked. Their charge in the slot macro and in the wrap stage is shadowed
from the macro write ports.

The properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Property
     - Statement
   * - ``a_retire_after_pop``
     - Every bank retires each group four cycles after its pop, in the
       epoch of the group.
   * - ``a_slot_lands``, ``a_stage_lands``
     - Four cycles after a pop, the tracked charge in slot (t+d) mod 16 or
       in the stage changes by exactly the popped weights for it, and never
       otherwise. A delay-16 group of epoch N mod 2 goes to the stage until
       the Clear of its word has been issued.
   * - ``a_clear_hands_slot``
     - A Clear hands the lane the tracked slot charge.
   * - ``a_clear_moves_stage``, ``a_clear_zeroes_stage``
     - A Clear writes the stage charge into the slot and zero into the
       stage.
   * - ``a_stage_empty_at_step``
     - The stage is empty when N increments.

The sum of the dispatched weights is not compared with the sum retired to the
ring in the proof itself. A comparison at quiet points, when every dispatched
contribution has retired, does not finish at 13 cycles within the run-time
budget, because the solver must count every entry through the queues, and at
12 cycles the first write cannot yet be compared. The per-pop landing checks are its local
form, and together with the router proof they imply it. The comparison itself
runs in simulation in the top-level checker.

The weights are limited to -4 to 3 and the landing checks apply while the
tracked charges are within 4,096 of zero, which every reachable charge is
within the depth, so no saturation takes part. The macros are modelled
under ``PB_MACROS`` by a 1R1W model of four words, the words that a bank uses
at this size, which returns a free value where the macro leaves a read
undefined.

The proof is bounded, and the depth is the limit. After reset and the
four-cycle sweep the first pop can happen in cycle 7 and its write four cycles
later, in cycle 11. The bound therefore covers the first two groups of a bank,
with forwarding from the operation one ahead, but not forwarding from two or
three ahead, a Clear write, a whole phase, a step increment or the wrap of a
delay of 16 onto the slot being cleared. The Clear properties are in the
harness for deeper runs, and each further cycle costs several times the
previous one. The full-size ring is checked in simulation by the ring bank
checker, which shadows every macro and compares every write, Clear word and
ring read, and by the checker sections listed below.

Properties in simulation
========================

The checker sections that carry the proof properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Properties
   * - ``pb_bank_router_chk``
     - Tracked contribution (one at a time, on a lane that rotates every
       cycle), head bank, valid bits and occupancy from the handshakes.
   * - ``pb_step_seq_chk``
     - Counters against the input model, drain rules, done after lanes and
       egress, and progress with L = 1,024, E = 4,096 and P = 64, where a
       followed request is dropped once the environment leaves those bounds.
       The input contracts that the proof assumes are assertions here.
   * - ``pb_ring_bank_chk``
     - Landing and Clear properties for the neuron and slot of the first
       pop after reset.
   * - ``pb_core_chk``
     - Dispatched and retired sums for the neuron and slot of the first
       contribution after reset, checked until a charge reaches a rail, and
       retirements never ahead of dispatch.

These sections read unit signals outside their port lists by upward name, so
the bind statements are unchanged. They pass in the ``top_accum``,
``top_step`` and ``unit_ring_bank`` suites.
