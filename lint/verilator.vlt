// ============================================================================
// lint/verilator.vlt : Verilator lint waivers
// ============================================================================

`verilator_config

// package constants also serve the checkers, the PB_SMALL build and the testbench
lint_off -rule UNUSEDPARAM -file "*/pb_pkg.sv"

// mesh package constants also serve the checkers and the testbench
lint_off -rule UNUSEDPARAM -file "*/pb_mesh_pkg.sv"

// plasticity package constants also serve the checkers and the testbench
lint_off -rule UNUSEDPARAM -file "*/pb_plast_pkg.sv"
