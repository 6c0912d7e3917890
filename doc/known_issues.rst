==========================================
Phoebe-SNN neuron engine: known issues
==========================================

.. sectnum::

Open items
==========

The weaknesses, unmet checks and steps not yet run are listed below, one line
and a reason each. None of them is known to corrupt data or hang the block.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason or state
   * - Ring read stream during accumulation
     - A continuous ring read burst takes one bank issue cycle in eight, so
       accumulation in a phase drops to about 0.87 per cycle per bank while
       it lasts (``make test SUITE=unit_ring_bank``).
   * - Hot neuron on two alternating slots
     - Contributions that alternate between two slots of one neuron cannot
       be combined, so they run at one per cycle, and at just under one per
       cycle during a phase when they meet the Clear of the same macro.
   * - Table port access to the axon table
     - An axon table access uses both axon macros, so a saturated table port
       lowers dispatch to seven events in eight cycles.
   * - Event with an empty list
     - Uses one dispatch cycle although it has no contributions.
   * - One-row lists in one row bank
     - With a busy table port on the same row bank, the fetch falls to about
       3.5 entries per cycle (synapse fetch unit testbench).
   * - Partial AXI4 writes
     - Writes that do not cover a whole memory word run at about three
       cycles per word through one read-merge-write machine.
   * - ``step_req`` falling in the first cycle after reset
     - Does not set ERROR.STEP_PROTOCOL, because the sequencer starts from a
       cleared copy of ``step_req``.
   * - Clear slot read
     - The Clear's slot read is not forwarded. It relies on the drain rule,
       which is asserted in the ring bank checker and proved for the
       sequencer, not handled in hardware.
   * - Accumulation proof at reduced size
     - The accumulation proof (``make formal``) is unbounded but runs at
       ``PB_SMALL`` with 4 ring words per bank. Its environment issues no
       STEP write, which the specification refuses while anything is in
       flight, and it assumes the drain rule as nothing of the previous
       epoch in flight, while simulation checks the sequencer's counter
       form. Its control task takes about 620 s, so the whole target takes
       about 11 minutes on two cores.
   * - Reduced-size build
     - The ``PB_SMALL`` build is linted and used by the formal proofs but is
       not simulated.
   * - Sequencer pulses through the bank issue decision
     - The sequencer's step-increment, phase-start, sweep-start and N flops
       reach the bank router's head and free-count registers through each
       bank's issue decision, a path across three units (about +470 ps
       before layout in ``make synth``). Registering them in the banks moves
       the Clears one cycle against the phase start, which the proofs, the
       protocol model and the ring bank testbench assume, so it needs its
       own review.
   * - Other paths across three units
     - An event accepted in the pulse cycle of a STEP write decides whether
       the write is taken, and so reaches the STEP read data register
       through the sequencer (about +473 ps before layout in ``make synth``).
       The bank sweep flag and ENABLE reach the ingress and the table port
       through the sequencer's dispatch enable, the sequencer state reaches
       the table port through the ingress axon grant, and a bank Clear
       reaches the table port through the lane grant. These have more than
       1 ns of slack before layout, and registering them changes
       accumulation figures or the phase length.
   * - Ring read latency bound met without margin
     - Under traffic almost every one-beat ring read takes exactly the
       specification's 17 cycles (``make test SUITE=top_step``), so any
       further stage on the read path breaks the bound. The specification
       gives no checkable bound for later beats of a burst.
   * - Wait of a first-cycle transfer
     - The specification gives no limit on how long a transfer offered in
       the first cycle after reset waits for its ready. The testbench
       allows 200 cycles and sees one.
   * - Mutant m20 proved at reduced size
     - The equivalence proof of m20 (``make mutants-equiv``) runs at
       ``PB_SMALL``, on 8 of the 256 state words, with the behavioural macro
       model.
   * - Layout checks
     - The router's own DRC check is the only design rule check, and no LVS
       is run, because the ASAP7 kit here has no sign-off decks for either.
       The macros have one Liberty view, which is used at both corners.
