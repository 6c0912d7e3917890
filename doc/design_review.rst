==========================================
Phoebe-SNN: design review
==========================================

.. sectnum::

Neuron engine
=============

The plan of the block was reviewed against the requirements before any RTL
was written, by working concrete cases through it: operations that meet on
the same state, full queues, errors and resets in mid-operation, and the
budgets. The RTL was later reviewed in the same way ahead of layout (rows 9
to 14), and row 15 was found by reasoning while the accumulation proof was
written. Each fault that could be shown with a failing case is listed below
with the fix made and the test or run that covers it.

.. list-table::
   :header-rows: 1
   :widths: 4 36 12 26 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - 1
     - Events tagged N with delay 16 arrive before or during phase N. A
       small first-in first-out buffer for such charge fills within about
       20 cycles and waits for the clear pointer, the bank queue fills and
       the crossbar stops every bank. A 256-entry delay-16 list on the last
       neuron runs at about 0.44 per cycle.
     - target missed, mesh stalled
     - Each bank has a 17th macro, the wrap stage. Early delay-16 charge
       accumulates there without waiting, and each Clear moves the stage
       word into the slot.
     - ``top_step``: ``step_delay16_wrap``; ``top_perf``:
       ``perf_phase_delay16``
   * - 2
     - Tag N-1 with delay 1 and tag N with delay 16 on one neuron share slot
       N mod 16 and sit next to each other in a bank queue. Combining on slot
       and neuron alone merges them, so the delay-16 weight is read 16 steps
       early, or the merged operation is held and the drain never ends.
     - data corruption or hang
     - Combining requires the same slot, neuron and epoch, which implies the
       same due step.
     - ``unit_ring_bank``: ``test_adjacent_epoch_pairs``; ``top_accum``:
       ``accum_epoch_pair_backlog``; ``top_step``:
       ``step_case_s2_epoch_pair``
   * - 3
     - After phase N a contribution tagged N+1 with delay 16 arrives. A
       release rule left over from phase N lets it into slot N+1 at once, and
       phase N+1 reads it 16 steps early.
     - data corruption
     - Classification uses N as it is now and the bank's clear pointer,
       which returns to zero when N increments.
     - ``top_step``: ``step_next_tag_delay16``; ``unit_ring_bank``:
       ``test_clear_and_stage``
   * - 4
     - Ring clear is written in mid-phase or with contributions in the
       read-modify-write pipeline. The sweep starves the lanes of charge or
       freezes an accumulate that then writes stale charge after the sweep,
       or drops it so that the epoch counter never reaches zero.
     - data corruption or hang
     - Ring clear acts only while disabled, not stepping and with the
       datapath empty, and is otherwise ignored with a sticky error flag.
     - ``top_errors``: ``test_ring_clear_refused``; ``top_step``:
       ``step_case_ring_clear_alignment``
   * - 5
     - A step in which no neuron fires has no last spike, so a step_done
       defined as following the last spike never rises.
     - hang
     - step_done rises when the phase has finished, the spike map has been
       scanned and the output FIFO is empty.
     - ``top_step``: ``step_quiet_and_busy_egress``
   * - 6
     - Clear takes the bank's single issue slot one cycle in four.
       Accumulation during a phase falls to 3 per cycle, and a hot neuron
       gets about 0.8 per cycle during a phase.
     - target missed
     - Clear issues beside the accumulate lane, and an accumulate waits one
       cycle only when it is issued in the same cycle to the same macro.
     - ``top_perf``: ``perf_phase_random_targets``,
       ``perf_phase_hot_neuron``
   * - 7
     - A ring read burst during a phase takes every bank issue slot because
       the debug read outranks accumulate, against the one-in-eight rule of
       the table port.
     - target missed while the table port is busy
     - Debug read ranks below accumulate, with one guaranteed issue cycle in
       eight.
     - ``top_step``: ``step_ring_read_in_phase``; ``unit_ring_bank``:
       ``test_ring_reads``
   * - 8
     - A profile takes two APB writes and its threshold straddles bit 32.
       A phase that starts between the two writes runs with a threshold of
       0 on that profile, and a write during a phase splits the neurons
       between old and new values.
     - data corruption
     - The low word is held in a staging register and the whole profile is
       committed by the high write. A commit that falls inside a phase waits
       for its end, and the next phase waits for the commit.
     - ``top_regs``: ``test_profile_commit_atomic``
   * - 9
     - A ring read request leaves the table port's arbiter, decides the
       bank's read grant and accumulate issue, and sets the router's head
       registers through the pop count in the same cycle. The path spans
       three units with about 50 ps to spare before layout wires.
     - timing
     - Each bank takes the request into a two-entry read buffer, so the
       grant comes from buffer room and the issue decision sees bank flops
       only. The oldest read still issues within eight cycles, and a
       one-beat ring read returns its data within 17 cycles of its address.
     - ``make synth``; ``unit_ring_bank``: ``test_ring_reads``; ``top_step``:
       ``step_ring_read_latency``; ring bank checker
       ``a_issue_within_eight``
   * - 10
     - A STEP write passes from the register file through the sequencer's
       bypass into the ingress, the banks and the egress in one cycle, and
       the sequencer state reaches the router through the bank's issue
       decision.
     - timing
     - N is loaded from its register only, so every unit sees the written
       value in the same later cycle, which the specification states. A
       STEP read right after the write returns the written value.
     - ``make synth``; ``top_step``: ``step_write_boundary``; ``top_regs``:
       ``test_step_write``; step proof ``a_step_write_lands``
   * - 11
     - ``s_axis_evt_tready`` and the AXI4 readies are gated with ``rst_n``,
       so output ports are combinational functions of the asynchronous
       reset and the constraints must cut those paths.
     - timing, reset
     - Every ready comes from a flop that is low in reset and is set by the
       first clock edge after it. A transfer offered in the first cycle
       after reset waits one cycle and completes normally.
     - ``top_reset``, ``top_reset_x``: ``test_first_cycle_after_reset``,
       ``test_reset_in_first_cycle``; ``make pnr`` (reset timed, no cut on
       ``rst_n``)
   * - 12
     - An APB write whose setup phase falls in reset completes after reset
       with PSLVERR low and stale PRDATA and has no effect, so software is
       told that the write happened.
     - lost write
     - Such an access phase is answered with PSLVERR high and PRDATA zero,
       and has no effect.
     - ``top_reset``: ``test_reset_apb_write_held``,
       ``test_reset_apb_read_held``, ``test_reset_apb_commit_held``
   * - 13
     - Two RTL files differ from the formatter's output, and no check finds
       it.
     - style
     - Every SystemVerilog file is formatted, and ``make lint`` fails on a
       file out of format.
     - ``make lint``
   * - 14
     - A result in the README has no make target beside its figure.
     - documentation
     - The target is named.
     - not applicable
   * - 15
     - A STEP write of N+2 while a delay-16 contribution tagged N is in
       flight. Its epoch matches the parity of N+2, so the bank sends it to
       the wrap stage, and the next phase moves it into slot (N+2) mod 16
       instead of slot N mod 16. Any STEP write with traffic in flight can
       move charge to another step in the same way.
     - data corruption
     - A STEP write is taken only with no step in progress and both
       in-flight counters empty, counting an event accepted in the cycle
       after the write. Otherwise it is refused with ERROR.STEP_WRITE.
     - step proof ``a_step_write_quiet``, ``a_step_write_refused``;
       ``top_regs`` and ``top_step`` STEP write tests

Points worked through and found sound
-------------------------------------

The reviewers also worked through the forwarding depth for the five-stage
pipeline, the epoch counter races at acceptance, lookup and retirement, the
tag window across the increment of N, the absence of a drain deadlock, order
per neuron and slot through the packing of two lists in flight, the Clear
cadence against the lockstep lanes, the 560-cycle phase budget, the striped
fetch rate, the macro port counts and the timing of the forward, add and
clamp loop, and found no fault in them.

Mesh spike router
=================

The router's plan was reviewed in the same way before its RTL was written,
against the requirements, the plan and the neuron engine's timestep
protocol, looking for faults in ordinary operation, at limits and at mode
changes, and against the budgets. Rows R1 to R6 are those findings. The RTL
was then read against the specification before the top-level suites were
complete (rows R7 to R12), and row R13 was found by the mesh testbench.
Rows R14 and R15 were open faults closed for the router's release, row
R16 was found by reading the RTL of the R15 fix, and row R17 by measuring
the barrier at the default mesh size after the release.
Tests named below are in the suites of ``dv/suites``, and the protocol model
is run by ``make model``.

.. list-table::
   :header-rows: 1
   :widths: 5 37 11 25 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - R1
     - Tile A lowers ``step_done`` and inserts marker(S) while tile B is
       still in phase S. Barrier S - 1 is complete and S has not moved, so A
       raises ``step_req`` again at once, its tile runs step S + 1, B's step
       S events reach it late and are dropped, and A later inserts a second
       marker(S). Clearing and setting RUN during a barrier does the same.
     - contract violation, events dropped
     - An ARMED flag, set by reset, a STEP write and barrier completion and
       cleared when a step starts. RUN and STOP only gate the start.
     - ``mesh_grid``: ``grid_slow_tile`` (no ``step_req`` of S + 1 before
       the last ``step_done`` of S, checked after every run);
       ``mesh_modes``: ``modes_run_pause``; protocol model
   * - R2
     - TILE_EN is cleared while the tile is in phase S. Marker(S) is
       inserted at once, the tile's remaining step S spikes travel behind it,
       are held at every router and reach their tiles after step S + 1
       events, so they are dropped as late.
     - data loss
     - TILE_EN is sampled when a step starts and may change only while RUN
       is clear and the handshake idle. Otherwise the write is refused with
       PSLVERR.
     - ``mesh_modes``: ``modes_tile_en_refused``, ``modes_tile_disable``;
       ``mesh_errors``: ``apb_tile_en_change_refused``
   * - R3
     - Router A is still at S because its tile takes events slowly, while
       neighbour B has completed barrier S and sends marker(S + 1). A rule
       that drops every marker whose step is not S throws it away, and
       barrier S + 1 hangs across the mesh.
     - hang
     - A marker's step is compared only at the head of an input that is not
       holding, so marker(S + 1) waits behind the hold.
     - ``mesh_grid``: ``grid_slow_tile``; ``mesh_router``:
       ``mesh_barrier_hold``; protocol model; proofs ``mesh_hold`` and
       ``mesh_flow`` (marker order)
   * - R4
     - An unused tile (TILE_EN clear, its engine in reset) never takes
       events. Its ejection queue fills, every head that includes the local
       part keeps its slot, credits run out upstream and the mesh stalls.
       Marker(S) never reaches the ejection head, so the barrier hangs.
     - hang
     - With TILE_EN clear, ejection sinks events (counted) and consumes
       markers without offering anything.
     - ``mesh_modes``: ``modes_unused_tile``; ``mesh_router``:
       ``mesh_tile_disabled_sinks``
   * - R5
     - A four-entry link buffer against a credit round trip of five to six
       cycles gives 0.67 to 0.8 flits per cycle on every link, missing the
       0.98 and 0.95 targets.
     - target missed
     - Link inputs hold 8 entries against a six-cycle loop, which the
       specification states cycle by cycle. The link models return credits
       with that latency.
     - ``mesh_perf``: ``perf_five_streams``; ``mesh_grid``:
       ``grid_hop_throughput``; proof ``mesh_credit``
   * - R6
     - After a reset of one router, recovery by a STEP write releases holds
       but leaves buffers full. Stale step S + 1 flits reach tiles whose
       STEP is being written, and a stale marker(S + 1) counts as seen
       before the rerun's events arrive.
     - contract violation after a reset alone
     - CTRL.FLUSH, a level that discards every flit taken, empties buffers
       and queues, clears barrier state and shows EMPTY. Recovery flushes
       every router and waits for EMPTY before writing STEP.
     - ``mesh_reset``: ``reset_corner``, ``reset_edge``, ``reset_centre``;
       ``mesh_modes``: ``modes_flush_recovery``
   * - R7
     - A marker arrives on a link with a non-zero mask outside the input's
       subtree. The input flags ERROR.ROUTE for it, although a marker's
       axon and mask are ignored.
     - wrong error
     - The route check applies to event flits only, and a marker's axon and
       mask are cleared at the buffer write.
     - ``mesh_errors``, ``mesh_errors_small``:
       ``route_marker_mask_ignored``
   * - R8
     - A STEP write while a barrier wave is in flight (RUN and BUSY clear)
       leaves marker(S_old) in the ejection queue. Its consumption marks the
       local output as sent for the new S, so barrier S_new completes with
       step S_new events still buffered and ``step_req`` of S_new + 1 rises
       early.
     - contract violation
     - The local sent flag is set only by a consumed marker whose step
       equals S. A stale marker is consumed and ignored.
     - barrier checker ``a_stale_marker_ignored``; ``mesh_modes``:
       ``modes_step_mismatch``
   * - R9
     - PREADY follows PSEL and PENABLE in the access cycle of a register
       access, a path from the APB inputs to an output.
     - port timing
     - PREADY comes from a flop set in the setup phase of a register access
       or at the completion of a table access.
     - ``mesh_regs``: ``regs_wait_states_under_traffic``; register checker
       ``a_ready_one_cycle``
   * - R10
     - A flit granted in the cycle in which a neighbour's reset begins is
       sent in the next cycle, with the registered live level already low,
       and counted.
     - specification mismatch
     - The output valid is gated by the registered live level.
     - ``mesh_router``: ``mesh_neighbour_reset``; output checker
       ``a_silent_to_dead_receiver``
   * - R11
     - Counter and barrier pulses ran from one unit through a second into a
       third (injection flit queue, local input route check and a 32-bit
       counter add at 46 ps of slack; a link input's live flop through the
       switch and the ejection bypass into a counter).
     - timing
     - Every pulse into the register file or the barrier leaves a flop in
       its own unit, the local copy is registered on entry to ejection and
       the dead route check of the local input is removed.
     - ``make synth-mesh``
   * - R12
     - Several control flops were not reset (table request fields, PRDATA,
       injection marker and pair flags), so their value after reset was
       undefined.
     - robustness
     - Every control flop is reset.
     - ``mesh_router``: ``mesh_first_cycle_after_reset``; every suite runs
       from a random initial state
   * - R13
     - A neighbour returns a credit pulse in the first cycle after the
       router's reset. The output's credit flop takes it after the live level
       has been registered high, so the counter reaches 9 and the output
       sends a ninth flit into a full buffer.
     - data loss at the neighbour
     - A credit pulse is taken only while the receiver was already seen
       live, as the specification states for the first cycle after reset.
     - ``mesh_router``: ``mesh_stray_credit_not_live``; output checker
   * - R14
     - A beat waits on ``m_axis_evt_tready`` when software clears TILE_EN
       or sets FLUSH. The ejection unit withdraws it, so ``m_axis_evt_tvalid``
       falls before the handshake, which AXI4-Stream forbids, and a tile
       that samples the beat late sees a transfer that never completes.
     - port protocol
     - The event port register is emptied only by its handshake or a reset.
       With TILE_EN clear, events behind it are sunk and markers consumed
       around it, so the barrier never waits on a tile whose ready stays low.
       STATUS.EVT_WAITING shows the beat, and EMPTY counts it only while
       TILE_EN is set.
     - ``mesh_modes``: ``modes_tile_disable_beat_waiting``,
       ``modes_flush_beat_waiting``, ``modes_blocked_tile_disabled``;
       ``mesh_regs``: ``regs_status_evt_waiting``; stream rule in the
       ejection and top-level checkers and on every tile of the mesh
       testbenches, with no waiver
   * - R15
     - A STEP write that keeps S is taken while marker(S) waits in the
       ejection queue behind a beat the tile has not taken. The marker is
       consumed after the write, counts as sent for the written step, and
       completes its barrier before that step's events have been delivered.
     - contract violation
     - A STEP write is taken only while STATUS.EMPTY is set, besides RUN and
       BUSY clear, so no marker of the old step can be left in an input
       buffer or the ejection queue.
     - ``mesh_errors``, ``mesh_errors_small``:
       ``apb_step_write_marker_waiting`` (fails on the earlier RTL),
       ``apb_step_write_not_empty``
   * - R16
     - With the R15 fix, a STEP write that keeps S, set up in the cycle
       after the last input feeding the local output took marker(S), finds
       the router empty and is taken. The switch sends marker(S) into
       ejection one cycle later, and its consumption sets the local sent
       flag of the new barrier.
     - contract violation
     - The local sent flag is set only by a marker that the local output
       sent since the last completion, STEP write or FLUSH.
     - ``mesh_errors``, ``mesh_errors_small``:
       ``apb_step_write_marker_in_flight`` (fails on the earlier RTL);
       barrier checker ``a_local_sent_after_issue``; proof ``mesh_barrier``
       (fails on the earlier RTL)
   * - R17
     - On an idle 8 by 8 mesh a barrier takes 84 cycles against the bound of
       80. A marker crosses a router in 5 cycles, against 4 a hop in the
       bound, because the input's hold flag and the output's marker request
       flop stand in series. The constant of the bound hides the extra
       cycle on the 4 by 4 mesh that the suites measured.
     - target missed
     - An input pulses ``input_barrier_take`` in the cycle it takes
       marker(S), and the barrier counts the pulse as seen, so the request
       rises with the hold. The hop is 4 cycles and the idle barrier
       ``4 * (MESH_X + MESH_Y) + 5`` cycles.
     - ``mesh_grid8``: ``grid_barrier_idle`` (fails on the earlier RTL);
       barrier checker ``a_request_in_one_cycle``,
       ``a_request_feeders_held``; proof ``mesh_hold``

Plasticity engine
=================

The plasticity engine's plan was reviewed before its RTL was written, against
the requirements, the plan and the interfaces of the neuron engine that it
uses (the event and spike beats, the step handshake and barrier contract, the
AXI4 table port and the synapse slot). Cases were worked through it in
ordinary operation, at limits, with errors, resets and mode changes, and
against the budgets. Each fault that could be shown with a failing case is
listed below with the fix made in the plan and the test or run that covers
it. Tests named below are in the suites of ``dv/suites``.

.. list-table::
   :header-rows: 1
   :widths: 4 36 12 26 22

   * - #
     - Failing case
     - Severity
     - Fix
     - Covered by
   * - P1
     - In a tile, the neuron engine's ingress is full at ``step_req`` for
       step N and its last events tagged N-1 are still offered. A tap that
       sees beats only at the neuron engine's handshake ends its drain early
       and then drops those events as late, so flags, traces and eligibility
       miss them on every loaded step.
     - data loss
     - The taps are always ready, and in a tile they are fed by a broadcast
       that hands each beat to the engine in the first cycle it is offered.
       The barrier contract's "offered before ``step_req``" then makes the
       taps complete at the drain.
     - ``plast_tile``: ``tile_learning``, ``tile_learning_step_wrap``;
       ``plast_errors``: ``late_beats_around_request``; ``plast_random``:
       ``random_steps_joint_writes``, ``random_steps_all_channels``
   * - P2
     - With 16 updates in flight held from AR to B, a read latency of 16
       cycles gives at most 16 / 19 = 0.84 updates a cycle, below the 0.9
       target.
     - target missed
     - Reads in flight (16) and writes awaiting their response (16) are
       counted apart, so a read's slot is freed when its data returns.
     - ``plast_perf``: ``perf_updates``
   * - P3
     - ``step_done`` waits for every write response. Through the neuron
       engine's table port (one access in eight guaranteed, three accesses
       per update) a learning step of 16,384 updates holds the whole mesh's
       barrier for about 400,000 cycles.
     - barrier stalled
     - ``step_done`` rises after the trace pass, and writes of step N do not
       hold it. The first read of step N+1 waits for the last write response
       of step N.
     - ``plast_modes``: ``writes_outstanding_at_done``; ``plast_tile``
       reports the tile step time
   * - P4
     - Flags are set in step 10, ENABLE is cleared, step 11 is answered at
       once without a trace pass, ENABLE is set and beats of step 12 go to
       the same bank. Step 13 sees the stale flag of step 10 as activity of
       step 12. A STEP write leaves the same kind of stale flags.
     - data corruption
     - Every answered step clears bank P mod 2 before ``step_done``, and a
       STEP write clears both banks.
     - ``plast_modes``: ``enable_stale_flags``,
       ``step_write_clears_both_banks``
   * - P5
     - The engine is reset alone with reads outstanding. The old data of
       slot i1 is taken as the answer for slot j, which is written with slot
       i1's target and delay. With an AW taken and its W not yet sent, the
       next W pairs with the old AW, every later write lands one behind and
       the last B never returns.
     - data corruption, hang
     - The AXI4 master port is on its own reset, ``axi_rst_n``, shared with
       the memory side. A reset of the engine alone finishes every transfer
       that has started and discards stale R and B beats. A reset of the
       port with the memory drops the updates in flight with
       ERROR.BUS_RESET.
     - ``plast_reset``: ``engine_reset_reads_outstanding``,
       ``engine_reset_write_half_done``, ``port_reset_mid_step``,
       ``first_cycle_after_engine_reset``, ``first_cycle_after_port_reset``;
       AXI4 rules in the top-level and writer checkers, with no waiver
