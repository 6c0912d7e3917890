# ============================================================================
# accumulate.sby : router and two ring banks, bounded
# ============================================================================

[options]
mode bmc
depth 13

[engines]
abc bmc3

[script]
read_slang -D PB_SMALL -D PB_MACROS --top accumulate_harness pb_pkg.sv fakeregfile_128x64.sv pb_ram_1r1w_128x64.sv pb_skid.sv pb_bank_router.sv pb_ring_bank_issue.sv pb_ring_bank_rmw.sv pb_ring_bank.sv accumulate_harness.sv
prep -top accumulate_harness
setundef -undriven -anyseq
techmap
setundef -anyseq
opt -fast -keepdc

[files]
../rtl/pb_pkg.sv
../rtl/common/pb_ram_1r1w_128x64.sv
../rtl/common/pb_skid.sv
../rtl/pb_bank_router.sv
../rtl/pb_ring_bank_issue.sv
../rtl/pb_ring_bank_rmw.sv
../rtl/pb_ring_bank.sv
fakeregfile_128x64.sv
accumulate_harness.sv
