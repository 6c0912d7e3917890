==============================================
Phoebe-SNN plasticity engine: interface
==============================================

.. sectnum::

The plasticity engine (``pb_plast``) learns the weights of a window of
plastic synapses from the activity of its tile. It watches the axon events
that reach the tile and the spikes that the tile's neurons fire, and keeps an
8-bit pre-synaptic trace per axon, an 8-bit post-synaptic trace per neuron and
a 16-bit eligibility trace per plastic synapse. Once per timestep it updates
every eligibility from the activity of the previous step and, when a signed
modulator is non-zero, turns each eligibility into a weight change. Each
change is written into an external synapse memory as a read-modify-write of
one 32-bit synapse slot through an AXI4 master.

In a tile the external memory is the synapse table of the neuron engine
``pb_core``, reached through its AXI4 table port, and the two stream inputs
carry the neuron engine's event and spike beats. The engine is usable alone.
Its inputs are two AXI4-Stream slaves, a four-phase step handshake identical
to the neuron engine's, and APB registers.

The block has one clock (``clk``, 400 MHz) and two active-low resets.
``rst_n`` resets the engine. ``axi_rst_n`` resets the AXI4 master port and is
shared with the memory side of that port (section 7). Both clear their flops
asynchronously. The system must still assert and release each of them at a
rising edge of ``clk``, because most signals between the engine and its port
pass without a synchronizer, and a reset edge between clock edges could
corrupt one of them.

This document defines everything that is visible at the ports and registers.

Ports
=====

The parameters of ``pb_plast`` are given below.

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 50

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``AXI_ID_W``
     - 1 or more
     - 4
     - Width of the AXI4 ID signals
   * - ``AXI_ADDR_W``
     - 18 to 32
     - 32
     - Width of ``m_axi_araddr`` and ``m_axi_awaddr``
   * - ``APB_ADDR_W``
     - 20
     - 20
     - Width of ``s_apb_paddr``

The port list is given below. All inputs are sampled on the rising edge of
``clk``.

.. list-table::
   :header-rows: 1
   :widths: 28 8 12 52

   * - Port
     - Dir
     - Width
     - Meaning
   * - ``clk``
     - in
     - 1
     - Clock
   * - ``rst_n``
     - in
     - 1
     - Engine reset, active low, asserted and released at a clock edge by
       the system
   * - ``axi_rst_n``
     - in
     - 1
     - Reset of the AXI4 master port, shared with the memory side, same
       style
   * - ``s_axis_pre_tvalid``
     - in
     - 1
     - Pre beat valid
   * - ``s_axis_pre_tready``
     - out
     - 1
     - Pre beat taken
   * - ``s_axis_pre_tdata``
     - in
     - 32
     - Pre beat (section 2.1)
   * - ``s_axis_post_tvalid``
     - in
     - 1
     - Post beat valid
   * - ``s_axis_post_tready``
     - out
     - 1
     - Post beat taken
   * - ``s_axis_post_tdata``
     - in
     - 32
     - Post beat (section 2.1)
   * - ``m_axi_aw*``
     - out/in
     -
     - AXI4 write address: ``awid`` (``AXI_ID_W``), ``awaddr``
       (``AXI_ADDR_W``), ``awlen`` (8), ``awsize`` (3), ``awburst`` (2),
       ``awvalid``, ``awready``
   * - ``m_axi_w*``
     - out/in
     -
     - AXI4 write data: ``wdata`` (64), ``wstrb`` (8), ``wlast``,
       ``wvalid``, ``wready``
   * - ``m_axi_b*``
     - in/out
     -
     - AXI4 write response: ``bid`` (``AXI_ID_W``), ``bresp`` (2),
       ``bvalid``, ``bready``
   * - ``m_axi_ar*``
     - out/in
     -
     - AXI4 read address: ``arid``, ``araddr``, ``arlen``, ``arsize``,
       ``arburst``, ``arvalid``, ``arready``, with the widths of the write
       address channel
   * - ``m_axi_r*``
     - in/out
     -
     - AXI4 read data: ``rid`` (``AXI_ID_W``), ``rdata`` (64), ``rresp``
       (2), ``rlast``, ``rvalid``, ``rready``
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB control
   * - ``s_apb_paddr``
     - in
     - ``APB_ADDR_W``
     - APB byte address
   * - ``s_apb_pwdata``
     - in
     - 32
     - APB write data
   * - ``s_apb_prdata``
     - out
     - 32
     - APB read data
   * - ``s_apb_pready``
     - out
     - 1
     - APB transfer complete
   * - ``s_apb_pslverr``
     - out
     - 1
     - APB error
   * - ``step_req``
     - in
     - 1
     - Timestep request from the barrier controller
   * - ``step_done``
     - out
     - 1
     - Timestep complete

The AXI4 signals ``awlock``, ``awcache``, ``awprot``, ``awqos``, their read
equivalents and all user signals are not present. The AXI4-Stream ports carry
no ``tlast``, ``tkeep`` or ``tuser``. The engine ignores ``bid``, ``rid`` and
``rlast``. Every valid and ready of the block, ``step_done`` and
``s_apb_pready`` are driven from flops.

Formats
=======

Stream beats
------------

The two stream beats are the neuron engine's event and spike beats
(Phoebe-SNN neuron engine: interface, section 2.1), laid out as follows.
Reserved fields are ignored.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Beat
     - Bits
     - Field
   * - Pre (event)
     - [11:0]
     - Axon number ``a``, 0 to 4,095
   * -
     - [15:12]
     - Reserved
   * -
     - [31:16]
     - Step tag ``t``
   * - Post (spike)
     - [10:0]
     - Neuron number ``n``, 0 to 2,047
   * -
     - [15:11]
     - Reserved
   * -
     - [31:16]
     - Step number ``t``

Synapse slot
------------

A synapse slot in the external memory is 32 bits wide and holds the neuron
engine's synapse entry (Phoebe-SNN neuron engine: interface, section 2.2).
The engine reads and writes only the weight field listed below and writes
every other bit back as it was read.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Bits
     - Field
     - Meaning
   * - [22:15]
     - ``w``
     - Weight, two's complement, -128 to 127

Plastic row
-----------

The engine holds one row per plastic synapse, for rows ``k`` = 0 to 16,383.
Row ``k`` stands for synapse index ``(PLASTIC_BASE + k) mod 65,536`` of the
external memory, and software loads its axon and neuron to match that slot's
synapse. The fields of a row are listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 20 60

   * - Field
     - Width
     - Meaning
   * - ``a``
     - 12
     - Pre-synaptic axon
   * - ``n``
     - 11
     - Post-synaptic neuron
   * - ``e``
     - 16
     - Eligibility, two's complement

Activity taps
=============

Taking beats
------------

The two stream ports are taps that are always ready. Each takes one beat per
cycle, and a beat is taken in every cycle in which its ``tvalid`` and
``tready`` are high. ``s_axis_pre_tready`` and ``s_axis_post_tready`` are low
while ``rst_n`` is low and in the first cycle after reset, and high from the
second cycle after reset until the next reset.

In a tile the taps are fed from the neuron engine's event and spike streams
by a broadcast that hands each beat to the plasticity engine in the cycle in
which it is first offered, whether or not the neuron engine takes it then.
The barrier contract (Phoebe-SNN neuron engine: interface, section 4.1)
promises only that every event tagged N-1 has been offered before
``step_req`` for step N rises, so a tap that waited for the neuron engine's
handshake could see such an event too late.

Step number and classification
------------------------------

The engine keeps N, the 16-bit number of its current step. N is 0 after
reset. P stands for N-1, and all step arithmetic is modulo 65,536. Step N
learns from the activity of step P.

A pre beat marks axon ``a`` as fired at step ``t``, and a post beat marks
neuron ``n`` as fired at step ``t``. Each beat is classified with the values
of N, CTRL.ENABLE and the request state in the cycle of its handshake, as
listed below. A recorded beat sets the flag of its axon or neuron for its
step. Several beats for one axon or neuron and one step set the flag once,
and each counts.

.. list-table::
   :header-rows: 1
   :widths: 28 44 28

   * - Tag
     - Condition
     - Outcome
   * - any
     - CTRL.ENABLE clear
     - Ignored, no flag, no count, no error
   * - N
     - always
     - Recorded, CNT_PRE or CNT_POST
   * - P
     - handshake in or before the cycle in which the request of step N is
       taken
     - Recorded, CNT_PRE or CNT_POST
   * - P
     - handshake after the cycle in which the request of step N is taken,
       until N increments
     - Dropped as late, ERROR.LATE, CNT_ERR_LATE
   * - any other value
     - always
     - Dropped as out of window, ERROR.OUT_OF_WINDOW,
       CNT_ERR_OUT_OF_WINDOW

A beat taken in the cycle in which the request is taken is recorded. A beat
taken in the first cycle in which ``step_done`` is high is classified against
the incremented N. The two taps are classified independently, so two beats in
one cycle can both be recorded, late or out of window, and each counts.

A beat tagged P that arrives after the request is dropped because the sweep
may already have read the flags of step P.

Flags
-----

The flags of step ``t`` are held in bank ``t mod 2``, one bit per axon and
one per neuron. Bank P mod 2 holds the activity that step N learns from, and
bank N mod 2 collects the activity of the running step. Every step that is
answered clears bank P mod 2 before ``step_done`` rises (section 4), so bank
N mod 2 is empty when beats tagged N first arrive. A STEP write and CLEAR
clear both banks (sections 8.6 and 8.4). A flag set for step ``t`` is
therefore cleared before step ``t + 1`` ends.

Step sequence
=============

Handshake
---------

``step_req`` and ``step_done`` form the neuron engine's four-phase handshake
(Phoebe-SNN neuron engine: interface, section 4.1).

1. The barrier controller raises ``step_req`` and holds it high.
2. The engine runs step N and raises ``step_done``. N increments in the first
   cycle in which ``step_done`` is high.
3. The controller lowers ``step_req``.
4. The engine lowers ``step_done`` in the cycle after it samples
   ``step_req`` low. The controller may raise ``step_req`` again once
   ``step_done`` is low.

The request of step N is taken in the first cycle in which all of the
following hold:

- ``step_req`` is sampled high and ``step_done`` is low,
- no CLEAR runs (STATUS.CLEARING clear),
- no APB access that holds requests is in its setup or access phase. These
  are accesses to the table windows and writes of CTRL, STEP, RULE_TRACE,
  RULE_ELIG, RULE_WEIGHT, PLASTIC_BASE, PLASTIC_COUNT and SYN_ADDR. Such an
  access holds the request even when it is refused, including the refused
  access phase in the first cycle after reset (section 7.1).

CTRL.ENABLE, CTRL.LEARN and MODULATOR are sampled in that cycle and hold for
the whole step. A step that has started completes even if ENABLE is cleared.
Note that back-to-back APB accesses that hold requests delay the request for
as long as they continue.

Sequence of a step
------------------

A step whose request is taken with CTRL.ENABLE set runs the phases below.
STATUS.PHASE shows each of them.

1. Drain: the engine waits until every beat taken up to the request cycle has
   set its flag. The drain takes one or two cycles.
2. Sweep: rows ``k`` = 0 to PLASTIC_COUNT - 1 are updated in order by the
   learning rule (section 5), and each non-zero weight change is queued for
   the writer. The sweep is skipped when PLASTIC_COUNT is 0.
3. Trace pass: every pre trace and every post trace is updated with the flags
   of bank P mod 2.
4. Flag clear: bank P mod 2 is cleared.
5. Done: ``step_done`` rises and N increments.

The writes of the step's weight changes do not hold ``step_done``. They may
still be in flight when the step ends and while later steps run, and
STATUS.WB_BUSY shows them. The order of the writer's transfers across steps
is given in section 6.3.

A step whose request is taken with CTRL.ENABLE clear runs no sweep and no
trace pass and leaves traces and eligibility unchanged. It clears bank P mod 2,
including the flags of beats taken up to the request cycle, and raises
``step_done`` within 4 cycles of the request cycle, and N increments. A tile whose engine is disabled therefore never holds the
barrier.

The cycles of a step at the handshake are listed below, with the request
taken in cycle ``r``.

.. list-table::
   :header-rows: 1
   :widths: 18 82

   * - Cycle
     - Event
   * - ``r``
     - The request is taken. ENABLE, LEARN and M are sampled. A beat tagged P
       taken in this cycle is recorded.
   * - ``r + 1``
     - STATUS.STEPPING is set. A beat tagged P taken from this cycle on is
       late.
   * - ``r + 1`` to ``r + 2``
     - Drain
   * - from the drain
     - Sweep, trace pass and flag clear. Beats tagged N keep being recorded
       into bank N mod 2, which the sweep and the trace pass do not read.
   * - ``d``
     - First cycle in which ``step_done`` is high. N has its new value, and
       beats taken in this cycle are classified against it. STEP_CYCLES
       takes ``d - r`` and CNT_STEPS increments, for steps with ENABLE set
       or clear.
   * - ``f``
     - ``step_req`` is sampled low
   * - ``f + 1``
     - ``step_done`` and STATUS.STEPPING are low. A request can be taken in
       this cycle.

Protocol errors
---------------

The controller breaks the handshake in the cases below. Each sets
ERROR.STEP_PROTOCOL and increments CNT_ERR_STEP_PROTOCOL.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - ``step_req`` falls before ``step_done`` has risen, with the step
       started
     - The step completes, and ``step_done`` is then high for one cycle
       only. N increments.
   * - ``step_req`` falls before its request was taken (while CLEAR runs or
       an APB access holds it)
     - No step runs
   * - ``step_req`` rises while ``step_done`` is still high
     - The rise is ignored. A ``step_req`` that is still high once
       ``step_done`` has fallen is taken as a new request.

Learning rule
=============

All quantities are integers. ``>>`` is an arithmetic shift right, that is
division by a power of two rounded towards minus infinity. Rounding adds one
half before the shift, so a value exactly half-way between two integers
rounds up, towards plus infinity, in both signs.

Parameters
----------

The rule takes the parameters below from the rule registers (section 8.7)
and MODULATOR.

.. list-table::
   :header-rows: 1
   :widths: 16 34 50

   * - Name
     - Format
     - Meaning
   * - ``DX``, ``DY``
     - 8-bit unsigned
     - Retention of the pre and post traces, ``D / 256`` per step
   * - ``XI``, ``YI``
     - 8-bit unsigned
     - Increment of a pre or post trace on a spike
   * - ``DE``
     - 12-bit unsigned
     - Retention of the eligibility, ``DE / 4096`` per step
   * - ``AP``, ``AM``
     - 8-bit unsigned
     - Amplitudes of potentiation and depression
   * - ``LR_SHIFT``
     - 4-bit unsigned, 0 to 15
     - Learning rate, ``2^-LR_SHIFT``
   * - ``WMIN``, ``WMAX``
     - 8-bit two's complement
     - Weight limits
   * - ``M``
     - 8-bit two's complement
     - Modulator (third factor)

Eligibility
-----------

Step N uses the activity of step P. ``pre(a)`` is true when axon ``a`` has a
flag in bank P mod 2, and ``post(n)`` likewise for neuron ``n``. ``x[a]``,
``y[n]`` and ``e`` are the values before the step. Every row ``k`` below
PLASTIC_COUNT, with axon ``a``, neuron ``n`` and eligibility ``e``, is
updated as follows, and the row is written back with ``e'``.

1. ``decay = (e * DE + 2048) >> 12``. The product is exact, 28 bits signed.
2. ``up = post(n) ? (AP * x[a]) >> 4 : 0``, 12 bits unsigned.
3. ``down = pre(a) ? (AM * y[n]) >> 4 : 0``, 12 bits unsigned.
4. ``e' = sat16(decay + up - down)``, where the sum is exact and ``sat16``
   clamps to -32,768 and 32,767.

The traces used are those before the step's trace pass. Every row of the step
sees the same traces, and a spike of step P reaches the traces only after the
sweep. A row whose axon and neuron both fired at step P gets both terms. Rows
at and above PLASTIC_COUNT are not changed by a step.

The axon and neuron of every row below PLASTIC_COUNT must be loaded through
the table window before a step uses the row. Neither reset nor CLEAR sets
them, so a row that was never loaded names an undefined axon and neuron.

Weight change
-------------

When LEARN is set and M is not zero, both as sampled at the request, each row
also gives a weight change ``d``.

1. ``q = M * e'``, exact, 24 bits signed.
2. ``r = q`` when LR_SHIFT is 0, else ``r = (q + 2^(LR_SHIFT-1)) >> LR_SHIFT``.
3. ``d = min(max(r, -255), 255)``, 9 bits signed.

A row with ``d`` not zero queues the update (index, ``d``) with index
``(PLASTIC_BASE + k) mod 65,536``. Updates are queued in row order. With LEARN
clear or M zero the traces and eligibility still evolve and no weight is
written.

The writer applies an update to the slot at that index (section 6). With
``w`` the slot's weight as read, the new weight is
``w' = min(max(w + d, WMIN), WMAX)``, computed exactly, so ``w' = WMAX``
whenever WMIN is above WMAX. The slot is written back with ``w'`` in bits
[22:15] and every other bit as read. The write is made even when ``w'``
equals ``w``.

Traces
------

After the sweep, the trace pass updates every pre trace and every post trace
once.

1. ``x[a] = min(255, ((x[a] * DX + 128) >> 8) + (pre(a) ? XI : 0))`` for
   every axon ``a``.
2. ``y[n] = min(255, ((y[n] * DY + 128) >> 8) + (post(n) ? YI : 0))`` for
   every neuron ``n``.

The products are exact, 16 bits unsigned.

Worked examples
---------------

The examples below are used as self-tests of the reference model. The first
table gives ``e'``. Columns left empty are zero or unused.

.. list-table::
   :header-rows: 1
   :widths: 9 8 7 6 6 7 6 6 8 8 29

   * - ``e``
     - ``DE``
     - post
     - ``AP``
     - ``x``
     - pre
     - ``AM``
     - ``y``
     - decay
     - ``e'``
     - Note
   * - 1
     - 2048
     - no
     -
     -
     - no
     -
     -
     - 1
     - 1
     - 0.5 rounds up to 1
   * - -1
     - 2048
     - no
     -
     -
     - no
     -
     -
     - 0
     - 0
     - -0.5 rounds up to 0
   * - 3
     - 2048
     - no
     -
     -
     - no
     -
     -
     - 2
     - 2
     - 1.5 rounds up to 2
   * - -3
     - 2048
     - no
     -
     -
     - no
     -
     -
     - -1
     - -1
     - -1.5 rounds up to -1
   * - -1000
     - 4000
     - no
     -
     -
     - no
     -
     -
     - -977
     - -977
     - -976.5625 rounds to -977
   * - 0
     - 4095
     - yes
     - 200
     - 100
     - no
     -
     -
     - 0
     - 1250
     - ``up`` = 20000 >> 4
   * - 100
     - 4095
     - no
     -
     -
     - yes
     - 255
     - 255
     - 100
     - -3964
     - ``down`` = 65025 >> 4 = 4064
   * - -20
     - 2048
     - yes
     - 16
     - 31
     - yes
     - 16
     - 17
     - -10
     - 4
     - pre and post in one step, 31 - 17
   * - 32767
     - 4095
     - yes
     - 255
     - 255
     - no
     -
     -
     - 32759
     - 32767
     - 36823 saturates at the upper rail
   * - -32768
     - 4095
     - no
     -
     -
     - yes
     - 255
     - 255
     - -32760
     - -32768
     - -32759.5 rounds to -32760, -36824 saturates at the lower rail
   * - 500
     - 0
     - yes
     - 1
     - 15
     - no
     -
     -
     - 0
     - 0
     - ``DE`` = 0 forgets, ``up`` = 15 >> 4 = 0

The second table gives the weight change ``d`` from ``e'``.

.. list-table::
   :header-rows: 1
   :widths: 10 12 14 16 12 36

   * - ``M``
     - ``e'``
     - LR_SHIFT
     - ``q``
     - ``d``
     - Note
   * - 1
     - 3
     - 1
     - 3
     - 2
     - 1.5 rounds up to 2
   * - 1
     - -3
     - 1
     - -3
     - -1
     - -1.5 rounds up to -1
   * - 1
     - -1
     - 1
     - -1
     - 0
     - -0.5 rounds up to 0, no update
   * - -1
     - 24
     - 4
     - -24
     - -1
     - -1.5 rounds up to -1
   * - 127
     - 1000
     - 0
     - 127000
     - 255
     - no shift, limited to 255
   * - -128
     - 32767
     - 4
     - -4194176
     - -255
     - ``r`` = -262136, limited to -255
   * - -128
     - -32768
     - 15
     - 4194304
     - 128
     - largest ``q``, 128.5 rounds up to 128
   * - 2
     - 5
     - 15
     - 10
     - 0
     - no update

The third table gives the new slot for an update. The slot value is the
32-bit word as read and as written.

.. list-table::
   :header-rows: 1
   :widths: 16 8 8 8 8 8 16 28

   * - Slot read
     - ``w``
     - ``d``
     - WMIN
     - WMAX
     - ``w'``
     - Slot written
     - Note
   * - 0x003C0123
     - 120
     - 20
     - -128
     - 127
     - 127
     - 0x003F8123
     - clamped at WMAX
   * - 0x00C40456
     - -120
     - -20
     - -128
     - 127
     - -128
     - 0x00C00456
     - clamped at WMIN, end-of-list bit kept
   * - 0x00012345
     - 2
     - -3
     - -128
     - 127
     - -1
     - 0x007FA345
     - sign crosses zero
   * - 0x008007FF
     - 0
     - 50
     - -10
     - 10
     - 10
     - 0x008507FF
     - narrow limits
   * - 0x007F8000
     - -1
     - 1
     - 20
     - 10
     - 10
     - 0x00050000
     - WMIN above WMAX gives WMAX

The fourth table gives trace updates.

.. list-table::
   :header-rows: 1
   :widths: 12 12 14 12 12 38

   * - ``x``
     - ``DX``
     - pre
     - ``XI``
     - ``x'``
     - Note
   * - 200
     - 128
     - no
     -
     - 100
     - exact
   * - 3
     - 128
     - no
     -
     - 2
     - 1.5 rounds up to 2
   * - 1
     - 128
     - no
     -
     - 1
     - 0.5 rounds up to 1
   * - 1
     - 127
     - no
     -
     - 0
     - 0.496 rounds to 0
   * - 100
     - 200
     - yes
     - 30
     - 108
     - 78.6 rounds to 78, plus 30
   * - 255
     - 255
     - yes
     - 255
     - 255
     - 254 + 255 saturates

Synapse memory port
===================

Plastic window
--------------

The plastic synapses are PLASTIC_COUNT consecutive slots of the external
synapse array, 0 to 16,384 of them, starting at synapse index PLASTIC_BASE.
Indices wrap at 65,536, so a window that starts near the end of the array
continues at index 0. Slot ``i`` lies at byte address
``(SYN_ADDR + 4 i) mod 2^AXI_ADDR_W``. Within one step the indices of the
updates are distinct.

For example, a master connected directly to the neuron engine's table port
reaches its synapse table with SYN_ADDR 0x40000 (Phoebe-SNN neuron engine:
interface, section 7.1).

Transfers
---------

Each update is one read of its slot and, after its data has returned, one
write of the same slot. The fields of the two transfers are listed below, for
a slot address ``A``.

.. list-table::
   :header-rows: 1
   :widths: 22 34 44

   * - Signal
     - Read
     - Write
   * - ``araddr``, ``awaddr``
     - ``A``
     - ``A``
   * - ``arlen``, ``awlen``
     - 0 (one beat)
     - 0
   * - ``arsize``, ``awsize``
     - 2 (4 bytes)
     - 2
   * - ``arburst``, ``awburst``
     - 1 (INCR)
     - 1
   * - ``arid``, ``awid``
     - 0
     - 0
   * - Data
     - The slot is ``rdata[63:32]`` when ``A[2]`` is 1, else
       ``rdata[31:0]``
     - ``wdata`` carries the new slot in the same half and zero in the
       other
   * - ``wstrb``
     -
     - 0xF0 when ``A[2]`` is 1, else 0x0F
   * - ``wlast``
     -
     - 1

For example, with SYN_ADDR 0x40000 the update of index 5 reads address
0x40014, takes its slot from ``rdata[63:32]`` and writes it with ``wstrb``
0xF0.

``arvalid``, ``awvalid`` and ``wvalid`` are flops. Once raised, each stays
high with its payload unchanged until its handshake, across a reset of
``rst_n`` alone. Only ``axi_rst_n`` lowers them early. ``rready`` and
``bready`` are flops that are low while ``axi_rst_n`` is low and in the
first cycle after, and high otherwise, so the memory never waits for them.

Order and limits
----------------

A read is outstanding from its AR handshake to its R handshake, and a write
awaits its response from its AW handshake to its B handshake. A write is
pending at the port from the cycle in which its ``awvalid`` or ``wvalid``
first rises until its B handshake. The writer issues transfers under the
rules below.

- Reads are issued in queue order. At most 16 reads are outstanding.
- An update is held from the rise of its read's ``arvalid`` until the first
  rise of its write's ``awvalid`` or ``wvalid``, or until it is dropped. At most 32
  updates are held, and a read is issued only while fewer are held. The
  engine therefore has room for the data of every read it has issued, and
  stops reading when write responses are held back.
- Writes are issued in the order in which their reads returned. At most 16
  writes await their response. The reads and the writes are counted apart.
- The first read of a step (``arvalid`` rising for the step's first queued
  update) waits until every update of earlier steps has had its write
  response or has been dropped, and until no write is pending at the port.
- The reads and writes of one step may overlap in any way.

Because the indices of one step are distinct and the next step's reads wait
for the last write response, no read passes an earlier write to the same
slot. One ID is used on each channel, so the memory returns responses in
request order.

Responses
---------

The responses are handled as listed below. An EXOKAY response is taken as
OKAY on both channels.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Beat
     - Outcome
   * - R with OKAY
     - The write of the update follows
   * - R with SLVERR or DECERR
     - The update is dropped without a write, ERROR.AXI_READ,
       CNT_ERR_AXI_READ
   * - B with OKAY
     - CNT_WRITES
   * - B with SLVERR or DECERR
     - ERROR.AXI_WRITE, CNT_ERR_AXI_WRITE. Whether the slot was written is up
       to the memory.
   * - R or B with no read (write) outstanding
     - Discarded, ERROR.STRAY, CNT_ERR_STRAY for each beat

The stale beats of an engine reset (section 7.1) belong to transfers that are
still outstanding at the port, so they are not stray.

Every queued update ends in exactly one of these ways: a write with an OKAY
response (CNT_WRITES), a write with an error response (CNT_ERR_AXI_WRITE), a
read with an error response (CNT_ERR_AXI_READ), a drop by a port reset
(CNT_ERR_BUS_RESET), or a reset of the engine. With no reset of the engine
and no COUNTER_CLEAR, CNT_UPDATES therefore equals the sum of the other four
counters once STATUS.WB_BUSY is clear.

Other masters
-------------

Software must not write plastic slots in the external memory while CTRL.LEARN
or STATUS.WB_BUSY is set. In a tile the neuron engine merges each slot write
into its synapse row and gives its datapath priority (Phoebe-SNN neuron
engine: interface, section 7.4), so an update takes longer than against an
ideal memory, and a list fetched while an update lands uses the old or the
new weight, whole.

Reset
=====

Engine reset
------------

A reset of ``rst_n`` alone, with ``axi_rst_n`` high, clears every control flop
of the engine: N is 0, both flag banks are empty, the update queue and the
updates in flight are lost, the sequencer is idle, every register takes its
reset value, and the counters and error flags are zero. The traces, the
plastic rows and their eligibility keep their contents, except a word that
was being written when reset arrived, whose content is then undefined. The
table windows' staging register is cleared.

While ``rst_n`` is low, ``s_axis_pre_tready``, ``s_axis_post_tready``,
``step_done`` and ``s_apb_pready`` are low. They are driven from flops that
are low in reset and can first be set by the first rising edge of ``clk`` at
which ``rst_n`` is high, so they are low in the first cycle after reset. A
beat offered in the first cycle after reset waits for its ready. A
``step_req`` that is high in the first cycle after reset is taken as a request
in that cycle, with CTRL.ENABLE clear (section 4.2), unless an access that
holds requests has its setup phase in that cycle (section 4.1). An APB setup
phase in the first cycle after reset is seen by the block, and its access
phase completes in the second cycle. An APB access phase in the first cycle
after reset whose setup phase fell in reset, or which was waiting for PREADY
when reset came, completes in the second cycle with PSLVERR high and PRDATA
zero and has no effect.

The AXI4 port keeps running through an engine reset, so the memory never sees
a broken transfer:

- A high ``arvalid``, ``awvalid`` or ``wvalid`` stays high with its payload
  until its handshake.
- A write whose ``awvalid`` or ``wvalid`` has risen is completed whole, with
  the data it was built with. Other updates of the engine issue no write.
- The R and B beats of every transfer issued before the reset are taken and
  discarded, without an error and without a count. They are the *stale*
  beats.
- After the reset, the first read waits until no write is pending at the
  port. The port then serves the engine again.

A slot whose update was cut by an engine reset therefore holds either its old
weight or, when its write had started, its new weight.

Port reset
----------

A reset of ``axi_rst_n`` alone, together with the memory side of the port,
clears the port: ``arvalid``, ``awvalid``, ``wvalid``, ``rready`` and
``bready`` are low while ``axi_rst_n`` is low and in the first cycle after
it, and the outstanding and pending counts are zero. The engine sees the port
reset through a synchronizer and then drops every update that had left the
update queue, whether its read was issued or about to be (at most two updates
wait between the queue and the read address channel), its data had
returned, or its write was issued or awaiting its response. CNT_ERR_BUS_RESET
increases by the number of updates dropped, and ERROR.BUS_RESET is set if at
least one was dropped. The drop is counted a few cycles after ``axi_rst_n``
falls. A slot whose write was issued before the port reset holds either its
old or its new weight. The port issues no transfer after the reset until the
engine has dropped those updates, so a short pulse of ``axi_rst_n`` cannot
leave a transfer whose update the engine has already dropped.

Updates still in the update queue, which holds 32 updates, wait and are
served once the port is out of reset. The step in progress completes. If the
queue fills while the port is in reset, the sweep waits until the port is out
of reset and the queue drains, and ``step_done`` waits with it. The taps, the
step handshake and APB are not affected.

Both resets
-----------

With both resets low, the engine and the port are cleared as in sections 7.1
and 7.2. No beat is stale afterwards, so an R or B beat that arrives is
stray. The first cycle after each reset behaves as described for it.

Registers
=========

Access
------

The APB port is an APB3 slave with a 20-bit byte address and 32-bit data.
Address bits [1:0] are ignored. Register accesses complete with no wait
state. Table window accesses hold PREADY low until the memory access is done,
for at most 16 cycles. PREADY is driven from a flop.

An access that is refused completes with PSLVERR high. A refused read returns
zero and a refused write has no effect. Each refused access sets ERROR.APB and
increments CNT_ERR_APB. Writes to read-only registers are ignored without an
error. Reserved bits read as zero and writes to them are ignored.

The effect of a register write on STATUS, ERROR and the counters is visible
to a read whose setup phase starts eight or more cycles after the write
completes. The same holds for the effect of a beat, a handshake at the AXI4
port or a change of ``step_req`` on the counters and ERROR, counted from the
cycle in which it happens. A register write that changes the engine's
behaviour acts from the cycle after its access phase.

Register map
------------

The registers are listed below. Access types are RO (read only), RW, W1
(write one to act, reads zero) and W1C (write one to clear).

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 14 38

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x00000
     - ID
     - RO
     - 0x50500100
     - Block identifier
   * - 0x00004
     - CTRL
     - RW, W1
     - 0x0
     - Enable, learn, clear (section 8.4)
   * - 0x00008
     - STATUS
     - RO
     - 0x1
     - Step, clear and writer state (section 8.5)
   * - 0x0000C
     - ERROR
     - W1C
     - 0x0
     - Error flags (section 8.10)
   * - 0x00010
     - STEP
     - RW
     - 0x0
     - [15:0] N
   * - 0x00014
     - STEP_CYCLES
     - RO
     - 0x0
     - Length of the last step, ``d - r`` of section 4.2
   * - 0x00018
     - MODULATOR
     - RW
     - 0x0
     - [7:0] M, two's complement
   * - 0x00020
     - RULE_TRACE
     - RW
     - 0x0
     - Trace rule (section 8.7)
   * - 0x00024
     - RULE_ELIG
     - RW
     - 0x0
     - Eligibility rule
   * - 0x00028
     - RULE_WEIGHT
     - RW
     - 0x007F8000
     - Weight rule
   * - 0x00030
     - PLASTIC_BASE
     - RW
     - 0x0
     - [15:0] first synapse index of the window
   * - 0x00034
     - PLASTIC_COUNT
     - RW
     - 0x0
     - [14:0] number of plastic synapses (section 8.8)
   * - 0x00038
     - SYN_ADDR
     - RW
     - 0x0
     - [31:2] byte address of synapse slot 0, [1:0] read as zero
   * - 0x00040 to 0x00050
     - CNT_*
     - RO
     - 0x0
     - Counters (section 8.9)
   * - 0x00060 + 4e
     - CNT_ERR_e
     - RO
     - 0x0
     - Error counters, e = 0 to 7 (section 8.10)
   * - 0x10000 + 4a
     - X[a]
     - RW
     - kept
     - [7:0] pre trace of axon ``a``, a = 0 to 4,095
   * - 0x18000 + 4n
     - Y[n]
     - RW
     - kept
     - [7:0] post trace of neuron ``n``, n = 0 to 2,047
   * - 0x20000 + 8k
     - PTAB[k].ROW
     - RW
     - kept
     - [11:0] ``a``, [22:12] ``n`` of row ``k``, k = 0 to 16,383
   * - 0x20004 + 8k
     - PTAB[k].ELIG
     - RW
     - kept
     - [15:0] ``e`` of row ``k``

Every other address is unmapped, including 0x0001C, 0x0002C, 0x0003C,
0x00054 to 0x0005C, 0x00080 to 0x0FFFF, 0x14000 to 0x17FFF, 0x1A000 to
0x1FFFF and 0x40000 to 0xFFFFF. SYN_ADDR keeps all of bits [31:2] whatever
``AXI_ADDR_W`` is.

Refused accesses
----------------

The accesses below are refused with PSLVERR.

.. list-table::
   :header-rows: 1
   :widths: 50 50

   * - Access
     - Refused while
   * - Any access to an unmapped address
     - always
   * - Any access to a table window
     - STATUS.STEPPING or STATUS.CLEARING is set
   * - Write of STEP
     - STATUS.STEPPING or STATUS.CLEARING is set
   * - Write of RULE_TRACE, RULE_ELIG, RULE_WEIGHT, PLASTIC_BASE,
       PLASTIC_COUNT or SYN_ADDR
     - STATUS.STEPPING, STATUS.CLEARING or STATUS.WB_BUSY is set
   * - Write of CTRL with CLEAR set
     - STATUS.STEPPING or STATUS.CLEARING is set. The write is refused whole,
       and ENABLE and LEARN keep their values.
   * - Write of PLASTIC_COUNT with a value above the maximum count of
       section 6.1
     - always
   * - Access phase in the first cycle after reset, whose setup phase the
       block did not see
     - always (section 7.1)

Writes of MODULATOR, and writes of CTRL with CLEAR clear, are always taken.

CTRL
----

CTRL holds the control bits below.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - ENABLE
     - 0
     - Beats are recorded and steps run the sequence of section 4.2
   * - [1]
     - LEARN
     - 0
     - Steps with M not zero queue weight updates
   * - [2]
     - CLEAR
     - 0
     - W1, starts a clear
   * - [3]
     - COUNTER_CLEAR
     - 0
     - W1, zeroes every counter

CLEAR zeroes every pre and post trace, both flag banks and the eligibility of
every row, and keeps the axon and neuron of every row. It runs from the
cycle after the access phase of the write, for about 4,100 cycles, with
STATUS.CLEARING set, and a request waits for it. Both flag banks are cleared
as by a STEP write, so beats taken up to the access phase of the CLEAR write
leave no flag and beats taken from the next cycle are recorded as usual. N is
not changed. The tables, traces and eligibility are not reset by ``rst_n``,
so software runs CLEAR once after reset.

STATUS
------

STATUS is read only. Its fields are listed below.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - IDLE
     - 1
     - STEPPING, CLEARING and WB_BUSY are all clear
   * - [1]
     - STEPPING
     - 0
     - From the cycle after the request is taken through the last cycle in
       which ``step_done`` is high
   * - [2]
     - CLEARING
     - 0
     - From the cycle after the access phase of a taken CLEAR write until
       every trace, flag and eligibility is zero
   * - [3]
     - WB_BUSY
     - 0
     - The update queue is not empty, an update is in flight, or the port
       has a transfer outstanding or pending, stale beats included
   * - [6:4]
     - PHASE
     - 0
     - 0 idle, 1 drain, 2 sweep, 3 trace pass and flag clear, 4 done
       (``step_done`` high), 5 clear. A step with ENABLE clear shows 1 until
       ``step_done`` rises.

STEP
----

A read of STEP returns N. A taken STEP write whose access phase is in cycle
``c`` gives N the written value from cycle ``c + 1`` and clears both flag
banks. Beats taken up to cycle ``c`` are classified and counted against the
old N and leave no flag. Beats taken from cycle ``c + 1`` are classified
against the new N and recorded as usual.

Rule registers
--------------

The rule registers hold the parameters of section 5.1, as listed below.

.. list-table::
   :header-rows: 1
   :widths: 20 12 16 52

   * - Register
     - Bits
     - Field
     - Reset
   * - RULE_TRACE
     - [7:0]
     - DX
     - 0
   * -
     - [15:8]
     - XI
     - 0
   * -
     - [23:16]
     - DY
     - 0
   * -
     - [31:24]
     - YI
     - 0
   * - RULE_ELIG
     - [11:0]
     - DE
     - 0
   * -
     - [23:16]
     - AP
     - 0
   * -
     - [31:24]
     - AM
     - 0
   * - RULE_WEIGHT
     - [3:0]
     - LR_SHIFT
     - 0
   * -
     - [15:8]
     - WMIN
     - 0x80 (-128)
   * -
     - [23:16]
     - WMAX
     - 0x7F (127)

Window registers
----------------

PLASTIC_BASE, PLASTIC_COUNT and SYN_ADDR place the plastic window (section
6.1). A PLASTIC_COUNT write of a value up to the maximum count is taken, and a
write of any larger 32-bit value is refused, reserved bits included. SYN_ADDR bits [1:0] read as zero and are not used.

Counters
--------

The counters are listed below. Each is 32 bits wide and wraps, counts every
event including two in one cycle, and is zeroed by COUNTER_CLEAR and by
reset. An event in the cycle in which COUNTER_CLEAR acts may or may not be
counted, so exact counts are taken with the engine idle.

.. list-table::
   :header-rows: 1
   :widths: 16 22 62

   * - Offset
     - Name
     - Counts
   * - 0x00040
     - CNT_PRE
     - Pre beats recorded
   * - 0x00044
     - CNT_POST
     - Post beats recorded
   * - 0x00048
     - CNT_UPDATES
     - Updates queued (``d`` not zero)
   * - 0x0004C
     - CNT_WRITES
     - Write responses OKAY
   * - 0x00050
     - CNT_STEPS
     - Rises of ``step_done``

Errors and error counters
-------------------------

ERROR holds one sticky flag per error, and each flag has a counter at
``0x00060 + 4e``, where ``e`` is its bit. A flag is cleared by writing one to
it, and a new error in the cycle of the clear wins. The counters behave like
those of section 8.9.

.. list-table::
   :header-rows: 1
   :widths: 8 18 22 52

   * - Bit
     - Flag
     - Counter
     - Counts
   * - [0]
     - LATE
     - CNT_ERR_LATE
     - Late beats
   * - [1]
     - OUT_OF_WINDOW
     - CNT_ERR_OUT_OF_WINDOW
     - Out-of-window beats
   * - [2]
     - STEP_PROTOCOL
     - CNT_ERR_STEP_PROTOCOL
     - Handshake protocol errors
   * - [3]
     - AXI_READ
     - CNT_ERR_AXI_READ
     - Read error responses
   * - [4]
     - AXI_WRITE
     - CNT_ERR_AXI_WRITE
     - Write error responses
   * - [5]
     - STRAY
     - CNT_ERR_STRAY
     - Stray R and B beats
   * - [6]
     - BUS_RESET
     - CNT_ERR_BUS_RESET
     - Updates dropped by port resets
   * - [7]
     - APB
     - CNT_ERR_APB
     - Refused APB accesses

Table windows
-------------

X[a] and Y[n] read and write one trace each. A plastic row takes two words at
``0x20000 + 8k``. A ROW write fills a staging register with ``a`` and ``n``,
whatever ``k`` it names. An ELIG write commits the staged ``a`` and ``n`` and
the written ``e`` to row ``k`` in one memory write. The staging register keeps
its value after a commit. Reads return the committed fields of row ``k``,
and an ELIG read returns ``e`` in bits [15:0] with bits [31:16] zero.

Errors
======

The error cases, where they are detected and their outcomes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 18 30 24

   * - Case
     - Detection
     - Action
     - Flag and counter
   * - Beat tagged P taken after the request cycle, before N increments
     - Tap, at the handshake
     - Dropped
     - LATE, CNT_ERR_LATE
   * - Beat tagged neither N nor P
     - Tap, at the handshake
     - Dropped
     - OUT_OF_WINDOW, CNT_ERR_OUT_OF_WINDOW
   * - Handshake broken by the controller
     - Sequencer
     - As section 4.3
     - STEP_PROTOCOL, CNT_ERR_STEP_PROTOCOL
   * - R with SLVERR or DECERR
     - Writer
     - Update dropped, no write
     - AXI_READ, CNT_ERR_AXI_READ
   * - B with SLVERR or DECERR
     - Writer
     - None
     - AXI_WRITE, CNT_ERR_AXI_WRITE
   * - R or B beat with nothing outstanding
     - Port
     - Discarded
     - STRAY, CNT_ERR_STRAY per beat
   * - Port reset with updates past the queue
     - Writer, through the synchronizer
     - Those updates dropped
     - BUS_RESET, CNT_ERR_BUS_RESET per update
   * - Refused APB access (section 8.3)
     - APB
     - Write ignored, read returns zero
     - PSLVERR, APB, CNT_ERR_APB

Concurrent requests
===================

The outcomes where two requests meet on one slot, trace, flag or register are
listed below. The order is free only where the table says so.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Pre and post beats in one cycle
     - Both are classified and counted
   * - Beats for one axon or neuron and one step
     - One flag, every beat counted
   * - Beat tagged P in the request cycle
     - Recorded (section 3.2)
   * - Beat in the first cycle with ``step_done`` high
     - Classified against the new N
   * - Beat in the access phase of a STEP or CLEAR write
     - Counted against the old N, no flag (sections 8.4 and 8.6)
   * - Beat in the cycle of a CTRL write's access phase
     - Classified with the old ENABLE
   * - ``step_req`` while a holding APB access is in setup or access, or while
       CLEAR runs
     - The request waits (section 4.1)
   * - MODULATOR write whose access phase is the request cycle
     - The step uses the old M
   * - ENABLE, LEARN or MODULATOR written while a step runs
     - The step keeps the values sampled at its request
   * - Table window access, STEP or rule write during a step or CLEAR
     - Refused (section 8.3)
   * - Rule or window write while updates are in flight
     - Refused, so every update of a step uses the rule and window of its
       step
   * - Row with both pre and post activity at step P
     - Both terms apply (section 5.2)
   * - Sweep reading traces that the step's activity changes
     - The sweep uses the traces before the trace pass
   * - Two updates of one slot in one step
     - Impossible, the indices of a step are distinct
   * - Updates of one slot in consecutive steps
     - The later read waits for the earlier write response (section 6.3)
   * - Stale beats after an engine reset and new transfers
     - Responses return in request order, so the stale beats come first and
       are discarded
   * - Another master writing a plastic slot
     - Not allowed while LEARN or WB_BUSY is set (section 6.5)
   * - Neuron engine list fetch and an update of the same slot
     - Old or new weight, whole, which one is free
   * - COUNTER_CLEAR and a counted event in one cycle
     - The event may or may not be counted
   * - Write of one to an ERROR flag and a new error in one cycle
     - The flag stays set

Performance
===========

The design targets are given below. They are measured by top-level tests in
the simulator, from the ports and registers of the engine.

.. list-table::
   :header-rows: 1
   :widths: 30 20 50

   * - Figure
     - Target
     - How measured
   * - Each tap
     - one beat per cycle
     - Beats offered in every cycle on both taps for 1,000 cycles, all taken
       from the second cycle after reset
   * - Sweep, no writer backpressure
     - at least 0.95 rows per cycle
     - 16,384 divided by the difference of STEP_CYCLES with PLASTIC_COUNT
       16,384 and 0, M zero
   * - Trace pass
     - at most 1,600 cycles
     - STEP_CYCLES with PLASTIC_COUNT 0, including drain and flag clear
   * - Step of 16,384 rows, M zero
     - at most 19,000 cycles
     - STEP_CYCLES
   * - Step of 2,048 rows, M zero
     - at most 3,900 cycles
     - STEP_CYCLES
   * - Updates against a memory that answers each read 16 cycles after its
       AR handshake and takes one beat per cycle on every channel
     - at least 0.9 updates per cycle, and all 16,384 written within 20,000
       cycles
     - From the first AR handshake of the step to its last B handshake
   * - In a tile, with the neuron engine as the memory
     - reported, no target
     - Step time and update rate in the system test
