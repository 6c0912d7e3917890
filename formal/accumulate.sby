# ============================================================================
# accumulate.sby : router and two ring banks
# ============================================================================

[tasks]
control
values
cover

[options]
control: mode prove
control: depth 3
values: mode prove
values: depth 4
cover: mode cover
cover: depth 30

[engines]
control: smtbmc bitwuzla
values: smtbmc bitwuzla
cover: smtbmc yices

[script]
read_slang -D PB_SMALL -D PB_MACROS --top accumulate_harness pb_pkg.sv fakeregfile_128x64.sv pb_ram_1r1w_128x64.sv pb_skid.sv pb_bank_router.sv pb_ring_bank_issue.sv pb_ring_bank_rmw.sv pb_ring_bank.sv router_storage.sv accumulate_queue.sv accumulate_values.sv accumulate_harness.sv
prep -top accumulate_harness
setundef -undriven -anyseq
control: chformal -remove accumulate_harness/c:u_values.*
values: chformal -assert -assert2assume accumulate_harness/c:* accumulate_harness/c:u_values.* %d

[files]
../rtl/pb_pkg.sv
../rtl/common/pb_ram_1r1w_128x64.sv
../rtl/common/pb_skid.sv
../rtl/pb_bank_router.sv
../rtl/pb_ring_bank_issue.sv
../rtl/pb_ring_bank_rmw.sv
../rtl/pb_ring_bank.sv
fakeregfile_128x64.sv
router_storage.sv
accumulate_queue.sv
accumulate_values.sv
accumulate_harness.sv
