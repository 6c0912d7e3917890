Register file
=============

The register file (``pb_regs``) is the APB3 slave of the block. It holds the
control bits, the sticky error flags, the event counters, the length of the
last phase and the 16 neuron profiles, and it passes the status of the
sequencer through to software. All outputs to the APB port and to the
sequencer come from flops.

APB timing
----------

The address is decoded in the setup phase. Read data, the error answer and
the write target (CTRL, STEP, ERROR, PROFILE_LO, PROFILE_HI and the profile
index) are registered there, so PRDATA and PSLVERR are flops in the access
phase and a write in the access phase needs only PENABLE, PREADY and PWDATA.
A read therefore returns the value of the register in the setup cycle. A write
takes effect at the end of the access cycle in which PREADY is high, and the
register shows the new value from the next cycle. Unmapped addresses answer
with PSLVERR, a read of them returns zero, and a write to them has no effect.

PREADY is the AND of a flop that reset clears and the first edge after reset
sets, and the inverse of a PROFILE_HI write waiting on a pending commit. It
is low in an access phase only for such a write and in the first cycle after
reset. A transfer whose setup phase is in the first cycle after reset
completes without a wait state.

An access phase in the first cycle after reset has its setup phase in reset,
or was waiting when reset arrived, so the block never decoded it. The decode
flops take such a cycle as a setup of an unmapped address with no write
target, and the access completes in the second cycle with PSLVERR high, PRDATA
zero and no effect.

Control and status
------------------

A CTRL write updates ENABLE and, when bit 1 is set, raises
``regs_seq_ring_clear`` for one cycle. Both are flops loaded by the same
write, so the pulse and the new ENABLE value reach the sequencer in the same
cycle, and the sequencer decides on the ring clear with that ENABLE. A STEP
write raises ``regs_seq_step_wr`` for one cycle with the written value on
``regs_seq_step_wdata``. The sequencer decides whether the write is taken,
and STEP reads return ``seq_regs_step``. The sequencer loads N one cycle after
the pulse, so a STEP read set up in the pulse cycle of a taken write
(``seq_regs_step_wr_taken`` high) returns ``regs_seq_step_wdata`` instead.
STATUS is built from the sequencer levels and the pending flag of the profile
logic, and PHASE_CYCLES is loaded when ``seq_regs_phase_cycles_valid`` is
high.

Error flags
-----------

Each flag is set by a one-cycle pulse from the unit that detects the error and
cleared by writing one to it. A pulse in the same cycle as the clearing write
leaves the flag set, so no error is lost. The sources are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Flag
     - Source pulse
   * - LATE
     - ``ingress_regs_late``
   * - OUT_OF_WINDOW
     - ``ingress_regs_out_of_window``
   * - LIST_ERROR
     - ``fetch_regs_list_error``
   * - RING_CLEAR
     - ``seq_regs_ring_clear_err``
   * - STEP_WRITE
     - ``seq_regs_step_wr_err``
   * - STEP_PROTOCOL
     - ``seq_regs_step_req_err``

Counters
--------

The seven counters are 32 bits wide and wrap. Each adds the number of events
reported in a cycle, so several events in one cycle are all counted. The
increments are listed below.

.. list-table::
   :header-rows: 1
   :widths: 30 70

   * - Counter
     - Increment per cycle
   * - CNT_ACCEPTED
     - ``ingress_regs_accepted`` (0 or 1)
   * - CNT_LATE
     - ``ingress_regs_late`` (0 or 1)
   * - CNT_OUT_OF_WINDOW
     - ``ingress_regs_out_of_window`` (0 or 1)
   * - CNT_RETIRED
     - ``seq_regs_retired`` (0 to 32, summed over banks and epochs)
   * - CNT_SPIKES
     - ``egress_regs_spike`` (0 or 1)
   * - CNT_STEPS
     - ``seq_regs_step_done``, one pulse per rising edge of ``step_done``
   * - CNT_LIST_ERRORS
     - ``fetch_regs_list_error`` (0 or 1)

COUNTER_CLEAR sets every counter to the increment of the cycle of the
clearing write, so an event that coincides with the clear is counted after it.

Profiles
--------

A PROFILE_LO write of any index fills one staging register. A PROFILE_HI
write of index ``k`` joins its 13 bits with the staging register into a 45-bit
profile. While ``seq_regs_phase_busy`` is low the profile is written to entry
``k`` at once. Otherwise the value and the index are parked, the pending flag
(STATUS.PROFILE_PENDING and ``regs_seq_profile_pending``) goes high, and the
parked value is written in the first cycle in which ``seq_regs_phase_busy`` is
low. The
sequencer does not start a phase while the pending flag is high, so every
neuron of a phase sees the same profiles. A PROFILE_LO write while a commit is
pending goes through, because the parked value is held apart from the staging
register. A second PROFILE_HI write while a commit is pending is held with
PREADY low and completes in the cycle after the parked value is written.

The 16 profiles drive ``regs_lane_profiles`` directly, and a profile read
returns the committed value.

Checker
-------

``pb_regs_chk`` checks the APB handshake (setup followed by access, address
and data held while PREADY is low, PREADY low in reset and in the first cycle
after it), that PREADY is low only for a PROFILE_HI write during a pending
commit or in the first cycle after reset, that an access whose setup it did
not sample completes in the second cycle with PSLVERR, zero PRDATA and no
write, that the ring clear and STEP write outputs are single-cycle
pulses, that a pending commit lands once the phase has ended and that the
profiles do not change during a phase. Each counter is compared with a shadow
register that adds every increment, and each error flag is checked to be set
by its pulse, kept until cleared and never set without a pulse. The two rules
of the APB master apply only to phases sampled out of reset, because the
master is not reset with the block and may finish an access that began in
reset.
