==========================================
Phoebe-SNN: known issues
==========================================

.. sectnum::

Neuron engine
=============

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

Mesh spike router
=================

The mesh spike router has every feature of its specification, passes every
suite of ``make test``, and is laid out and signed off at full size
(``make pnr``). Its weaknesses, the limits of its proofs and the points its
tests cannot reach are listed below, one line and a reason each. None of them
is known to corrupt data or hang the mesh when software follows the
specification.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason or state
   * - Flow and order proofs bounded
     - The proofs of the flit flow and of the marker order (``make formal``,
       job ``mesh_flow``) are bounded at 12 and 14 cycles on a 2 by 2 mesh,
       because k-induction did not close on the whole router core. Only the
       arbitration bound, the credits, the hold and barrier completion are
       proved unbounded.
   * - Proof scope
     - The flow proofs leave out injection, the register file, the event
       port, STOP, STEP writes outside recovery and a reset of the router
       within a trace, and they place the router at a corner, so no proved
       router has four links. The link credit proofs use non-edge ports on
       both ends. These parts are covered by simulation only.
   * - Recovery with a waiting beat and TILE_EN set
     - STATUS.EMPTY counts a beat waiting on the event port while TILE_EN is
       set, so recovery waits for a tile that never takes it. Software
       clears TILE_EN for such a tile before it waits for EMPTY.
   * - Waiting beat of an earlier step
     - A beat still waiting when TILE_EN clears, at a tile held in reset, is
       taken once the tile takes events again, after its STEP write. The
       neuron engine drops it as late or out of window, except an event
       tagged one step before its new N that arrives before any event of
       step N, which it accepts as the specification of each block allows.
   * - FLUSH through the allocator
     - CTRL.FLUSH gates each input's offer, so a path runs from the register
       file through an input and the switch into a head register or a link
       output register. It meets timing before and after layout. A flop for
       FLUSH in each input is merged with the register file's by synthesis
       and adds about 100 ps of load, and offering one cycle late would let
       a head be granted in the first cycle of FLUSH.
   * - Allocation across three units
     - A grant takes the head of an input, the credit of an output and the
       output register in one cycle (input, switch, output), so the hop
       keeps 3 cycles and the credit loop 6. Registering the grant would
       add a cycle to every hop. These paths meet timing at both corners
       after layout (``make pnr``).
   * - PREADY not gated by PSEL
     - PREADY comes from a flop. A master that drops PSEL before PREADY, or
       is reset alone, sees one stray PREADY, which the register checker
       flags. A shared APB bus selects PREADY by PSEL and is not affected.
   * - Mutant m55 waived
     - The mutant loads the barrier length count while it is saturated.
       Its effect needs a barrier of 2^32 cycles, which no simulation
       reaches, and it is not equivalent, so it is waived in the mutant
       table.
   * - Test failures in Verilator
     - ``make coverage`` runs every suite of the neuron engine and the
       router in Verilator but counts only coverage, and ``make test`` runs
       the simulator of record alone, so a test that fails only in Verilator
       fails no CI check. The coverage run prints such a failure in its
       ``runs.log``.
   * - System test size
     - The two-tile system test runs on 2 by 1 and 2 by 2 meshes
       (``mesh_system``, ``mesh_system4``), each tile a neuron engine with
       its router. Larger meshes run with tile models only.
   * - First-cycle check of the neuron engine under random start
     - With a random initial state and the clock starting high, the neuron
       engine's checker ``a_not_ready_first_cycle`` can fire at time 0,
       before any reset edge. The system testbench starts the clock low.

Plasticity engine
=================

The plasticity engine has every feature of its specification and passes its
top-level suites and the tile system test. It is not yet part of a release.
The steps not yet run, the weaknesses and the points its tests cannot reach
are listed below, one line and a reason each.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Item
     - Reason or state
   * - Line and branch coverage not measured
     - The engine's suites run on the simulator of record only, except the
       tile test, and ``make coverage`` does not yet count the engine's RTL.
       Its cover points are reported by the suites.
   * - No formal proofs
     - The proofs that every row is swept once per step, that every queued
       update gives one read and one write or is counted as dropped, that no
       read of a step passes a write of the step before, and that no AXI4
       valid falls before its handshake across either reset have not been
       written. The protocol is model-checked in Murphi only (``make
       model``).
   * - Not laid out
     - The engine is synthesized at full size (``make synth-plast``) but
       has not been through layout, equivalence checking or a netlist run.
   * - Tightest stage before layout
     - The trace decay of the trace pass (24 multipliers of 8 by 8 bits) has
       +134 ps before layout, and the engine +118 ps by synthesis's estimate
       of the layout (``make synth-plast``). The eligibility retention
       multiply in the sweep (16 by 13 bits) follows with +186 ps. Either
       may need a second stage after layout.
   * - Macro outputs not timed before layout
     - The synthesis timing report holds no path that starts at a macro
       output, so the paths from the plastic table and trace macros into
       the next registers and, during CLEAR, back into the same macro are
       first timed in layout.
   * - Resets asserted at a clock edge
     - Most signals between the engine and its AXI4 port cross between the
       two reset domains without a synchronizer, so the specification
       requires each reset to be asserted and released at a clock edge. A
       reset edge between clock edges could corrupt one count of the port.
   * - Learning step paced by the writer
     - The update queue holds 32 updates, so once it fills the sweep, and
       ``step_done`` with it, follow the writer. In a tile, updates through
       the neuron engine's table port run at about 0.245 a cycle with no
       event traffic (``make test SUITE=plast_tile``), so a step with many
       updates holds the barrier for about four cycles an update. The same
       wait holds a step while the port is in reset with a full queue.
   * - Tile update rate under event traffic
     - The tile test lets the neuron engine run a step's events only after
       the engine's writes of the step are done, so the update rate with
       the neuron engine's datapath busy is not measured.
   * - EXOKAY responses
     - The memory model returns OKAY, SLVERR and DECERR only, so EXOKAY,
       which the specification takes as OKAY, is not tested.
   * - Stray write responses
     - The memory model sends a stray B beat only while no write is in
       flight, because it holds AW and W behind a waiting B.
   * - Sampled dumps of large tables
     - The test with 16,384 plastic synapses dumps a sample of 1,088 rows
       through the table window. Every row's new eligibility is still
       checked through its weight write.
   * - Flags in flops
     - The fired flags (two banks of 4,096 axons and two of 2,048 neurons)
       are 12,288 flops, each bank a variable of at most 4,096 bits, the
       largest array kept out of a macro.
   * - Mutant m87 waived
     - The mutant runs the register file's read-data loop once past the
       last counter. That pass selects a counter that does not exist, which
       reads as zero in two-state simulation and is undefined in four-state
       simulation and in synthesis. Every suite of the engine runs two-state
       from a random start, so no test can see the fault, and the undefined
       value rules out an equivalence proof. It is waived in the mutant
       table.
   * - Mutants m74 and m75 proved outside eqy
     - Both faults are equivalent only through an invariant that links the
       register file, the sequencer and the sweep, which eqy loses at its
       cut points. They are proved with SymbiYosys on the mutant instead
       (``make mutants-equiv``), with the taps, the trace unit and the
       writer cut.
