# ============================================================================
# mesh_credit.sby : mesh link credit loop, k-induction
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 5
cover: mode cover
cover: depth 30

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top mesh_credit_harness pb_mesh_pkg.sv pb_mesh_output.sv pb_mesh_input.sv mesh_credit_harness.sv
prep -top mesh_credit_harness

[files]
../rtl/pb_mesh_pkg.sv
../rtl/pb_mesh_output.sv
../rtl/pb_mesh_input.sv
mesh_credit_harness.sv
