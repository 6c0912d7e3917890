rtl/pb_pkg.sv
rtl/common/pb_ram_1r1w_128x64.sv
rtl/common/pb_skid.sv
rtl/pb_ring_bank_issue.sv
rtl/pb_ring_bank_rmw.sv
rtl/pb_ring_bank.sv
rtl/chk/pb_ring_bank_chk.sv
dv/unit/ring_bank/ring_bank_binds.sv
