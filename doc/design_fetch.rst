Synapse fetch
=============

The synapse fetch (``pb_syn_fetch``) expands each list descriptor from the
ingress into contributions and hands them to the bank router in list order,
up to four a cycle. Synapse rows are read from two row banks, one row from
each bank in a cycle, and the entries of up to two rows are packed into a
16-entry realignment buffer. Two lists are in flight, so the last row of one
list and the first row of the next are read together and their entries share
a group of four. The unit is split into a row requester
(``pb_syn_fetch_req``), the row banks with the table-port access
(``pb_syn_fetch_mem``) and the packer with the buffer and output group
(``pb_syn_fetch_pack``).

Synapse memory
--------------

The 16K x 96-bit synapse table is held as an even and an odd row bank, so row
``r`` lies in bank ``r mod 2`` at bank address ``r / 2``. The geometry of one
bank is given below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Value
   * - Rows per bank
     - 8,192
   * - Macros
     - 12 of 2,048 x 39 (``pb_ram_sp_2048x39``), 4 deep and 3 wide
   * - Depth select
     - Bank address bits [12:11]
   * - Macro address
     - Bank address bits [10:0]
   * - Row bits in macro ``k``
     - Row bits ``[32k + 31:32k]`` in macro bits [31:0]. Bits [38:32] are
       written as zero and never read.

Only the three macros of the selected depth are enabled for an access. The
depth is registered with the access and selects the read data in the next
cycle. Under ``PB_SMALL`` a bank is a single macro deep.

Pipeline
--------

A row passes through the stages listed below. The first group of a list
reaches the router three cycles after its first row is issued.

.. list-table::
   :header-rows: 1
   :widths: 10 90

   * - Stage
     - Work
   * - s0
     - The requester picks up to two rows (A and B) from the two lists in
       flight, checks credits and bank reservations, and drives the macro
       enables and addresses.
   * - s1
     - The read data of each bank is selected by its registered depth. Each
       row is decoded into four contributions, rotated by the row offset of
       its first wanted entry, and packed behind the other row. The packed
       entries are written into the buffer at the write pointer. The
       end-of-list check runs on the same data.
   * - s2
     - The four oldest buffer entries are loaded into the output group
       whenever the group is empty or taken by the router.

The output group is a register, so ``fetch_router_valid`` never depends on
``router_fetch_ready``. Valid lanes are contiguous from lane 0, and a group
that is not taken is held unchanged.

Row requester
-------------

The requester holds two lists, the current one and the next one, each as its
next synapse index, remaining length, tag and epoch. Row A is the next row of
the current list. Row B is the row after it in the same list, or the first
row of the next list when row A ends the current one. Row A is issued when the
current list is valid, its entry count fits in the credits and its bank is not
reserved for the table port. Row B is issued only together with row A, in the
other bank, when both entry counts fit in the credits and its bank is not
reserved. A list that is read from its start row by row alternates banks, so
rows A and B of one list are always in different banks. The first row of the
next list can fall in the same bank as row A, and then waits one cycle.

Row B is not issued when it would end the next list. At most one list
therefore ends in a cycle, and the end-of-list check reports at most one error
a cycle. The cost is nil, because such a list is at most one row long and
descriptors arrive at most one a cycle.

After an issue the list index moves to the start of the following row, with
the remaining length reduced by the entries taken, and the index wraps modulo
65,536. A finished list is dropped and the next list moves up. A descriptor is
taken into the first free place. ``fetch_ingress_desc_ready`` is a register,
high when at most one list will be held in the next cycle, so a list of one
row can be followed by a new list in every cycle.

Realignment buffer and credits
------------------------------

The buffer is a 16-entry circular buffer of ``pb_contrib_t`` with a write
pointer, a read pointer and a count. Up to eight entries are written and up to
four read in a cycle. A credit stands for one buffer entry. The requester
takes credits for the entries of the rows it issues, and they return when the
entries move into the output group. The credit counter starts at 16 and
excludes the current cycle's return, so the requester timing does not depend
on the router's ready. The entries of every row in flight therefore always
have room in the buffer.

A credit is away for at least three cycles (issue, read, buffer), so four
entries a cycle keep 12 credits busy. The other four cover rows that start or
end inside a list and so hold fewer than four entries.

End-of-list check
-----------------

For each row in s1 the entries that belong to the list are compared with the
expected end-of-list bit, which is set only on the last entry of the last row
of the list. A mismatch is kept in an open-error flag until the last row of
the list arrives, and the flag then decides the error pulse for that list. Row
A is checked before row B. ``fetch_regs_list_error`` is registered and pulses
once per faulty list, two cycles after the last row of the list was issued.
All entries of a faulty list are still passed on, because the length governs.

Table port
----------

The table port reads and writes whole rows. A request is granted in the same
cycle when the requester does not read the bank of its row. A request that is
refused seven cycles in a row reserves its bank for the next cycle, in which
the requester leaves the bank idle and the request is granted. Every request
is therefore granted by its eighth cycle. Read data returns two cycles after
the grant on ``syn_tport_rvalid`` and ``syn_tport_rdata``. Because a bank makes
one access a cycle, a list reads each row either wholly before or wholly after
a table write to it.

Ordering and reset
------------------

Rows are issued in list order and in descriptor order, read at a fixed latency
and written into the buffer in issue order. The buffer and the output group
are first in first out, so contributions leave in dispatch order.

Reset clears the lists, the buffer pointers, the output group, the error flag
and the table-port refusal counters, and sets the credits to 16. The macro
contents are kept. ``fetch_ingress_desc_ready`` is low during reset and is set
by the first clock edge after it. The table-port grant is not gated by reset,
because the table port holds its request low while it is reset.

Verification
------------

The bound checker ``pb_syn_fetch_chk`` asserts the descriptor and group
handshakes, contiguous lanes, the credit balance against a count of the
entries held in the unit, the row issue rules, the bank reservation, the
eight-cycle table-port grant and the table-port read latency. The unit
testbench compares every contribution, in order, with a model of the fetch
written from the interface specification, counts the list error pulses, and
checks every table-port read. The rates below were measured with the router
always ready, on the simulator and on Verilator with the same results.

.. list-table::
   :header-rows: 1
   :widths: 60 40

   * - Traffic
     - Contributions per cycle
   * - Back-to-back lists of 64 entries, random alignment
     - 4.000
   * - Back-to-back lists of 64 to 256 entries
     - 4.000
   * - As above, with a table-port request in every cycle (longest wait 5
       cycles)
     - 4.000
   * - One-row lists all in the even bank, a table-port request in every
       cycle to that bank (longest wait 8 cycles)
     - 3.501
   * - Back-to-back lists of one entry
     - 1.000

Synthesis at the slow corner estimates the longest path at about 0.8 ns, from
the depth select of a bank through the row select, the rotation and the
packing into a buffer entry.
