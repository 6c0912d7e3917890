# ============================================================================
# mesh_barrier.sby : marker barrier completion, k-induction
# ============================================================================

[tasks]
prove
cover

[options]
prove: mode prove
prove: depth 4
cover: mode cover
cover: depth 20

[engines]
prove: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang --top mesh_barrier_harness pb_mesh_pkg.sv pb_mesh_barrier.sv mesh_barrier_harness.sv
prep -top mesh_barrier_harness

[files]
../rtl/pb_mesh_pkg.sv
../rtl/pb_mesh_barrier.sv
mesh_barrier_harness.sv
