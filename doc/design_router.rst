Bank router
===========

The bank router (``pb_bank_router``) steers each contribution of a fetch group
to the bank ``neuron mod NUM_BANKS`` and holds it in a 32-entry queue for that
bank. A group of up to four contributions moves in one cycle, and every bank
sees the four oldest entries of its queue and can take up to four of them in
the same cycle. The unit works with any power-of-two ``NUM_BANKS`` of two or
more, and the formal build uses two.

Group acceptance
----------------

A group is taken whole or not at all. For every bank, the number of valid lanes
of the group that target it is compared with the free count of its queue, and
``router_fetch_ready`` is the AND of these comparisons. The free counts are
registered, so places freed by a pop become usable one cycle later. A queue
that is close to full still holds enough entries to keep its bank busy over
that cycle, and the delay costs no throughput.

Crossbar
--------

Each lane is given a rank, the number of earlier valid lanes of the group that
target the same bank. Entry ``m`` of the group for bank ``b`` is the lane of
rank ``m`` among the lanes of bank ``b``. The entries are written into the
queue at the tail pointer in rank order, so lane order within a group and
group order are kept in every bank.

Queues
------

Each queue is a circular buffer of 32 flop entries with a read pointer, a
write pointer, a count and a free count. Writes never move stored entries.

The four oldest entries are held in head registers, which drive
``router_bank_head`` directly. In every cycle the unit forms the eight oldest
positions of the queue as it stands after the push of the cycle. Positions
that were held before the push come from the head registers or the storage,
and later ones from the incoming entries of the bank. The head registers then
load positions ``k + pop`` to ``k + pop + 3``, where ``pop`` is
``bank_router_pop``. The valid bits are registered comparisons of the new
count with 0 to 3.

The timing of the head interface is listed below.

.. list-table::
   :header-rows: 1
   :widths: 40 60

   * - Event in cycle ``c``
     - Effect
   * - Group accepted
     - Its entries for bank ``b`` are visible at the head of bank ``b`` from
       cycle ``c + 1``, behind every older entry.
   * - ``bank_router_pop`` = ``p``
     - Head entry ``k + p`` becomes head entry ``k`` in cycle ``c + 1``.
   * - No pop
     - Valid head entries are unchanged in cycle ``c + 1``. Invalid places
       may be filled by new entries.

A bank must not pop more entries than are valid, and the checker asserts this.

Throughput
----------

When targets stripe across the banks and each bank takes one entry a cycle,
every queue holds about one entry, every free count is well above four and a
group moves every cycle, which is four contributions a cycle. A bank that is
slower than its share of the traffic fills its own queue, and the router then
stops only the groups that touch that bank.

Timing
------

The ready path starts at the registered fetch outputs. It decodes the bank of
each lane, counts the lanes per bank, compares each count with a registered
free count and combines the results, which is about ten gate levels before
``router_fetch_ready`` leaves for the fetch. The same result enables the queue
writes. The pop count of each bank arrives late in the cycle from the bank and
only selects among prepared positions (a 5-to-1 multiplexer into the head
registers) and updates the pointers and counts, which are 5 and 6 bits wide.
The storage is read at the read pointer plus 4 to 7, from registers alone.
