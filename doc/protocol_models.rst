==============================
Phoebe-SNN: protocol models
==============================

.. sectnum::

The timestep protocol and the ring bank pipeline were model-checked in Murphi
before their RTL was written. Two models cover them. ``murphi/step_protocol.m``
treats the step handshake, the tag window and the epoch drain as messages
between the barrier controller, the event sources and the tile.
``murphi/ring_bank.m`` follows one ring bank cycle by cycle, with its 16 slot
macros, the wrap stage, the accumulate pipeline, forwarding, combining and the
Clear walk. Both run at the smallest size at which requests collide. The link
and barrier protocol of the mesh spike router is covered by
``murphi/mesh_protocol.m`` (section 3), the step sequence, flag banks and
weight writer of the plasticity engine by ``murphi/plast_protocol.m`` (section
4), and ``make model`` checks all four (section 5).

The decisions in sections 1.4 and 2.4 are binding on the RTL of
``pb_step_seq``, ``pb_ingress`` and ``pb_ring_bank``, those in section 3.4
on ``pb_mesh_router``, and those in section 4.4 on ``pb_plast``. Each
counterexample in sections 1.5, 2.5, 3.5 and 4.5 is a test case for the
testbench. Each was found by a run of the model with one rule taken out or
changed (for case S-1, with a stricter property), and the models as committed
pass.

Step protocol model
===================

Model
-----

The controller runs the four-phase ``step_req``/``step_done`` handshake and
raises ``step_req`` for step N+1 only when every event tagged N has been
offered to the ingress port (the barrier contract). It can also lower
``step_req`` and raise it again before ``step_done`` has fallen, which is the
error case of the handshake. Each level change of ``step_req`` and
``step_done`` is a message, and a message that the receiving state does not
expect is an error.

Two sources send events. The fast source sees each new ``step_req`` at once,
the slow one some time later. Each sends tags one below, equal to or one above
its own view of the step, as far as the barrier contract allows, so the tile
sees tags N-1, N and N+1, including events tagged above the barrier step
(events *ahead* of the barrier).

The tile classifies each event at the port against N, counts it in the
in-flight counter of its epoch, replaces it by its list length at the axon
lookup and retires each contribution when its ring or stage write is
performed, two at a time when a combined pair is written. The drain, the one
Clear of the phase, the increment of N, the egress and ``step_done`` follow
the timestep protocol of the interface specification.

Size and what is left out
-------------------------

The model is reduced as listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - In the model
   * - Step numbers
     - Held relative to N. When N increments every stored tag, slot and the
       barrier step move down by one and the parity of N flips, so the epoch
       bits are reused as in the RTL. Slots are computed modulo 16.
   * - Axon lists
     - Empty, one delay-16 entry, or two delay-1 entries, all to one neuron
   * - Queues
     - One event per source in flight to the port, a 1-entry ingress queue,
       one list in the fetch, a 2-entry bank queue
   * - Ring
     - One word. The phase is one Clear, and the ring is represented by the
       step at which each target is next read.
   * - Egress
     - At most one spike per step, taken by the mesh at any time

The model leaves out charge values and their order (section 2 covers them),
the STEP register write, CTRL.ENABLE, the ring sweep, reset, list errors, and
contributions with delays other than 1 and 16.

Properties
----------

The properties checked are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - Drain before read
     - When the phase reads slot N mod 16, no accepted event or contribution
       tagged N-1 is in the ingress queue, the fetch or the bank queue.
   * - Slot of the due step
     - Every written contribution lands in slot (tag + delay) mod 16, and that
       slot (or the stage, which the next Clear moves into it) is next read
       at exactly the due step. No contribution is still in flight when N
       passes its due step.
   * - Stage
     - The stage takes only charge due at N+16 and is empty when N
       increments.
   * - Window
     - An event that meets the barrier contract is dropped only if an event
       ahead of the barrier was accepted since N last changed.
   * - Combining
     - A combined pair has one due step.
   * - Counters
     - Each epoch counter equals the events and contributions of that epoch
       in flight, and never underflows at lookup or retirement.
   * - Handshake
     - No unexpected message. ``step_done`` rises only after N has passed the
       requested step, and spikes carry the step of their phase.
   * - Progress
     - From every reachable state the controller can again see ``step_done``
       high, so no step hangs and the barrier keeps advancing (liveness), and
       no state is without a successor.

Decisions
---------

The model required the decisions below.

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - #
     - Decision
   * - S1
     - The drain of step N completes once the counter of epoch (N-1) mod 2 is
       zero while the step is in its drain. Completion is held until N
       changes, and events tagged N-1 are late from then on, even if the
       counter is zero again later.
   * - S2
     - A contribution is retired when its ring or stage write is performed,
       and a combined operation retires all its members in that cycle. An
       event with an empty list retires at the axon lookup.
   * - S3
     - A rise of ``step_req`` while ``step_done`` is still high is not
       discarded. The level is sampled again once ``step_done`` has fallen,
       and if it is still high a new step starts. Discarding the rise would
       leave the controller waiting for a ``step_done`` that never rises.
   * - S4
     - The rule that no event tagged N-1 is accepted after an event tagged N
       since N changed is kept. The model passes with and without it, because
       under the barrier contract no event tagged N-1 follows an event tagged
       N unless a source is ahead of the barrier. It is the only rule that
       drops an event which meets the contract (case S-1), so the
       specification must also require that no event tagged N is offered to
       a tile before ``step_req`` for step N has risen somewhere on the chip.
   * - S5
     - Combining requires the same slot and the same epoch (case S-2).
   * - S6
     - A delay-16 contribution goes to the stage only if its epoch equals
       N mod 2 (case S-3). One tagged N-1 goes to slot (N-1) mod 16.

Counterexamples
---------------

The cases below were found with the rule named in the first column taken out.
Step numbers are absolute, and the tile starts with N = 0 after step 15 has
completed, with ``step_req`` low.

.. list-table::
   :header-rows: 1
   :widths: 6 14 45 35

   * - #
     - Rule removed
     - Stimulus
     - Expected outcome
   * - S-1
     - none (property without the ahead exception)
     - With ``step_req`` low, offer event A tagged 0 (ahead of the barrier),
       then event B tagged 15 with any list.
     - A is accepted in epoch 0. B is dropped as late and counted in
       CNT_LATE, ERROR.LATE is set, and no contribution of B reaches the
       ring.
   * - S-2
     - epoch in combining
     - With ``step_req`` low, offer an event tagged 15 whose list has two
       delay-1 entries for neuron n, then an event tagged 0 with one delay-16
       entry for n, so that the three entries meet in the bank queue. Raise
       ``step_req``.
     - The delay-1 weights (combined or not) are in the charge of n at
       step 0. The delay-16 weight goes to the stage, is absent from step 0
       and appears at step 16.
   * - S-3
     - epoch in the stage rule
     - With ``step_req`` low, offer an event tagged 15 with one delay-16 entry
       for neuron n. Run steps 0 to 15.
     - The weight lands in slot 15, the stage stays zero, and the weight
       is in the charge of n at step 15 only.
   * - S-4
     - drain on epoch N mod 2
     - With ``step_req`` low, offer an event tagged 15 with a delay-1 entry
       for neuron n, hold the datapath with bank backpressure, and raise
       ``step_req`` while the event is still in the ingress queue.
     - The phase of step 0 starts only after the entry has been written, and
       the weight is in the charge of n at step 0.

Ring bank model
===============

Model
-----

The model holds the 16 slot macros and the wrap stage of one bank at full
count, with the mapping of the full bank: slot s is macro s, and local neuron
i is lane i mod 2 of word i / 2. Each cycle the router may
deliver contributions into the bank queue, and the sequencer may issue the
next Clear or, with every word cleared, increment N. The accumulate lane and
the Clear have five stages (issue, macro read, read data, modify, macro write)
and keep the three latest written words for forwarding. A macro read returns
the content before any write of the same cycle.

An accumulate takes the queue head, combined with the next entry when it has
the same slot, neuron and epoch, as one clamp triple. Its target is decided at
issue: the stage for a delay-16 contribution whose epoch is N mod 2 and whose
word the clear pointer has not passed, else its slot. The modify stage takes
the newest of the three older writes to the same macro and word, else the read
data. The Clear of word w reads slot N mod 16 and the stage, hands the slot
word to the lane and writes the stage word into the slot and zero into the
stage.

The abstract ring is updated at dispatch with one saturating add at a time,
keyed by due step. Every cell of the model carries, beside its charge, the
number of contributions applied to it, which forwarding and the Clear carry
like data.

Size and what is left out
-------------------------

The model is reduced as listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - In the model
   * - Words and lanes
     - 2 words of 2 lanes. Contributions address three neurons, both lanes of
       word 0 and one lane of word 1.
   * - Charge
     - -2 to +2 with saturation at both rails, weights +1 and -2
   * - Contributions
     - 3 per run, each tagged N-1 with delay 1 or tagged N with delay 16
   * - Router
     - Up to two contributions a cycle, two only for one neuron, into a
       3-entry queue with credits
   * - Combining
     - Up to 2 entries
   * - Steps
     - The phase of one step and the increment of N. Tag N-1 contributions
       stop at the first Clear, as the drain guarantees.
   * - Clear cadence
     - Any cycle, which includes one Clear every four cycles

The model leaves out the sweep, ring reads, contributions to slots other than
N mod 16 (delay 1 tagged N, delay 16 tagged N-1), which never meet a Clear
and forward like the ones modelled, and more than one increment of N. The
hand-off to the lane and the increment rule are checked for one phase only.

Properties
----------

The properties checked are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - Exactly once, in order
     - With nothing queued or in flight, every slot word and the stage equal
       the abstract ring, charge and applied count. For slot N mod 16 the
       slot holds the charge due at N until its Clear and the charge due at
       N+16 after it, and the stage holds the charge due at N+16 until the
       Clear and zero after it.
   * - Hand-off
     - Each lane of the slot word that a Clear hands over equals the abstract
       charge due at step N.
   * - Clear slot read
     - No write to the slot word of a Clear is in flight when it reads.
   * - Ports
     - No two reads and no two writes of one macro in one cycle.
   * - Stage
     - Every stage word is zero when N increments.
   * - Progress
     - From every reachable state the bank can write every queued
       contribution and complete the phase (liveness).

The run also reaches each of these cover points: a combined pair, forwarding
from each of the three older writes, a Clear taking the stage word from an
accumulate, an accumulate taking the slot word from a Clear, an accumulate
waiting for a Clear, delay-16 charge in the stage at its Clear, and saturation
at both rails.

Decisions
---------

The model required the decisions below.

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - #
     - Decision
   * - R1
     - The stage-or-slot decision is taken at issue, in the cycle in which the
       accumulate actually issues. An entry that waits is decided again.
   * - R2
     - The clear pointer counts the Clears issued in the current phase and
       steps in the cycle of the Clear issue. A word is passed once its Clear
       has issued. An accumulate to slot N mod 16 or the stage in the cycle
       of a Clear issue waits one cycle and then goes to the slot, because the
       pointer has passed its word (case R-6).
   * - R3
     - The modify stage uses the newest of the three older writes to the same
       macro and word: the operations one, two and three issue cycles ahead.
       The third writes in the cycle of the reader's macro read, so the read
       data of that cycle is never used for that word (case R-5).
   * - R4
     - A Clear forwards as a reader of the stage word (case R-2) and as a
       writer of the slot word, with its forwarded stage word as the value
       (case R-1). Its slot read needs no forwarding, and its zero write to
       the stage is not a forwarding source, because of R5.
   * - R5
     - N increments only after the last Clear of the phase has written, that
       is, with no Clear in the macro read, read data, modify or write stage
       (case R-3). The lanes meet this because the last lane reports after it
       has received the last charge word, but the bank checker must assert
       it.
   * - R6
     - Combining groups only entries present in the queue at issue, with the
       same slot, neuron and epoch (case R-4). The composed triple gives the
       same charge as the members added one at a time.
   * - R7
     - The first Clear of a phase may issue in the cycle in which the last
       write of tag N-1 is in the write stage, because the Clear reads one
       cycle later.

Counterexamples
---------------

The cases below were found with the rule named in the first column taken out
or changed. Cycle 0 is the first cycle of the case, and a contribution that
enters the bank queue in cycle c can issue in cycle c+1. Neuron n is lane 0 of
word 0, the ring starts at zero, and no step is in its phase at cycle 0.

.. list-table::
   :header-rows: 1
   :widths: 6 14 45 35

   * - #
     - Rule removed
     - Stimulus
     - Expected outcome
   * - R-1
     - Clear as forwarding writer of the slot word
     - Cycle 0: delay-16 contribution +1 tagged N for n. It issues in
       cycle 1 to the stage. Cycle 2: the Clear of word 0 issues, and a
       second delay-16 contribution +1 for n enters the queue. It issues in
       cycle 3 to slot N mod 16 and reads the slot before the Clear writes
       it in cycle 6.
     - Slot N mod 16 holds +2 for n, the stage holds 0, and n's charge at
       step N+16 is +2.
   * - R-2
     - Clear stage read forwarding
     - Cycle 0: delay-16 contribution +1 tagged N for n. It issues in
       cycle 1 to the stage and writes it in cycle 5. The Clear of word 0
       issues in cycle 2 and reads the stage in cycle 3.
     - Slot N mod 16 holds +1 for n after the Clear, and the stage holds 0.
   * - R-3
     - N increments after the last Clear has written
     - Cycle 0: delay-16 contribution +1 tagged N for n, issued in cycle 1 to
       the stage. The Clears of words 0 and 1 issue in cycles 3 and 4, and
       the phase ends in cycle 5.
     - N increments no earlier than cycle 9, the stage is zero at that
       point, and slot N mod 16 holds +1 for n.
   * - R-4
     - epoch in combining
     - Cycle 0: two contributions +1 for n enter the queue together, first
       tagged N-1 with delay 1, then tagged N with delay 16.
     - Two operations issue, in cycles 1 and 2. The Clear of step N hands +1
       for n, and +1 is left for step N+16.
   * - R-5
     - third forwarding source
     - Cycle 0: contribution +1 tagged N-1 with delay 1 for n, issued in
       cycle 1. Cycle 3: the same again, issued in cycle 4, whose macro read
       in cycle 5 meets the first write.
     - Slot N mod 16 holds +2 for n.
   * - R-6
     - accumulate waits for a Clear
     - Cycle 0: delay-16 contribution +1 tagged N for n. In cycle 1 the Clear
       of word 0 issues.
     - The accumulate issues in cycle 2 to slot N mod 16. Slot N mod 16
       holds +1 for n, and the stage holds 0.

Mesh router model
=================

Model
-----

The model holds a 2 by 2 mesh of routers, each with its tile, and the host
that writes their registers. Tile r sits at (r mod 2, r / 2), so the X link of
router r goes to router r xor 1 and the Y link to router r xor 2. Every flit,
credit, marker and handshake level change is a message, and a message that the
receiving state does not expect is an error.

Each router has a link input and a link output on X and Y, the local input and
the local output with its ejection queue. A link output holds a credit counter
for the input buffer at the other end. The switch grants one output copy at a
time, so a multicast head can leave on some of its outputs and later on the
others, and it holds its buffer slot until its last copy has left. The copy on
output o carries the mask bits of region o, and the receiving input computes
its request vector from them.

The barrier follows the router interface specification (section 9). The tile
handshake sends ``step_req`` and ``step_done`` over one-place wires in each
direction, and the marker request of the step is raised when ``step_done`` is
seen high, or at the start of a step with TILE_EN clear. Inputs pop markers,
set their seen flag and hold. Marker(S) is sent on an output once every input
that feeds it has seen marker(S), and completion increments S, sets ARMED and
releases the holds.

Tiles 0 and 3 run the full four-phase handshake and may be slow, so a
neighbour can run one step ahead of them. In each step tile 0 sends no spike or
one broadcast spike, and tile 3 no spike or one spike to the other tile of its
column (tile 1). Tiles 1 and 2 run their whole handshake in one move and send
no spikes. Every tile checks the barrier contract of the neuron engine on each
event it accepts, with N the next step whose phase has not ended. An event
tagged N is accepted, an event tagged N-1 only if no event tagged N has been
accepted since N changed, and any other tag is an error.

The host can run in two modes, chosen at the start. In the plain mode it
clears RUN in router 0 once, at any point, and sets it again, and in one
start state tile 1 has TILE_EN clear and its router sinks every event. In the
recovery mode it runs the recovery procedure once, either at any point of
normal operation or right after a reset of router 3 alone, and then lets the
mesh run on.

Size and what is left out
-------------------------

The model is reduced as listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - In the model
   * - Mesh
     - 2 by 2. Edge ports are left out, and the barrier counts them as seen
       and sent.
   * - Buffers
     - Link and local inputs hold 2 flits, the ejection queue 2 entries. The
       output register, the link and the input register are folded into the
       buffer write.
   * - Steps
     - Held modulo 3. Whenever no router is at step 0, every stored step
       number moves down by one, so the routers are at steps 0 and 1 in normal
       operation.
   * - Spikes
     - At most one per tile and step, from tiles 0 and 3 only. One flit per
       spike (one record).
   * - Internal moves
     - Marker pops, marker sends, credit returns, marker consumption,
       barrier completion, the sink and the FLUSH discard are taken as soon
       as they are enabled, because no other move can disable them.
   * - Host
     - RUN toggled once (plain mode), one recovery per run (recovery mode).
       The host writes the routers in index order. Clearing RUN, clearing
       FLUSH and the STEP writes each act on the whole mesh in one move.
   * - Reset
     - Router 3 only, as one move in which both ends of its links see the
       reset, followed at once by the start of the recovery.

The model leaves out the cycle timing of the link (section 4 of the router
interface specification), credits in flight (a credit returns in the move that
frees its slot), round-robin order, the neuron and record tables, STOP, the
APB interface, error counters, and the spike queue between the spike port and
the local input. Events of tiles 1 and 2 and masks other than the two above
are not generated, and neither mode combines the sink with a recovery. The
liveness properties of rumur are not used, because their proof on this state
space takes longer than the time limit. Progress is checked by the stuck-state
check together with the quiet-mesh invariant below.

Properties
----------

The properties checked are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - Barrier contract
     - When a router raises ``step_req`` for step N, no event tagged N-1 is
       still owed to its tile. Every accepted event is tagged N, or N-1
       before any event tagged N.
   * - Exactly once
     - A ghost table holds, per source, step and destination, whether a copy
       is owed. A spike sets the bits of its mask, and each delivery (or sink)
       must find its bit set and clears it. FLUSH and reset clear the bits of
       the copies they destroy.
   * - Credits
     - Every credit counter lies between 0 and 2 and equals the free slots of
       the input at the other end minus the credits on their way back.
   * - Marker order
     - Each link carries only events of the step after the last marker sent
       on it, and markers in step order, so no event of step S follows
       marker(S) and none of step S+1 precedes it.
   * - Routing
     - Every copy stays inside the subtree of the input it enters.
   * - Barrier
     - In normal operation no marker of another step reaches an input, and the
       local output consumes only marker(S). No router is more than one step
       ahead of another.
   * - Progress
     - No state is without a successor (stuck-state check), and whenever
       every message has been delivered and every tile is idle, all routers
       are at the same step. RUN is toggled only once, so a barrier that
       cannot complete leaves the model stuck.
   * - Handshake
     - No level change of ``step_req`` or ``step_done`` arrives in a state that
       does not expect it, and neither wire changes twice before it is
       sampled.

The run reaches these cover points: a head granted on some outputs and waiting
for others, a router one step ahead of another, a holding input with an event
of the next step behind its marker, RUN clear with a barrier in progress, an
event tagged N-1 accepted after the tile finished step N-1, and a completed
recovery after a router reset.

Decisions
---------

The model required the decisions below.

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - #
     - Decision
   * - M1
     - The marker request of the local output drops as soon as the switch
       has put marker(S) into the ejection queue, and stays low until
       completion. The local sent flag is still set when ejection consumes
       the marker (case M-1).
   * - M2
     - The recovery waits, after clearing RUN, until STATUS.BUSY and
       STATUS.STEP_DONE are clear in every router and STATUS.STEPPING is clear
       in every tile. STATUS.BUSY alone is clear at once after a router reset,
       while its tile may still run the step that the reset cut short
       (case M-2).
   * - M3
     - Each step of the recovery is completed in every router before the
       next one starts: FLUSH is cleared everywhere, then STEP is written in
       every router and tile, then RUN is set (case M-3).
   * - M4
     - Under FLUSH a flit already in an output register still goes out on
       the link, where the receiver discards it and returns its credit.
       Dropping it at the sender would lose the credit, and EMPTY would never
       be set.
   * - M5
     - A router whose registered ``step_done`` is high after reset treats it
       as a rise while idle (STEP_PROTOCOL) and starts no step until it has
       fallen.
   * - M6
     - ARMED and the hold of an input are both needed. Without ARMED a router
       repeats its step once the handshake is idle (case M-4), and without
       the hold an event of step S+1 can overtake an event of step S at the
       local output (case M-5).

Note that in the RTL the marker request of a link output is a flop. Its next
value must take ``marker_sent`` of the same cycle into account, or the marker
is sent twice. The model works at message level and cannot show this.

Counterexamples
---------------

Cases M-1 to M-3 were found with the rules of the router interface
specification as first written, and cases M-4 and M-5 with the rule named taken
out. Steps are numbered from 0 after reset, and all routers have RUN and
TILE_EN set unless stated otherwise.

.. list-table::
   :header-rows: 1
   :widths: 6 12 25 20 20 17

   * - #
     - Rule
     - Stimulus
     - Expected outcome
     - Observed in the model
     - Test
   * - M-1
     - local sent flag set only at consumption, request still up
     - No spikes. All four tiles finish step 0. Keep RUN clear in router 3
       after its barrier of step 0 completes, so that its marker(1) is never
       sent.
     - Router 1 puts one marker(0) into its ejection queue. It completes
       step 0 once and does not complete step 1 (CNT_BARRIERS stays 1,
       STATUS.SENT local bit clear after completion).
     - Router 1 puts marker(0) into the ejection queue twice. The second is
       consumed after completion and sets the local sent flag of step 1, so
       the barrier of step 1 can complete without marker(1) from router 3.
   * - M-2
     - recovery waits for STATUS.BUSY only
     - Router 3 raises ``step_req`` for step 0 and is reset before its tile
       has raised ``step_done``. Run the recovery.
     - The host waits until tile 3 has finished the cut step and its
       ``step_done`` has fallen. The STEP write to tile 3 is taken, and the
       next ``step_req`` rises with ``step_done`` low.
     - BUSY is clear at once after the reset, the STEP write to tile 3 is
       refused, and ``step_req`` rises again before tile 3 has seen it fall,
       with the cut step still running.
   * - M-3
     - recovery steps done router by router
     - Start the recovery at any point. After EMPTY, clear FLUSH, write STEP
       and set RUN in router 0 before clearing FLUSH in routers 1 to 3.
     - The mesh completes the next barrier in every router.
     - Marker(S) of router 0 is discarded by routers 1 and 2 under FLUSH.
       Router 0 completes step S, routers 1 to 3 wait for its marker forever,
       and the mesh stops.
   * - M-4
     - ARMED
     - Tile 0 sends a broadcast spike in step 0 and is slow to raise
       ``step_done``. Tile 1 finishes step 0 early.
     - Router 1 raises ``step_req`` once for step 0 and again only after
       the barrier of step 0 has completed.
     - Router 1 starts step 0 again as soon as its handshake is idle, and
       the event tagged 0 from tile 0 reaches tile 1 at N = 2, outside its
       window.
   * - M-5
     - hold of an input
     - Tile 3 sends a spike tagged 0 to tile 1, and its copy waits in the Y
       input of router 1 (tile 1 ``tready`` low). Tile 0 sends a broadcast
       spike tagged 1 once router 0 has completed step 0. Raise ``tready``.
     - Tile 1 receives the event tagged 0 before the event tagged 1.
     - The event tagged 1 overtakes at the local output, and the event
       tagged 0 is late at tile 1.

Each case runs as a top-level test of the router. M-1 is
``modes_barrier_once_with_run_held`` and M-3 is ``modes_recovery_order``,
with ``modes_run_into_flush`` for the stopped barrier it warns of, in
``mesh_modes``. M-2 is ``reset_in_tile_step_recovery`` in ``mesh_reset``.
M-4 and M-5 are covered by ``grid_slow_tile`` in ``mesh_grid`` and by
``mesh_barrier_hold`` in ``mesh_router``.

Plasticity engine model
=======================

Model
-----

The model covers the step sequence of the plasticity engine with its two
flag banks, and the weight writer with its reads and writes in flight against
a memory, across both resets. The taps and the writer meet only through the
sweep, so the model runs in one of two modes, chosen at the start, and the
two state spaces add instead of multiplying.

In the tap mode one rule firing is one clock cycle, in which the barrier
controller, the pre tap, the sequencer and an APB host act together. The
controller runs a correct four-phase handshake and may raise ``step_req`` in
any cycle in which ``step_done`` is low. The tap takes a beat tagged P, N or
N+1, relative to N in that cycle, or none. Each beat is classified as the
plasticity engine interface specification states (section 3.2), and a
recorded beat sets its flag at the end of the cycle after its handshake. The
sequencer takes the request, drains, sweeps for one or two cycles, runs the
trace pass and the flag clear and raises ``step_done``. A request taken with
ENABLE clear is answered with the flag clear alone. The host writes
CTRL.ENABLE (set or clear), STEP (any value) or CLEAR, each with a setup and
an access cycle that hold requests, and the write is refused where the
specification refuses it. The engine reset comes once, between any two
cycles, and the tap is not ready in the first cycle after it.

In the writer mode every channel transfer is a message. A learning step
queues 2 or 3 updates of distinct slots, and the next step may start as soon
as the last of them is queued, because ``step_done`` does not wait for the
writer. The engine issues reads in queue order, takes their data, builds one
write per update, and the port holds ``arvalid``, ``awvalid`` and ``wvalid``
with their payloads until the memory takes them. The memory takes AR, AW and
W on their own channels with any delay, returns R in order, performs a write
once it holds both its AW and its W, and returns B in order. One R and one B
per run may carry an error. The engine reset and the port reset (with the
memory) each come once, at any point. The port reset takes four moves: the
port and the memory are cleared, the engine sees the reset through the
synchronizer and drops its updates, the port leaves reset, and the engine
sees it back.

Size and what is left out
-------------------------

The model is reduced as listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - In the model
   * - Step numbers
     - Modulo 4 in the tap mode, which tells N, P and older steps apart
   * - Taps and flags
     - The pre tap with one axon, so each bank is one flag. The post tap
       works in the same way.
   * - Sweep
     - One or two cycles in the tap mode, with no updates. In the writer
       mode the drain, trace pass, flag clear and handshake are folded into
       the start and end of the sweep, which is all that meets the writer.
   * - Updates
     - 2 or 3 per step, to slots 0 to 2, through a 2-entry update queue
   * - Limits
     - 2 reads outstanding, 2 writes awaiting a response, 3 updates held
       between their read and their write. The held limit does not bind at
       this size.
   * - Slot content
     - One bit per slot that every write flips, so a write based on stale
       data is seen
   * - Steps of the writer
     - Told apart by a number from 0 to 3, the lowest that no live update
       uses
   * - CLEAR
     - 2 cycles
   * - Errors and resets
     - One read error, one write error, one engine reset and one port reset
       per run

The model leaves out the learning arithmetic and the trace and eligibility
values, STEP_PROTOCOL errors, the table windows, the counters (each drop is a
move that the RTL counts), MODULATOR and LEARN, stray R and B beats, and the
APB access in the first cycle after reset. In the writer mode it leaves out
the cycle timing of the port and the memory, beats and steps with ENABLE
clear, and after an engine reset it takes ENABLE and LEARN as written again
by software. It does not combine the beats of the tap mode with the updates
of the writer mode.

Properties
----------

The properties checked are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Property
     - Check
   * - No flag outlives its step
     - Every flag that is set belongs to step N or P, sits in bank step mod 2
       and was set by a beat recorded since the last STEP write, CLEAR or
       reset. The one cycle in which a STEP write or CLEAR clears the banks
       is exempt.
   * - No beat lost before the drain
     - In every sweep and trace pass cycle no beat of step P is on its way
       to its flag, and the flag of bank P mod 2 is set exactly when a beat
       tagged P has been recorded since the bank was last cleared.
   * - One read and one write
     - Every queued update issues one read and, after OKAY data, one write
       of its slot, or leaves at a read error or a port reset (both counted)
       or at an engine reset. The memory writes only for an update that is
       writing, every R and B is taken by the update it belongs to, and an
       idle writer holds no update.
   * - Step order
     - When a read leaves, no write of another step is pending or awaiting
       its response at the port or in the memory, and every write that the
       memory performs is based on the latest content of its slot.
   * - Valid hold
     - A reset of the engine alone lowers no ``arvalid``, ``awvalid`` or
       ``wvalid``.
   * - Handshake
     - No message arrives in a state that does not expect it: ``step_req``
       falling during a step, ``step_done`` high with no request, or an R or
       B beat that no update waits for.
   * - Progress
     - No state is without a successor, and from every state a step can
       complete (tap mode) and the writer can settle every update it holds
       (writer mode), by rumur's liveness check.

The run also reaches each of these cover points: a beat tagged P taken in the
request cycle and still on its way in the drain, a sweep that reads a flag of
step P, a STEP write with a beat in its access cycle, a step with ENABLE clear
that clears a flag of step P, a request waiting for CLEAR, a step that starts
with writes of the previous step in flight, a first read waiting for the
previous step's write response, a sweep stalled on a full queue, a stale R and
a stale write after an engine reset, updates waiting in the queue during a
port reset, each limit reached, and a read error that drops an update.

Decisions
---------

The model required the decisions below.

.. list-table::
   :header-rows: 1
   :widths: 6 94

   * - #
     - Decision
   * - L1
     - A write is pending at the port from the rise of its ``awvalid`` or
       ``wvalid`` until its B. The first read of a step, and so the first read
       after an engine reset, waits until no write is pending. Counting only
       AW handshakes less B handshakes lets a read pass a stale write whose
       address the memory has not yet taken (case L-1).
   * - L2
     - A STEP write or CLEAR whose access phase is in cycle c clears both
       banks in cycle c + 1, and the tap sets every flag at the end of the
       cycle after its handshake, never earlier. A clear in cycle c leaves
       the flag of a beat taken in cycle c (case L-2), and a flag set in its
       own handshake cycle is lost to the clear when the beat comes in cycle
       c + 1 (case L-3).
   * - L3
     - A step taken with ENABLE clear still clears bank P mod 2 before
       ``step_done`` rises (case L-4). Its clear comes no earlier than the
       request cycle, so it also removes the flag of a beat taken in the
       cycle before the request.
   * - L4
     - The synchronizer that tells the engine of a port reset asserts with
       ``axi_rst_n`` and releases two cycles after it, and the port takes no
       work from the engine until the engine has seen the reset and its
       end. A plain two-flop synchronizer can miss a short pulse or report
       it after the port is back, and the engine then drops an update whose
       read is already in the memory (case L-5).
   * - L5
     - The first read of a step waits until every earlier update has had its
       write response or has been dropped (case L-6).
   * - L6
     - The valids and payloads of the port are on ``axi_rst_n``, so a reset
       of the engine alone lowers none of them (case L-7).
   * - L7
     - An engine reset loads the port's stale counts with its reads
       outstanding plus a waiting ``arvalid``, and its writes awaiting a
       response plus a waiting ``awvalid``. The port discards that many R and
       B beats before it hands any to the engine (case L-8).
   * - L8
     - Reads are also limited by the updates held between their read and
       their write, so the engine always has room for read data and
       ``rready`` stays high. The interface specification sets the limit at
       32, and it does not bind in the model.
   * - L9
     - CLEAR treats the flags as a STEP write does: beats taken up to its
       access phase leave no flag, and beats taken from the next cycle are
       recorded.

Counterexamples
---------------

The cases below were found with the rule named in the first column taken out
or changed. Cycle 0 is the first cycle of a case, the engine starts out of
reset with ENABLE and LEARN set and N = 0, and slot ``i`` holds weight 0.

.. list-table::
   :header-rows: 1
   :widths: 6 12 25 20 20 17

   * - #
     - Rule
     - Stimulus
     - Expected outcome
     - Observed in the model
   * - L-1
     - pending writes counted from the AW handshake
     - A step queues one update of slot ``i``. Its R returns, ``awvalid`` and
       ``wvalid`` rise, and the memory holds ``awready`` and ``wready`` low.
       Reset ``rst_n`` alone, set ENABLE and LEARN again and run a step that
       queues an update of slot ``i``.
     - The new read waits until the old write has had its B, and slot ``i``
       ends with both updates applied.
     - The new read leaves with the old write still waiting, and can return
       the weight from before the old update.
     - ``write_pending_across_engine_reset``
   * - L-2
     - banks cleared in the access cycle
     - Write STEP with its current value, and offer a pre beat tagged P in
       the access cycle. Run a step.
     - The beat counts in CNT_PRE and leaves no flag. The step sees no pre
       activity for the axon.
     - The flag of the beat survives the clear and is read as activity of
       step P.
     - ``step_write_clears_both_banks`` (``plast_modes``)
   * - L-3
     - flag set in the handshake cycle
     - Write STEP, raise ``step_req`` so that the request is taken in the
       cycle after the access phase, and offer a pre beat tagged P in that
       cycle.
     - The beat is recorded, and the step's sweep and trace pass use it.
     - The clear of the STEP write removes the flag, and the step sees no
       activity.
     - ``request_after_step_write``
   * - L-4
     - no clear on a step with ENABLE clear
     - Clear ENABLE with a CTRL write and offer a pre beat tagged P in its
       access cycle. The request is taken in the next cycle. Set ENABLE and
       run two steps.
     - The disabled step clears the flag, and neither later step sees the
       beat.
     - The flag outlives its step and is read two steps later as activity of
       that step.
     - ``disabled_step_clears_access_beat``
   * - L-5
     - plain two-flop synchronizer
     - With an update waiting in the queue, pulse ``axi_rst_n`` for one
       cycle.
     - The update is served after the pulse and written once. Nothing is
       dropped.
     - The engine issues the read after the port is back, then sees the
       reset and drops the update, and the R beat arrives for no update.
     - ``port_reset_one_cycle``
   * - L-6
     - first read waits for earlier writes
     - A step queues updates of slots 0 and 1, and the next step the same.
       The memory answers slot 0 of the first step with SLVERR and holds the
       write responses.
     - No read of the second step leaves before the B of slot 1 of the first
       step.
     - The second step's read of slot 1 leaves while the first step's write
       of slot 1 is pending.
     - ``read_error_before_next_step``
   * - L-7
     - valids on ``rst_n``
     - Hold ``arready`` low with ``arvalid`` high and reset ``rst_n`` alone.
     - ``arvalid`` stays high until its handshake, and its R is discarded
       without an error.
     - ``arvalid`` falls before its handshake.
     - ``engine_reset_reads_outstanding`` (``plast_reset``)
   * - L-8
     - no stale counts
     - Reset ``rst_n`` alone with one read outstanding.
     - The R beat is taken and discarded without an error or a count.
     - The R beat reaches the engine, which waits for no read. With a new
       read issued it would be taken as that read's data.
     - ``engine_reset_reads_outstanding``, ``first_cycle_after_engine_reset``
       (``plast_reset``)

Each case runs as a top-level test of the engine against the reference
model, with an AXI4 protocol checker on the master port. The last column
names the test, which is in ``plast_protocol`` unless another suite is
given. What each test checks is given in Phoebe-SNN plasticity engine:
verification, section 8.

Running the models
==================

``make model`` generates each verifier with rumur 2025.02.02 (stuck-state
deadlock detection, two threads), compiles it with ``-O2 -mcx16`` and runs
the four models one after the other. It fails on any error, a time-out of 300
seconds per model, or a log without the verifier's verdict. It runs outside
CI, and its output goes to ``build/murphi``. The last runs gave the results
below.

.. list-table::
   :header-rows: 1
   :widths: 30 25 20 25

   * - Model
     - States
     - Rules fired
     - Run time
   * - ``step_protocol.m``
     - 2,692,512
     - 13,308,380
     - 56 s
   * - ``ring_bank.m``
     - 796,724
     - 1,530,911
     - 167 s
   * - ``mesh_protocol.m``
     - 2,100,782
     - 12,726,844
     - 244 s
   * - ``plast_protocol.m``
     - 1,400,718
     - 7,054,336
     - 76 s

Most of the ring bank run time is the liveness proof, which runs on one
thread after the search. The mesh model is close to the time limit on a loaded
machine, and a larger spike pattern or a third spiking tile needs a longer
limit. The plasticity model took 211 s on a machine loaded with other
simulations, about half of it in the liveness proof. The variants that
produced the counterexamples are not part of ``make model``.
