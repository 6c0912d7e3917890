Taps and sequencer
==================

The taps (``pb_plast_tap``) take the pre and post streams, classify every
beat against the step window, and record the fired flags in two banks per
stream. They answer flag lookups for the sweep and flag group reads for the
trace pass. The sequencer (``pb_plast_seq``) answers the step handshake, holds
N, runs the phases of a step in order and runs CLEAR. Both units are built
from flops only and are reset by ``rst_n``.

Tap pipeline
------------

Each tap takes one beat a cycle. ``s_axis_pre_tready`` and
``s_axis_post_tready`` come from one flop, which reset clears and which is
set at the first clock edge after reset. No beat is therefore taken in the
first cycle after reset. The flop stays high until the next reset.

A beat passes through the stages below, with ``t`` the cycle of its
handshake.

.. list-table::
   :header-rows: 1
   :widths: 12 12 76

   * - Stage
     - Cycle
     - Work
   * - S0
     - ``t``
     - The axon or neuron and the tag are registered, together with
       ``seq_tap_step``, its decrement and ``seq_tap_closed``. A beat taken
       with ``regs_tap_enable`` low gets no valid bit and has no further
       effect.
   * - S1
     - ``t + 1``
     - The tag is compared with N and N-1 and the beat is classified. A
       recorded beat sets its flag in bank ``tag mod 2`` at the end of the
       cycle.
   * - S2
     - ``t + 2``
     - ``tap_regs_pre_recorded``, ``tap_regs_post_recorded``,
       ``tap_regs_late`` and ``tap_regs_out_of_window`` pulse for one cycle.
       The late and out-of-window outputs count both taps (0 to 2).

The tag is compared one cycle after the handshake because ``tdata`` arrives
late in the cycle. Because N, the request state and ENABLE are registered
with the beat, the classification uses their values of the handshake cycle.
The outcomes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 30 40

   * - Tag
     - ``seq_tap_closed`` at the handshake
     - Outcome
   * - N
     - low or high
     - Recorded in bank N mod 2
   * - N-1
     - low
     - Recorded in bank P mod 2
   * - N-1
     - high
     - Late, no flag
   * - any other value
     - low or high
     - Out of window, no flag

``seq_tap_closed`` is high from the cycle after the request is taken until
the cycle before N increments. A beat taken in the request cycle is still
recorded. The pre and post taps are classified independently.

Flag storage
------------

The flags are 2 x 4,096 pre and 2 x 2,048 post flops. Each bank is a packed
vector arranged as 256 groups, 16 axons or 8 neurons to a group, which are
the trace words of the trace pass. Axon ``a`` is bit ``a[3:0]`` of group
``a[11:4]``, and neuron ``n`` is bit ``n[2:0]`` of group ``n[10:3]``.

Bank ``b`` is cleared in every cycle in which ``seq_tap_clear[b]`` is high.
The clear takes effect at the end of that cycle and wins over a flag set of
the same cycle. A beat taken in cycle ``t`` has set its flag by the end of
cycle ``t + 1``, and a clear in cycle ``t + 1`` removes it.

Both readers select bank ``seq_tap_read_bank``, which is P mod 2, in two
registered stages as listed below. The results are held until the next
request of the same kind.

.. list-table::
   :header-rows: 1
   :widths: 24 38 38

   * - Read
     - Cycle ``c + 1``
     - Cycle ``c + 2``
   * - Sweep lookup in cycle ``c``
     - Axon and neuron registered, one flag selected out of 4,096 and one
       out of 2,048
     - ``tap_sweep_pre`` and ``tap_sweep_post`` valid
   * - Group read in cycle ``c``
     - Group registered, 16 pre flags and 8 post flags selected out of 256
       groups
     - ``tap_trace_pre_flags`` and ``tap_trace_post_flags`` valid

``tap_seq_drained`` is low while S1 holds a beat that is recorded into bank
``seq_tap_read_bank``. After the request only a beat taken in the request
cycle can do that, so the drain lasts one or two cycles. From the first
drained cycle to the increment of N no flag of bank P mod 2 is set.

Sequencer states
----------------

The sequencer is one state machine. Its states and the STATUS.PHASE value
shown in each are listed below. Every start and clear output is a flop that
is high in the first cycle of the state that it starts.

.. list-table::
   :header-rows: 1
   :widths: 12 10 44 34

   * - State
     - Phase
     - Work
     - Leaves when
   * - IDLE
     - 0
     - No step or CLEAR runs. ``seq_tap_closed`` is low.
     - The request is taken (to DRAIN with ENABLE set, to SKIP with it
       clear), or ``regs_seq_clear`` pulses (to CLEAR)
   * - DRAIN
     - 1
     - Waits for the beats of the request cycle
     - ``tap_seq_drained`` is high
   * - SWEEP
     - 2
     - ``seq_sweep_start`` in the first cycle
     - ``sweep_seq_done``, which is also taken in the first cycle
   * - TRACE
     - 3
     - ``seq_trace_pass_start`` in the first cycle
     - ``trace_seq_pass_done``
   * - FLAGS
     - 3
     - ``seq_tap_clear`` clears bank P mod 2
     - After one cycle
   * - SKIP
     - 1
     - Step with ENABLE clear. ``seq_tap_clear`` clears bank P mod 2.
     - After one cycle
   * - DONE
     - 4
     - ``step_done`` is high and N has its new value
     - ``step_req`` is sampled low, or after one cycle when the request
       fell early
   * - CLEAR
     - 5
     - ``seq_tap_clear`` clears both banks and the clear starts of the sweep
       and the traces pulse in the first cycle
     - Both ``sweep_seq_clear_done`` and ``trace_seq_clear_done`` have been
       seen

The sweep is started on every enabled step, because it answers a
PLASTIC_COUNT of 0 with ``sweep_seq_done`` by itself. A step that has left
IDLE completes whatever ENABLE does afterwards. STATUS.STEPPING is high in
every state other than IDLE and CLEAR, and STATUS.CLEARING in CLEAR.

Request timing
--------------

The request is taken in cycle ``r`` when the sequencer is in IDLE,
``step_req`` is high, ``step_done`` is low, ``regs_seq_hold`` is low and
neither ``regs_seq_clear`` nor ``regs_seq_step_wr`` pulses. ENABLE, LEARN and
M are sampled in that cycle. ``seq_sweep_learn`` holds LEARN and M not zero,
and ``seq_sweep_modulator`` holds M, until the next request. The cycles of a
step are listed below, with ``p`` the cycle of ``trace_seq_pass_done``.

.. list-table::
   :header-rows: 1
   :widths: 22 78

   * - Cycle
     - Event
   * - ``r``
     - Request taken, ENABLE, LEARN and M sampled
   * - ``r + 1``
     - DRAIN or SKIP. STEPPING and ``seq_tap_closed`` are high.
   * - ``r + 2``
     - ``seq_sweep_start`` if no beat of cycle ``r`` went to bank P mod 2,
       otherwise in ``r + 3``. With ENABLE clear, ``step_done`` rises.
   * - ``p + 1``
     - FLAGS, bank P mod 2 cleared at the end of the cycle
   * - ``p + 2``
     - ``step_done`` rises, N increments, ``seq_tap_closed`` falls
   * - ``f + 1``
     - ``step_done`` and STEPPING are low, where ``f`` is the cycle in which
       ``step_req`` is sampled low. A new request can be taken in this cycle.

A step with ENABLE clear therefore raises ``step_done`` two cycles after the
request, and STEP_CYCLES reads 2.

N is a 16-bit flop. It increments at the clock edge that raises
``step_done``, and a beat taken in the first cycle of ``step_done`` is
classified against the new N. A STEP write loads ``regs_seq_step_wdata`` at
the end of the access phase ``c`` of the write and clears both banks in cycle
``c + 1``. Beats taken up to cycle ``c`` are classified against the old N and
leave no flag, and beats from ``c + 1`` on are recorded against the new N. A
CLEAR write clears both banks in the same cycle ``c + 1`` and leaves N
unchanged.

The step length counter is loaded with 1 in cycle ``r + 1`` and counts until
``step_done`` rises, saturating at 2\ :sup:`32` - 1. In the first cycle of
``step_done`` it holds ``d - r``, where ``d`` is that cycle, and
``seq_regs_step_cycles_valid`` and ``seq_regs_step_done`` pulse together.

Handshake errors
----------------

``step_req`` is registered every cycle and its edges are compared with
``step_done``, as in the neuron engine's sequencer. The cases are listed
below. Each pulses ``seq_regs_step_protocol_err`` in the cycle after the
edge.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Handling
   * - ``step_req`` falls while ``step_done`` is low and a step runs
     - The step completes. ``step_done`` is then high for one cycle.
   * - ``step_req`` falls before its request is taken
     - No step runs
   * - ``step_req`` rises while ``step_done`` is high
     - The edge is ignored. A ``step_req`` still high when the sequencer
       returns to IDLE is taken as a new request.

Checkers
--------

``pb_plast_tap_chk`` classifies every beat from the ports and compares the
event pulses two cycles later. It asserts that ``tready`` is low in the
first cycle after reset and high from the second on, that flags rise only
from recorded beats, that a clear wins over a set of the same cycle, that no
flag of bank P mod 2 rises once the drain is over, and the two-cycle results
of lookups and group reads. ``pb_plast_seq_chk`` asserts the handshake rules
of both error cases, the request rule and the values sampled with it, the
order of the phases, one increment of N per step, the bank clear in the cycle
before ``step_done`` rises, the answer to a step with ENABLE clear within 4
cycles, the CLEAR sequence, the STEPPING and CLEARING levels and the value of
STEP_CYCLES.
