=============================================
Phoebe-SNN mesh spike router: design
=============================================

.. sectnum::

The router is an input-buffered, credit-based multicast switch with five
ports: four links and the tile. Every input keeps its flits in a shift buffer
whose head carries a pending request vector, and five round-robin arbiters,
one per output, grant heads in parallel, so one head can win several outputs
in the same cycle. Injection turns the tile's spikes into flits from two
tables held in single-port macros, and ejection turns flits for the tile into
event beats. The barrier unit runs the tile handshake and the marker wave.
The top level ``pb_mesh_router`` instantiates the units below and connects
them by name. Shared types and sizes live in ``pb_mesh_pkg``.

.. code-block:: text

                      link_rx N,E,S,W                                   link_tx N,E,S,W
                            |                                                 ^
                            v                                                 |
                    pb_mesh_input x4 ----+                          +---> pb_mesh_output x4
                    input register,      |                          |     output register,
                    split, 8-entry       +--> pb_mesh_switch -------+     credit counter,
                    buffer, hold         |    regions, edges,       |     live flops
   s_axis_spk -> pb_mesh_inject -> pb_mesh_input (local)            +---> pb_mesh_eject -> m_axis_evt
                 spike queue,      4-entry buffer       5 x round robin,  4-entry queue,
                 neuron + record                        crossbar,         event port
                 tables, walk                           marker slot
   step_req/step_done <-> pb_mesh_barrier        APB <-> pb_mesh_regs

Units
=====

The units, their jobs and their storage are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Module
     - Job
     - Storage
   * - pb_mesh_inject
     - Spike port and step check, marker token, neuron lookup, record walk,
       flit build, table access for the registers
     - 4-entry spike queue, 2-entry flit queue, neuron table in one macro,
       record table in four macros
   * - pb_mesh_input (x5)
     - Input register (links only), split and subtree check, flit buffer,
       head bookkeeping, barrier hold, credit return
     - 8 entries on a link, 4 on the local input, each a flit and a 5-bit
       request vector
   * - pb_mesh_switch
     - Region masks and edge flags, five round-robin arbiters, crossbar with
       the mask cut per output, marker slot
     - Flops
   * - pb_mesh_output (x4)
     - Output register, credit counter, live levels
     - Flops
   * - pb_mesh_eject
     - Ejection queue, marker consumption, event port, sink
     - 4-entry queue, port register
   * - pb_mesh_barrier
     - Step number and ARMED, tile handshake, marker requests, seen and sent
       flags, completion, barrier length
     - Flops
   * - pb_mesh_regs
     - APB registers, record staging register, counters, error flags, table
       window requests
     - Flops

Unit interfaces
===============

Every bundle between units is point to point, named
``source_destination_meaning``, and arrays over ports follow
``pb_mesh_port_e`` (north, east, south, west, local). The bundles are listed
below by the pair of units they join.

.. list-table::
   :header-rows: 1
   :widths: 20 36 44

   * - Units
     - Signals
     - Meaning
   * - Switch to all
     - ``switch_region[5]``, ``switch_edge[4]``
     - Region masks and edge flags, flops loaded once in the first cycle
       after reset from ``tile_x``, ``tile_y``, ``MESH_X`` and ``MESH_Y``,
       zero in reset
   * - Input to switch
     - ``input_switch_valid``, ``input_switch_req[5]``,
       ``input_switch_flit``, ``switch_input_gnt[5]``
     - Head offer with its pending request vector, and the grants of the
       cycle per output. The flit's mask is still the whole subtree.
   * - Switch to output
     - ``switch_output_valid``, ``switch_output_flit``,
       ``output_switch_ready``
     - Copy for one link, mask cut to the output's region. Ready is one
       flop per output, set from the next credit count, the live level, the
       edge flag and the FLUSH flop.
   * - Switch to ejection
     - ``switch_eject_valid``, ``switch_eject_flit``,
       ``eject_switch_ready``
     - Local copy, registered on entry to ejection. Ready is a flop that is
       high while the queue has room for the registered flit and one more
       grant.
   * - Injection to local input
     - ``inject_input_valid``, ``inject_input_flit``,
       ``input_inject_ready``
     - Valid and ready, ready from a flop
   * - Barrier to switch
     - ``barrier_switch_marker_req[5]``, ``switch_barrier_marker_sent[5]``
     - Marker request levels from flops, and a pulse in the cycle the
       marker is sent
   * - Barrier and inputs
     - ``barrier_step``, ``input_barrier_seen``, ``input_barrier_take``,
       ``barrier_input_release``
     - S, the hold flag of each input, a pulse in the cycle an input takes
       marker(S) from its head, and the pulse that ends every hold
   * - Barrier and injection
     - ``barrier_inject_open``, ``barrier_inject_marker_req``,
       ``inject_barrier_marker_pending``
     - Spike window, marker request pulse, and the marker token not yet in
       the local input
   * - Ejection to barrier
     - ``eject_barrier_marker``, ``eject_barrier_marker_step``
     - Pulse from a flop in the cycle after ejection consumes a marker, with
       the marker's step
   * - Registers and injection
     - ``regs_inject_req``, ``_we``, ``_record``, ``_addr``, ``_wdata``,
       ``inject_regs_gnt``, ``_rvalid``, ``_rdata``
     - One table access a request, granted in the cycle it is raised, read
       data in the next cycle
   * - Registers and barrier
     - ``regs_barrier_stop_en``, ``_stop_step``, ``_step_write``,
       ``_step_wdata``, ``barrier_regs_*``
     - STOP, the taken STEP write as a pulse, and status levels and pulses
   * - Units to registers
     - ``*_regs_*``, ``*_idle``
     - Counter and error pulses, registered at the source, idle flags and
       the valid level of the event port register

The idle flags of injection, the five inputs, the four outputs and ejection
are ANDed at the top into ``router_regs_empty``, which the registers sample
into STATUS.EMPTY. The registered live levels reach STATUS.LIVE from the
outputs.

Hop pipeline
============

A flit crosses one router in three cycles at zero load. The stages are given
below, counting from the grant at the previous router.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Cycle
     - Unit
     - Work
   * - 0
     - Switch (sender)
     - Per-output round robin grants the head. The copy's mask is cut to the
       output's region.
   * - 1
     - Output (sender)
     - Output register drives ``link_tx_valid`` and ``link_tx_flit``.
   * - 2
     - Input
     - Input register. The mask is cut to the input's subtree, the request
       vector is computed against the five region masks, and the entry is
       written into the head register, or into the store at its write
       pointer.
   * - 3
     - Input, switch
     - The entry is at the head and can be granted.

The buffer is a head register and a circular store of the other entries
(seven on a link, three on the local input) with read and write pointers.
The switch sees the head's flit and pending request vector directly from
flops. A write goes into the head register when the store is empty and the
head is free or leaving, and into the store otherwise, so a flit written into
an empty buffer is at the head in the next cycle. A pop refills the head from
the oldest store entry and moves only the read pointer. A grant that leaves
bits pending rewrites the head's vector, and the grant of the last bit pops
the head. An event whose vector is empty is popped as a drop, and a marker is
popped into the hold flag or dropped on a wrong step. A holding input offers
nothing and pops nothing, and FLUSH pops the head in every cycle whatever it
is.

Each arbiter keeps a priority mask of the inputs at and after its pointer.
It grants the first candidate inside the mask, or the first candidate
overall if the mask holds none, and the mask then moves to the input after
the one granted. A candidate is an offered head with the output's bit
pending. The crossbar ORs the flits of the granted inputs, one at most per
output, and ANDs the mask with the output's region.

Credit loop
===========

The loop of one buffer entry passes six flops. The sender's counter
decrements on a grant (cycle 0), the flit passes the sender's output register
(1) and the receiver's input register (2), the pop of the entry sets the
receiver's credit flop (3), the pulse is on ``link_rx_credit`` (4), the
sender's credit input flop holds it (5) and the counter has incremented when
the next grant needs it (6). Eight entries cover these six cycles with two to
spare, so a link runs at one flit a cycle.

The counter moves by at most one a cycle, because a grant and a credit in the
same cycle cancel. While the registered live level of the receiver is low,
the counter is held at 8, the output register sends nothing and the output is
not ready, so credits in flight from before a reset of the neighbour are
discarded. A credit pulse is taken into the credit input flop only while the
receiver was already seen live, which covers the first cycle after reset. The
ready flop falls one cycle after FLUSH rises, and a marker granted in that
cycle is dropped at the output register without taking a credit. A receiver whose sender is not live clears its input register and
its buffer in one cycle and returns no credit for them.

Injection pipeline
==================

Injection has five stages, and each cycle can take one record.

.. list-table::
   :header-rows: 1
   :widths: 14 86

   * - Stage
     - Work
   * - Port
     - ``s_axis_spk_tready`` is an AND of flops (a reset flop, the queue's
       full flag and the marker wait flag). A beat that passes the step
       check is pushed into the spike queue. The check and the counter pulse
       are registered.
   * - s0
     - The head of the spike queue issues its neuron read, when stage s1 is
       free or finishing and no table access holds the macros.
   * - s1
     - The neuron entry is used straight from the macro, or from a holding
       register when it has to wait. The first record is read from the
       entry's base in the same cycle the entry is used, and the walk
       counters (index and records left) take over from the second record.
       A count of 0 ends the spike here.
   * - s2
     - Record data. Mask bits at and above ``MESH_X * MESH_Y`` are cleared,
       and an empty mask is dropped. The flit is built.
   * - s3
     - A flit queue of a head register and one spare offers the head to the
       local input straight from flops.

A record read is issued only when its flit is certain of a place in the flit
queue, counting the flit in stage s2 and the one leaving in the cycle, so the
walk never stalls on record data. Because the next spike's neuron read
overlaps the last record of the current one and the first record needs no
walk cycle, lists of one record follow each other at one flit a cycle.

The marker token travels in the spike queue. The marker request pulse sets a
wait flag, which closes the spike port until a marker entry has been pushed
behind every spike taken up to and including the request cycle. The marker
entry skips the tables and leaves stage s2 as a marker flit. The pending flag
behind STATUS.MARKER_PENDING is set from the request until the local input
takes the marker flit.

A table access from the registers is granted in the cycle it is raised and
owns the macros for that cycle. The neuron read and the record reads of that
cycle wait. Read data is returned in the next cycle.

Marker wave
===========

The barrier unit holds S, ARMED and a three-state handshake (idle, request,
done). ``step_done`` is registered once before use, and the spike window is a
flop that is high while ``step_req`` is high and the registered
``step_done`` is low. The marker request pulses when the request state sees
``step_done`` high, or at the start of a step with TILE_EN clear.

An input that is not holding takes marker(S) in its first cycle at the head,
pulses ``input_barrier_take`` in that cycle and holds from the next. The seen
vector is the hold flags and the take pulses of the inputs ORed with the edge
flags of the links. A marker request flop per output is set when every input
that feeds the output has seen the marker and the output has not yet sent it,
so the request rises together with the last hold it waits for, and every input
that feeds the output holds while the request is up. The request is cut in the
cycle of the switch's sent pulse, so a marker is never sent twice. The sent
flags of the links are kept as issued flags ORed with the edge flags, and the
local sent flag is set by the ejection pulse of a marker whose step equals S,
so a marker left in the queue by a STEP write is ignored. The AND of the five
sent flags is the completion. It increments S, sets ARMED, clears the flags
and releases every hold in the same cycle. A taken STEP write and FLUSH clear
the flags too, and a STEP write also releases the holds.

A marker crosses one router in four cycles at zero load, one more than an
event. The request flop stands between the take and the switch because the
request also holds events off the output, and a request decoded from the
input heads would lengthen the grant path. The stages are given below,
counting from the send at the previous router.

.. list-table::
   :header-rows: 1
   :widths: 10 25 65

   * - Cycle
     - Unit
     - Work
   * - 0
     - Switch (sender)
     - The request flop is high and the output is ready, so the marker slot
       sends marker(S).
   * - 1
     - Output (sender)
     - Output register drives ``link_tx_valid`` and ``link_tx_flit``.
   * - 2
     - Input
     - Input register. The marker is written into the head register.
   * - 3
     - Input, barrier
     - The input takes the marker and pulses ``input_barrier_take``. The
       request flop of every output whose feeding inputs have now all seen
       marker(S) is set.
   * - 4
     - Switch
     - The marker is sent on each of these outputs that is ready, which is
       cycle 0 of the next hop.

On an idle mesh the barrier therefore takes ``4 * (MESH_X + MESH_Y) + 5``
cycles from the last ``step_done`` to the last ``step_req``.

The barrier length is counted from the cycle after the marker request and
stored at completion, so it equals the completion cycle minus the request
cycle. The count saturates.

Ejection
========

The local copy from the switch is registered on entry. The ejection queue
holds kind, step and axon of 4 flits. When the queue is empty, the registered
flit goes straight to the head, so an event reaches ``m_axis_evt_tvalid`` two
cycles after its grant. The marker, event and sink pulses leave from flops one
cycle after the head is taken or the beat is handed over.

With TILE_EN set, the head is taken when the port register is empty or hands
its beat over in the cycle. An event then loads the port register, and a
marker is consumed and pulses the barrier, so a marker leaves only after every
event ahead of it has been accepted. With TILE_EN clear, the head is taken in
every cycle whatever the port register holds. Events are sunk and markers
consumed around a waiting beat, so a tile that holds ``m_axis_evt_tready`` low
cannot stall the barrier.

Only the handshake and reset clear the port register. FLUSH clears the
incoming register and the queue and keeps the switch off through the ready
flop, but it leaves a waiting beat on the port. The valid flop of the port
register is STATUS.EVT_WAITING, and it counts in the idle flag only while
TILE_EN is set.

Registers
=========

The register unit decodes the APB address in the setup phase and drives
PREADY from a flop, set by the setup phase of a register access or by the
completion of a table access. The read data is one AND-OR of one-hot decoded
sources, registered into PRDATA. The unit holds CTRL, STOP, the record
staging register, the error flags and the counters, and builds
STATUS and CONFIG from the unit levels, the straps and the parameters. A
table window access becomes one request to injection and completes once its
grant, and for a read its read data, have come back. A CTRL write that would
change TILE_EN is checked against RUN and ``barrier_regs_busy``, and a STEP
write against both and ``router_regs_empty``. The check is made in the setup
phase and a refused write answers PSLVERR. A taken STEP write reaches the
barrier as ``regs_barrier_step_write`` with its data, two cycles after its
setup phase. Every counter adds the number of its pulses in the cycle.

The STEP check uses ``router_regs_empty`` live, as the STATUS read of the same
setup phase does. A copy registered one cycle earlier would accept a write set
up just after a step start with TILE_EN clear, while the marker requested by
that start is already pending in injection. EMPTY reaches PRDATA through
the read multiplexer in the same cycle already, so the refusal adds no longer
path.

Macros
======

The router uses five single-port macros of 2,048 x 39, each behind the
``pb_ram_sp_2048x39`` wrapper, which instantiates the ASAP7 macro when
``PB_MACROS`` is defined and a behavioural model otherwise. Read data is
valid in the cycle after the read only.

.. list-table::
   :header-rows: 1
   :widths: 26 14 60

   * - Table
     - Macros
     - Layout
   * - Neuron table
     - 1
     - Entry ``n`` at word ``n``, bits [19:0]
   * - Record table
     - 4
     - Two pairs selected by record index bit 11, word by bits [10:0]. In
       each pair the low macro holds mask [37:0] and the high macro mask
       [63:38] and the axon, 38 bits each. A record write writes both
       macros of its pair in the same cycle.
