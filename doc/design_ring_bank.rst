Ring bank
=========

Each of the four ring banks (``pb_ring_bank``) holds the charge of its 512
neurons for 16 future steps, 16 bits per neuron and slot, and adds the
contributions that the bank router hands it with one saturating
read-modify-write operation a cycle. Beside that lane the bank runs the Clear
walk that feeds its neuron lane during a phase, and it answers ring reads from
the table port. After reset and on command it zeroes the whole ring. The unit
is split into the issue stage with the Clear walk and the read arbiter
(``pb_ring_bank_issue``), the read-modify-write pipeline with its forwarding
network (``pb_ring_bank_rmw``) and the top (``pb_ring_bank``), which holds the
ring read buffer, the macros, the sweep and the steering of the macro ports.

Storage
-------

The bank holds 17 macros of 128 x 64 bits (``pb_ram_1r1w_128x64``), each with
one read port and one write port. Local neuron ``i`` (neuron ``4i + b`` of
bank ``b``) lives in word ``i / 4`` at lane ``i mod 4``, in bits
``[16 (i mod 4) + 15:16 (i mod 4)]``. The use of the macros is listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Macro
     - Content
   * - 0 to 15
     - Slot ``s``, the charge due at the one step in the range N to N+15 that
       is equal to ``s`` modulo 16
   * - 16
     - Wrap stage, the charge of tag N with delay 16 that arrived before the
       Clear of its word in the phase of step N

Under ``PB_SMALL`` a bank has 4 words, which occupy the first 4 words of each
macro.

Operations
----------

The bank runs the operations below. The sweep excludes every other
operation. The Clear has its own issue slot and cadence and never waits.
Accumulates and ring reads share the other issue slot.

.. list-table::
   :header-rows: 1
   :widths: 16 24 60

   * - Operation
     - Source
     - Effect
   * - Sweep
     - Reset, ``seq_bank_sweep_start``
     - Writes zero to word ``k`` of all 17 macros in its cycle ``k``, for 128
       cycles
   * - Clear
     - Phase walk, one every four cycles
     - Reads word ``w`` of slot ``N mod 16`` for the lane, reads stage word
       ``w``, writes the stage word into the slot and zero into the stage
   * - Accumulate
     - Router head, 1 to 4 entries
     - One clamped change to one neuron in a slot or the stage
   * - Ring read
     - Table port, through the read buffer
     - Reads one slot word for ``ring_tport_rdata``

Pipeline
--------

Every operation passes through the five stages below and never stalls once
issued, so each macro write happens four cycles after its issue. A Clear and
an accumulate issued in the same cycle always use different macros.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - S0
     - Issue. The head entries are compared with entry 0 and the group is
       formed. The target macro is chosen and checked against a Clear issued
       in the same cycle, and ``bank_router_pop`` is answered.
   * - S1
     - Macro read. The reader is compared with the three older operations
       not yet written. Each member weight becomes a clamp triple, and the
       triples of members 0 and 1 and of members 2 and 3 are composed.
   * - S2
     - Read data. The operand word is taken from the newest older writer of
       the same word, or from the macro through a one-hot select decoded in
       S1. The two pair triples are composed into one, and its bounds are
       moved by its sum.
   * - S3
     - Modify. The lane of the operand is added to the sum and clamped. When
       the operation one ahead writes the same word, its result replaces the
       operand.
   * - S4
     - Macro write. The members retire on ``bank_seq_retire``. A ring read
       presents its word on ``ring_tport_rdata`` instead of writing.

Combining
---------

Up to four consecutive head entries are merged into one operation when they
have the same slot, local neuron, epoch and ``delay16`` flag. Same slot and
same epoch imply the same due step, and the flag makes the stage-or-slot
decision common to the group. Entry ``j`` joins only if entries 1 to ``j - 1``
have joined. The bank pops the members of an issued group and nothing in a
cycle in which the accumulate lane does not issue.

A chain of saturating additions is one clamp ``c' = min(max(c + S, L), H)``,
and two triples compose as ``(S1 + S2, clamp(L1 + S2, L2, H2), clamp(H1 + S2,
L2, H2))``. A weight ``w`` is the triple ``(w, -32768, 32767)``, and a missing
member has weight zero, which is the identity. S2 also forms ``L - S`` and
``H - S``, so the modify stage compares the operand ``c`` with these bounds
in parallel with the add ``c + S`` and then selects ``L``, ``H`` or the sum.
The result equals the chain of single additions bit for bit. A ring read
carries four zero weights, so its modify returns the word unchanged.

Forwarding
----------

An operation reads its word in S1, and the older operations that will write
the same word are then in S2, S3 and S4. The reader compares its macro and
word with theirs in S1 and registers the result. The operand sources are
listed below, newest first.

.. list-table::
   :header-rows: 1
   :widths: 24 28 48

   * - Writer
     - Stage when the reader is in S2
     - Operand
   * - Accumulate one ahead
     - S3
     - Its S4 result, taken in S3 of the reader
   * - Clear one ahead
     - S3
     - The stage word that the Clear moves into the slot
   * - Two ahead
     - S4
     - Its write data
   * - Three ahead
     - Written in the previous cycle
     - A copy of its write data, kept for one cycle
   * - None
     -
     - Macro read data

The writer three ahead writes in the cycle of the reader's macro read, which
the macro leaves undefined. The read enable is withheld in that case, and the
operand comes from the copy. A ring read is a reader but never a writer. A
Clear is a reader of the stage word against accumulates to the stage, and a
writer of the slot word with the forwarded stage word as its value. Its read
of the slot word needs no forwarding and its zero write to the stage is not a
source, as required by the decisions R4 and R5 of the protocol models
document. Back-to-back operations on one word run at one a cycle, and the only
loop is the S4 result back into the S3 add and clamp.

Wrap stage and Clear walk
-------------------------

A contribution tagged N with a delay of 16 (``delay16`` set and epoch equal to
``N mod 2``) goes to the stage while its word has not been passed by the clear
pointer, and to slot ``N mod 16`` otherwise. The decision is taken in the
cycle in which the operation issues. The clear pointer counts the Clears
issued in the current phase, and a word is passed once its Clear has issued.
The pointer returns to zero on ``seq_bank_step_inc``, and the increment cycle
already decides with a pointer of zero.

The Clear of word ``w`` is issued in cycle ``P + 1 + 4w``, where ``P`` is the
cycle of ``seq_bank_phase_start``. It reads slot ``N mod 16`` and the stage in
S1, hands the slot word to the lane from S3, and writes the forwarded stage
word into the slot and zero into the stage in S4. An accumulate whose macro is
slot ``N mod 16`` or the stage waits in a cycle in which a Clear issues. One
cycle later the Clear has passed its word, so a delay-16 contribution then
goes to the slot and forwards from the Clear. Every delay-16 contribution to a
neuron is therefore applied in dispatch order, the early ones in the stage and
the later ones in the slot on top of them.

No write to the slot word of a Clear can be in flight when the Clear reads it.
Contributions of tag N-1 have drained before the phase, and the last of them
may be in S4 in the cycle of the first Clear issue, one cycle before the
Clear reads. Delay-16 contributions of tag N reach the slot only after its
Clear. The sequencer increments N only after the last Clear of the phase has
written.

Ring reads
----------

A ring read request (``tport_ring_req`` with ``{slot, word}``) is taken into
a two-entry skid buffer (``pb_skid``) at the edge of the bank.
``ring_tport_gnt`` is the request while the buffer has room, which is a flop,
so the grant never waits for the accumulate lane and the issue decision sees
only bank registers. This keeps the table port's issue queue out of the
accumulate decision, which drives the router's head registers, and keeps the
router's heads out of the table port's grant logic. A read that meets a full
buffer waits at the port until the oldest read issues.

The oldest buffered read is issued in a cycle in which the accumulate lane has
nothing to issue or must wait for a Clear, and no Clear of the read's slot
issues in that cycle. A read that has waited seven cycles at the head of the
buffer takes the issue slot from the accumulate lane in its eighth cycle, or
in its seventh when a Clear of its slot is due in the eighth. A buffered read
is therefore issued within eight cycles of reaching the head, and a stream of
reads takes at most one issue cycle in eight from accumulation. The read
returns the forwarded word four cycles after its issue, in grant order. A read
in the buffer waits for the end of a sweep and is then issued at once.

Sweep
-----

Reset arms a sweep, which starts in the first cycle after reset. A sweep also
starts in the cycle after ``seq_bank_sweep_start``. ``bank_seq_sweep_busy`` is
high for the 128 cycles in which word ``k`` of all 17 macros is written with
zero. Nothing is popped or issued from the reset or the start pulse to the
end of the sweep. The sequencer starts a sweep only with the datapath empty,
so no accumulate or Clear is in flight. A ring read issued before the start
pulse reads its macro before the first sweep write, and one still in the read
buffer is issued after the sweep.

Port timing
-----------

The timing seen at the ports of the bank is listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event
     - Timing
   * - ``bank_router_pop``
     - Same cycle as the head it answers
   * - ``bank_seq_retire``
     - Four cycles after the pop
   * - ``bank_lane_charge_valid``
     - Three cycles after the Clear issue, in cycle ``P + 4 + 4w``
   * - ``ring_tport_gnt``
     - Same cycle as the request while the read buffer has room
   * - ``ring_tport_rvalid``
     - Four cycles after the issue, 5 to 12 cycles after a grant into an
       empty buffer
   * - ``bank_seq_sweep_busy``
     - From the cycle after the reset or the start pulse, for 128 cycles

With a charge latency of 3 cycles, PHASE_CYCLES is 522.

Timing
------

The longest paths expected at the slow corner are listed below.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Path
     - Estimate
   * - S4 result, operand select (64 loads), lane select, 16-bit add beside
       two compares, clamp select, lane insert, S4 result
     - about 1.8 ns
   * - S2 pair triples, 18-bit add, clamp, 18-bit subtraction of the sum
     - about 1.6 ns
   * - Router head registers, key compares, group length, target and Clear
       conflict, ``bank_router_pop``
     - about 0.9 ns in the bank
   * - Macro clock-to-output, one-hot read select, forwarding select, S3
       operand
     - about 0.8 ns

The operand select of the loop drives all 64 bits of the word and is the
first register to duplicate if the loop runs short of time.

Checker
-------

``pb_ring_bank_chk`` keeps a shadow of the 17 macros that it updates when the
bank pops, clears and sweeps, applying every member as one saturating
addition. Every macro write, charge word and read word is compared with the
shadow, which checks forwarding, combining and the stage rule without
reference to the pipeline. The checker also asserts the pop limit and the
group rule, retirement four cycles after the pop, the Clear cadence, that no
accumulate uses the macro of a Clear issued in the same cycle, that the slot
word of a Clear has no write in flight, the issue limit and order of ring
reads, the sweep length and exclusion, the increment of N after the last
Clear has written, and that no macro sees a read and a write of one word in
the same cycle.
