rtl/common/pb_fifo.sv
rtl/common/pb_skid.sv
rtl/chk/pb_fifo_chk.sv
rtl/chk/pb_skid_chk.sv
dv/unit/common/pb_common_binds.sv
dv/unit/common/pb_common_tb.sv
