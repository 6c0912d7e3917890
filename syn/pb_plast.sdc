# ============================================================================
# pb_plast.sdc : plasticity engine timing constraints, 400 MHz
# ============================================================================

# ASAP7 Liberty times are in picoseconds and loads in femtofarads.

# ============================================================================
# Clock
# ============================================================================
set clock_period 2500

create_clock -name clk -period $clock_period [get_ports clk]

# ============================================================================
# Port budget
# ============================================================================
# Every port gives 30 % of the period to the wire and the logic outside the
# engine (the tile's stream sources, the memory behind the AXI4 port, the
# barrier controller and the APB fabric), which leaves 70 % to the paths
# inside.
# The minimum delays stand for the shortest wire and clock-to-output of a
# neighbouring flop at an input, and the shortest wire less the hold time of
# a neighbouring flop at an output. Both are small and positive, so hold at
# the ports is checked without taking the outside as free of delay.
set port_max_delay [expr {0.30 * $clock_period}]
set port_min_delay 40

set data_inputs  [delete_from_list [all_inputs] [get_ports {clk rst_n axi_rst_n}]]
set data_outputs [all_outputs]

set_input_delay  -clock clk -max $port_max_delay $data_inputs
set_input_delay  -clock clk -min $port_min_delay $data_inputs
set_output_delay -clock clk -max $port_max_delay $data_outputs
set_output_delay -clock clk -min $port_min_delay $data_outputs

# ============================================================================
# Reset
# ============================================================================
set reset_inputs [get_ports {rst_n axi_rst_n}]

set_input_delay -clock clk -max $port_max_delay $reset_inputs
set_input_delay -clock clk -min $port_min_delay $reset_inputs

# The reset nets reach every control flop with no buffer tree until
# placement, so their recovery and removal times mean nothing before then,
# and their paths are cut. The layout takes the cut back at the clock tree
# step, after the trees of the resets are built, and PB_TIME_RESET=1 leaves it
# out for a timing run on a placed or routed netlist.
if {![info exists ::env(PB_TIME_RESET)] || $::env(PB_TIME_RESET) != 1} {
  set_false_path -from $reset_inputs
}

# ============================================================================
# Port drive and load
# ============================================================================
set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 $data_outputs
