# ============================================================================
# router.sby : bank router, two banks, k-induction
# ============================================================================

[options]
mode prove
depth 4

[engines]
smtbmc bitwuzla

[script]
read_slang -D PB_SMALL --top router_harness pb_pkg.sv pb_bank_router.sv router_storage.sv router_harness.sv
prep -top router_harness

[files]
../rtl/pb_pkg.sv
../rtl/pb_bank_router.sv
router_storage.sv
router_harness.sv
