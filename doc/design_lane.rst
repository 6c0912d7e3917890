Neuron lane
===========

Each of the four lanes (``pb_neuron_lane``) updates the 512 neurons of its bank,
one neuron a cycle, with no stall. A lane has no phase input. It starts when the
first charge word of a phase arrives from its bank and then runs a fixed
schedule, which the Clear cadence of the bank matches exactly. Because all banks
issue their Clears in the same cycle, the four lanes run in lockstep without any
coupling between them.

Pipeline
--------

A neuron passes through the six stages listed below. Stage S0 of local neuron
``i`` falls ``i + 1`` cycles after the first charge word was presented.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - The state is taken from the macro read data (even neuron) or from the
       odd-half register (odd neuron). The profile is selected from
       ``regs_lane_profiles`` by the state's profile index, and the charge is
       selected from the charge buffer by ``i mod 4``.
   * - S1
     - Partial products of ``v * D``. The membrane is split at bit 12 into a
       signed high part and an unsigned low part. The high part gives
       ``v[23:12] * D`` and the low part gives
       ``(v[11:0] * D + 2048) >> 12``, the rounding carry.
   * - S2
     - ``u = sat24(v[23:12] * D + carry + c)``. This equals
       ``sat24(floor((v * D + 2048) / 4096) + c)`` because the high product is
       already a multiple of 4096.
   * - S3
     - ``u - T`` on 26 bits. The neuron fires when ``r = 0`` and the
       difference is not negative. The new membrane, refractory counter and
       spike flag are selected as in the neuron model of the specification.
   * - S4
     - The result is registered and presented to the egress. An even neuron
       is held for one cycle, and an odd neuron completes the state word.
   * - S5
     - The state word is written to the macro.

The 24 x 12 multiply is therefore spread over S1 and S2, and no stage holds more
than one carry-propagate adder of 26 bits or a 12 x 13 multiplier. The longest
paths are the S1 multiplier and the S2 three-input adder with saturation. S0
adds a 16-to-1 profile multiplexer to the macro clock-to-output time. Synthesis
of the lane alone at the slow corner, with 400 ps of the period given to each
port, meets 2.5 ns with the S1 multiplier as the latest path.

Neuron state memory
-------------------

The states sit in one 256 x 128 single-port macro. Word ``k`` holds local
neurons ``2k`` (bits [35:0]) and ``2k + 1`` (bits [99:64]), and the other bits
are written as zero. Counting cycles from the first charge word (cycle 0), word
``k`` is read in cycle ``2k`` and written in cycle ``2k + 7``. Reads therefore
fall on even cycles and writes on odd cycles, and the port is never asked for
both. The read data is valid for one cycle only, so the odd half is copied into
a register in the cycle that the even neuron uses the read data.

The table port is granted the macro only while the lane is idle, that is before
the first charge word of a phase and after the last state write. The grant is
given in the same cycle as the request. Read data returns one cycle after the
grant, with the bits outside the two states forced to zero. The table port does
not request the macro while ``seq_regs_phase_busy`` is high, and the lane
checker asserts this.

Charge buffer and phase timing
------------------------------

The bank hands over one word of four charges every four cycles. The words go
into a two-entry buffer, and the buffer entry is released when neuron
``4w + 3`` passes S0. With the exact cadence of the bank, a word is consumed in
the four cycles after it arrives, so the second entry is never needed to hold
data for longer. The checker asserts the cadence, overflow and underflow of the
buffer, and that no more than 128 words arrive in one phase.

The timing of one phase is summarized below, where ``P`` is the phase start
cycle and ``L`` is the latency from a Clear to its charge word at the lane.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Event
     - Cycle
   * - First Clear
     - P + 1
   * - First charge word (lane cycle 0)
     - P + 1 + L
   * - First spike flag to the egress
     - P + 6 + L
   * - Last state write, ``lane_seq_done``
     - P + 518 + L

PHASE_CYCLES is therefore ``519 + L``, and the specification's limit of 560
cycles holds for any bank latency ``L`` of 41 cycles or less.

Egress and sequencer outputs
----------------------------

``lane_egress_valid``, ``lane_egress_spike`` and ``lane_egress_index`` come
from the S4 registers, so local indices 0 to 511 appear in consecutive cycles.
``lane_seq_done`` is a registered pulse in the cycle of the last state write.
A reset in the middle of a phase stops the lane at once. The state word being
written in that cycle may then be lost, as the specification allows.
