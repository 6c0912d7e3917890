# ============================================================================
# pnr_figures.tcl : routed figures by corner, for the layout report
# ============================================================================

# The flow sources this file within a proc, so the report channel is global
set ::pnr_figures [open $::env(REPORTS_DIR)/6_pnr_figures.rpt w]

proc put_figure {name value} {
  puts $::pnr_figures [format "%-28s %s" $name $value]
}

# Worst slack and total negative slack of one corner
proc corner_slack {corner delay args} {
  set worst {}
  set total 0.0
  set paths [find_timing_paths -corner $corner -path_delay $delay \
      -group_path_count 1000000 -endpoint_path_count 1 {*}$args]
  foreach path $paths {
    set slack [get_property $path slack]
    if {$worst eq {} || $slack < $worst} {
      set worst $slack
    }
    if {$slack < 0} {
      set total [expr {$total + $slack}]
    }
  }
  if {$worst eq {}} {
    return [list none none]
  }
  return [list [format %.1f $worst] [format %.1f $total]]
}

# ============================================================================
# Timing
# ============================================================================
set sta_recovery_removal_checks_enabled 1

foreach corner $::env(CORNERS) {
  lassign [corner_slack $corner max] worst total
  put_figure setup_wns_$corner $worst
  put_figure setup_tns_$corner $total
  lassign [corner_slack $corner min] worst total
  put_figure hold_wns_$corner $worst
  put_figure hold_tns_$corner $total
  lassign [corner_slack $corner max -from [get_ports rst_n]] worst total
  put_figure reset_max_wns_$corner $worst
  lassign [corner_slack $corner min -from [get_ports rst_n]] worst total
  put_figure reset_min_wns_$corner $worst
}

# ============================================================================
# Wiring
# ============================================================================
set block [ord::get_db_block]
set unrouted 0
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$terminals > 1 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
put_figure unrouted_nets $unrouted

# ============================================================================
# Cells and area
# ============================================================================
set physical_only [find_physical_only_masters]
set cells 0
set macros 0
set cell_area 0
set macro_area 0
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set area [expr {[$master getWidth] * [$master getHeight]}]
  if {[$master isBlock]} {
    incr macros
    set macro_area [expr {$macro_area + $area}]
  } elseif {[$master getName] ni $physical_only} {
    incr cells
    set cell_area [expr {$cell_area + $area}]
  }
}

# Registers are flops and latches, without the macros
set registers 0
foreach register [all_registers -cells] {
  if {![string match fake* [get_property $register ref_name]]} {
    incr registers
  }
}

set dbu [expr {double([[ord::get_db_tech] getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set core_area [expr {[$core dx] * [$core dy] / $dbu / $dbu}]
set cell_area [expr {$cell_area / $dbu / $dbu}]
set macro_area [expr {$macro_area / $dbu / $dbu}]

put_figure cells $cells
put_figure registers $registers
put_figure macros $macros
put_figure core_area_um2 [format %.0f $core_area]
put_figure cell_area_um2 [format %.0f $cell_area]
put_figure macro_area_um2 [format %.0f $macro_area]
put_figure utilization_pct [format %.1f [expr {100.0 * ($cell_area + $macro_area) / $core_area}]]
put_figure cell_density_pct [format %.1f [expr {100.0 * $cell_area / ($core_area - $macro_area)}]]

close $::pnr_figures
