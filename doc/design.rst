=======================================
Phoebe-SNN neuron engine: design
=======================================

.. sectnum::

The datapath is four wide from the synapse fetch to the neuron update.
Neuron ``n`` lives in ring bank and neuron lane ``n mod 4``, at local index
``n / 4`` (0 to 511). The top level ``pb_core`` instantiates the units below
and connects them by name. Shared types and sizes live in ``pb_pkg``.

.. code-block:: text

   s_axis_evt -> pb_ingress -> pb_syn_fetch -> pb_bank_router -> pb_ring_bank x4 -> pb_neuron_lane x4 -> pb_spike_egress -> m_axis_spk
                 queue,        16K x 96,       4x4 crossbar,     16 slots x 512,    leak, integrate,     2,048-bit map,
                 axon table,   two row banks,  per-bank queues   RMW pipeline,      threshold, reset     step order
                 step window   4 entries/cyc                     forwarding, wrap
   step_req/step_done <-> pb_step_seq        APB <-> pb_regs        AXI4 <-> pb_table_port

Units
=====

The units, their jobs and their storage are listed below.

.. list-table::
   :header-rows: 1
   :widths: 18 52 30

   * - Module
     - Job
     - Storage
   * - pb_ingress
     - Event queue, step window and epoch, axon lookup, list descriptors
     - 32-entry queue, axon table in two 2,048 x 39 macros (even and odd
       axons)
   * - pb_syn_fetch
     - Four entries a cycle from lists at any alignment, two lists in
       flight, end-of-list check
     - Synapse table as even and odd row banks of 8K x 96 (12 macros of
       2,048 x 39 each), realignment buffer
   * - pb_bank_router
     - 4x4 crossbar on ``neuron[1:0]``, per-bank queues taking up to four
       entries a cycle
     - Four 32-entry queues
   * - pb_ring_bank (x4)
     - Read-modify-write pipeline with forwarding and combining, wrap
       stage, Clear, sweep, debug read
     - 17 macros of 128 x 64 (1R1W): 16 slots and the wrap stage
   * - pb_neuron_lane (x4)
     - Leak, integrate, threshold, reset and refractory, one neuron a cycle
     - One 256 x 128 macro, two neuron states a word
   * - pb_spike_egress
     - Spike map, ordered scan, AXI4-Stream master
     - 2,048-bit map, output FIFO
   * - pb_step_seq
     - Handshake, drain, phase control, N, per-epoch in-flight counters,
       sweep control
     - Flops
   * - pb_regs
     - APB registers, profiles, counters, error flags
     - Flops
   * - pb_table_port
     - AXI4 slave to all tables, read-merge-write
     - Flops

The macro total is 98: 2 axon, 24 synapse, 68 ring and 4 neuron state. Every
macro sits behind a wrapper in ``rtl/common`` that instantiates the ASAP7
macro when ``PB_MACROS`` is defined and a behavioural model otherwise. Both
single-port and 1R1W macros return read data one cycle after the read.

Unit interfaces
===============

Every interface between units is a point-to-point bundle with the direction
given by its name (``source_destination_meaning``). All of them are
registered at the source unless stated otherwise.

Ingress and sequencer
---------------------

The ingress reports every change to the in-flight counters of the sequencer.
The sequencer keeps one counter per epoch (epoch = tag bit 0).

.. list-table::
   :header-rows: 1
   :widths: 32 68

   * - Signal
     - Meaning
   * - ``ingress_seq_accept``, ``_epoch``
     - One event accepted this cycle into the queue, with its epoch. The
       counter of that epoch adds one.
   * - ``ingress_seq_lookup``, ``_epoch``, ``_length``
     - One queued event looked up this cycle, with its list length (0
       included). The counter adds ``length - 1``.
   * - ``seq_step``
     - N, a register.
   * - ``seq_step_change``
     - High in the first cycle in which ``seq_step`` shows a new value
       (increment or STEP write).
   * - ``seq_ingress_drain_done``
     - High from the cycle after the drain of step N completed until the
       cycle in which ``seq_step_change`` is high. Tag N-1 is late while it
       is high.
   * - ``seq_ingress_dispatch_en``
     - No sweep, and ENABLE set or a step in progress. While low, queued
       events are held.

The drain of step N completes in the first cycle in which a request is being
acted on, the counter of epoch ``(N - 1) mod 2`` is zero and no event of that
epoch is accepted in the same cycle. The ingress's own flag "an event tagged
N was accepted since N changed" is cleared when ``seq_step_change`` is high
and set by an acceptance of tag N in that or any later cycle.

Ingress to fetch
----------------

List descriptors (``pb_list_desc_t``: base, length of 1 or more, tag modulo
16, epoch) move on a valid and ready pair. Events with length 0 send no
descriptor.

Fetch to router
---------------

A group of up to four contributions moves on ``fetch_router_valid[3:0]`` and
``router_fetch_ready``. Lane 0 is the oldest, valid lanes are contiguous from
lane 0, and the group moves when ready is high. Valid never depends on ready.
Ready may depend on the group's contents, because the router takes the group
only when every bank it touches has room. A contribution (``pb_contrib_t``)
carries the neuron, the weight, ``slot = (tag + delay) mod 16``, ``delay16``
(delay equal to 16) and the epoch.

Router to bank
--------------

Each bank sees the four oldest entries of its queue on
``router_bank_valid[3:0]`` (contiguous from entry 0) and
``router_bank_head[3:0]``, and answers in the same cycle with
``bank_router_pop``, the number of entries it takes (0 to 4, never more than
are valid). The head entries change only by a pop or by new entries filling
invalid places.

Bank and sequencer
------------------

The bank takes ``seq_bank_step`` (N modulo 16, whose bit 0 is the epoch of
step N) and three pulses: ``seq_bank_phase_start`` starts the Clear walk of
slot ``N mod 16``, ``seq_bank_step_inc`` marks the first cycle of the
incremented N and returns the clear pointer to zero, and
``seq_bank_sweep_start`` starts a ring sweep. ``bank_seq_sweep_busy`` is high
during a sweep, including the sweep that each bank starts on its own after
reset. ``bank_seq_retire[e]`` counts the contributions of epoch ``e``
written to a slot or the stage in that cycle.

Bank to lane
------------

Each Clear hands its lane one word of four charges (local neurons ``4w`` to
``4w + 3``, lane ``i`` in bits ``[16i + 15:16i]``) on
``bank_lane_charge_valid`` and ``bank_lane_charge``, in word order, at a
fixed latency after the Clear is issued. Clears of one phase are issued one
every four cycles from the cycle after ``seq_bank_phase_start``.

Lane to egress and sequencer
----------------------------

The lanes run in lockstep. In each cycle in which ``lane_egress_valid`` is
high, every lane reports one neuron: local index ``lane_egress_index`` and
``lane_egress_spike``. The neuron number is ``4 * index + lane``.
``lane_seq_done`` pulses when a lane writes the state of its last neuron.
The egress gets ``seq_egress_start`` and ``seq_egress_step`` with the phase
start, and pulses ``egress_seq_done`` once it has scanned the whole map of
that phase and its last beat has been accepted.

Registers and sequencer
-----------------------

``regs_seq_enable`` is CTRL.ENABLE. ``regs_seq_ring_clear`` and
``regs_seq_step_wr`` (with ``regs_seq_step_wdata``) are one-cycle pulses; the
ring clear pulse is issued together with the ENABLE value of the same write.
``regs_seq_profile_pending`` holds the next phase off. ``seq_regs_phase_busy``
is high from the phase start cycle to the cycle of the last lane state write,
and the registers commit a profile only while it is low. The remaining
``seq_regs_*`` signals are status levels and event pulses for the counters
and error flags; ``seq_regs_retired`` is the number of contributions retired
in the cycle, summed over banks and epochs.

Table port to table owners
--------------------------

Each memory owner offers the table port one request interface. A request
(``tport_X_req`` with address, write enable and write data) is held until
``X_tport_gnt`` is high in the same cycle. Read data returns on
``X_tport_rvalid`` and ``X_tport_rdata`` in grant order. Writes are always of
whole memory words, so the table port performs read-merge-write. The owner
grants a held request within eight cycles. A ring bank grants as soon as its
read buffer has room and then issues the read within eight cycles.

.. list-table::
   :header-rows: 1
   :widths: 14 30 56

   * - Owner
     - Address
     - Data
   * - Axon (ingress)
     - axon pair ``a / 2``
     - ``pb_axon_entry_t [1:0]``, even axon in ``[0]``
   * - Synapse (fetch)
     - row ``i / 4``
     - 96 bits, entry ``j`` of the row in ``[24j + 23:24j]``
   * - Neuron (lane ``n mod 4``)
     - word ``(n / 4) / 2``
     - 128 bits, even local index in ``[35:0]``, odd in ``[99:64]``, other
       bits zero
   * - Ring (bank ``n mod 4``)
     - ``{slot, word}``, word ``(n / 4) / 4``, read only
     - 64 bits, four charges as for the lane

The table port does not request a neuron word while ``seq_regs_phase_busy``
is high.

.. include:: design_ingress.rst

.. include:: design_fetch.rst

.. include:: design_router.rst

.. include:: design_ring_bank.rst

.. include:: design_lane.rst

.. include:: design_egress.rst

.. include:: design_seq.rst

.. include:: design_regs.rst

.. include:: design_table_port.rst
