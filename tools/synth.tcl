# ============================================================================
# synth.tcl : gatesyn synthesis, timing reports and macro check
# ============================================================================

# ============================================================================
# Arguments
# ============================================================================
set options [dict create \
    -top        {} \
    -reset      {} \
    -filelists  {} \
    -defines    {} \
    -sdc        {} \
    -libs       {} \
    -macro_libs {} \
    -dont_use   {} \
    -macros     {} \
    -memory_max 4096 \
    -effort     medium \
    -threads    1 \
    -paths      10 \
    -stages     {} \
    -out        {}]

foreach {name value} $argv {
  if {![dict exists $options $name]} {
    error "unknown argument $name"
  }
  dict set options $name $value
}
dict for {name value} $options {
  if {$value eq {} && $name ni {-defines -dont_use -stages}} {
    error "argument $name is missing"
  }
  set [string range $name 1 end] $value
}
if {[llength $macros] % 3 != 0} {
  error "-macros takes triples of pattern, cell and count"
}
file mkdir $out

# File lists hold one path a line, relative to the current folder
proc read_filelist {path} {
  set channel [open $path r]
  set files {}
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq {} || [string match "#*" $line] || [string match "//*" $line]} {
      continue
    }
    if {[string index $line 0] in {- +}} {
      error "$path: option lines are not read: $line"
    }
    lappend files $line
  }
  close $channel
  return $files
}

set sources {}
foreach filelist $filelists {
  lappend sources {*}[read_filelist $filelist]
}

# ============================================================================
# Libraries and settings
# ============================================================================
set_thread_count $threads

# Standard cells first, because the first library sets the time unit
read_liberty -dont_use $dont_use {*}$libs
set cell_libraries [lmap library [get_libs *] {get_name $library}]
read_liberty {*}$macro_libs

set macro_cells {}
foreach library [get_libs *] {
  if {[get_name $library] ni $cell_libraries} {
    foreach cell [get_lib_cells [get_name $library]/*] {
      lappend macro_cells [get_name $cell]
    }
  }
}

set_memory_limit $memory_max
set_design_rules -same_polarity
set_reset_inputs $reset

set rtl_options [list -top $top -ignore_assertions]
foreach define $defines {
  lappend rtl_options -define $define
}
read_rtl {*}$rtl_options {*}$sources

read_sdc $sdc

# ============================================================================
# Synthesis
# ============================================================================
# The inner stages guide the equivalence check and leave the netlist as it is
set synthesize_options [list -effort $effort]
if {$stages ne {}} {
  file delete -force $stages
  lappend synthesize_options -stages $stages
}
synthesize {*}$synthesize_options

write_netlist $out/$top.v

# ============================================================================
# Reports
# ============================================================================
report_results                                 > $out/results.rpt
report_cell_usage -flat                        > $out/cells.rpt
report_memories                                > $out/memories.rpt
report_estimate -path_count 4                  > $out/estimate.rpt
report_checks -path_count $paths               > $out/paths.rpt
report_checks -path_count 100000 -format end   > $out/endpoints.rpt
report_check_types                             > $out/design_rules.rpt
write_register_record -declared                  $out/registers.tsv

# ============================================================================
# Slack by unit
# ============================================================================
# An endpoint belongs to the first instance on its path named u_*, and
# endpoints at output ports to the ports.
set endpoints [open $out/endpoints.rpt r]
array set unit_worst {}
array set unit_failing {}
array set unit_count {}
while {[gets $endpoints line] >= 0} {
  if {![regexp {^Endpoint (\S+), slack (\S+),} $line -> endpoint slack]} {
    continue
  }
  set unit ports
  foreach level [split $endpoint .] {
    if {[string match u_* $level]} {
      set unit $level
      break
    }
  }
  if {![info exists unit_count($unit)]} {
    set unit_count($unit) 0
    set unit_failing($unit) 0
    set unit_worst($unit) $slack
  }
  incr unit_count($unit)
  if {$slack < 0} {
    incr unit_failing($unit)
  }
  if {$slack < $unit_worst($unit)} {
    set unit_worst($unit) $slack
  }
}
close $endpoints

if {[array size unit_count] == 0} {
  error "no endpoint found in $out/endpoints.rpt"
}
set report [open $out/units.rpt w]
puts $report [format "%-20s %12s %10s %10s" unit "worst slack" endpoints failing]
foreach unit [lsort [array names unit_count]] {
  puts $report [format "%-20s %12.1f %10d %10d" \
      $unit $unit_worst($unit) $unit_count($unit) $unit_failing($unit)]
}
close $report

# ============================================================================
# Setup slack
# ============================================================================
# The netlist fails on a negative worst slack or on any failing endpoint, and
# on a design with nothing timed.
set timing_errors 0
set worst_setup [worst_slack -max]
if {$worst_setup >= 1e29} {
  puts stderr "setup slack: no path is timed"
  incr timing_errors
} elseif {$worst_setup < 0} {
  puts stderr [format "setup slack: worst %.1f is negative, see %s" $worst_setup $out/paths.rpt]
  incr timing_errors
}
foreach unit [lsort [array names unit_failing]] {
  if {$unit_failing($unit) > 0} {
    puts stderr "setup slack: $unit_failing($unit) failing endpoints in $unit, see $out/units.rpt"
    incr timing_errors
  }
}

# ============================================================================
# Flop arrays
# ============================================================================
# The memory limit stops only arrays that are read as memories. An array that
# is reset whole is built from flops without that check, so the bits of every
# variable are counted again from the register record.
set record [open $out/registers.tsv r]
array set variable_bits {}
while {[gets $record line] >= 0} {
  if {[string match "#*" $line]} {
    continue
  }
  set name [lindex [split $line "\t"] 0]
  regsub {(\[[0-9]+\])+$} $name {} name
  incr variable_bits($name)
}
close $record

set array_errors 0
set report [open $out/flop_arrays.rpt w]
puts $report [format "%-64s %8s" variable bits]
foreach name [lsort [array names variable_bits]] {
  if {$variable_bits($name) > $memory_max} {
    puts $report [format "%-64s %8d" $name $variable_bits($name)]
    incr array_errors
  }
}
close $report

# ============================================================================
# Macro check
# ============================================================================
# Each entry names an instance pattern, a macro cell and the count expected
# under that pattern. Every macro of the design must fall under an entry.
set macro_errors 0
set report [open $out/macros.rpt w]
puts $report [format "%-32s %-22s %8s %8s" pattern cell expected found]
array set cell_total {}
foreach cell $macro_cells {
  set cell_total($cell) 0
}
foreach {pattern cell expected} $macros {
  set found [llength [get_cells -quiet -filter "ref_name == $cell" $pattern]]
  puts $report [format "%-32s %-22s %8d %8d" $pattern $cell $expected $found]
  if {$found != $expected} {
    incr macro_errors
  }
  if {$cell ni $macro_cells} {
    incr macro_errors
  }
  incr cell_total($cell) $expected
}
foreach cell [lsort [array names cell_total]] {
  set found [llength [get_cells -quiet -filter "ref_name == $cell" *]]
  puts $report [format "%-32s %-22s %8d %8d" "(whole design)" $cell $cell_total($cell) $found]
  if {$found != $cell_total($cell)} {
    incr macro_errors
  }
}
close $report

if {$array_errors > 0} {
  puts stderr "flop arrays: $array_errors variables over $memory_max bits, see $out/flop_arrays.rpt"
}
if {$macro_errors > 0} {
  puts stderr "macro check: $macro_errors counts differ, see $out/macros.rpt"
}
if {$array_errors > 0 || $macro_errors > 0 || $timing_errors > 0} {
  exit 1
}
