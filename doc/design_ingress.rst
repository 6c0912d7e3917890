Ingress and axon lookup
=======================

The ingress (``pb_ingress``) takes one event beat a cycle from
``s_axis_evt``, classifies its tag against N in the cycle of acceptance, and
stores accepted events in a 32-entry queue. The head of the queue is looked up
in the axon table at one event a cycle, and every list with a length of one or
more leaves as a descriptor through a four-entry descriptor queue to the
synapse fetch.

Step window
-----------

The tag of the beat is compared with ``seq_ingress_step`` and with its
decrement in the cycle of the handshake. An event tagged N-1 is late when
``seq_ingress_drain_done`` is high or when an event tagged N has been accepted
since N last changed. The second condition is held in one flag, which is
cleared by ``seq_ingress_step_change`` and set by the acceptance of a tag N in
that cycle or later. Both conditions are ignored in the cycle in which
``seq_ingress_step_change`` is high, because they belong to the old value of N.
The epoch of an accepted event is bit 0 of its tag.

The outputs that report the outcome are listed below. Only the acceptance
pulse to the sequencer is combinational, because the drain rule must see an
acceptance in its own cycle.

.. list-table::
   :header-rows: 1
   :widths: 36 64

   * - Signal
     - Timing
   * - ``ingress_seq_accept``, ``ingress_seq_accept_epoch``
     - Same cycle as the handshake on ``s_axis_evt``, without a register
   * - ``ingress_regs_accepted``, ``ingress_regs_late``,
       ``ingress_regs_out_of_window``
     - One cycle after the handshake, registered
   * - ``ingress_seq_lookup``, ``_epoch``, ``_length``
     - One cycle after the axon table returns the entry, registered, and at
       least one cycle before the descriptor can reach the fetch

Pipeline
--------

An accepted event moves through the stages below. An event accepted in cycle
``c`` can be looked up in cycle ``c + 1``, and its descriptor is visible to the
fetch from cycle ``c + 3``.

.. list-table::
   :header-rows: 1
   :widths: 12 88

   * - Stage
     - Work
   * - Port
     - Classification and push into the event queue. The queue entry holds the
       axon number and the tag modulo 16.
   * - S0
     - The queue head is popped when dispatch is enabled, the table port is
       not granted and the descriptor queue has a free place. The read is
       issued to the macro that holds the axon.
   * - S1
     - The macro returns the entry. A length of zero ends the event here.
       Any other length pushes a descriptor (base, length, tag modulo 16 and
       epoch).
   * - S2
     - The lookup pulse reaches the sequencer and the descriptor is at the
       output of the descriptor queue.

Axon table
----------

The 4,096 axon entries are held in two 2,048 x 39 single-port macros. Even
axons are placed in one macro and odd axons in the other, both at word
``a / 2``. An entry occupies bits [27:0] of its word, and the upper bits are
written as zero. The datapath reads only the macro of its axon, while a table
port access always takes both macros, so an axon pair is read or written as
one word in one cycle.

Flow control
------------

``s_axis_evt_tready`` is the AND of the inverted full flag of the event queue
and a port-ready flop that reset clears and the first clock edge after reset
sets. Both are flops, so the ready is low only while the event queue is full,
in reset and in the first cycle after reset.
Late and out-of-window events are taken from the port and counted but are
not queued. While ``seq_ingress_dispatch_en`` is low, events are still accepted
but the queue head is held.

A read is issued only if the descriptor queue can take its result. Its
occupancy plus the lookup in S1 must be below four, so a place is reserved for
every read in flight and the descriptor queue never overflows. With the fetch
taking one descriptor a cycle, the occupancy stays at one and an event is
dispatched every cycle.

Table port
----------

The datapath has priority at the axon macros. A held table port request is
granted in any cycle in which the datapath issues no read, and a counter of
the cycles it has waited forces the grant on its eighth cycle. The forced grant
holds the queue head for that cycle. Read data returns on
``axon_tport_rvalid`` one cycle after the grant, with the even axon in entry 0.

Ordering and hazards
--------------------

Events are looked up and their descriptors sent in acceptance order, because
both queues are first-in first-out and the lookup pipeline has no bypass. A
table port write and a lookup never share a cycle, so an event queued while
its axon is written sees either the old or the new pair, whole. An event with
a list length of zero is still reported to the sequencer with a length of zero,
which removes its single count from the in-flight counter of its epoch.

Reset
-----

Reset empties both queues and the lookup pipeline and clears the lateness
flag and the table port wait counter. The axon macros keep their contents.
Reset also clears the ready flop, which the first clock edge after reset sets,
so the port accepts no beat in reset or in the first cycle after it and is
ready from the second. No output or data path of the unit depends on
``rst_n`` other than through a flop, so the reset needs no timing exception
here.

Timing
------

The longest path expected starts at ``s_axis_evt_tdata``. A 16-bit equality
against N and N-1 and the acceptance gating feed the event queue write enable
and the acceptance pulse, which continues into the in-flight counter of the
sequencer. The decrement of N comes from registers and runs in parallel with
the input delay. The macro side is short. The queue head passes a 32-to-1
multiplexer into the macro address, and the macro read data (218 ps
clock-to-output) passes a 2-to-1 multiplexer and a 12-bit zero test into the
descriptor queue.

Memory wrappers and queues
--------------------------

Every macro of the block is instantiated through a wrapper in ``rtl/common``.
With ``PB_MACROS`` defined, the wrapper places the ASAP7 macro. Otherwise it
contains a behavioural model whose read data is defined only in the cycle
after a read. The model cases that differ from a plain array are listed below.

.. list-table::
   :header-rows: 1
   :widths: 28 72

   * - Wrapper
     - Behaviour of the model
   * - ``pb_ram_sp_2048x39``, ``pb_ram_sp_256x128``
     - Read data is X after a write cycle and after a cycle with ``ce`` low.
       An immediate assertion fails on X on ``we`` or ``addr`` while ``ce`` is
       high.
   * - ``pb_ram_1r1w_128x64``
     - Read data is X after a cycle with ``re`` low. A read and a write of the
       same word in the same cycle return X and fail an immediate assertion,
       because the macro leaves that case undefined. A reader that forwards the
       written data must therefore not enable the read for that word. The write
       mask of the macro is tied to all ones.

No model has initial contents, and nothing in the block relies on them.

``pb_fifo`` is a flop queue with a power-of-two depth of at least two. Its
full, empty and count outputs are registered, and its head is read through a
multiplexer from the storage. A push while full and a pop while empty are
errors, even in the same cycle as a pop or a push, and its checker flags them.
``pb_skid`` is a two-entry skid buffer in which ``in_ready`` depends only on
its spare register and ``out_valid`` and ``out_data`` come from its main
register.
