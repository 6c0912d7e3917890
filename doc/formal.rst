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
     - about 12 s
   * - step
     - ``pb_step_seq``
     - k-induction
     - unbounded, induction depth 4
     - about 20 s
   * - accumulate
     - ``pb_bank_router``, two ``pb_ring_bank``, sequencer and table port
       environment
     - k-induction, cover
     - unbounded, induction depth 3 and 4
     - about 10.5 min

``make formal`` runs every job, prints one line per proof and a closing
count, and takes about 11 minutes on two cores. A proof passes only when
every task of its job ends in PASS. A failed or undecided proof, an error and a
time-out (1,800 s a job) all fail. The time-out is twice the longest job, so
a loaded machine does not end a proof that would pass. The results are left
in ``build/formal``.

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

Harness
-------

The harness (``formal/accumulate_harness.sv``) connects the bank router and
two ring banks to an environment that issues what the step sequencer, the
synapse fetch and the table port can issue. Fetch groups carry any neuron,
weight, delay and tag N or N-1, from which the harness forms the slot, epoch
and ``delay16`` flag. The sequencer side keeps N and raises phase starts, step
increments and sweeps, and ring reads are free requests under their contract.
The port grant only takes a request into the bank's read buffer, so the
harness records a ring read as issued when the bank issues it from that
buffer, with the buffered address, and follows it from there to its data.
Under ``PB_MACROS`` every macro is modelled by ``formal/fakeregfile_128x64.sv``,
which keeps only the word of the ghost location below and returns a free
value for every other read, and for a read of the word written in the same
cycle.

Each rule of the environment is an assumption in the proof and an assertion
in simulation, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 46 54

   * - Assumption
     - Assertion in simulation
   * - Valid fetch lanes are contiguous from lane 0.
     - ``a_group_contiguous`` in ``pb_bank_router_chk``
   * - A phase starts only outside a phase, not in the cycle of a step
       increment, with no sweep armed or running and with no contribution of
       epoch (N-1) mod 2 queued or between issue and retirement.
     - ``a_phase_start_allowed`` in ``pb_step_seq_chk``, and
       ``a_drained_at_phase_start`` in ``pb_core_chk``
   * - No contribution of epoch (N-1) mod 2 reaches the router from the phase
       start until N changes.
     - ``a_no_previous_after_drain`` in ``pb_core_chk``, from the drain
   * - N increments by one, once per phase, after the last Clear of the phase
       has written.
     - ``a_step_inc_allowed`` in ``pb_step_seq_chk`` and
       ``a_step_inc_after_walk`` in ``pb_ring_bank_chk``
   * - A sweep starts only outside a phase, with no sweep armed or running,
       the queues and pipelines empty, and no contribution reaches the router
       until it ends.
     - ``a_sweep_start_allowed`` in ``pb_step_seq_chk`` and
       ``a_no_contribution_in_sweep`` in ``pb_core_chk``
   * - A ring read request is held with its address until its bank grants
       it.
     - ``a_ring_req_held`` in ``pb_table_port_chk``

The drain rule is assumed in its direct form, on the contents of the queues
and pipelines. Simulation checks the sequencer's form, in which the
in-flight count of epoch (N-1) mod 2 is zero at the phase start.

Properties
----------

One contribution, picked freely when the router accepts its group, is
tracked through its bank. One ghost location, a neuron and a slot picked
freely in reset, has a ghost charge for the slot and one for the wrap stage.
The ghost charges follow the writes that the issued operations must make,
one saturating addition per member in group order, the Clear that moves the
stage into the slot and the sweep, with the clamp rule of the Contributions
section of the interface specification. The properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_track_queued``, ``a_track_at_head``
     - The tracked contribution stays in its bank queue until popped and is
       the head entry at its position once near the front.
   * - ``a_track_issued``, ``a_track_target``
     - It is popped once, as a member of one group, to its word and lane, and
       to the stage only while due at N+16 and its word not yet cleared,
       otherwise to slot (t+d) mod 16.
   * - ``a_track_written``
     - Four cycles later the accumulate writes that macro and word, and the
       bank retires it in its epoch.
   * - ``a_track_take_slot``, ``a_track_not_dropped``, ``a_track_moved``
     - From the stage it is taken by exactly one Clear, of slot (t+d) mod 16,
       before N increments, and that Clear writes it into the slot.
   * - ``a_clear_after_drain``
     - No Clear is issued for the slot word of a contribution due at step N
       while it waits in its queue or between issue and write.
   * - ``a_ghost_slot``, ``a_ghost_stage``
     - The macros hold the ghost charges, so every write to the ghost word
       adds exactly the retired members for its lane and leaves the other
       lanes unchanged.
   * - ``a_clear_hands_ghost``, ``a_read_returns_ghost``
     - A Clear hands the lane, and a ring read returns, the ghost slot
       charge.
   * - ``a_base_forwarded``, ``a_result_added``, ``a_moved_forwarded``,
       ``a_moved_written``
     - The operand of an operation on the ghost word in S3 is the charge
       after every older write, including forwarded and combined ones, its S4
       result adds the group, and a Clear carries the stage charge.

The weights are free over their whole range, so saturation at both rails is
part of every property. Because the location and the contribution are
picked freely, the properties hold for every neuron, slot and contribution.

Method and depth
----------------

The job has three tasks, which run in parallel. The control task proves every
property but the sums, together with the harness invariants. The values task
proves the sums with all other properties taken as assumptions, which is
sound because the control task proves them without the sums. The cover task
shows that the proof's environment reaches the cases below.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Task
     - Method
     - Result
   * - control
     - k-induction with bitwuzla, depth 3
     - PASS in about 620 s, unbounded
   * - values
     - k-induction with bitwuzla, depth 4
     - PASS in about 260 s, unbounded
   * - cover
     - cover with yices, up to 30 cycles
     - PASS in about 30 s

The cover statements and the cycle in which each was first reached are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 50 20

   * - Cover
     - Event
     - Cycle
   * - ``c_sweep``
     - A sweep started by the sequencer
     - 8
   * - ``c_hit_one``, ``c_hit_two``, ``c_hit_three``
     - Two accumulates to one word issued one, two and three cycles apart
     - 10, 11, 12
   * - ``c_delay16_cleared``
     - The Clear write of a word whose stage held the tracked delay-16
       contribution
     - 13
   * - ``c_step_inc``
     - A step increment after a whole phase
     - 25

For the induction the harness carries strengthening invariants, which the
control task proves with the other properties. They state that the issued
operations match the pipeline registers of both banks (macro, word, lane,
weights, epoch and count), that the Clear walk and the sweep match the
pulses, that a Clear and an accumulate issued together use different macros,
that every queue entry has the epoch the harness recorded and a tag of N or
N-1 with ``delay16`` set exactly when its slot equals its tag, that no
contribution of epoch (N-1) mod 2 is in flight during a phase, and where the
tracked contribution is in each of its states. The read buffer of each bank
needs no invariant of its own. The router bookkeeping of the
router proof is included. The values task uses the forwarding properties of
the last row of the property table as its own invariants.

Limits
------

The environment issues no STEP write, so N changes only by increment, and a
ring read overtaken by a sweep is not compared. The table port's own request
timing is outside the proof, which keeps ring reads as free requests, but
the read buffer of each bank is inside it. The proof runs at ``PB_SMALL``
with 4 ring words per bank, so every buffered address is in range.

A STEP write with a delay-16 contribution of tag N still queued would move
it to the wrong slot, because the bank sends such a contribution to the stage
when its epoch equals the parity of N. After a write of N+2 it would go to the
stage and be moved into slot (N+2) mod 16 by the next phase. The interface
specification therefore refuses a STEP write while any event or contribution
is in flight (Phoebe-SNN neuron engine: interface, section Control and
status), and the sequencer proof shows that a taken write finds both
in-flight counters empty, so the accumulation environment issues none.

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
       The input contracts that the proof assumes are assertions here, and so
       are the phase start, step increment and sweep rules of the
       accumulation proof.
   * - ``pb_ring_bank_chk``
     - Ghost location of the first pop after reset, checked at every write
       of its word, at its Clear and at its ring reads. Tracked contribution,
       one at a time from a pop, through its write, the Clear that takes it
       from the stage and its move into the slot, and no Clear of its slot
       word while it is in flight.
   * - ``pb_core_chk``
     - The fetch rules of the accumulation proof, no Clear of the word of a
       queued contribution due at step N, the dispatched and retired sums for
       the neuron and slot of the first contribution after reset, and
       retirements never ahead of dispatch.

These sections read unit signals outside their port lists by upward name, so
the bind statements are unchanged. They pass in the ``top_accum``,
``top_step`` and ``unit_ring_bank`` suites.
