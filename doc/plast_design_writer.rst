Writer
======

The writer (``pb_plast_wb``) turns each queued update into a read of its
synapse slot and a write of the slot with the new weight. It holds the update
queue, the updates in flight and the weight pipeline on ``rst_n``. Its AXI4
master channels sit in ``pb_plast_wb_port`` on ``axi_rst_n``, and each side
keeps running through a reset of the other. All AXI4 outputs come from flops
of the port side, and ``rready`` and ``bready`` are one flop that is low in
reset and in the first cycle after it.

Normal operation
----------------

An update leaves the 32-entry update queue (``pb_fifo``) for a two-entry issue
buffer. The slot address ``SYN_ADDR + 4 * index`` is added on the way in and
ends in a register. The buffer takes from the queue whenever its spare entry
is empty, a condition of its own flops only. An entry that leaves the queue
returns one credit to the sweep on ``wb_sweep_pop`` in the next cycle.

The head of the issue buffer is loaded into the AR register (the read handoff)
when that register is empty or being taken and the port owns fewer than 16
reads, or one of its reads returns in that cycle. The port owns a read from
this load until its R beat, which keeps the AR handshakes without an R
handshake at 16 or fewer. At the handoff the update takes the next entry of
the 32-entry flight ring, which holds its word address and delta. The ring is
the read context, because R beats return in order and meet the ring entries
in allocation order.

An R beat with OKAY passes through two stages before it reaches the ring. S1
registers the slot from its lane (``rdata[63:32]`` when address bit 2 is set)
with the delta from the ring. S2 registers ``w + d`` as a 10-bit sum. The
clamp to WMIN and then WMAX follows S2, and the new slot, with the bits
outside [22:15] as read, is written back into the same ring entry. An R beat
with SLVERR or DECERR marks the entry to be skipped instead.

The ring is also the write buffer. The oldest entry is handed to the port (the
write handoff) once its new slot is in, and a skipped entry is freed without a
write. The port takes a write only in a cycle in which its AW register or its
W register loads it. A two-entry write queue keeps the write for the other
channel, which reads the queue through its own pointer. Either channel can run
up to three writes ahead of the other, and the port holds no write that has
not started. The AW register loads only while fewer than 16 AW loads lack
their B beat, which keeps at most 16 writes awaiting a response. ``wdata``
carries the slot in its own lane and zero in the other, with ``wstrb`` 0x0F or
0xF0.

A read is issued only while the ring has a free entry, which bounds the
updates between their read handoff and their write handoff at 32. Each read
issued already holds a ring entry for its data, and ``rready`` does not wait
on the engine.

Counts
------

Both sides count transfers, and the port tells stale beats from current ones
by comparing its own counts with the engine's. The counts are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 12 62

   * - Count
     - Reset
     - Value
   * - Reads owned (port)
     - ``axi_rst_n``
     - AR loads minus R beats taken, at most 16. Less the AR register, it is
       the AR handshakes without an R handshake.
   * - AW owned (port)
     - ``axi_rst_n``
     - AW loads minus B beats taken, at most 16. Less the AW register, it is
       the AW handshakes without a B handshake.
   * - Writes owned (port)
     - ``axi_rst_n``
     - Writes taken from the engine minus B beats taken, at most 18
   * - Reads expected (engine)
     - ``rst_n``
     - Ring entries whose R beat has not returned
   * - Writes expected (engine)
     - ``rst_n``
     - Writes handed to the port minus current B beats
   * - Live updates (engine)
     - ``rst_n``
     - Updates from their read handoff until a current B beat or a read
       error

Stale and stray beats
---------------------

An R beat that arrives while no AR handshake lacks its R handshake is stray.
It is taken, discarded and reported on ``wb_regs_stray``, and no count moves.
The same holds for a B beat and the AW handshakes. Any other beat is taken and
decrements the port's owned count.

Responses return in order, so the beats of transfers issued before an engine
reset are always the oldest the port owns. A taken R beat is stale while the
port owns more reads than the engine expects, and a taken B beat is stale
while the port owns more writes than the engine expects. Stale beats are
discarded with no report. The comparison needs no engine flop that survives
the reset, because the engine's counts restart at zero.

Step order
----------

An update with ``first`` set is not handed to the port until the live count is
zero and the port owns no write. Every earlier update has then had its write
response or was dropped, and no write of any age is pending at the port. The
read therefore rises in the second cycle after the last B handshake at the
earliest. The first read after an engine reset waits for the same condition,
whatever its ``first`` bit, to let writes started before the reset finish
ahead of any new read. Updates of one step overlap freely.

Reset domains
-------------

Each side is reset by its own input, and the signals listed below cross
between them. All are in the one clock domain.

.. list-table::
   :header-rows: 1
   :widths: 34 20 46

   * - Signals
     - Direction
     - Use
   * - AR and write offers with their address and slot
     - Engine to port
     - Loads of the AR register and of the AW and W registers
   * - Reads and writes expected
     - Engine to port
     - Stale beat decision
   * - AR and write acceptance
     - Port to engine
     - Issue buffer, ring and count updates
   * - Current R and B beats, error, ``rdata``
     - Port to engine
     - Weight pipeline, counts, error pulses
   * - Stray beats, owned counts
     - Port to engine
     - Stray pulses, step order, ``wb_regs_busy``
   * - Port live flop
     - Port to engine
     - Through ``pb_sync``, the only way the engine learns of a port reset

The synchronizer is reset by ``rst_n`` to its low value. After an engine reset
the writer therefore takes nothing from the queue and offers nothing to the
port in the first two cycles.

Both resets assert asynchronously, and this is a reset-domain crossing hazard.
When one reset falls close to a clock edge while the other side runs, a flop
at the far end of the paths above can go metastable or take a value that
disagrees with its neighbours. For example, the port could count a read that
its AR register did not load, and every later R beat would then be paired with
the wrong update. The writer does not guard these paths. The system must
assert each reset in step with ``clk`` (from a reset synchronizer whose
assertion is clocked too) whenever the other reset stays high. Release is
synchronous for both and needs nothing more.

Engine reset
------------

A reset of ``rst_n`` alone clears the queue, the issue buffer, the ring, the
pipeline and the engine's counts. The port keeps its registers, its write
queue and its counts. A valid already high stays up with its payload, and a
write that has started goes out whole with the data it was built with. Writes
still in the ring are lost. The R and B beats of all that the port owns are
stale from then on and are discarded as they arrive.

The engine's busy flop restarts from zero, so the port's owned counts are
also taken into ``wb_regs_busy`` without a flop. STATUS.WB_BUSY is then set
from the first cycle after the reset while a stale transfer is outstanding.

Port reset
----------

A reset of ``axi_rst_n`` alone clears the port. ``arvalid``, ``awvalid``,
``wvalid``, ``rready`` and ``bready`` are low in reset and in the first cycle
after it. The engine sees the port's live flop low through the synchronizer,
in the second or third cycle after the one in which ``axi_rst_n`` falls. In
that cycle it drops every update that has left the queue, whether it sits in
the issue buffer, waits for its read data, is in the weight pipeline, waits in
the ring for its write, or awaits its B beat. The number dropped, the issue
buffer entries plus the live count, appears on ``wb_regs_dropped`` for one
cycle in the next cycle. A dropped update whose write had reached the memory
has still been applied there.

Offers to the port wait for the synchronized live level, and the port accepts
nothing until its own live flop is set. Nothing crosses between the port reset
and the drop, and both sides start again from zero. Updates in the queue wait
and are served once the port is back. An R or B beat that arrives after the
port reset is stray.

Throughput
----------

The steady state of one update against a memory that answers each read 16
cycles after its AR handshake and takes one beat a cycle on every channel is
listed below, with cycle 0 the cycle of its read handoff.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Cycle
     - Work
   * - -1
     - Queue pop, address add into the issue buffer
   * - 0
     - AR register load, ring entry allocated, read owned
   * - 1
     - AR handshake
   * - 17
     - R handshake. Its read place is free and another AR register load
       takes it in the same cycle.
   * - 18
     - S1: slot and delta registered
   * - 19
     - S2: sum registered, clamp and ring write
   * - 20
     - Write handoff, AW and W registers loaded, ring entry freed
   * - 21
     - AW and W handshakes

Each of the 16 read places is reused every 17 cycles, which gives 16/17 (0.94)
updates a cycle against a target of 0.9. A ring entry is held for 20 cycles,
about 19 entries at that rate out of 32. With write responses up to 16 cycles
after the write handshakes, the 16 write places allow the same rate. The step
order costs about 22 cycles plus the write response time of the memory once a
step, between the last read of one step and the first of the next.

Timing
------

The latest path runs from the queue read pointer through the queue read
multiplexer and the slot address add into the issue buffer. The R beat reaches
the AR handoff through the owned count compare, which decides the issue buffer
and ring updates in the same cycle. Synthesis of the writer alone with the
slow-corner cells, with 30 % of the period kept outside every port, meets 2.5
ns with about 200 ps to spare on the address add, where the window register is
taken as a port input. Inside the engine it comes from a register flop. The
path from ``rvalid`` to the issue buffer keeps about 500 ps and the clamp into
the ring about 530 ps.

Checker
-------

``pb_plast_wb_chk`` is disabled by ``axi_rst_n`` alone, so the channel rules
are also checked across an engine reset. It asserts that each valid is held
with a stable payload until its handshake, the fixed fields of every transfer,
that ``wstrb`` matches address bit 2 and the other lane is zero, at most 16
reads outstanding and 16 writes awaiting a response, quiet channels in the
first cycle after a port reset, and that no read marked ``first`` is
handshaken while a write is outstanding. It keeps the read addresses in AR
order and checks that every write handoff, AW address and W lane belongs to
the read of the same update. The update queue assertions are disabled by
``rst_n``. Cover points reach 16 reads outstanding, 16 writes awaiting a
response, stray R and B beats, a drop by a port reset, and an engine reset
with reads outstanding and with an AW handshaken ahead of its W.
