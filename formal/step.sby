# ============================================================================
# step.sby : step sequencer, k-induction
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D PB_SMALL --top step_harness pb_pkg.sv pb_step_seq.sv step_harness.sv
prep -top step_harness

[files]
../rtl/pb_pkg.sv
../rtl/pb_step_seq.sv
step_harness.sv
