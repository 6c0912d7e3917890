# ============================================================================
# mesh_hold.sby : mesh input barrier hold, k-induction
# ============================================================================

[tasks]
link
local
cover_link
cover_local

[options]
link: mode prove
link: depth 4
local: mode prove
local: depth 4
cover_link: mode cover
cover_link: depth 30
cover_local: mode cover
cover_local: depth 30

[engines]
link: smtbmc bitwuzla
local: smtbmc bitwuzla
cover_link: smtbmc yices
cover_local: smtbmc yices

[script]
link: read_slang -G PORT=PORT_WEST --top mesh_hold_harness pb_mesh_pkg.sv pb_mesh_input.sv mesh_hold_harness.sv
cover_link: read_slang -G PORT=PORT_WEST --top mesh_hold_harness pb_mesh_pkg.sv pb_mesh_input.sv mesh_hold_harness.sv
local: read_slang -G PORT=PORT_LOCAL --top mesh_hold_harness pb_mesh_pkg.sv pb_mesh_input.sv mesh_hold_harness.sv
cover_local: read_slang -G PORT=PORT_LOCAL --top mesh_hold_harness pb_mesh_pkg.sv pb_mesh_input.sv mesh_hold_harness.sv
prep -top mesh_hold_harness

[files]
../rtl/pb_mesh_pkg.sv
../rtl/pb_mesh_input.sv
mesh_hold_harness.sv
