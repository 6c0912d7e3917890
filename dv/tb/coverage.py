# ============================================================================
# coverage.py : cover points of the top-level tests
# ============================================================================

import os
from pathlib import Path

from cocotb_coverage.coverage import CoverPoint, coverage_db

# ============================================================================
# Bins
# ============================================================================
CORNER_CASES = (
    "back_to_back_one_neuron",
    "delay16_onto_cleared_slot",
    "charge_saturates_high",
    "charge_saturates_low",
    "tag_n_during_step",
    "threshold_in_refractory",
    "membrane_saturates_high",
    "membrane_saturates_low",
)

ERROR_ROWS = (
    "late",
    "out_of_window",
    "list_length_zero",
    "eol_missing",
    "eol_early",
    "list_wraps",
    "step_req_early_drop",
    "step_req_while_done",
    "ring_clear_refused",
    "step_write_while_stepping",
    "step_write_in_flight",
    "axi_ring_write",
    "axi_unmapped",
    "apb_unmapped",
)

REGISTER_FIELDS = (
    "CTRL.ENABLE",
    "CTRL.RING_CLEAR",
    "CTRL.COUNTER_CLEAR",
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
    "ID",
    "STEP",
    "PHASE_CYCLES",
    "CNT_ACCEPTED",
    "CNT_LATE",
    "CNT_OUT_OF_WINDOW",
    "CNT_RETIRED",
    "CNT_SPIKES",
    "CNT_STEPS",
    "CNT_LIST_ERRORS",
    "PROFILE_LO",
    "PROFILE_HI",
)

TRAFFIC = (
    "list_alignment_0",
    "list_alignment_1",
    "list_alignment_2",
    "list_alignment_3",
    "list_length_max",
    "quiet_step",
    "step_with_spikes",
    "egress_backpressure",
    "ring_read_in_phase",
    "ring_read_in_accumulation",
    "ring_read_in_sweep",
    "profile_commit_pending",
    "reset_mid_traffic",
)


# ============================================================================
# Sample functions
# ============================================================================
@CoverPoint("top.corner", xf=lambda name: name, bins=list(CORNER_CASES))
def cover_corner(name):
    pass


@CoverPoint("top.error", xf=lambda name: name, bins=list(ERROR_ROWS))
def cover_error(name):
    pass


@CoverPoint("top.register", xf=lambda name: name, bins=list(REGISTER_FIELDS))
def cover_register(name):
    pass


@CoverPoint("top.traffic", xf=lambda name: name, bins=list(TRAFFIC))
def cover_traffic(name):
    pass


def cover_status(value, fields):
    for name, mask in fields.items():
        if value & mask:
            cover_register(f"STATUS.{name}")


def cover_error_flags(value, fields):
    for name, mask in fields.items():
        if value & mask:
            cover_register(f"ERROR.{name}")


# ============================================================================
# Report
# ============================================================================
def export(log):
    """Write the cover points beside the results file of the run."""
    results = os.environ.get("COCOTB_RESULTS_FILE")
    folder = Path(results).parent if results else Path("build") / "coverage"
    folder.mkdir(parents=True, exist_ok=True)
    coverage_db.export_to_xml(filename=str(folder / "cover_points.xml"))
    for name in ("top.corner", "top.error", "top.register", "top.traffic"):
        point = coverage_db[name]
        missing = [str(bin_name) for bin_name, hits in point.detailed_coverage.items() if hits == 0]
        log.info(
            "cover %-14s %3d of %3d bins, missing: %s", name, point.coverage, point.size, ", ".join(missing) or "none"
        )
