Step sequencer
==============

The sequencer (``pb_step_seq``) answers the barrier handshake, keeps the step
number N and the two per-epoch in-flight counters, decides when the ring is
drained, starts the neuron phase and the ring sweep, and reports status and
events to the registers. It is a small state machine with flop counters and
holds no memory.

Step state machine
------------------

A step passes through the states listed below. The outputs come from
registers, except the sweep and dispatch levels, which are simple gates on
registers.

.. list-table::
   :header-rows: 1
   :widths: 14 44 42

   * - State
     - Meaning
     - Leaves when
   * - IDLE
     - No step in progress
     - ``step_req`` is high, ENABLE is set, no sweep runs and no STEP write
       is presented in the same cycle
   * - DRAIN
     - The request is acted on. STATUS.STEPPING is set from the first cycle
       of this state
     - The counter of epoch ``(N - 1) mod 2`` is zero and no event of that
       epoch is accepted in this or the previous cycle
   * - HOLD
     - Drained, a profile commit is pending
     - ``regs_seq_profile_pending`` is low
   * - PHASE
     - The lanes and banks run the phase (``seq_regs_phase_busy``)
     - Every lane has reported ``lane_seq_done``
   * - FINISH
     - N has been incremented, the egress is still sending
     - ``egress_seq_done`` has been seen since the phase start
   * - DONE
     - ``step_done`` is high
     - ``step_req`` is sampled low, or after one cycle if the request was
       dropped early

The drain is evaluated from the first DRAIN cycle, so a step whose previous
epoch is already empty goes from the request to the phase start in two cycles.
``seq_phase_start`` is a one-cycle pulse in the first PHASE cycle, and
``seq_regs_phase_busy`` is high from that cycle to the cycle of the last lane
state write, inclusive. The lanes report ``lane_seq_done`` in lockstep. Each
report is latched, so a lane that finished early cannot hang the phase, and the
checker asserts the lockstep.

The egress result is latched for the same reason. It can only arrive after the
lanes have finished, because the last map word is complete only after the last
lane result.

In-flight counters and drain
----------------------------

Each epoch has an 18-bit counter. The updates in one cycle are added together
before the register is written, as listed below. The acceptance is registered
first (``accept_q`` with its epoch) and added one cycle later, because it is
decided by the tag compare on ``s_axis_evt_tdata``, which arrives 750 ps into
the cycle.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Source
     - Change to the counter of the given epoch
   * - ``ingress_seq_accept``, one cycle later
     - plus one
   * - ``ingress_seq_lookup`` with ``ingress_seq_lookup_length``
     - plus the length, minus one
   * - ``bank_seq_retire[b][e]``
     - minus the count, for each of the banks

The drain and retirement rules follow decisions S1 and S2 of *Phoebe-SNN neuron
engine: protocol models*, section 1.4. The counter register lags the acceptance
by two cycles. The drain test therefore also requires that no event of the
drained epoch is accepted in the same cycle or held in ``accept_q``, and the
idle and ring clear tests require the same for either epoch. The count of
the protocol models is the register plus ``accept_q`` plus the acceptance of
the cycle, so the drain completes in the first cycle in which that count is
zero. Lookups and retirements need no such term, because they cannot make a
zero count non-zero.
An event is looked up three cycles after its acceptance at the earliest, by
which time the register holds it, so a lookup of an empty list never takes the
register below zero. From the cycle after the drain, ``seq_ingress_drain_done``
makes the ingress drop events tagged N-1 as late, so the counter of the drained
epoch stays at zero through the phase. The flag falls in the cycle in which
``seq_step_change`` is high.

``seq_regs_retired`` is the sum of all retirements of the previous cycle, from
0 to 32.

Step number
-----------

N increments at the end of the cycle in which the last lane reports, and
``seq_step_inc`` and ``seq_step_change`` are high in the first cycle that shows
the new value. The banks return their clear pointers on ``seq_step_inc``.

A STEP write is taken only in IDLE with nothing in flight, which is the
``inflight_empty`` term of the idle and ring clear tests (both counters zero,
``accept_q`` low and no acceptance in the pulse cycle). A contribution carries
its epoch but not its step, and the ring bank picks the wrap stage or a slot
from the epoch parity, so a new N taken with traffic in flight would move
charge to other steps. The counters cover every place such a contribution can
be. An event is counted from its acceptance (through ``accept_q`` for the
first two cycles) until its lookup, which adds its list length, and a
contribution is retired only by the ring bank's accumulate write to a slot or
to the wrap stage. The event queue, the lookup, the descriptor queue, the
fetch, the router queues and the bank pipeline are therefore all inside the
count.

The written value is loaded into the N register at the end of the cycle of
``regs_seq_step_wr``, and ``seq_step_change`` is high in the next cycle, the
second after the APB access phase. The ingress, the banks, the egress and the
registers all see the new N in that cycle. An event accepted in the pulse cycle
refuses the write, so no event is classified across a written change of N. The
value is not passed on in the pulse cycle, because that would make a path from
the register file through the sequencer into the ingress, the banks and the
egress. A STEP read set up in the pulse cycle takes the written value from the
register file (section 10.2) when ``seq_regs_step_wr_taken`` is high. That
output is ``step_wr_ok`` itself, so the event port's tag compare reaches the
read data flops of the register file in the pulse cycle.

The change is raised even when the value is unchanged, so the ingress forgets
that it has seen an event tagged N. A STEP write that is not taken leaves N
unchanged and pulses ``seq_regs_step_wr_err``. A request in the same cycle as a
STEP write waits one cycle, so the drain always uses the new N.

Barrier handshake errors
------------------------

``step_req`` is sampled every cycle, and its edges are compared with
``step_done``. The two protocol errors are handled as follows.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Handling
   * - ``step_req`` falls while ``step_done`` is low
     - ``seq_regs_step_req_err`` pulses. If a step is in progress it
       completes, and ``step_done`` is then high for one cycle only.
   * - ``step_req`` rises while ``step_done`` is high
     - ``seq_regs_step_req_err`` pulses. The edge is ignored, but the level
       is not (decision S3 of the protocol models, section 1.4). If
       ``step_req`` is still high when IDLE is reached, it is a new request.

Note that a request that falls before it was acted on (while ENABLE is clear or
a sweep runs) is also reported as a protocol error, and no step runs.

Ring sweep and ring clear
-------------------------

The banks start a sweep by themselves after reset. The sequencer holds its own
armed flag from reset until a bank reports ``bank_seq_sweep_busy``, so no
request is acted on in the cycles before the banks raise their flags.
STATUS.SWEEP_BUSY is the armed flag or any bank busy flag.

``seq_ingress_dispatch_en`` is high while no sweep runs and either ENABLE is set
or a step is in progress. Dispatch continues through a step in which ENABLE is
cleared, because the drain of that step can depend on events tagged N-1 that
are still queued, and a step that has started must complete.

A ring clear is acted on only in IDLE, with ENABLE clear in the same write, both
counters zero and no event accepted in this or the previous cycle. It then pulses
``seq_sweep_start`` in the next cycle and arms the sweep flag. A ring clear
during a sweep that is already running is taken without a second start. In
every other case ``seq_regs_ring_clear_err`` pulses and nothing else happens.

Status
------

The status levels and pulses given to the registers are listed below.

.. list-table::
   :header-rows: 1
   :widths: 34 66

   * - Signal
     - Meaning
   * - ``seq_regs_stepping``
     - State other than IDLE
   * - ``seq_regs_phase_busy``
     - Phase start to the last lane state write, inclusive
   * - ``seq_regs_idle``
     - IDLE, no sweep, both counters zero and no acceptance in this or the
       previous cycle, one cycle late
   * - ``seq_regs_sweep_busy``
     - Sweep armed or running
   * - ``seq_regs_step_done``
     - Pulse in the cycle ``step_done`` rises
   * - ``seq_regs_phase_cycles``
     - Phase start to the last lane state write, inclusive, saturating at
       65,535, with a one-cycle valid pulse

The checker asserts the drain rule at the phase start (counter and
``accept_q``) and through the phase, that neither counter underflows or
overflows, the lane lockstep, the ``step_done`` rules of both handshake cases,
that sweeps happen only when allowed, and that a STEP write is taken exactly
when the sequencer is idle with nothing in flight and otherwise sets the error
and leaves N unchanged. A fall of
``step_req`` is checked for ``seq_regs_step_req_err`` only from the second
cycle after reset, because the sequencer starts from a cleared copy of
``step_req``.
