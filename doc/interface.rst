==========================================
Phoebe-SNN neuron engine: interface
==========================================

.. sectnum::

Phoebe-SNN is the neuron engine of one tile. It receives axon events on an
AXI4-Stream port, looks each axon up in its axon table, fetches the axon's
synapse list and adds each synapse's weight into a ring of future timesteps.
On each timestep handshake it updates all 2,048 leaky integrate-and-fire
neurons from the ring and sends their spikes on a second AXI4-Stream port.
Tables are loaded through an AXI4 slave and the block is controlled through
APB registers. The block has one clock (``clk``, 400 MHz) and one active-low
asynchronous reset (``rst_n``).

This document defines everything that is visible at the ports and registers.
Internal structure is described in the design document.

Ports
=====

The port list of ``pb_core`` is given below. All inputs are sampled on the
rising edge of ``clk``. The AXI4 ID width is the parameter ``AXI_ID_W``
(default 4).

.. list-table::
   :header-rows: 1
   :widths: 24 8 8 60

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
     - Asynchronous reset, active low, released synchronously by the system
   * - ``s_axis_evt_tvalid``
     - in
     - 1
     - Event beat valid
   * - ``s_axis_evt_tready``
     - out
     - 1
     - Event beat accepted
   * - ``s_axis_evt_tdata``
     - in
     - 32
     - Event beat (section 2.1)
   * - ``m_axis_spk_tvalid``
     - out
     - 1
     - Spike beat valid
   * - ``m_axis_spk_tready``
     - in
     - 1
     - Spike beat accepted
   * - ``m_axis_spk_tdata``
     - out
     - 32
     - Spike beat (section 2.1)
   * - ``s_axi_aw*``
     - in/out
     - 
     - AXI4 write address: ``awid``, ``awaddr`` (20 bits), ``awlen``,
       ``awsize``, ``awburst``, ``awvalid``, ``awready``
   * - ``s_axi_w*``
     - in/out
     - 
     - AXI4 write data: ``wdata`` (64 bits), ``wstrb`` (8 bits), ``wlast``,
       ``wvalid``, ``wready``
   * - ``s_axi_b*``
     - in/out
     - 
     - AXI4 write response: ``bid``, ``bresp``, ``bvalid``, ``bready``
   * - ``s_axi_ar*``
     - in/out
     - 
     - AXI4 read address: ``arid``, ``araddr`` (20 bits), ``arlen``,
       ``arsize``, ``arburst``, ``arvalid``, ``arready``
   * - ``s_axi_r*``
     - in/out
     - 
     - AXI4 read data: ``rid``, ``rdata`` (64 bits), ``rresp``, ``rlast``,
       ``rvalid``, ``rready``
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB control
   * - ``s_apb_paddr``
     - in
     - 12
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
no ``tlast``, ``tkeep`` or ``tuser``.

Formats
=======

Stream beats
------------

The two stream beats are laid out as follows. Reserved fields of an event beat
are ignored. Reserved fields of a spike beat are zero.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Beat
     - Bits
     - Field
   * - Event
     - [11:0]
     - Axon number, 0 to 4,095
   * -
     - [15:12]
     - Reserved
   * -
     - [31:16]
     - Step tag ``t``, the timestep in which the spike that caused the event
       was produced
   * - Spike
     - [10:0]
     - Neuron number, 0 to 2,047
   * -
     - [15:11]
     - Reserved, zero
   * -
     - [31:16]
     - Step number, the value of N when the phase that produced the spike
       began

Tables
------

The table entries are laid out as follows.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Entry
     - Bits
     - Field
   * - Axon (28 bits)
     - [15:0]
     - List base, the synapse index of the first entry (any alignment)
   * -
     - [27:16]
     - List length, 0 to 4,095 (0 means no synapses)
   * - Synapse (24 bits)
     - [10:0]
     - Target neuron
   * -
     - [14:11]
     - Delay minus one (0 means a delay of 1 step, 15 a delay of 16)
   * -
     - [22:15]
     - Weight, two's complement, -128 to 127
   * -
     - [23]
     - End of list, set on the last entry of a list only
   * - Neuron state (36 bits)
     - [23:0]
     - Membrane ``v``, two's complement
   * -
     - [31:24]
     - Refractory counter ``r``, unsigned
   * -
     - [35:32]
     - Profile index ``p``
   * - Profile (45 bits)
     - [11:0]
     - Decay ``D``, unsigned, retention factor ``D / 4096``
   * -
     - [35:12]
     - Threshold ``T``, two's complement
   * -
     - [36]
     - Reset mode: 0 resets to zero, 1 subtracts the threshold
   * -
     - [44:37]
     - Refractory period ``R``, in steps

Charge in the ring is a 16-bit two's complement value per slot and neuron.

Event processing
================

Step number and window
----------------------

The block keeps N, the 16-bit number of the next step whose neuron phase has
not completed. N is 0 after reset, increments by one (modulo 65,536) at the
end of each neuron phase and can be written through the STEP register while no
step is in progress and nothing is in flight (section 8.3). All step
arithmetic below is modulo 65,536, and a slot number is a step number modulo
16.

When an event beat is accepted, its tag ``t`` is compared with N at that
cycle. The outcomes are given below. An event tagged N-1 is *late* once the
drain of step N has completed (section 4.2), or once an event tagged N has
been accepted since N last changed, whichever comes first. Note that N changes
at the end of a phase and on a STEP write.

.. list-table::
   :header-rows: 1
   :widths: 20 50 30

   * - Tag
     - Condition
     - Outcome
   * - N
     - always
     - accepted
   * - N-1
     - not late
     - accepted
   * - N-1
     - late
     - dropped, CNT_LATE and ERROR.LATE
   * - any other value
     - always
     - dropped, CNT_OUT_OF_WINDOW and ERROR.OUT_OF_WINDOW

An accepted event increments CNT_ACCEPTED, including an event whose axon has a
list length of 0. A dropped event has no other effect.

Contributions
-------------

An accepted event with tag ``t`` on axon ``a`` expands into the entries
``base + i`` (modulo 65,536) for ``i`` from 0 to ``length - 1`` of the axon's
entry. Each entry is one contribution: its weight ``w`` is due at step
``t + d``, where ``d`` is the entry's delay (1 to 16), and is added to ring
slot ``(t + d) mod 16`` of the entry's target neuron. Because the tag is N-1
or N and ``d`` is 1 to 16, the due step lies between N and N+16.

Every contribution is added exactly once, as one 16-bit saturating addition
``c' = min(max(c + w, -32768), 32767)``. Contributions to one neuron and one
due step are added in dispatch order, which is the order in which their events
were accepted and then list order within one event. Contributions with
different neurons or different due steps are independent, so their relative
order is free. The reference model applies every contribution in dispatch
order, one saturating addition at a time, and the ring contents must match it
bit for bit.

The list length governs the expansion. The end-of-list bit is checked on
every entry: a list in which it is missing on the last entry or set on an
earlier entry increments CNT_LIST_ERRORS and sets ERROR.LIST_ERROR once for
that list, and all ``length`` entries are still applied.

The table entries are read when the event is processed, which can be many
cycles after it was accepted.

Ring contents
-------------

While no contribution is in flight, slot ``s`` of neuron ``n`` holds the sum
of the contributions to ``n`` due at the one step in the range N to N+15 that
is equal to ``s`` modulo 16. Contributions due at step N+16 (tag N, delay 16)
are held aside and are not visible in the ring region until the phase of step
N has read and cleared slot ``N mod 16`` for that neuron, after which they
appear in that slot. The ring region (section 7) reads the slots, so between
steps a read of slot ``s`` returns the charge due at that step.

A neuron phase reads slot ``N mod 16`` for every neuron and leaves it holding
only the charge due at step N+16 that arrived before the end of the phase.

Timestep protocol
=================

Handshake
---------

``step_req`` and ``step_done`` form a four-phase handshake.

1. The barrier controller raises ``step_req`` and holds it high.
2. The block drains, runs the neuron phase of step N, sends the spikes of step
   N and raises ``step_done``.
3. The controller lowers ``step_req``.
4. The block lowers ``step_done`` in the cycle after it samples ``step_req``
   low. The controller may raise ``step_req`` for the next step once
   ``step_done`` is low.

A request is acted on only while CTRL.ENABLE is set and no ring sweep is
running. A step that has started completes even if ENABLE is cleared. If
``step_req`` falls before ``step_done`` has risen, or rises while
``step_done`` is still high, ERROR.STEP_PROTOCOL is set. In the first case a
step that has started still completes and ``step_done`` is then high for
exactly one cycle, whatever ``step_req`` does meanwhile, and a request that had
not yet been acted on runs no step. A ``step_req`` that is high after that
cycle is a new request, also when it was raised again before ``step_done``
rose. In the second case the rising edge is ignored, and a ``step_req`` that is
still high once ``step_done`` has fallen is taken as a new request.

The barrier contract, which the system must meet, has two halves. Every event
tagged N-1 has been offered at the ingress port before ``step_req`` for step N
rises, and no event tagged N is offered before ``step_req`` for step N has
risen at some tile of the chip. Events tagged N may therefore arrive before,
during and after the step at this tile, but never ahead of an event tagged
N-1. An event tagged N-1 that is offered before ``step_req`` for step N rises
is never late, even when the port accepts it after the request, because the
drain waits for the events queued ahead of it. An event that breaks the
contract can be dropped as late.

Drain
-----

Once a request is acted on, the block waits until every accepted contribution
of an event tagged N-1 has been added to the ring. The drain of step N is then
complete. Events keep being accepted during the drain and during the phase.
The phase waits, in addition, for a profile write that is pending (section
8.4).

Neuron phase
------------

The phase updates every neuron once with the charge in slot ``N mod 16``, and
clears that slot. Neuron ``n`` is updated with the equation of section 5 and
its state written back. A neuron that fires is sent as a spike beat with the
step field equal to N. At the end of the phase N increments. Contributions
continue to be added to other slots during the phase.

The spike beats of one step are sent in ascending neuron order. All spikes of
step N are sent before any spike of step N+1. ``step_done`` rises once the
phase has finished and every spike beat of the step has been accepted by the
receiver, so a step without spikes completes too. The spike port may be held
off by ``m_axis_spk_tready`` indefinitely, in which case ``step_done`` waits.

STATUS.PHASE_CYCLES holds the length of the last phase, counted from its first
cycle to the cycle in which the last neuron state is written, inclusive.

Neuron model
============

Each neuron has a membrane ``v`` (24 bits, signed), a refractory counter
``r`` (8 bits) and a profile index ``p``. The profile ``P = PROFILE[p]``
supplies decay ``D``, threshold ``T``, reset mode and refractory period ``R``.
With the slot charge ``c`` (16 bits, signed), one update computes:

1. Leak: ``m = floor((v * D + 2048) / 4096)``. The product is exact (37 bits)
   and the division rounds half up, towards positive infinity.
2. Integrate: ``u = sat24(m + c)``, where ``sat24`` clamps to
   -8,388,608 and 8,388,607.
3. Fire: if ``r == 0`` and ``u >= T`` (signed comparison), the neuron spikes.
   The new membrane is 0 in reset mode 0, and ``sat24(u - T)`` in reset mode
   1. The new refractory counter is ``R``.
4. Otherwise the neuron does not spike, the new membrane is ``u`` and the
   refractory counter decrements if it is not zero.

The profile index is not changed. Note that during the refractory period the
membrane keeps leaking and integrating and the threshold test is skipped, so a
threshold crossed during the refractory period produces a spike in the first
step with ``r == 0`` if ``u`` is still at or above ``T`` then. A refractory
period of 0 lets a neuron fire in every step.

The worked examples below are used as self-tests of the reference model.

.. list-table::
   :header-rows: 1
   :widths: 8 8 6 6 8 8 6 8 8 6 30

   * - v
     - D
     - r
     - c
     - T
     - mode
     - R
     - v'
     - r'
     - spike
     - Note
   * - 1000
     - 4000
     - 0
     - 50
     - 1000
     - 1
     - 3
     - 27
     - 3
     - yes
     - m = 977, u = 1027
   * - -1000
     - 4000
     - 0
     - 0
     - 1000
     - 0
     - 3
     - -977
     - 0
     - no
     - -976.5625 rounds to -977
   * - 3
     - 2048
     - 0
     - 0
     - 100
     - 0
     - 0
     - 2
     - 0
     - no
     - 1.5 rounds half up to 2
   * - -3
     - 2048
     - 0
     - 0
     - 100
     - 0
     - 0
     - -1
     - 0
     - no
     - -1.5 rounds half up to -1
   * - 8388600
     - 4095
     - 2
     - 32767
     - 100
     - 0
     - 5
     - 8388607
     - 1
     - no
     - saturates, refractory
   * - -8388608
     - 4095
     - 0
     - -32768
     - 0
     - 0
     - 0
     - -8388608
     - 0
     - no
     - saturates at the lower rail
   * - 500
     - 0
     - 0
     - 700
     - 600
     - 0
     - 2
     - 0
     - 2
     - yes
     - D = 0 forgets the membrane
   * - 5000000
     - 4095
     - 1
     - 0
     - 100
     - 1
     - 2
     - 4998779
     - 0
     - no
     - above threshold while refractory
   * - 4998779
     - 4095
     - 0
     - 0
     - 100
     - 1
     - 2
     - 4997459
     - 2
     - yes
     - fires in the next step, subtracts T
   * - 0
     - 4095
     - 0
     - 10
     - -8388608
     - 1
     - 0
     - 8388607
     - 0
     - yes
     - ``u - T`` saturates

Reset
=====

The block has one clock domain, so its reset is a reset of the whole block.
The mesh, the barrier controller and the hosts of the AXI4 and APB ports may
stay out of reset while the block is reset.

While ``rst_n`` is low, no port accepts a transfer: ``s_axis_evt_tready``,
``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready`` and ``s_apb_pready``
are low, and ``m_axis_spk_tvalid``, ``s_axi_bvalid``, ``s_axi_rvalid`` and
``step_done`` are low. Reset clears all control state, every register to its
reset value, every queue and every counter, so events, contributions, AXI4
bursts, APB accesses and a step in progress at the time are lost. The axon
table, the synapse table and the neuron states keep their contents, except a
word that was being written when reset arrived, whose content is then
undefined. N is 0 after reset.

The first cycle after reset is the cycle that ends with the first rising edge
of ``clk`` at which ``rst_n`` is high. Each ready of the block
(``s_axis_evt_tready``, ``s_axi_awready``, ``s_axi_wready``, ``s_axi_arready``
and ``s_apb_pready``) is driven from flops that are low in reset and can first
be set by that edge, so every ready is low in the first cycle after reset and
can be high from the second. A transfer offered in the first cycle after reset
waits for its ready and then completes normally. An APB setup phase in the
first cycle after reset is seen by the block, and its access phase completes
in the second cycle. ``step_req`` is first sampled in the first cycle after
reset, so a request that falls in that cycle runs no step and sets no error.
No output of the block is a function of ``rst_n`` other than through a flop.

An APB access phase in the first cycle after reset belongs to a setup phase
that the block did not see, because the setup phase fell in reset or because
the access was still waiting for PREADY when reset arrived. Such an access
completes in the second cycle with PSLVERR high and PRDATA zero and has no
effect.

After reset the block zeroes the whole ring, including the charge held aside
for step N+16, which takes 128 cycles
(STATUS.SWEEP_BUSY). Events are accepted into the ingress queue during the
sweep, but are processed only after it and while ENABLE is set. AXI4 accesses
to the tables and neuron states proceed during the sweep, and ring reads wait
for its end. A ``step_req`` that is high is acted on once the sweep has ended
and ENABLE is set.

Table port
==========

Address map
-----------

The AXI4 slave decodes a 20-bit byte address. Its regions are listed below.
Each region is an array of slots in little-endian byte order, and slot bits
above the entry are reserved: they read as zero and writes to them are
ignored.

.. list-table::
   :header-rows: 1
   :widths: 18 20 14 48

   * - Region
     - Addresses
     - Slot
     - Content
   * - Axon table
     - 0x00000 to 0x03FFF
     - 32 bits
     - Axon ``a`` at ``4a``, bits [27:0]
   * - Neuron state
     - 0x10000 to 0x13FFF
     - 64 bits
     - Neuron ``n`` at ``0x10000 + 8n``, bits [35:0]
   * - Ring
     - 0x20000 to 0x2FFFF
     - 16 bits
     - Slot ``s``, neuron ``n`` at ``0x20000 + 2 (2048 s + n)``, read only
   * - Synapse table
     - 0x40000 to 0x7FFFF
     - 32 bits
     - Synapse index ``i`` at ``0x40000 + 4i``, bits [23:0]

Every other address is unmapped.

Transfers
---------

The slave takes INCR, WRAP and FIXED bursts of up to 256 beats, and transfer
sizes of 1, 2, 4 and 8 bytes with the byte lanes and address increments of the
AXI4 protocol. Write strobes select the bytes written. Each beat is decoded on
its own address. A WRAP burst must have 2, 4, 8 or 16 beats and an aligned
start address. A burst with the reserved burst type, a size above 8 bytes or a
malformed WRAP has every beat answered with SLVERR and no access is made.

Write data is merged into the table with a read-merge-write of the whole
memory word that holds the slot: an axon pair, a synapse row of four entries
or a neuron pair. Bytes whose strobe is clear, and the other slots of the same
word, keep their values.

Responses come back in the order of the requests on each channel, whatever
their IDs. A read and a write in flight at the same time are independent: the
order between them is free. A read whose address is accepted after the write
response of a write to the same slot returns the written data.

Responses
---------

The response of each beat is given below. A write burst gets one response,
the highest of its beats in the order OKAY, SLVERR, DECERR, and the beats with
an OKAY outcome are still written. Read data of a beat with an error response
is zero.

.. list-table::
   :header-rows: 1
   :widths: 40 30 30

   * - Beat address
     - Read
     - Write
   * - Axon, neuron state or synapse region
     - OKAY
     - OKAY
   * - Ring region
     - OKAY
     - SLVERR, no effect
   * - Unmapped
     - DECERR
     - DECERR, no effect

Sharing with the datapath
-------------------------

The datapath has priority at every table, and the table port is guaranteed at
least one access in every eight cycles at each memory, so a burst always
completes. The outcomes where the table port meets the datapath on one
resource are as follows.

.. list-table::
   :header-rows: 1
   :widths: 35 65

   * - Case
     - Outcome
   * - Axon entry written while an event on that axon is queued
     - The event uses the old or the new entry, whole; which one is free.
   * - Synapse row written while a list that covers it is in flight
     - The list reads each row either before or after the write, whole
       rows at a time; which one is free.
   * - Neuron state accessed during a neuron phase
     - The access waits until the phase has ended.
   * - Neuron state accessed while no phase runs
     - Immediate. Neuron state is changed only by phases and by the table
       port.
   * - Ring read during accumulation or a phase
     - Returns the slot content at some cycle between the acceptance of the
       read address and the read data; order against concurrent additions
       and clears is free.
   * - Ring read during a sweep
     - Waits for the end of the sweep and returns zero.

Each bank serves the ring reads waiting for it in order and gives the oldest
an access within eight cycles. If the AR handshake of a one-beat ring read
burst is in cycle 0 and no other read burst is outstanding, RVALID of its data
is high in cycle 17 at the latest, provided RREADY is high and no sweep runs
until then. Later beats of a burst and reads behind other reads can take
longer, within the eight-cycle guarantee of each access.

To load tables with defined results, software writes them while no event that
uses them is in flight.

Registers
=========

Access
------

The APB port is an APB3 slave with a 12-bit byte address and 32-bit data.
Address bits [1:0] are ignored. Transfers complete with no wait state, except
a profile write that must wait for a pending profile write (section 8.4) and
an access phase in the first cycle after reset (section 6).
Unmapped addresses answer with PSLVERR, and then a read returns zero and a
write has no effect. Writes to read-only registers are ignored without an
error. Reserved bits read as zero.

Register map
------------

The registers are listed below. Access types are RO (read only), RW, W1
(write one to act, reads zero) and W1C (write one to clear).

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 12 48

   * - Offset
     - Name
     - Access
     - Reset
     - Fields
   * - 0x000
     - ID
     - RO
     - 0x50420100
     - Block identifier
   * - 0x004
     - CTRL
     - RW, W1
     - 0x0
     - [0] ENABLE (RW), [1] RING_CLEAR (W1), [2] COUNTER_CLEAR (W1)
   * - 0x008
     - STATUS
     - RO
     - 0x2
     - [0] IDLE, [1] SWEEP_BUSY, [2] STEPPING, [3] PHASE, [4]
       PROFILE_PENDING
   * - 0x00C
     - ERROR
     - W1C
     - 0x0
     - [0] LATE, [1] OUT_OF_WINDOW, [2] LIST_ERROR, [3] RING_CLEAR,
       [4] STEP_WRITE, [5] STEP_PROTOCOL
   * - 0x010
     - STEP
     - RW
     - 0x0
     - [15:0] N
   * - 0x014
     - PHASE_CYCLES
     - RO
     - 0x0
     - [15:0] length of the last phase in cycles
   * - 0x020
     - CNT_ACCEPTED
     - RO
     - 0x0
     - Events accepted
   * - 0x024
     - CNT_LATE
     - RO
     - 0x0
     - Events dropped as late
   * - 0x028
     - CNT_OUT_OF_WINDOW
     - RO
     - 0x0
     - Events dropped as out of window
   * - 0x02C
     - CNT_RETIRED
     - RO
     - 0x0
     - Contributions added to the ring
   * - 0x030
     - CNT_SPIKES
     - RO
     - 0x0
     - Spike beats sent
   * - 0x034
     - CNT_STEPS
     - RO
     - 0x0
     - Steps completed (rising edges of ``step_done``)
   * - 0x038
     - CNT_LIST_ERRORS
     - RO
     - 0x0
     - Lists with an end-of-list error
   * - 0x100 + 8k
     - PROFILE_LO[k]
     - RW
     - 0x0
     - Profile ``k`` bits [31:0], k = 0 to 15
   * - 0x104 + 8k
     - PROFILE_HI[k]
     - RW
     - 0x0
     - [12:0] profile ``k`` bits [44:32]

Control and status
------------------

ENABLE lets queued events be processed and lets steps start. While it is
clear, events are still accepted into the ingress queue until it is full. A
step that has started completes, and queued events are processed while it
runs, because its drain may depend on them. Outside a step, clearing ENABLE
stops the dispatch of events from the ingress queue, and the events already
dispatched are still processed to the end. At most six of them have synapse
entries still to be read (four in the descriptor queue and two lists in the
synapse fetch).

RING_CLEAR starts a ring sweep only if, after the write, ENABLE is clear, no
step is in progress and no event or contribution is in flight. Otherwise it is
ignored and ERROR.RING_CLEAR is set. A sweep zeroes every slot and the charge
held aside for step N+16. COUNTER_CLEAR sets every counter to zero.

STATUS.IDLE is set when no step is in progress, no sweep runs, no event or
contribution is in flight and no spike beat is waiting. STEPPING is set from
the cycle a request is acted on until ``step_done`` falls. PHASE is set while
a neuron phase runs. IDLE can follow its conditions by up to two cycles.

The effect of a register write on STATUS, ERROR and the counters is visible
to a read whose setup phase starts eight or more cycles after the write
completes. The counters are 32 bits wide and wrap. Each counts every event,
including several in one cycle. Error flags are sticky until cleared by writing
one. An error or count that arrives in the cycle of its clear is kept. Flags and
counters take an event a few cycles after the port shows it, and CNT_RETIRED
counts each contribution as it reaches the ring, so exact counts are taken with
the block idle.

A STEP write is taken only if no step is in progress and no event or
contribution is in flight, where an event accepted in the cycle after the
access phase of the write counts as in flight. Otherwise the write is ignored
and ERROR.STEP_WRITE is set. Contributions in flight carry their epoch but not
their step, so a new N would move them to other steps. A taken write gives N
the written value in the second cycle after its access phase. If the access
phase is in cycle 0, an event accepted in cycle 2 or later is classified
against the new N. A read of STEP after the write returns N. The ring is not changed, so slot ``s`` then holds
charge for the step in the new window that is equal to ``s`` modulo 16, and
charge held aside for step N+16 stays held aside for the new N+16.

Profile writes
--------------

A profile is 45 bits wide and takes two writes. A write of PROFILE_LO[k] is
held in a staging register shared by all profiles. A write of PROFILE_HI[k]
commits the staging register and the written high bits to profile ``k`` as one
update. The staging register keeps its value after a commit. A read returns
the committed profile.

Every neuron of a phase uses the same profile values. A commit that would
fall inside a phase is held pending (STATUS.PROFILE_PENDING) until the phase
ends, and the next phase waits for it. A second PROFILE_HI write while a
commit is pending is held with PREADY low until the pending commit is done.

Errors
======

The error cases and their outcomes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Case
     - Outcome
   * - Event tagged N-1 after the drain of step N, or after an event tagged N
     - Dropped, CNT_LATE, ERROR.LATE
   * - Event with any other tag outside N-1 and N
     - Dropped, CNT_OUT_OF_WINDOW, ERROR.OUT_OF_WINDOW
   * - Axon with list length 0
     - Accepted and counted in CNT_ACCEPTED, no contributions
   * - End-of-list bit missing on the last entry, or set on an earlier one
     - The length governs, CNT_LIST_ERRORS, ERROR.LIST_ERROR
   * - List running past synapse index 65,535
     - The index wraps to 0
   * - ``step_req`` falling before ``step_done``, or rising while
       ``step_done`` is high
     - ERROR.STEP_PROTOCOL, handled as in section 4.1
   * - RING_CLEAR while enabled, stepping or with traffic in flight
     - Ignored, ERROR.RING_CLEAR
   * - STEP write while a step is in progress or an event or contribution
       is in flight
     - Ignored, ERROR.STEP_WRITE
   * - AXI4 write to the ring region
     - SLVERR
   * - AXI4 access to an unmapped address
     - DECERR
   * - APB access to an unmapped address
     - PSLVERR, write ignored, read returns zero
   * - APB access phase in the first cycle after reset, whose setup phase
       fell in reset or which was waiting when reset arrived
     - PSLVERR in the second cycle, write ignored, read returns zero

Performance
===========

The targets are given below. Accumulation rates are measured with the ingress
saturated (an event offered every cycle), from the cycle the first
contribution of the measured traffic is added to the ring to the cycle the
last one is, as contributions added per cycle.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Traffic
     - Target
   * - Lists of 64 to 256 synapses, uniformly random targets
     - at least 3.2 per cycle
   * - Lists whose entry ``i`` targets a neuron in bank ``i mod 4``
       (neuron number modulo 4)
     - at least 3.9 per cycle
   * - A 256-entry list whose entries all target one neuron
     - at least 1 per cycle
   * - Neuron phase for 2,048 neurons (PHASE_CYCLES)
     - at most 560 cycles
   * - Accumulation for later slots during a phase, random targets, measured
       over the phase
     - at least 2 per cycle
