Spike egress
============

The egress (``pb_spike_egress``) collects the spike flags of one phase in a
2,048-bit map and sends the set bits in ascending neuron order on the
AXI4-Stream master, one beat a cycle. The scan follows the lanes through the map
while the phase is still running, so a phase with few spikes finishes its
egress a few cycles after the last lane result.

Spike map
---------

The map is held in flops as 32 words of 64 bits, and neuron ``n`` is bit
``n mod 64`` of word ``n / 64``. In each cycle that the lanes report, local
index ``i`` and the four spike flags are written to bits ``4 (i mod 16)`` to
``4 (i mod 16) + 3`` of word ``i / 16``. Every bit is written in every phase
before it is read, so the map is never cleared. A word is complete once its
last group of four (``i mod 16 = 15``) has been written, and the fill pointer
then moves past it. Only ``lane_egress_valid[0]`` and the index of lane 0 are
used, because the lanes run in lockstep. The checker asserts the lockstep.

Scan
----

The scan register holds the unsent bits of one map word. In each cycle the
lowest set bit is found with a prefix OR of six levels, which marks every bit
that has a set bit below it. The lowest set bit is the one set bit without such
a mark. It is encoded by six OR trees into the bit number and pushed to the
output buffer as neuron ``64 w + bit``, and the marked bits are kept for the
next cycle. The next complete word is loaded in the same cycle that the last
bit of the current word leaves, so word boundaries cost no cycle. A word
without spikes takes one cycle. The scan never passes the fill pointer.

The load decision does not wait for the prefix OR. A binary tree of six levels
over the word computes whether any bit and whether more than one bit is set,
and the word is loaded when the output buffer is ready and at most one bit is
left, or when no bit is left. A two's complement form ``x & -x`` is avoided
because its carry ripples across all 64 bits. The word select from the map is
a 32-to-1 multiplexer in parallel with the loop. In full-design synthesis at
the slow corner the egress has about 0.7 ns of slack, and its latest path runs
from the scan register through the bit encoder into the output buffer.

Output stream
-------------

The output buffer is a two-entry skid buffer (``pb_skid``) with registered
valid, data and ready, so ``m_axis_spk_tvalid`` and ``m_axis_spk_tdata`` come
straight from flops. The beat carries the neuron number, zero in the reserved
bits, and the step number captured from ``seq_egress_step`` at
``seq_egress_start``. ``egress_regs_spike`` pulses in the cycle after every
beat accepted. It is registered so that the 32-bit spike counter of the
registers does not start at the ``m_axis_spk_tready`` port.
While ``m_axis_spk_tready`` is low, the buffer fills and the scan holds its
position.

Completion
----------

``seq_egress_start`` arms the egress and resets the fill pointer and the scan.
``egress_seq_done`` is a one-cycle pulse in the cycle after all of these hold:
every map word has been scanned, the scan register is empty, and the output
buffer holds no beat. The egress is then disarmed. A phase without spikes
completes three cycles after the last lane result, and a phase in which every
neuron fires needs about 2,070 cycles from the first lane result when the
receiver is always ready.

The checker keeps a shadow copy of the spikes not yet sent. It asserts that
each beat accepted is one of them, that the beats of a phase ascend, that the
shadow is empty at ``egress_seq_done``, and that the stream holds its data while
valid is high and ready is low.
