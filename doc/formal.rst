==========================
Phoebe-SNN: formal proofs
==========================

.. sectnum::

Proofs
======

The formal proofs cover the parts of the accumulation path that simulation
reaches least easily: the order and ownership of contributions in the bank
router, the drain rule and the counters of the step sequencer, and the
landing of every weight in its slot. For the mesh spike router they cover
the flow of flits from input to outputs, their order around the barrier
markers, the arbitration bound of the switch, the link credits, the hold of
an input and the completion of the barrier. They run with SymbiYosys,
one job per proof in ``formal/``, each with its own harness. The neuron
engine proofs run at the reduced size of ``PB_SMALL`` (two banks, 32 neurons,
16 axons and 256 synapses), and the router proofs on a 2 by 2 mesh. Every property is
also written as concurrent SVA at the end of the unit's bound checker, in a
section titled "Formal properties", and runs in every simulation that binds
the checkers.

The seven proofs are listed below.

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
   * - mesh_flow
     - ``pb_mesh_router`` without injection and register file, and
       ``pb_mesh_switch``
     - bounded check, k-induction, cover
     - 12 and 14 cycles, unbounded for the switch
     - about 14.5 min on one core, 8 min on two
   * - mesh_credit
     - ``pb_mesh_output`` linked to a ``pb_mesh_input``
     - k-induction, cover
     - unbounded, induction depth 5
     - about 20 s
   * - mesh_hold
     - ``pb_mesh_input``, link and local port
     - k-induction, cover
     - unbounded, induction depth 4
     - about 25 s
   * - mesh_barrier
     - ``pb_mesh_barrier``
     - k-induction, cover
     - unbounded, induction depth 4
     - about 2 s

``make formal`` runs the jobs side by side, ``JOBS`` at a time and at most
two tasks of a job at once, prints one line per proof and a closing count.
With ``JOBS=4`` it took about 17 minutes on a shared machine of 8 cores,
where the accumulation and flow jobs set the time. A proof passes only when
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

Mesh spike router
=================

Design under proof
------------------

The flow proofs take the mesh router without injection and the register
file: the five inputs, the switch, the four link outputs, ejection and the
barrier, wired as in ``pb_mesh_router``. The harness
(``formal/mesh_flow_harness.sv``) stands in for the four neighbours, for
injection, for the tile and for the register file. The mesh is 2 by 2. One
set of tasks places the router at tile (0, 0), whose east and north ports are
links, and the other at tile (1, 1), whose west and south ports are links, so
every port is proved both as a link and as an edge. The buffer depths are
constants of ``pb_mesh_pkg`` and cannot be reduced: 8 entries for a link
input, 4 for the local input and 4 for the ejection queue.

The arbitration bound is proved on ``pb_mesh_switch`` alone
(``formal/mesh_flow_switch.sv``), with every input of the switch free.

A copy leaves a link output in the cycle it is on ``link_tx_valid``, and the
local output in the cycle the switch hands it to ejection with CTRL.FLUSH
clear. The event port is outside the flow proofs.

Harness
-------

The harness follows the rules of the router interface specification, which
are listed below with the section of Phoebe-SNN mesh spike router: interface
that states each one. Everything else is free in every cycle.

.. list-table::
   :header-rows: 1
   :widths: 62 38

   * - Assumption
     - Rule
   * - A neighbour sends only against its own credit count of 8, while
       ``link_live_out`` is high and its own live level has been high for
       this and the previous cycle.
     - Mesh link, Cycle by cycle and Live levels
   * - A neighbour returns one credit for each flit it has received in an
       earlier cycle, with any delay, and none while it is not live. Its
       counters are full again after its live level falls.
     - Cycle by cycle and Live levels
   * - A fall of a neighbour's live level lasts at least 5 cycles, the
       shortest reset and the first cycle after it.
     - Live levels and Reset
   * - The inputs of an edge port are tied to zero.
     - Ports and Edges
   * - An event mask from a neighbour holds tiles of the mesh and the first
       bit that stands for no tile, inside or outside the input's subtree.
     - Split and subtree, narrowed to keep the proof small
   * - A neighbour sends events of its step T, then marker(T), then moves to
       T + 1, and sends only while T is S or S + 1 of the router. After its
       live level falls it may send flits of any step until the next STEP
       write.
     - Marker wave, Barrier contract and Recovery
   * - Injection writes events of step S from the cycle after the step's
       handshake was first open until marker(S) is written, and marker(S) only after
       the barrier requests it. An event mask holds only tiles of the mesh
       and is not empty. Nothing is written while CTRL.FLUSH is set.
     - Spike acceptance, Record walk and Marker wave
   * - The tile raises ``step_done`` only while ``step_req`` is high and
       holds it until ``step_req`` falls.
     - Step start and handshake
   * - CTRL.FLUSH is set only while RUN, BUSY and STEP_DONE are clear, and
       cleared only once the router is empty and every neighbour has stopped
       sending for two cycles. A neighbour stops at a free moment while
       FLUSH is set and sends again after the STEP write.
     - Recovery, steps 1 to 5
   * - STEP is written only after FLUSH has been cleared, with RUN and BUSY
       clear and the router empty, and the neighbours take the same step.
       RUN stays clear from FLUSH until the STEP write.
     - STEP and Recovery, steps 6 and 7
   * - TILE_EN changes only while RUN and BUSY are clear.
     - CTRL
   * - STOP.ENABLE is clear.
     - Not a rule, see the limits below

Two watched events, A and B, carry the top two axon bits 10 and 11. No other
flit sets the top axon bit, each of the two is written at most once, at a
free moment chosen by the solver, and B is not written before A. The router
does not look at the axon, so this loses no case of the router and keeps the
solver off the data path.

Properties
----------

The properties are listed below. The flow properties hold for A and B on
every output, and the expected copy is the written flit with its mask cut to
the subtree of its input and the region of the output, both taken from the
tables of the interface specification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_flow_on_route``
     - A copy leaves only after the flit was written, and only on an output
       whose region the cut mask reaches.
   * - ``a_flow_copy``
     - Each copy equals the expected copy.
   * - ``a_flow_once``
     - At most one copy leaves on each output.
   * - ``a_flow_delivered``
     - Once every input is empty and no link output register is full, every
       output of the route has sent its copy. An output is excused when FLUSH
       was set after the write, when the neighbour on the flit's input was
       not live after the write, or, for that output alone, when its
       neighbour was not live.
   * - ``a_flow_order``
     - When A and B entered the same input, B leaves on an output of A's
       route only after A has left there or has been excused.
   * - ``a_marker_closes_step``
     - No event of step S leaves an output after marker(S) has left it.
   * - ``a_marker_opens_step``
     - No event of step S + 1 leaves an output before marker(S) has left it.
   * - ``a_priority_legal``
     - Each arbiter pointer is a legal round-robin mask.
   * - ``a_wait_within_turn``
     - The cycles a head has waited for an output while it could have taken
       it, added to the inputs served before it, never pass 4.
   * - ``a_granted_by_fifth``
     - A head is granted an output at the latest in the fifth cycle in which
       it offers an event to the output, the output is ready and no marker
       waits for it (Switch section of the interface specification).

The marker properties start again at every FLUSH and STEP write, and are not
followed after a neighbour's live level has fallen until the next STEP write,
because the barrier of the mesh stops there.

Method and depth
----------------

The job ``mesh_flow`` has six tasks. The flow and order properties are
checked by bounded model check, because k-induction would need an invariant
over every buffer place of five inputs. A bounded check that does not reach
its depth within the time-out fails, like an undecided proof. The tasks are
listed below with the time each takes on one core. Together they take about
14.5 minutes on one core and 8 minutes on two.

.. list-table::
   :header-rows: 1
   :widths: 14 18 26 16 12 14

   * - Task
     - Tile
     - Method
     - Depth
     - Run time
     - Result
   * - flow_sw
     - (0, 0)
     - bounded, yices
     - 12 cycles
     - about 2.5 min
     - PASS
   * - flow_ne
     - (1, 1)
     - bounded, yices
     - 12 cycles
     - about 2.5 min
     - PASS
   * - order_sw
     - (0, 0)
     - bounded, yices
     - 14 cycles
     - about 4 min
     - PASS
   * - order_ne
     - (1, 1)
     - bounded, yices
     - 14 cycles
     - about 4.5 min
     - PASS
   * - arbiter
     - free
     - k-induction, yices
     - unbounded, induction depth 3
     - 4 s
     - PASS
   * - cover
     - (0, 0)
     - cover, yices
     - up to 16 cycles
     - about 1 min
     - PASS

The cover statements and the cycle in which each was first reached are
listed below. A watched flit first leaves in cycle 6, and a link input can
hold 8 flits from cycle 10, so the flow tasks reach a full buffer. The first
event of step S + 1 leaves in cycle 12, after a whole barrier, so the order
tasks check both marker properties on a completed barrier.

.. list-table::
   :header-rows: 1
   :widths: 34 50 16

   * - Cover
     - Event
     - Cycle
   * - ``c_watch_local``
     - A leaves on the local output
     - 6
   * - ``c_recovery``
     - A STEP write after FLUSH
     - 6
   * - ``c_watch_link``
     - A leaves on a link output
     - 7
   * - ``c_order_pair``
     - B leaves on an output after A, from the same input
     - 7
   * - ``c_watch_multicast_delivered``
     - A, with two or more outputs, has left on all of them and the router
       is empty
     - 8
   * - ``c_next_step_after_marker``
     - An event of step S + 1 leaves an output after marker(S)
     - 12

Each property was also shown to fail on a copy of the RTL with one planted
fault, as listed below. Where another property catches the fault first, the
named one was checked with the others removed.

.. list-table::
   :header-rows: 1
   :widths: 50 30 20

   * - Fault
     - Caught by
     - Cycle
   * - The switch does not cut the copy's mask to the output's region
     - ``a_flow_copy``
     - 6
   * - An input requests every output of its subtree, whatever the mask
     - ``a_flow_on_route``
     - 6
   * - An input keeps the granted bits in the head's pending vector
     - ``a_flow_once``
     - 7
   * - A head leaves its input at its first grant
     - ``a_flow_delivered``
     - 7
   * - An input loads its head from a new write while older flits wait in
       its store
     - ``a_flow_order``
     - 8
   * - An input never holds after marker(S)
     - ``a_marker_opens_step``
     - 7
   * - The north marker does not wait for the local input
     - ``a_marker_closes_step``
     - 10
   * - The arbiters serve the lowest input first
     - ``a_wait_within_turn``, and ``a_granted_by_fifth`` with the other
       two removed
     - 4 and 6
   * - The pointer takes the granted input instead of the one after it
     - ``a_priority_legal``
     - 3

Limits
------

The flow and order properties are bounded, so a trace longer than the depth
is not checked. Credit counters, input overflow, the hold of an input and
barrier completion are proved apart, on single units. The router's own reset
within a trace, STOP, STEP writes outside recovery, injection, the register
file and the event port are outside the proofs. Only corner routers of a
2 by 2 mesh are proved, so no router has four links.

Mesh router units
=================

Three unit proofs cover the link credits, the barrier hold of an input and
the completion of the marker barrier. Each job in ``formal/`` has its own
harness, which drives the unit's ports only as the mesh router interface
specification allows. Every assumption names the rule it stands for, in the
sections of Phoebe-SNN mesh spike router: interface. The proofs run at the
smallest size the units allow. The link buffer depth (``LINK_DEPTH``, 8) and
the local input depth (``LOCAL_DEPTH``, 4) are fixed in ``pb_mesh_pkg``, so
they are proved at their product values. Where a unit takes the mesh size,
or a harness builds region masks, the mesh is 2 by 2.

The jobs are listed below, with the run time of each task on one core.

.. list-table::
   :header-rows: 1
   :widths: 16 26 14 14 14 16

   * - Job
     - Design under proof
     - Task
     - Method
     - Depth
     - Run time
   * - mesh_credit
     - ``pb_mesh_output`` linked to a west ``pb_mesh_input``
     - prove
     - k-induction with bitwuzla
     - unbounded, induction depth 5
     - about 3 s
   * -
     -
     - cover
     - cover with yices
     - up to 30 cycles
     - about 16 s
   * - mesh_hold
     - ``pb_mesh_input``, west port
     - link
     - k-induction with bitwuzla
     - unbounded, induction depth 4
     - about 5 s
   * -
     - ``pb_mesh_input``, local port
     - local
     - k-induction with bitwuzla
     - unbounded, induction depth 4
     - about 2 s
   * -
     -
     - cover_link, cover_local
     - cover with yices
     - up to 30 cycles
     - about 14 s and 3 s
   * - mesh_barrier
     - ``pb_mesh_barrier``
     - prove
     - k-induction with bitwuzla
     - unbounded, induction depth 4
     - about 1 s
   * -
     -
     - cover
     - cover with yices
     - up to 20 cycles
     - about 1 s

Every task ends in PASS. A job with tasks runs them in parallel under
``make formal``, and the three jobs together take about 30 s on two cores.
On a loaded machine the cover tasks of mesh_credit and mesh_hold took up to
about 1 minute.

Link credits
------------

The harness connects a link output of one router to the west input of the
next, at (1, y) of the mesh, with the flops of the link as they stand in the
RTL, so the credit loop runs cycle by cycle as in section Cycle by cycle.
The live level of the receiving router is a flop of the harness. Both
routers are reset at free times, independently. The assumptions are listed
below.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Assumption
     - Rule
   * - Both routers start in reset, and every reset pulse lasts at least 4
       cycles.
     - Live levels, and Reset
   * - The switch grants the output only while ``output_switch_ready`` is
       high.
     - Switch
   * - The receiver's switch grants only a valid head, and only outputs that
       the head still requests.
     - Switch
   * - The position of the receiver is constant.
     - Edges

The sender's flits, FLUSH of both routers, the receiver's grants, barrier
step and release are otherwise free in every cycle. The properties are
listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_counter_range``
     - The credit counter stays within 0 to 8.
   * - ``a_send_has_credit``
     - The output sends only while its counter is above 0.
   * - ``a_no_write_when_full``, ``a_occupancy_range``
     - The receiving input never writes into a full buffer and never holds
       more than 8 entries.
   * - ``a_credits_kept``
     - While both routers are out of reset and each has registered the
       other's live level, the counter, the output register, the input
       register, the buffer, the credit pulse and the sender's credit register
       hold exactly 8 credits between them.

The cover task reaches a send that takes the last credit (cycle 14), a
credit pulse with the counter at 0 (cycle 15), a full receiving buffer
(cycle 17) and a send after a later reset of the receiver (cycle 12).

Barrier hold
------------

The harness drives one input, either the west link input or the local input,
on a 2 by 2 mesh at a free position. On the link, a neighbour model sends
against its own credit counter, which is full after either router's reset,
and takes a credit as soon as its pulse arrives. It may send later than it
could, so it stands for every sender with a longer credit latency. The
assumptions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Assumption
     - Rule
   * - Both routers start in reset, and every reset pulse lasts at least 4
       cycles.
     - Live levels, and Reset
   * - The neighbour sends only against credit and only while it sees this
       router's ``link_live_out`` high.
     - Cycle by cycle
   * - The switch grants only a valid head, and only outputs that the head
       still requests.
     - Switch
   * - The position of the router is constant.
     - Edges

Barrier step, release and FLUSH are free in every cycle, and so are the
contents of every flit and the valid of the local input. The properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_hold_offers_nothing``
     - A holding input offers no head to the switch.
   * - ``a_hold_no_pop``
     - A holding input removes nothing from its buffer unless FLUSH is set.
   * - ``a_hold_head_stable``, ``a_hold_read_ptr_stable``,
       ``a_hold_entry_stable``, ``a_hold_only_writes``
     - After a holding cycle without FLUSH, with the neighbour still live,
       the head and every occupied store entry are unchanged, the read
       pointer has not moved and the occupancy has grown only by the write.
   * - ``a_credits_bound``
     - On the link, the neighbour's credits, the input register, the buffer
       and the credit pulse never hold more than 8 credits.
   * - ``a_take_sets_hold``, ``a_hold_rises_on_take``,
       ``a_take_not_holding``
     - The take pulse of marker(S) comes only from an input that is not
       holding. Without a release or FLUSH in its cycle the input holds from
       the next cycle, and a hold never starts without a take.

A flit that the neighbour sends before the router has registered its live
level is dropped with its credit, which the specification allows, so the
credit sum is a bound here and not an equality. For the induction the harness
also proves that no write finds the buffer full and that the store pointers
agree with its count. The cover tasks reach a held
event at the head (cycle 10 on the link, 8 on the local input), a write while
holding (11, 9), a full buffer while holding (17, 11) and a release with an
event at the head (10, 8).

Barrier completion
------------------

The harness drives ``pb_mesh_barrier`` alone. The tile, the registers and the
seen flags and take pulses of the inputs are free. The harness keeps, for the
current barrier, the outputs whose marker the switch has sent and whether
ejection has consumed marker(S). Both clear with the unit's flags, at completion, at a STEP write
and under FLUSH. The assumptions are listed below.

.. list-table::
   :header-rows: 1
   :widths: 55 45

   * - Assumption
     - Rule
   * - The switch sends a marker on an output only while the barrier
       requests it there.
     - Marker wave
   * - Ejection consumes marker(S) only after the local output has sent it,
       and FLUSH empties the ejection queue.
     - Marker wave, and Run, stop and flush
   * - Ejection consumes the markers of the local output in the order they
       were sent. One left on its way by a STEP write has no event ahead of
       it, so it is consumed before the local output sends the next marker
       and before a further STEP write.
     - Ejection, and STEP
   * - The edge flags are constant from the second cycle after reset.
     - Edges

The properties are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Statement
   * - ``a_complete_link_sent``
     - At completion every link output has sent marker(S) in this barrier or
       is an edge output.
   * - ``a_complete_local_sent``, ``a_complete_local_consumed``
     - At completion the local output has sent marker(S) and ejection has
       consumed it.

For the induction the harness also proves that its record of sent markers
matches the unit's issued flags, its consumed flag the local sent flag, and
that no marker of the current barrier is sent or consumed while a stale one
is on its way. The cover task reaches a stale marker of step S consumed after
a STEP write (cycle 4), a completion at a corner of a 2 by 2 mesh (cycle 5),
one with no edge output (cycle 5) and a second completion (cycle 6).

Vacuity
-------

Besides the covers, each proof was run against faults planted in a scratch
copy of the RTL, outside the repository. Every fault makes its proof fail,
and a bounded check with the same harness finds the counterexample listed
below.

.. list-table::
   :header-rows: 1
   :widths: 50 32 18

   * - Fault
     - Property violated
     - Cycle
   * - Output ready set from the present counter instead of the next one
     - ``a_send_has_credit``
     - 15
   * - Input credit returned for every write as well as every pop
     - ``a_credits_kept``
     - 10
   * - Input offers its head while holding
     - ``a_hold_offers_nothing``
     - 8
   * - Input drops an empty-request head while holding
     - ``a_hold_no_pop``
     - 8
   * - Barrier takes an ejected marker of any step as the local one
     - ``a_complete_local_consumed``
     - 3
   * - Barrier counts the north output as sent from the start
     - ``a_complete_link_sent``
     - 5
   * - Barrier counts a consumed marker(S) that the local output sent before
       a STEP write (the RTL before the fix of design review row R16)
     - ``a_complete_local_consumed``
     - 5

The bounded checks of the barrier faults leave out the four strengthening
assertions, so the completion properties themselves are seen to fail. With
them, the proof fails on ``a_local_sent_matches`` in the base case for the
first fault and in the induction step for the second.

Limits
------

The link proofs use a non-edge port on both ends, so an edge output and an
edge input are left to simulation (``a_edge_silent`` and ``a_edge_ignored``).
Flit contents are free but are not checked here. Order, loss and duplication
belong to the flow proof. The barrier proof assumes that a marker left on its
way to ejection by a STEP write is consumed before the next local marker is
sent, which holds because nothing is ahead of it in ejection and the next
marker needs a new step.

Properties in simulation
------------------------

The proof properties run in every simulation that binds the checkers, in the
section titled "Formal properties" of each checker or in an assertion that
already stated them, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Properties
   * - ``pb_mesh_output_chk``
     - ``a_send_has_credit`` (new), with ``a_counter_range`` and the sender's
       share of the link credits in ``a_in_flight``
   * - ``pb_mesh_input_chk``
     - ``a_hold_keeps_store`` (new), with ``a_no_write_when_full``,
       ``a_occupancy_range``, the receiver's share of the credits in
       ``a_credit_invariant``, and the hold in ``a_valid_head``,
       ``a_no_grant_holding``, ``a_holding_keeps_head``, ``a_head_stable``
       and ``a_entry_keep``
   * - ``pb_mesh_barrier_chk``
     - ``a_complete_after_ejection`` (new), with ``a_complete_all_sent``,
       ``a_link_sent_flag`` and ``a_local_sent_after_issue``

The credit sum of a whole link needs both of its ends, so simulation checks
it in the testbench's link checker of the mesh grid suites, as the number of
flits outstanding against 8 credits.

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

The checker sections of the mesh router are listed below. They pass in every
``mesh_*`` suite.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Checker
     - Properties
   * - ``pb_mesh_router_chk``
     - One event watched at a time, on an input that rotates every cycle,
       followed by its place in the input buffer: its cut mask and request
       vector at the write, the head it becomes, one grant per output with
       the expected copy, its copies on the link registers, and no pop before
       every copy is granted unless FLUSH is set. The marker properties of
       the flow proof, while the link traffic keeps to the barrier protocol.
   * - ``pb_mesh_switch_chk``
     - The arbitration bound and pointer properties of the switch proof.
