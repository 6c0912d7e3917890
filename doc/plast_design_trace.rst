Traces
======

The trace unit (``pb_plast_trace``) holds the pre-synaptic trace ``x[a]`` of
every axon and the post-synaptic trace ``y[n]`` of every neuron, 8 bits each.
During the sweep it answers one lookup of ``x`` and one of ``y`` a cycle. After
the sweep it runs the trace pass, which decays every trace and adds the
increment of each axon or neuron that fired in step P. It also zeroes every
trace on CLEAR and serves the register window onto both arrays. The unit holds
no trace in flops, and its control state is reset by ``rst_n``. The macros keep
their contents through a reset.

Storage
-------

Both arrays sit on 256 x 32 single-port macros (``pb_ram_sp_256x32``), four
traces to a word, with no write mask. The placement of a trace is listed below.

.. list-table::
   :header-rows: 1
   :widths: 14 18 18 18 32

   * - Array
     - Instances
     - Macro
     - Word
     - Byte
   * - ``x[a]``
     - 0 to 3
     - ``a[3:2]``
     - ``a[11:4]``
     - ``a[1:0]``
   * - ``y[n]``
     - 4 and 5
     - ``4 + n[2]``
     - ``n[10:3]``
     - ``n[1:0]``

Byte ``b`` is bits ``[8b + 7:8b]`` of the word. Word ``g`` of the four ``x``
macros therefore holds axons ``16g`` to ``16g + 15``, and word ``g`` of the two
``y`` macros holds neurons ``8g`` to ``8g + 7``. These are the groups that the
taps return in one flag read.

Every macro access comes from one of the sources below. The sequencer and the
register block keep them apart in time, so at most one source is active in a
cycle.

.. list-table::
   :header-rows: 1
   :widths: 22 30 48

   * - Source
     - When
     - Access
   * - CLEAR
     - Cycles 1 to 256 after ``seq_trace_clear_start``
     - Write of zero to one word of all six macros
   * - Trace pass
     - Cycles 1 to 514 after ``seq_trace_pass_start``
     - Read or write of one word in all six macros
   * - Lookup
     - ``sweep_lookup_valid``
     - Read of one ``x`` macro and one ``y`` macro
   * - Window
     - ``regs_trace_win_req``
     - Read of one macro, and for a write a second access that writes it

Lookups
-------

A lookup in cycle ``c`` reads the word of ``sweep_lookup_axon`` in its ``x``
macro and the word of ``sweep_lookup_neuron`` in its ``y`` macro in the same
cycle. In cycle ``c + 1`` the byte is selected from the macro read data and
registered, and ``trace_sweep_x`` and ``trace_sweep_y`` hold the traces
during cycle ``c + 2``. Lookups can be issued in every cycle. The outputs keep
the last result until the next lookup.

Trace pass
----------

For every axon ``a`` and neuron ``n`` the pass computes the values below,
with ``pre(a)`` and ``post(n)`` the flags of bank P mod 2.

.. code-block:: text

   x[a] = min(255, ((x[a] * DX + 128) >> 8) + (pre(a)  ? XI : 0))
   y[n] = min(255, ((y[n] * DY + 128) >> 8) + (post(n) ? YI : 0))

The pass walks the 256 words in order. Group ``g`` is word ``g`` of all six
macros, 16 traces of ``x`` and 8 of ``y``, so ``x`` and ``y`` finish together.
Each macro alternates between the read of one group and the write of an
earlier one. The stages of group ``g`` are listed below, with cycle 0 the cycle
of ``seq_trace_pass_start``.

.. list-table::
   :header-rows: 1
   :widths: 10 16 74

   * - Stage
     - Cycle
     - Work
   * - S0
     - ``1 + 2g``
     - Word ``g`` is read in all six macros. ``trace_tap_pre_rd`` and
       ``trace_tap_post_rd`` are asserted with group ``g``.
   * - S1
     - ``2 + 2g``
     - The six read words are registered.
   * - S2
     - ``3 + 2g``
     - The tap flags arrive. Each of the 24 traces is multiplied by its
       decay, rounded, incremented when its flag is set and clamped at 255.
       The new words are registered.
   * - S3
     - ``4 + 2g``
     - Word ``g`` is written in all six macros.

Reads fall on odd cycles from 1 to 511 and writes on even cycles from 4 to
514, so no macro is asked for a read and a write in one cycle. Every word is
read once before its own write, and no forwarding is needed.
``trace_seq_pass_done`` is a one-cycle pulse in cycle 515, after the last
write. The pass therefore takes 515 cycles from the start pulse, against a
budget of 1,600 cycles for the whole step with no plastic rows.

The multiply starts from a register and ends in one, because the macro
clock-to-output time and the write setup time would not leave room for it in
a cycle that also touches a macro. The rule fields ``DX``, ``XI``, ``DY`` and
``YI`` are copied from ``regs_trace_rule`` into local flops on
``seq_trace_pass_start``, so the multipliers start from flops in the unit.
The copy equals the register for the whole pass, because the register block
refuses rule writes while a step runs.

CLEAR
-----

``seq_trace_clear_start`` writes zero to word ``k`` of all six macros in cycle
``1 + k`` for ``k`` from 0 to 255. ``trace_seq_clear_done`` is a one-cycle
pulse in cycle 257. Because the macros are not reset, software runs CLEAR once
after power-up. A reset during a pass or a CLEAR stops it at once. The
traces are then partly updated, and the word being written in that cycle may
be lost.

Table window
------------

The register block reaches one trace with ``regs_trace_win_req``, ``_sel``
(0 for ``x``, 1 for ``y``), ``_index``, ``_we`` and ``_wdata``, and holds them
until ``trace_regs_win_ack``. For ``y`` only the low 11 bits of the index are
used. Because the macros have no write mask, a write reads the word and
writes it back with the one byte replaced. The access timing is listed below, with
cycle ``r`` the first cycle in which the request is seen while the window is
idle.

.. list-table::
   :header-rows: 1
   :widths: 12 44 44

   * - Cycle
     - Read
     - Write
   * - ``r``
     - Macro read
     - Macro read
   * - ``r + 1``
     - Byte selected and registered
     - Byte merged into the word and registered
   * - ``r + 2``
     - ``trace_regs_win_ack`` with ``trace_regs_win_rdata``
     - Macro write, ``trace_regs_win_ack``

The register block must drop the request when it sees the acknowledge,
because a request still high in the next cycle starts a new access. The
window is used only while no step or CLEAR runs, when lookups and the pass
leave the macros to it.

Timing
------

The latest path runs from the local copy of a decay field through S2 into
the S3 register. It holds the fan-out of a decay bit to its multipliers, the
8 x 8 multiply, the rounding add, the increment add and the clamp, and it is
the worst path of the engine, with +134 ps before layout (``make
synth-plast``). The paths into the macro pins have more than 1 ns of slack,
and the paths from the macro read data are first timed in layout.

Checker
-------

``pb_plast_trace_chk`` keeps a shadow of the six macros, updated on every
macro write. It compares each pass write with the decay of the stored word
under the flags and the rule, each lookup result and window read with the
shadow, and each window write with the stored word and the new byte. Words
never written since the start of the simulation are left out of these
comparisons. The checker also asserts that at most one source drives the
macros in a cycle, that the controls of an enabled macro are known, the pass
order and its length of 515 cycles, the CLEAR length of 257 cycles, that both
done pulses come only after every word has been written since the start, that
lookups never meet a pass, a CLEAR or a window access, and the request, hold
and acknowledge rules of the window.
