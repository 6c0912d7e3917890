=================================================
Phoebe-SNN mesh spike router: interface
=================================================

.. sectnum::

The chip is a mesh of tiles, and every tile holds one neuron engine
(``pb_core``) and one mesh spike router (``pb_mesh_router``). The router takes
the spikes of its own tile, looks each neuron up in its neuron table and sends
one multicast flit for each of the neuron's records. Each flit carries an axon
number, the spike's step and a 64-bit mask of destination tiles. Flits travel
through the mesh in dimension order, X first, and are split at each router
into one copy per direction that still has destinations. At each destination
the flit becomes an event beat for that tile's neuron engine. The router also
runs the timestep barrier of its tile, so a tile starts step S+1 only once
every tile has finished step S and every event of step S has been delivered.

The mesh is ``MESH_X`` by ``MESH_Y`` tiles. Tile ``(x, y)`` has index
``y * MESH_X + x``, x grows to the east and y to the north. The block has one
clock (``clk``, 400 MHz) and one active-low asynchronous reset (``rst_n``).

This document defines everything that is visible at the ports and registers.
Internal structure is described in the design document.

Ports
=====

The parameters of ``pb_mesh_router`` are given below. Both are the same in
every router of a mesh.

.. list-table::
   :header-rows: 1
   :widths: 20 15 15 50

   * - Parameter
     - Range
     - Default
     - Meaning
   * - ``MESH_X``
     - 1 to 8
     - 8
     - Tiles in the X direction
   * - ``MESH_Y``
     - 1 to 8
     - 8
     - Tiles in the Y direction

The port list is given below. All inputs are sampled on the rising edge of
``clk``. The four link ports of a router are indexed in the order of
``pb_mesh_port_e``: 0 north, 1 east, 2 south, 3 west. Index 4 of that type is
the local port, which is the tile.

.. list-table::
   :header-rows: 1
   :widths: 26 8 12 54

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
   * - ``tile_x``
     - in
     - 3
     - X coordinate of this router, 0 to ``MESH_X - 1``, static
   * - ``tile_y``
     - in
     - 3
     - Y coordinate of this router, 0 to ``MESH_Y - 1``, static
   * - ``s_axis_spk_tvalid``
     - in
     - 1
     - Spike beat valid
   * - ``s_axis_spk_tready``
     - out
     - 1
     - Spike beat accepted
   * - ``s_axis_spk_tdata``
     - in
     - 32
     - Spike beat (section 2.1)
   * - ``m_axis_evt_tvalid``
     - out
     - 1
     - Event beat valid
   * - ``m_axis_evt_tready``
     - in
     - 1
     - Event beat accepted
   * - ``m_axis_evt_tdata``
     - out
     - 32
     - Event beat (section 2.1)
   * - ``link_tx_valid``
     - out
     - 4
     - Flit valid, one bit per link port
   * - ``link_tx_flit``
     - out
     - 4 x 93
     - Flit per link port (``pb_mesh_flit_t [3:0]``, section 2.2)
   * - ``link_tx_credit``
     - in
     - 4
     - Credit pulse from the receiver on each link port
   * - ``link_rx_valid``
     - in
     - 4
     - Incoming flit valid
   * - ``link_rx_flit``
     - in
     - 4 x 93
     - Incoming flit
   * - ``link_rx_credit``
     - out
     - 4
     - Credit pulse to the sender on each link port
   * - ``link_live_out``
     - out
     - 4
     - Live level of this router, the same on all four ports
   * - ``link_live_in``
     - in
     - 4
     - Live level of the neighbour on each link port
   * - ``s_apb_psel``, ``s_apb_penable``, ``s_apb_pwrite``
     - in
     - 1
     - APB control
   * - ``s_apb_paddr``
     - in
     - 17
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
     - out
     - 1
     - Timestep request to the tile (``pb_core`` ``step_req``)
   * - ``step_done``
     - in
     - 1
     - Timestep complete from the tile (``pb_core`` ``step_done``)

The spike port connects to the tile's ``m_axis_spk`` and the event port to its
``s_axis_evt``. The AXI4-Stream ports carry no ``tlast``, ``tkeep`` or
``tuser``. Every valid, ready, credit and live output and ``step_req`` are
driven from flops.

Neighbouring routers are wired port to port. The east port of router
``(x, y)`` connects to the west port of router ``(x+1, y)``: its
``link_tx_valid`` and ``link_tx_flit`` drive the west ``link_rx_valid`` and
``link_rx_flit``, the west ``link_rx_credit`` drives its ``link_tx_credit``,
and the two ``link_live_out`` bits drive each other's ``link_live_in``. The
same holds in the other direction and between the north port of ``(x, y)``
and the south port of ``(x, y+1)``. The inputs of a port on the edge of the
mesh are tied to zero and its outputs are left open.

Formats
=======

Stream beats
------------

The two stream beats are laid out as follows. Reserved fields of a spike beat
are ignored. Reserved fields of an event beat are zero. The beats are those of
the neuron engine (Phoebe-SNN neuron engine: interface, section 2.1).

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Beat
     - Bits
     - Field
   * - Spike
     - [10:0]
     - Neuron number, 0 to 2,047
   * -
     - [15:11]
     - Reserved
   * -
     - [31:16]
     - Step number of the spike
   * - Event
     - [11:0]
     - Axon number, 0 to 4,095
   * -
     - [15:12]
     - Reserved, zero
   * -
     - [31:16]
     - Step tag, the step number of the spike that caused the event

Flit
----

A flit is 93 bits wide (``pb_mesh_flit_t``) and is laid out as follows. Mask
bit ``y * MESH_X + x`` stands for tile ``(x, y)``. Bits at and above
``MESH_X * MESH_Y`` stand for no tile.

.. list-table::
   :header-rows: 1
   :widths: 20 10 70

   * - Field
     - Bits
     - Meaning
   * - kind
     - [0]
     - 0 event, 1 marker
   * - step
     - [16:1]
     - Step number
   * - axon
     - [28:17]
     - Axon number of an event, 0 on a marker
   * - mask
     - [92:29]
     - Destination tiles of an event, 0 on a marker

A marker flit carries only its kind and step. The axon and mask of a marker
that arrives on a link are ignored.

Tables
------

The router holds a neuron table of 2,048 entries and a record table of 4,096
records. Their entries are laid out as follows.

.. list-table::
   :header-rows: 1
   :widths: 22 10 68

   * - Entry
     - Bits
     - Field
   * - Neuron (20 bits)
     - [11:0]
     - Base, the index of the neuron's first record
   * -
     - [19:12]
     - Count, the number of records, 0 to 255
   * - Record (76 bits)
     - [63:0]
     - Mask of destination tiles
   * -
     - [75:64]
     - Axon number delivered to those tiles

A spike on neuron ``n`` whose entry holds base ``b`` and count ``c`` reads the
records ``b``, ``b + 1``, up to ``b + c - 1``, modulo 4,096, in that order. Each
record sends one flit tagged with the spike's step. A count of 0 sends
nothing.

Mesh link
=========

Cycle by cycle
--------------

A link carries flits one way and credits the other way. Every link output
leaves a flop and every link input enters a flop. The receiver has no ready.
Instead the sender holds a credit counter per output, loaded with 8 and
decremented for every flit sent, and the receiver returns one credit pulse for
every entry that leaves its input buffer of 8 entries. The credit loop of one
entry is given below, counting from the cycle the sender grants the flit.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Cycle
     - Event
   * - 0
     - The sender grants the flit to output ``o``, whose credit counter is
       above 0. The counter decrements at the end of the cycle.
   * - 1
     - The flit is in the sender's output register, on ``link_tx_valid`` and
       ``link_tx_flit``.
   * - 2
     - The flit is in the receiver's input register. Its request vector is
       computed (section 4.1) and it is written into the input buffer at the
       end of the cycle.
   * - 3
     - The flit can first be granted at the receiver. If its last copy is
       granted in this cycle, it leaves the buffer and the receiver's credit
       register is set at the end of the cycle.
   * - 4
     - ``link_rx_credit`` is high for one cycle.
   * - 5
     - The sender's credit input register is high. The counter increments at
       the end of the cycle.
   * - 6
     - The credit can be used by a grant.

The loop takes six cycles and the buffer holds eight entries, so a link can
carry a flit in every cycle. The hop latency at zero load is 3 cycles, from a
grant at one router to the grant of the same flit at the next. Each
``link_rx_credit`` pulse frees exactly one entry, and a router returns at most
one credit per cycle on a port. A testbench that stands in for a neighbour
must send only against credit and only while it sees the router's
``link_live_out`` high, must not send in the cycle in which its own
``link_live_out`` first rises (the router still drops that flit, as its
registered level is low), must never return more credits than it has received
flits, and may return each credit with any delay of at least one cycle after
its flit.

Live levels
-----------

Each router drives ``link_live_out`` from one flop, which is low in reset and
is set by the first clock edge after reset. Each router registers
``link_live_in`` before using it, so a router reacts to a change of its
neighbour's live level one cycle after it. The rules below apply while the
registered level of the neighbour is low.

- The output towards the neighbour sends nothing. The flit in its output
  register is dropped and its credit counter is held at 8, ignoring credit
  pulses. This includes the first cycle after the router's own reset, whose
  registered level is still low. Flits that wait for that output stay in their input buffers and
  are sent once the neighbour is live again.
- The input from the neighbour empties its buffer and input register at
  once, writes nothing and returns no credit. Flits emptied this way are not
  counted.

The minimum reset pulse is 4 clock cycles. It lets both ends see the reset
and absorbs every flit and credit that is in flight across the link.

Edges
-----

A port is an edge port when it faces outside the mesh, which the router works
out from ``tile_x``, ``tile_y``, ``MESH_X`` and ``MESH_Y``. An edge output
never sends and is never ready, ignores ``link_tx_credit``, and counts as
having sent every marker. An edge input ignores ``link_rx_valid``,
``link_rx_flit`` and ``link_live_in`` and counts as having seen every marker.
STATUS.LIVE still shows the registered ``link_live_in`` of an edge port. When ``MESH_X`` is 1, the east and
west ports are both edge ports, and likewise for ``MESH_Y``.

Routing
=======

Split and subtree
-----------------

At router ``(x, y)`` the tiles of the mesh fall into five disjoint regions.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Region
     - Tiles ``(x', y')`` of the mesh
   * - East
     - ``x' > x``
   * - West
     - ``x' < x``
   * - North
     - ``x' = x`` and ``y' > y``
   * - South
     - ``x' = x`` and ``y' < y``
   * - Local
     - ``x' = x`` and ``y' = y``

Bit ``o`` of a flit's request vector is set when its mask holds a tile of
region ``o``. The copy of a flit sent on output ``o`` carries the mask bits of
region ``o`` only, so a mask shrinks as the flit travels and every tile of the
original mask receives exactly one copy.

Each input can only carry the regions listed below. Mask bits outside that
subtree, including bits that stand for no tile, are cleared when the flit is
written into the input buffer, ERROR.ROUTE is set and CNT_ERR_ROUTE increments
once for the flit. The rest of the flit is delivered. An event whose request
vector is empty after this is dropped when it reaches the head of the buffer
and counted in CNT_DROPPED.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Input
     - Subtree
   * - West (flit from the west neighbour)
     - East, north, south, local
   * - East
     - West, north, south, local
   * - South
     - North, local
   * - North
     - South, local
   * - Local (from injection)
     - All five regions

Switch
------

Every output picks, in every cycle, one of the inputs whose head is an event
that still requests it, that is not held by the barrier (section 7.3), and
only while the output is ready. A link output is ready when its credit
counter is above 0, its neighbour is live and it is not an edge output, and
CTRL.FLUSH is clear. The local output is ready when the ejection queue has
room. Inputs are picked round robin, and after a grant priority moves to the
input after the one granted. A head that offers an event to an output is
granted that output at the latest in the fifth cycle in which the output is
ready and no marker waits for it, because each of the four other inputs is
served at most once ahead of it.

One head can be granted any number of its outputs in one cycle. The granted
bits are cleared from its pending request vector, and the head leaves its
buffer in the cycle its last pending bit is granted. A head that asks for all
five outputs while they are all ready leaves in one cycle.

A marker requested by the barrier on an output (section 7.3) has priority
over events on that output. No event is granted on the output while the
marker waits.

Delivery order
--------------

Events from one source tile to one destination tile arrive in the order in
which they were injected. Within one spike this is record order. The order
between events from different source tiles is free, and so is the order in
which the copies of one flit reach different destinations.

Injection
=========

Spike acceptance
----------------

``s_axis_spk_tready`` is driven from flops and is high while the spike queue
has room. Every accepted beat counts in CNT_SPIKES. At the handshake the beat
is checked against the barrier (section 7.2). It is taken for injection only
if its step equals S and the handshake of the step is open, that is
``step_req`` is high and ``step_done`` has not yet been seen high. Otherwise
it is dropped, ERROR.SPIKE_STEP is set and CNT_ERR_SPIKE_STEP increments.
While CTRL.FLUSH is set, beats are still accepted and checked, and every
beat is dropped.

Record walk
-----------

A taken spike reads its neuron entry and then its records, one record per
cycle, and builds one flit per record. The lookup of the next spike overlaps
the walk of the current one, so back-to-back spikes leave no gap between
their flits. Each flit is built as follows.

1. Mask bits that stand for no tile are cleared. If any was set, ERROR.MASK_RANGE
   is set and CNT_ERR_MASK_RANGE increments once for the record.
2. If the mask is then empty, no flit is sent, ERROR.EMPTY_MASK is set and
   CNT_ERR_EMPTY_MASK increments.
3. Otherwise the flit (event, the spike's step, the record's axon, the mask)
   enters the local input and counts in CNT_FLITS_INJECTED.

A spike whose entry has a count of 0 sends no flit, sets ERROR.ZERO_COUNT and
increments CNT_ERR_ZERO_COUNT. A mask that holds the tile itself delivers an
event to its own tile.

Table writes during traffic
---------------------------

APB accesses to the tables take the table memory for one cycle and have
priority over the lookups, which wait for that cycle. A record is written in
one cycle as a whole, from the staging register and the written axon (section
9.11), so a lookup returns either the old or the new record and never a mix.

A lookup in the cycle of the write or later returns the new entry, and a
lookup before it the old one. At the ports, this means that a spike accepted
after the APB write has completed uses the new entry, and a spike whose
flits have all entered the local input before the write began used the old
one. A spike in flight during the write uses the old or the new neuron entry,
and each of its records is old or new on its own. To load tables with defined
results, software writes them while no spike that uses them is in flight.

Ejection
========

Flits for the tile itself enter an ejection queue of 4 entries. An event at
the head of the queue moves into the event port register, which drives
``m_axis_evt_tvalid`` and ``m_axis_evt_tdata`` from flops. What happens at the
head depends on CTRL.TILE_EN, read live rather than as sampled at the start of
the step.

.. list-table::
   :header-rows: 1
   :widths: 20 40 40

   * - Head
     - TILE_EN set
     - TILE_EN clear (sink)
   * - Event
     - Moves into the event port register when that register is empty or
       its beat is taken in the same cycle. The beat counts in
       CNT_EVENTS_EJECTED on the handshake.
     - Discarded, one per cycle, and counted in CNT_EVENTS_SUNK, whether or
       not the event port register holds a beat.
   * - Marker
     - Consumed when the event port register is empty or its beat is taken
       in the same cycle, so every event ahead of it has been accepted.
       The local output then counts as having sent marker(S), as section
       Marker wave states.
     - Consumed, one per cycle, whether or not the event port register
       holds a beat.

A marker whose step differs from S is consumed in the same way but does not
count as sent.

A beat in the event port register stays offered, with its data unchanged,
until the tile takes it or the router is reset. Neither clearing TILE_EN nor
setting CTRL.FLUSH withdraws it. With TILE_EN clear, events and markers behind
a waiting beat are sunk and consumed around it, so a tile whose
``m_axis_evt_tready`` stays low never holds back the barrier. A beat that the
tile takes later counts in CNT_EVENTS_EJECTED, and the tile judges its step
tag by its own window rules. STATUS.EVT_WAITING shows a waiting beat.

Barrier
=======

Step number
-----------

The router keeps S, the 16-bit number of the current step of its tile, and the
flag ARMED, which says that step S has not yet started. After reset S is 0 and
ARMED is set. ARMED is also set by a STEP write and by the completion of a
barrier, and it is cleared when a step starts. All step arithmetic is modulo
65,536.

Step start and handshake
------------------------

Step S starts in a cycle in which all of the following hold:

- ARMED is set,
- CTRL.RUN is set,
- STOP.ENABLE is clear, or S differs from STOP.STEP,
- the registered ``step_done`` is low,
- the handshake is idle.

At the start, ARMED clears and CTRL.TILE_EN is sampled for the step
(STATUS.STEP_TILE_EN). With TILE_EN set, the step runs a four-phase handshake
with the tile:

1. ``step_req`` is high from the cycle after the start.
2. In the cycle in which the registered ``step_done`` is first seen high, the
   marker of step S is requested, and ``step_req`` is low from the next
   cycle.
3. When the registered ``step_done`` is seen low again, the handshake is idle.

The handshake is open, and spikes of step S are taken, in every cycle in which
``step_req`` is high and the registered ``step_done`` is low. STATUS.BUSY is
set while the handshake is not idle.

With TILE_EN clear, the step runs no handshake, takes no spike and requests
the marker in the cycle of the start.

A rise of the registered ``step_done`` while the handshake is idle breaks the
protocol. It is ignored, ERROR.STEP_PROTOCOL is set and
CNT_ERR_STEP_PROTOCOL increments.

Marker wave
-----------

The marker request places marker(S), a marker flit with step S, into the
local input behind the last flit of every spike accepted before the request.
STATUS.MARKER_PENDING is set from the request until the marker has entered the
local input.

When a marker reaches the head of an input that is not holding, the input
takes it. If its step equals S, the input sets its seen flag and holds.
Otherwise the marker is dropped, ERROR.BARRIER_STEP is set, and
CNT_ERR_BARRIER_STEP and CNT_DROPPED increment. A holding input releases no
flit and leaves its buffer untouched, so a marker(S + 1) that arrives from a
neighbour that has already moved on waits in the buffer behind the events of
step S + 1 until the hold ends.

The barrier requests marker(S) on an output once every input that feeds the
output has seen marker(S) and the output has not yet sent it. The request
ends in the cycle the switch sends the marker, on the local output as well,
so each output sends marker(S) exactly once per barrier. The inputs that
feed each output are listed below. Edge inputs count as seen.

.. list-table::
   :header-rows: 1
   :widths: 20 80

   * - Output
     - Inputs that feed it
   * - East
     - West, local
   * - West
     - East, local
   * - North
     - South, east, west, local
   * - South
     - North, east, west, local
   * - Local
     - All five

A link output sends the marker as soon as it is ready and then sets its sent
flag. The local output sends the marker into the ejection queue and sets its
sent flag when ejection consumes that marker (section 6). A marker that
ejection consumes is ignored when its step differs from S or when the local
output has not sent marker(S) since the last completion, STEP write or FLUSH,
so a marker still passing through ejection when a STEP write is taken never
counts for the written step. Edge outputs count as sent.

The barrier completes in the cycle in which all five sent flags are set. S
then increments, ARMED is set, and the seen and sent flags clear, which ends
the hold of every input. CNT_BARRIERS increments, and CNT_BARRIER_CYCLES takes
the number of cycles from the marker request to the completion, that is the
completion cycle minus the request cycle. If CTRL.RUN is still set, step
S + 1 can start in the next cycle. With TILE_EN set and the tile idle, the
length is therefore the number of cycles from the first cycle in which
``step_req`` of step S is low to the first cycle in which ``step_req`` of step
S + 1 is high, less one.

Barrier contract
----------------

The router delivers the barrier contract of the neuron engine (Phoebe-SNN
neuron engine: interface, section 4.1). Every event tagged N-1 has been
offered to a tile, and accepted by it, before ``step_req`` for step N rises at
that tile, and no event tagged N reaches a tile ahead of an event tagged N-1.
The barrier of step S completes at a router only after every tile of the mesh
has ended step S, so the step numbers of any two tiles differ by at most one.

Run, stop and flush
-------------------

CTRL.RUN gates only the start of a step. A step that has started, its marker
wave and the barrier complete while RUN is clear. With STOP.ENABLE set, the
router stops in front of step STOP.STEP, ARMED and idle, until STOP changes or
RUN is cleared and the step is moved with a STEP write.

CTRL.FLUSH is a level that empties the router. While it is set:

- every input discards its head in every cycle without a grant and returns
  its credit, so it takes and discards every flit that reaches it, and each
  discarded flit counts in CNT_DROPPED,
- no link output sends, and the output registers and the ejection queue
  empty, while a beat in the event port register stays offered until it is
  taken (section 6),
- injection discards its queue, its walk and a pending marker,
- the seen, sent and hold flags and the marker requests clear.

S, ARMED and the handshake are not changed. STATUS.EMPTY is set when every
input buffer and input register, every output register, the ejection queue
and injection are empty, the event port register is empty or TILE_EN is
clear, and the credit counter of every live link output that is not an edge
output is at 8.

Recovery
--------

A mesh whose barrier has stopped (after a reset of a router, a STEP write in
flight or a protocol error) is restarted as follows.

1. Clear CTRL.RUN in every router.
2. Wait until STATUS.BUSY and STATUS.STEP_DONE are clear in every router and
   no step is in progress in any tile (STATUS.STEPPING of the neuron engine
   clear). A tile whose router was reset in the middle of its step finishes
   that step on its own.
3. Set CTRL.FLUSH in every router.
4. Wait until STATUS.EMPTY is set in every router.
5. Clear CTRL.FLUSH in every router.
6. Write the same step to STEP in every router and in every tile's neuron
   engine and plasticity engine.
7. Set CTRL.RUN in every router.

Each step must be finished in every router before the next step starts in
any router. A router whose RUN is set again while a neighbour still has
FLUSH set would send its marker into the flush and stop the barrier.

Reset
=====

A reset of one router leaves its tile and its neighbours running. Reset
clears every queue and buffer, every credit counter to 8, every flag and
control register, the error flags and the counters. S is 0 and ARMED is set
after reset. The neuron and record tables keep their contents, except a word
that was being written when reset arrived, whose content is then undefined.
The record staging register is cleared.

While ``rst_n`` is low, ``s_axis_spk_tready``, ``m_axis_evt_tvalid``,
``link_tx_valid``, ``link_rx_credit``, ``link_live_out``, ``step_req`` and
``s_apb_pready`` are low. ``s_apb_prdata`` is zero and ``s_apb_pslverr`` is
low in reset, and both keep these values until the access phase of the first
access.

The first cycle after reset is the cycle that ends with the first rising edge
of ``clk`` at which ``rst_n`` is high. All the outputs above are driven from
flops that are low in reset and can first be set by that edge, so they are
low in the first cycle after reset and can be high from the second. A spike
beat offered in the first cycle after reset waits for its ready. An APB setup
phase in the first cycle after reset is seen by the block, and its access
phase completes in the second cycle.

An APB access phase in the first cycle after reset belongs to a setup phase
that the block did not see, because the setup phase fell in reset or because
the access was still waiting for PREADY when reset arrived. Such an access
completes in the second cycle with PSLVERR high and PRDATA zero and has no
effect.

The neighbours see the reset through the live level. Each one drops the flit
in its output register towards the reset router, holds that credit counter
at 8 and keeps flits for it waiting, and empties its input buffer from the
reset router (section 3.2). Flits in those places are lost, and so are
markers, so the barrier of the mesh stops and must be restarted (section 7.6).
Until the recovery, the holds do not keep step order on the paths through the
reset router. A marker dropped from an output register towards it still counts
as sent, and an input that lost marker(S) does not hold, so step S + 1 flits
can pass through it ahead of marker(S). The tile sees ``step_req`` fall, which
the neuron engine handles as a protocol error if its step had not finished.
``rst_n`` must be held low for at least 4 clock cycles.

Registers
=========

Access
------

The APB port is an APB3 slave with a 17-bit byte address and 32-bit data.
Address bits [1:0] are ignored. Register accesses and accesses to unmapped
addresses complete with no wait state, and accesses to the table windows
complete with at most 3 wait states. PREADY is driven from a flop and is not
gated by PSEL or PENABLE. It is high for one cycle, in the access phase that
follows the setup phase of a register or unmapped access or the completion of
a table access, so the master must keep PSEL and PENABLE high from each setup
phase until PREADY, as APB requires.
An access phase in the first cycle after reset takes one wait state (section
8). Unmapped addresses answer with PSLVERR, and then a read returns zero and
a write has no effect. Writes to read-only registers are ignored without an
error. Reserved bits read as zero and writes to them are ignored.

The effect of a register write on STATUS, ERROR and the counters is visible
to a read whose setup phase starts eight or more cycles after the write
completes. A counter or error flag includes an event in a read whose setup
phase starts eight or more cycles after the event. Error flags are sticky
until cleared by writing one, and a new error in the cycle of the clear wins.

Register map
------------

The registers are listed below. Access types are RO (read only), RW, W1C
(write one to clear) and WC (a write of any value clears the register).

.. list-table::
   :header-rows: 1
   :widths: 16 22 10 12 40

   * - Offset
     - Name
     - Access
     - Reset
     - Content
   * - 0x00000
     - CTRL
     - RW
     - 0x0
     - Run, tile enable, flush
   * - 0x00004
     - STEP
     - RW
     - 0x0
     - Step number S
   * - 0x00008
     - STOP
     - RW
     - 0x0
     - Stop step
   * - 0x0000C
     - STATUS
     - RO
     - 0x41
     - Barrier, handshake and link state
   * - 0x00010
     - ERROR
     - W1C
     - 0x0
     - Error flags
   * - 0x00014
     - CONFIG
     - RO
     - straps
     - Coordinates and mesh size
   * - 0x00020 to 0x0004C
     - CNT_*
     - WC
     - 0x0
     - Counters (section 9.9)
   * - 0x00060 + 4e
     - CNT_ERR_e
     - WC
     - 0x0
     - Error counters, e = 0 to 6 (section 9.10)
   * - 0x08000 + 4n
     - NEURON[n]
     - RW
     - kept
     - Neuron table entry, n = 0 to 2,047
   * - 0x10000 + 16r
     - RECORD[r]
     - RW
     - kept
     - Record table, r = 0 to 4,095 (section 9.11)

Every other address is unmapped, including 0x00018, 0x0001C, 0x00050 to
0x0005C, 0x0007C to 0x07FFF, 0x0A000 to 0x0FFFF and 0x1000C + 16r.

CTRL
----

CTRL holds the control bits below.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - RUN
     - 0
     - Lets steps start (section 7.5)
   * - [1]
     - TILE_EN
     - 0
     - The tile takes part: steps run the handshake and events are offered
       on the event port. Clear, the tile's events are sunk.
   * - [2]
     - FLUSH
     - 0
     - Empties the router (section 7.5)

A CTRL write that changes TILE_EN while RUN is set or STATUS.BUSY is set is
refused whole, with PSLVERR and no effect. RUN and BUSY are taken as they are
before the write, so one write can change TILE_EN and set RUN.

While TILE_EN is clear the router's S moves on with the mesh but the tile's
N does not. Before TILE_EN is set again, software clears RUN, waits until
STATUS.ARMED is set and STATUS.BUSY is clear, and writes S, read from STEP,
into the STEP registers of the tile's neuron engine and plasticity engine, so
that the tile's next step is the router's.

STEP
----

STEP holds the step number.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [15:0]
     - S
     - 0
     - Current step number

A STEP write is taken only while CTRL.RUN is clear, STATUS.BUSY is clear and
STATUS.EMPTY is set. It sets S to the written value, sets ARMED and clears the
seen, sent and hold flags and the marker requests. Otherwise it is refused
with PSLVERR and has no effect. RUN, BUSY and EMPTY are taken in the setup
phase of the write, as a STATUS read with the same setup phase returns them.
A marker that the switch grants to a link output in the cycle in which the
write takes effect still leaves on its link.

The EMPTY condition keeps markers of the old step out of the new barrier. A
marker still in an input buffer or in the ejection queue would otherwise be
taken as marker(S) of the written step when the write keeps S, and could
complete that barrier before its events were delivered. The recovery
procedure (section 7.6) writes STEP after EMPTY is set, so it is not
affected.

STOP
----

STOP holds the step in front of which the router stops.

.. list-table::
   :header-rows: 1
   :widths: 10 16 10 64

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [15:0]
     - STEP
     - 0
     - Step that is not started while ENABLE is set
   * - [31]
     - ENABLE
     - 0
     - Enables the stop

STATUS
------

STATUS is read only. The port bits of SEEN and SENT are in the order north,
east, south, west, local, and those of LIVE in the order north, east, south,
west. SEEN holds the seen flags of the inputs, so an edge input reads zero.
SENT reads the sent flags as the barrier counts them, so an edge output
reads one from the second cycle after reset.

.. list-table::
   :header-rows: 1
   :widths: 10 20 10 60

   * - Bits
     - Field
     - Reset
     - Meaning
   * - [0]
     - ARMED
     - 1
     - Step S has not started
   * - [1]
     - STEP_REQ
     - 0
     - Level of ``step_req``
   * - [2]
     - STEP_DONE
     - 0
     - Registered level of ``step_done``
   * - [3]
     - BUSY
     - 0
     - The handshake is not idle
   * - [4]
     - STEP_TILE_EN
     - 0
     - TILE_EN as sampled at the start of the current step
   * - [5]
     - MARKER_PENDING
     - 0
     - Marker(S) requested and not yet in the local input
   * - [6]
     - EMPTY
     - 1
     - The router holds no flit (section 7.5)
   * - [11:7]
     - SEEN
     - 0
     - Per input, marker(S) seen and held
   * - [16:12]
     - SENT
     - edges
     - Per output, marker(S) sent
   * - [20:17]
     - LIVE
     - 0
     - Per link port, registered ``link_live_in``
   * - [21]
     - EVT_WAITING
     - 0
     - Level of ``m_axis_evt_tvalid``, set while a beat in the event port
       register waits for ``m_axis_evt_tready``

ERROR
-----

ERROR holds the sticky error flags, one per error of section 10. Each bit is
cleared by writing one to it.

.. list-table::
   :header-rows: 1
   :widths: 10 22 68

   * - Bits
     - Field
     - Set by
   * - [0]
     - ROUTE
     - Mask bits outside the subtree of a link input
   * - [1]
     - MASK_RANGE
     - Record mask bits that stand for no tile
   * - [2]
     - BARRIER_STEP
     - Marker whose step differs from S
   * - [3]
     - STEP_PROTOCOL
     - ``step_done`` rising while the handshake is idle
   * - [4]
     - SPIKE_STEP
     - Spike with a step other than S, or outside the open handshake
   * - [5]
     - EMPTY_MASK
     - Record whose mask is empty after the range check
   * - [6]
     - ZERO_COUNT
     - Spike whose neuron entry has a count of 0

CONFIG
------

CONFIG reads the straps and the parameters.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Bits
     - Field
     - Meaning
   * - [2:0]
     - TILE_X
     - ``tile_x``
   * - [6:4]
     - TILE_Y
     - ``tile_y``
   * - [11:8]
     - MESH_X
     - ``MESH_X``, 1 to 8
   * - [15:12]
     - MESH_Y
     - ``MESH_Y``, 1 to 8

Counters
--------

The counters are listed below. Each is 32 bits wide, wraps, and counts every
event, including several in one cycle. A write of any value clears a counter.
Events in the cycle of the clear may be lost, so exact counts are taken with
the router idle.

.. list-table::
   :header-rows: 1
   :widths: 16 26 58

   * - Offset
     - Name
     - Counts
   * - 0x00020
     - CNT_SPIKES
     - Spike beats accepted
   * - 0x00024
     - CNT_FLITS_INJECTED
     - Event flits entering the local input
   * - 0x00028
     - CNT_EVENTS_EJECTED
     - Event beats accepted by the tile
   * - 0x0002C
     - CNT_EVENTS_SUNK
     - Events discarded with TILE_EN clear
   * - 0x00030
     - CNT_FLITS_N
     - Event flits sent on the north output
   * - 0x00034
     - CNT_FLITS_E
     - Event flits sent on the east output
   * - 0x00038
     - CNT_FLITS_S
     - Event flits sent on the south output
   * - 0x0003C
     - CNT_FLITS_W
     - Event flits sent on the west output
   * - 0x00040
     - CNT_MARKERS
     - Marker flits sent on the four link outputs
   * - 0x00044
     - CNT_DROPPED
     - Flits discarded by the inputs: under FLUSH, markers with a wrong step
       and events with an empty request vector
   * - 0x00048
     - CNT_BARRIERS
     - Barriers completed
   * - 0x0004C
     - CNT_BARRIER_CYCLES
     - Length of the last barrier in cycles (section 7.3), saturating at
       0xFFFFFFFF

A flit counts as sent on a link output in the cycle it is on
``link_tx_valid``.

Error counters
--------------

Each error has a counter at ``0x00060 + 4e``, where ``e`` is its bit in
ERROR. The counters behave like those of section 9.9.

.. list-table::
   :header-rows: 1
   :widths: 16 30 54

   * - Offset
     - Name
     - Counts
   * - 0x00060
     - CNT_ERR_ROUTE
     - Flits with mask bits outside the subtree
   * - 0x00064
     - CNT_ERR_MASK_RANGE
     - Records with mask bits that stand for no tile
   * - 0x00068
     - CNT_ERR_BARRIER_STEP
     - Markers with a wrong step
   * - 0x0006C
     - CNT_ERR_STEP_PROTOCOL
     - Rises of ``step_done`` while the handshake is idle
   * - 0x00070
     - CNT_ERR_SPIKE_STEP
     - Spikes dropped by the step check
   * - 0x00074
     - CNT_ERR_EMPTY_MASK
     - Records that sent no flit
   * - 0x00078
     - CNT_ERR_ZERO_COUNT
     - Spikes whose entry has a count of 0

Table windows
-------------

The neuron table is at ``0x08000 + 4n``. A write sets entry ``n`` from bits
[19:0], and a read returns the entry in bits [19:0].

A record takes three words at ``0x10000 + 16r``, as listed below. A record
write goes through a staging register shared by all records. Writes of
MASK_LO and MASK_HI fill the staging register, whatever ``r`` they name, and a
write of AXON commits the written axon and the staged mask to record ``r`` in
one update. The staging register keeps its value after a commit and is
cleared by reset. Reads return the committed record.

.. list-table::
   :header-rows: 1
   :widths: 16 20 14 50

   * - Offset
     - Name
     - Bits
     - Read, write
   * - 0x10000 + 16r
     - RECORD[r].MASK_LO
     - [31:0]
     - Mask [31:0] of record ``r``, staged mask [31:0]
   * - 0x10004 + 16r
     - RECORD[r].MASK_HI
     - [31:0]
     - Mask [63:32] of record ``r``, staged mask [63:32]
   * - 0x10008 + 16r
     - RECORD[r].AXON
     - [11:0]
     - Axon of record ``r``, commit of record ``r``

Errors
======

The error cases, where they are detected and their outcomes are listed below.

.. list-table::
   :header-rows: 1
   :widths: 26 22 32 20

   * - Case
     - Detection
     - Action
     - Flag and counter
   * - Event from a link with mask bits outside the input's subtree
     - Input, at the buffer write
     - Bits cleared, the rest delivered
     - ROUTE, CNT_ERR_ROUTE once per flit
   * - Event whose request vector is empty
     - Input, at the head
     - Dropped
     - CNT_DROPPED
   * - Record mask bits that stand for no tile
     - Injection, flit build
     - Bits cleared, the rest sent
     - MASK_RANGE, CNT_ERR_MASK_RANGE once per record
   * - Record whose mask is empty after the range check
     - Injection, flit build
     - No flit
     - EMPTY_MASK, CNT_ERR_EMPTY_MASK
   * - Neuron entry with a count of 0
     - Injection, after the lookup
     - No flit
     - ZERO_COUNT, CNT_ERR_ZERO_COUNT
   * - Spike whose step differs from S, or outside the open handshake
     - Injection, at the handshake
     - Dropped, still counted in CNT_SPIKES
     - SPIKE_STEP, CNT_ERR_SPIKE_STEP
   * - Marker whose step differs from S
     - Input, at the head
     - Dropped
     - BARRIER_STEP, CNT_ERR_BARRIER_STEP and CNT_DROPPED
   * - ``step_done`` rising while the handshake is idle
     - Barrier, registered ``step_done``
     - Ignored
     - STEP_PROTOCOL, CNT_ERR_STEP_PROTOCOL
   * - CTRL write changing TILE_EN while RUN or BUSY is set
     - APB
     - Refused whole
     - PSLVERR
   * - STEP write while RUN or BUSY is set, or EMPTY is clear
     - APB
     - Refused
     - PSLVERR
   * - APB access to an unmapped address
     - APB
     - Write ignored, read returns zero
     - PSLVERR
   * - APB access phase in the first cycle after reset, whose setup phase
       fell in reset or which was waiting when reset arrived
     - APB
     - Write ignored, read returns zero, in the second cycle
     - PSLVERR

Performance
===========

The design targets are given below. They are measured at the ports of the
router, with every link output live and its receiver returning each credit as
early as a router does (section 3.1). The barrier figure is taken between
rising edges at the pins of the routers.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Traffic
     - Target
   * - Five inputs, each streaming unicast flits to a different output
     - at least 0.98 flits per cycle on every output
   * - Multicast head to all five outputs, all with credit
     - leaves its input in one cycle
   * - Injection, lists of one record or of many records per spike
     - at least 0.95 flits per cycle, no gap between lists
   * - Ejection to a tile that is always ready
     - at least 0.95 events per cycle
   * - One hop at zero load, grant to grant
     - at most 3 cycles
   * - Spike handshake to ``m_axis_evt_tvalid`` on the same tile, zero load
     - at most 10 cycles
   * - Barrier on an idle mesh, at every size from 1 by 1 to 8 by 8, from
       the last ``step_done`` of step S to the last ``step_req`` of step S+1
     - at most ``4 * (MESH_X + MESH_Y) + 16`` cycles
