rtl/pb_pkg.sv
rtl/common/pb_ram_sp_2048x39.sv
rtl/pb_syn_fetch_req.sv
rtl/pb_syn_fetch_mem.sv
rtl/pb_syn_fetch_pack.sv
rtl/pb_syn_fetch.sv
rtl/chk/pb_syn_fetch_chk.sv
dv/unit/syn_fetch/tb_syn_fetch_binds.sv
dv/unit/syn_fetch/tb_syn_fetch.sv
