Table port
==========

The table port (``pb_table_port``) is the AXI4 slave through which software
loads and reads the axon table, the synapse table and the neuron states, and
reads the ring. Reads and writes are handled by two independent engines. Each
engine has its own burst decoder, and both share the request interfaces of the
table owners through one arbiter per owner. The read engine keeps one beat a
cycle in flight when the owners grant every cycle. The write engine merges the
beats of a burst into whole memory words and writes a fully covered word
without reading it first.

The unit is split into the files listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Module
     - Contents
   * - ``pb_table_port``
     - Port ready flop, the two engines, four owner arbiters, grant and
       return steering
   * - ``pb_table_port_dec``
     - Address channel skid buffer, burst generator and beat decode (one
       instance for AW, one for AR)
   * - ``pb_table_port_rd``
     - Read issue queue, reorder buffer and R channel register
   * - ``pb_table_port_wr``
     - W skid buffer, beat responses, combining stage, word queue,
       read-merge-write and B queue
   * - ``pb_table_port_arb``
     - Engine selection for one owner and routing of its read returns

Burst decode
------------

An accepted address enters a two-entry skid buffer and then the burst
generator, which produces one beat address per cycle. The next address is the
aligned address plus the transfer size for INCR, the same address for FIXED,
and for WRAP the incremented address folded into the wrap window of
``(AxLEN + 1) << AxSIZE`` bytes. The generator loads the next burst in the
cycle that the last beat of the current one is taken, so back-to-back bursts
leave no gap.

Each beat is decoded on its own address into a table, a memory word address,
a neuron lane, the half of the word that the beat covers and its active byte
lanes. The word addresses are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 30 52

   * - Table
     - Word address
     - Part of the word in one 64-bit beat
   * - Axon
     - ``addr[13:3]``
     - The whole axon pair
   * - Neuron state
     - ``addr[13:6]`` in lane ``addr[4:3]``
     - One state, half ``addr[5]``
   * - Ring
     - ``{addr[15:12], addr[11:5]}`` in every bank
     - Neurons ``4k`` to ``4k + 3``, one from each bank at sub-lane
       ``addr[4:3]``
   * - Synapse
     - ``addr[17:4]``
     - Entries ``2h`` and ``2h + 1``, half ``h = addr[3]``

A burst with the reserved type, a size above 8 bytes, or a WRAP burst whose
length is not 2, 4, 8 or 16 or whose start is not aligned is marked as
malformed when it is loaded. Its beats still run through the engines in order,
each answered with SLVERR and without an access. Unmapped beats carry DECERR.

Read engine
-----------

A decoded beat is accepted when the reorder buffer has a free slot and, for a
beat that makes an access, the two-entry issue queue has room. The beat takes
the next reorder slot, whose index travels with the request as its tag. Error
beats take a slot too, so that they leave in order, and their data stays zero.

The head of the issue queue is offered to the arbiter of its table. An axon,
synapse or neuron beat needs one grant. A ring beat asks every bank that holds
one of its active halfwords, and each bank may grant in a different cycle. The
engine keeps a mask of the banks already granted and asks only the others, on
the shared ring address, until all have granted. The queue decouples the
owner grants from the burst generator, so a grant moves only the queue head
and the mask.

The reorder buffer has eight slots. A slot records the banks or lane still to
return, the response, the ID, RLAST and the half or sub-lane needed to place
the returned data. Returned data is reduced to the beat layout (reserved bits
zero) and ORed into the slot, which was cleared at allocation. The oldest slot
moves to the R register once nothing is outstanding for it and the R register
is empty or being taken. RVALID therefore comes from a flop and is held with
its payload until RREADY. Eight slots cover the grant cycle, up to three
cycles of owner read latency and the R register at one beat a cycle. When the
buffer is full the engine stops taking beats, so read data that arrives
without a ready signal always has a slot.

Write engine
------------

Write data enters a two-entry skid buffer. A beat moves on when both its
address and its data are present. The strobes are masked with the active byte
lanes of the beat, so a strobe outside the lanes of a narrow transfer has no
effect. The response of each beat is OKAY, SLVERR (ring region or malformed
burst) or DECERR (unmapped), and the burst response is the highest of them,
kept in a running register that restarts after the last beat.

Beats are gathered in combining containers, each a 16-byte word image in slot
layout with one enable bit per byte. The two states of a neuron word are four
beats apart in the address map, so neuron beats use one container per lane
and the other tables use one container. A beat of the same burst that falls in
its container's word is merged into it. A beat for another word pushes that
container into a two-entry word queue and takes its place. When the last beat
of a burst has been taken, the containers still open are pushed one a cycle,
and the final push carries the burst response. A burst whose beats all failed
pushes one entry without data for its response. An error beat in the middle
of a burst only updates the running response. The next burst starts in the
cycle of the final push. The bytes that carry table bits are listed below. A
container whose enabled bytes include all of them is full.

.. list-table::
   :header-rows: 1
   :widths: 25 35 40

   * - Table
     - Word
     - Bytes carrying table bits
   * - Axon
     - Two 28-bit entries
     - 0 to 7
   * - Neuron state
     - Two 36-bit states, local ``2k`` and ``2k + 1``
     - 0 to 4 and 8 to 12
   * - Synapse
     - Four 24-bit entries
     - 0 to 2, 4 to 6, 8 to 10 and 12 to 14

The head of the word queue is written by a small read-merge-write machine. A
full word is written at once. Any other word is read, the enabled bytes are
merged over the read data, and the merged word is written back. Only one word
is in this machine at a time, so two words of successive bursts that hit the
same memory word are read and written in order. The final entry of a burst
pushes the B response when its write is granted, or when it reaches the head
if it carries no data. The machine does not ask for a grant
while the two-entry B queue is full and its word would push, so a granted
write always has room for its response.

A full-width INCR burst to any table runs at one beat a cycle, because every
word is full, and so do narrow INCR bursts that cover whole words. A word that
is only partly written takes one read, one write and the read latency, three
cycles with a one-cycle owner.

Owner arbitration
-----------------

Each owner (axon, synapse, neuron state and ring) has one arbiter. When both
engines ask, the engine that was not served last wins. The choice is locked
from the first cycle of a request until all of its lanes are granted, so the
owner sees the request, address and data held as its interface requires. The
ring arbiter has no write side. Each bank grants a ring request whenever its
two-entry read buffer has room, so the grant never depends on the bank's
accumulate lane, and the read then waits in the bank for up to eight cycles
before its macro read.

An owner returns read data in grant order on each of its ports (one port per
lane or bank for the neuron state and the ring). Each port therefore has a
16-entry FIFO that records, at every read grant, the engine and the reorder
tag. The write engine has at most one read outstanding. The read engine has at
most eight, so the FIFO cannot overflow.

Neuron phase
------------

The neuron state is not requested while ``seq_tport_phase_busy`` is high. The
arbiter withdraws a waiting neuron request for the length of the phase and
offers it again afterwards. This is the one case in which a request falls
before its grant. A read-merge-write of a neuron word whose read was granted
before or during a phase cannot write that data, because the phase rewrites
every state. The machine marks such a read as stale and repeats it after the
phase, and it also returns to the read when a phase starts while its merged
word waits for the write grant. A full neuron word needs no read and is
written after the phase.

Ordering
--------

Responses leave in request order on each channel, because each engine handles
beats in order and the reorder buffer releases them in allocation order. The
two engines are independent, so the order between a read and a write in
flight is free. A B response is sent only after the write of the last word
of its burst has been granted, and an owner serves its grants in order.
Therefore a read whose address is accepted after that B response returns the
written data.

Reset
-----

Every flop of the control path is reset. The skid buffers of the address and
write data channels are ready while empty, also in reset, so their ready
outputs and input valids are gated with the port ready flop
(``port_ready_q``). That flop is cleared by reset and set by the first clock
edge after it. AWREADY, WREADY and ARREADY are therefore low during reset and
in the first cycle after it, and can be high from the second. BVALID and
RVALID come from reset flops, so no output of the port depends on ``rst_n``
other than through a flop. A burst in progress when reset arrives is lost. A
beat offered in the first cycle after reset waits for its ready and is then
taken once and answered as in any other cycle.

Timing
------

The expected critical paths are the beat decode and merge compare feeding the
20-bit address update of the write burst generator, and the owner grant
feeding the issue queue pointers and the ring grant mask. Both stay within a
few gate levels after the owner's own grant logic. The return data path from
a macro output to the reorder buffer is a 4-to-1 sub-lane multiplexer and an
OR, and the R register is fed by an 8-to-1 multiplexer of 64 bits.

The ring owner request ends in the read buffer of each bank, and the ring
grant comes from that buffer's room. No path from the port's registers
therefore passes through a bank's issue decision into the router, and no path
from the router or the sequencer passes through a bank into the port. In
full-design synthesis at the slow corner (``make synth``), the latest path
that starts in the port leaves it for the ingress event queue with about
850 ps of slack, and the latest path inside the port, from the write burst
address to its beat counter, has about 490 ps.

Checker
-------

``pb_table_port_chk`` keeps the accepted AW and AR bursts in order and checks
the ID and the beat count of every response, RLAST on the last beat, zero
data with an error response, and that B follows the last write data beat. It
checks that BVALID and RVALID are held with a stable payload, that no port is
ready in reset, that every owner request is held until its grant (the neuron
request only outside a phase), that no neuron request is made during a phase,
and the reorder buffer count. The FIFOs and skid buffers carry their own
checkers.
