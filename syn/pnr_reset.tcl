# ============================================================================
# pnr_reset.tcl : time the reset from the clock tree step on
# ============================================================================

# Until the placement resize step buffers it, rst_n drives every control
# flop as one net. The cut on it is kept through floorplan and placement, so
# that their timing repair does not chase a recovery slack that no sizing can
# mend. From here on recovery and removal are timed and repaired at both
# corners, and the constraints written by this step and every later one
# carry no exception on rst_n.
set sta_recovery_removal_checks_enabled 1
unset_path_exceptions -from [get_ports rst_n]

set reset_paths [find_timing_paths -from [get_ports rst_n] -path_delay min_max]
if {[llength $reset_paths] == 0} {
  error "no timed path from rst_n after the cut was taken back"
}
