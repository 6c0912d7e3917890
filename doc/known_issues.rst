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
   * - Layout not run
     - ``make pnr`` (placement, routing, timing at the slow and fast corners,
       equivalence of the routed netlist, gate-level simulation from X) has
       not been built or run. Only ``make synth`` has timed the design, with
       ideal clocks and wire estimates.
   * - Hold timing not checked
     - Synthesis times setup only. Hold is left to the layout flow.
   * - Reset paths untimed before placement
     - ``rst_n`` paths, including the reset gating of the event and AXI4
       readies, are cut in the constraints until the reset net is buffered.
   * - Narrow timing margin
     - The worst setup path (table port read issue pointer, ring owner
       request, bank issue decision, router head select) has about 50 ps of
       slack at the slow corner in ``make synth``. Registering the ring owner
       request in the table port would remove it at the cost of one cycle of
       ring read latency.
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
   * - APB access whose setup fell in reset
     - Completes after reset with no effect, PSLVERR low and stale PRDATA.
   * - Clear slot read
     - The Clear's slot read is not forwarded. It relies on the drain rule,
       which is asserted in the ring bank checker and proved for the
       sequencer, not handled in hardware.
   * - Accumulation proof bounded
     - The proof over the router and two ring banks is a bounded check of
       13 cycles (``make formal``). It covers the first groups of each bank
       but no Clear, phase, step increment or delay-16 wrap, and it does not
       compare dispatched and retired sums. Those are checked in simulation
       only.
   * - Reduced-size build
     - The ``PB_SMALL`` build is linted and used by the formal proofs but is
       not simulated.
   * - Mutants m05 and m20
     - Waived as equivalent by reasoning (see the mutant table), not proved
       by an equivalence checker.
