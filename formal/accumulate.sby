# ============================================================================
# accumulate.sby : router and two ring banks, bounded
# ============================================================================

[tasks]
landing
sums

[options]
mode bmc
landing: depth 13
sums: depth 12

[engines]
abc bmc3

[script]
landing: read_slang -D PB_SMALL -D PB_MACROS --top accumulate_harness pb_pkg.sv fakeregfile_128x64.sv pb_ram_1r1w_128x64.sv pb_bank_router.sv pb_ring_bank_issue.sv pb_ring_bank_rmw.sv pb_ring_bank.sv accumulate_harness.sv
sums: read_slang -D PB_SMALL -D ACCUMULATE_SUMS -D PB_MACROS --top accumulate_harness pb_pkg.sv fakeregfile_128x64.sv pb_ram_1r1w_128x64.sv pb_bank_router.sv pb_ring_bank_issue.sv pb_ring_bank_rmw.sv pb_ring_bank.sv accumulate_harness.sv
prep -top accumulate_harness
setundef -undriven -anyseq
techmap
setundef -anyseq
opt -fast -keepdc

[files]
../rtl/pb_pkg.sv
../rtl/common/pb_ram_1r1w_128x64.sv
../rtl/pb_bank_router.sv
../rtl/pb_ring_bank_issue.sv
../rtl/pb_ring_bank_rmw.sv
../rtl/pb_ring_bank.sv
fakeregfile_128x64.sv
accumulate_harness.sv
