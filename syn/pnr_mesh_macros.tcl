# ============================================================================
# pnr_mesh_macros.tcl : mesh router macro placement
# ============================================================================

# The five macros of the injection unit stand in one row along the bottom
# edge, at the places and turns of the first five synapse macros of pb_core,
# whose pins are known to meet the track grid cleanly. Their pins are on the
# left edge (M4), so the two record pairs each face a channel of their own
# and the neuron table faces the open core on the right.

# ============================================================================
# Sizes (um)
# ============================================================================
set macro_width    20.33
set margin         6.0
set channel        8.0
set back_gap       2.0

# Instance names hold brackets, which are escaped in the database
proc place {name x y orientation} {
  place_macro -macro_name [string map {[ \\[ ] \\]} $name] \
      -location [list $x $y] -orientation $orientation
}

# ============================================================================
# Record pairs and neuron table
# ============================================================================
set names {}
for {set pair 0} {$pair < 2} {incr pair} {
  for {set half 0} {$half < 2} {incr half} {
    lappend names "u_inject.g_pair\[$pair\].g_half\[$half\].u_record_ram.u_macro"
  }
}
lappend names "u_inject.u_neuron_ram.u_macro"

set x $margin
set index 0
foreach name $names {
  if {$index % 2 == 0} {
    place $name $x $margin MY
    set x [expr {$x + $macro_width + $channel}]
  } else {
    place $name $x $margin R0
    set x [expr {$x + $macro_width + $back_gap}]
  }
  incr index
}
