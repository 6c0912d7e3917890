# ============================================================================
# pnr_macros.tcl : pb_core macro placement
# ============================================================================

# Every macro has its pins on its left edge (M4). Macros are paired so that
# two pin edges face one channel of cells, and the backs of neighbouring
# pairs abut.

# ============================================================================
# Sizes (um)
# ============================================================================
set table_width    20.33
set table_height   166.6
set ring_width     8.36
set state_height   84.0
set core_top       395.0

set margin         6.0
set table_channel  8.0
set back_gap       2.0
set ring_pitch     34.68
set bank_channel   24.0
set bank_pitch     51.12
set router_width   56.0

# The bank pitch is a multiple of 0.144 um, the common multiple of the M3 and
# M5 track pitches, so that every bank's pins meet the tracks as bank 0's do.
# At 51 um the pins of alternate columns lay over an M5 track, and the router
# left thousands of M4 violations there.

# Instance names hold brackets, which are escaped in the database
proc place {name x y orientation} {
  place_macro -macro_name [string map {[ \\[ ] \\]} $name] \
      -location [list $x $y] -orientation $orientation
}

# ============================================================================
# Axon and synapse tables
# ============================================================================
# One row of 13 at the bottom of the core for synapse bank 0 and one at the
# top for bank 1. The fetch logic sits in the band between the rows and in
# the channels, and the axon macros face the router band at the row ends.
set top_row [expr {$core_top - 1.0 - $table_height}]

foreach {row y} [list 0 $margin 1 $top_row] {
  set names {}
  for {set depth 0} {$depth < 4} {incr depth} {
    for {set slice 0} {$slice < 3} {incr slice} {
      lappend names "u_syn_fetch.u_mem.g_bank\[$row\].g_depth\[$depth\].g_slice\[$slice\].u_ram.u_macro"
    }
  }
  lappend names "u_ingress.g_axon_macro\[$row\].u_axon_ram.u_macro"

  set x $margin
  set index 0
  foreach name $names {
    if {$index % 2 == 0} {
      place $name $x $y MY
      set x [expr {$x + $table_width + $table_channel}]
    } else {
      place $name $x $y R0
      set x [expr {$x + $table_width + $back_gap}]
    }
    incr index
  }
}
set table_end [expr {$x - $table_channel + 2.0}]

# ============================================================================
# Ring banks and neuron state
# ============================================================================
# Each bank has two columns round its own channel: slots 0 to 8 on the left,
# turned to face right, and the neuron state macro under slots 9 to 16 on
# the right.
for {set bank 0} {$bank < 4} {incr bank} {
  set left [expr {$table_end + $router_width + $bank * $bank_pitch}]
  set right [expr {$left + $ring_width + $bank_channel}]

  for {set slot 0} {$slot < 9} {incr slot} {
    place "g_bank\[$bank\].u_ring_bank.g_ram\[$slot\].u_ram.u_macro" \
        $left [expr {$margin + $slot * $ring_pitch}] MY
  }
  place "g_bank\[$bank\].u_neuron_lane.u_state_ram.u_macro" $right $margin R0
  for {set slot 9} {$slot < 17} {incr slot} {
    place "g_bank\[$bank\].u_ring_bank.g_ram\[$slot\].u_ram.u_macro" \
        $right [expr {$margin + $state_height + $back_gap + ($slot - 9) * $ring_pitch}] R0
  }
}
