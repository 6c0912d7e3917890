# ============================================================================
# control_cover.py : cover points of the register, reset and error suites
# ============================================================================

from cocotb_coverage.coverage import CoverPoint, coverage_db

# ============================================================================
# Bins
# ============================================================================
ERROR_CASES = (
    "late_after_tag_n",
    "late_after_drain",
    "late_window_reopened",
    "out_of_window_ahead",
    "out_of_window_behind",
    "list_length_zero",
    "eol_missing",
    "eol_early",
    "eol_missing_and_early",
    "list_wraps",
    "step_req_drop_unacted",
    "step_req_drop_drain",
    "step_req_drop_phase",
    "step_req_drop_egress",
    "step_req_rise_while_done",
    "ring_clear_enabled",
    "ring_clear_stepping",
    "ring_clear_queued",
    "ring_clear_pipeline",
    "step_write_drain",
    "step_write_phase",
    "step_write_done",
    "step_write_in_flight_list",
    "step_write_in_flight_queue",
    "step_write_in_flight_event",
    "axi_ring_write",
    "axi_wrap_length",
    "axi_wrap_unaligned",
    "axi_reserved_burst",
    "axi_size_above_bus",
    "axi_decerr_gap_0x04000",
    "axi_decerr_gap_0x14000",
    "axi_decerr_gap_0x30000",
    "axi_decerr_gap_0x80000",
    "apb_unmapped_read",
    "apb_unmapped_write",
)

REGISTER_CHECKS = (
    "ID.reset",
    "CTRL.reset",
    "STATUS.reset",
    "ERROR.reset",
    "STEP.reset",
    "PHASE_CYCLES.reset",
    "CNT.reset",
    "PROFILE.reset",
    "ID.write_ignored",
    "STATUS.write_ignored",
    "PHASE_CYCLES.write_ignored",
    "CNT.write_ignored",
    "reserved_bits_zero",
    "address_low_bits_ignored",
    "no_wait_states",
    "CTRL.ENABLE.rw",
    "CTRL.RING_CLEAR.accepted",
    "CTRL.RING_CLEAR.refused",
    "CTRL.COUNTER_CLEAR",
    "CTRL.w1_reads_zero",
    "STATUS.IDLE",
    "STATUS.SWEEP_BUSY",
    "STATUS.STEPPING",
    "STATUS.PHASE",
    "STATUS.PROFILE_PENDING",
    "ERROR.LATE",
    "ERROR.OUT_OF_WINDOW",
    "ERROR.LIST_ERROR",
    "ERROR.RING_CLEAR",
    "ERROR.STEP_WRITE",
    "ERROR.STEP_PROTOCOL",
    "ERROR.w1c_single",
    "ERROR.w1c_zero_keeps",
    "STEP.rw_idle",
    "STEP.rw_request_waiting",
    "STEP.refused",
    "PHASE_CYCLES.bracketed",
    "PROFILE_LO.rw",
    "PROFILE_HI.rw",
    "PROFILE.staging_shared",
    "PROFILE.lo_alone_keeps",
    "PROFILE.commit_before_phase",
    "PROFILE.commit_in_phase",
    "PROFILE.commit_raced",
    "PROFILE.second_commit_held",
    "CNT_ACCEPTED.counts",
    "CNT_LATE.counts",
    "CNT_OUT_OF_WINDOW.counts",
    "CNT_RETIRED.counts",
    "CNT_RETIRED.several_per_cycle",
    "CNT_RETIRED.four_per_cycle",
    "CNT_SPIKES.counts",
    "CNT_STEPS.counts",
    "CNT_LIST_ERRORS.counts",
)

RESET_POINTS = (
    "accumulation",
    "phase",
    "axi_write_burst",
    "axi_read_burst",
    "apb_setup",
    "apb_access",
    "step_request",
    "step_drain",
    "step_phase",
    "step_done_high",
    "step_req_dropped",
    "egress_backpressure",
    "first_cycle_event",
    "first_cycle_axi_write",
    "first_cycle_axi_read",
    "first_cycle_ring_read",
    "first_cycle_apb_read",
    "first_cycle_apb_write",
    "first_cycle_step_req",
    "first_cycle_offer_through_reset",
    "first_cycle_offer_at_release",
    "apb_write_setup_in_reset",
    "apb_read_setup_in_reset",
    "apb_access_phase_in_reset",
    "apb_write_waiting_at_reset",
    "apb_read_waiting_at_reset",
    "apb_commit_held_at_reset",
    "reset_in_first_cycle",
    "apb_access_after_cut",
)

SUITE_POINTS = {
    "regs": ("control.register",),
    "errors": ("control.error",),
    "reset": ("control.reset",),
}


# ============================================================================
# Sample functions
# ============================================================================
@CoverPoint("control.error", xf=lambda name: name, bins=list(ERROR_CASES))
def cover_case(name):
    pass


@CoverPoint("control.register", xf=lambda name: name, bins=list(REGISTER_CHECKS))
def cover_check(name):
    pass


@CoverPoint("control.reset", xf=lambda name: name, bins=list(RESET_POINTS))
def cover_reset(name):
    pass


# ============================================================================
# Report
# ============================================================================
def report(log, suite):
    """Log every bin of the suite's points. Returns the bins never hit."""
    missing = []
    for name in SUITE_POINTS[suite]:
        point = coverage_db[name]
        log.info("cover %s: %d of %d bins", name, point.coverage, point.size)
        for bin_name, hits in point.detailed_coverage.items():
            log.info("  %-34s %6d", bin_name, hits)
            if hits == 0:
                missing.append(f"{name}.{bin_name}")
    return missing
