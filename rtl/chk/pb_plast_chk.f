rtl/chk/pb_fifo_chk.sv
rtl/chk/pb_plast_tap_chk.sv
rtl/chk/pb_plast_seq_chk.sv
rtl/chk/pb_plast_trace_chk.sv
rtl/chk/pb_plast_sweep_chk.sv
rtl/chk/pb_plast_wb_chk.sv
rtl/chk/pb_plast_chk.sv
rtl/chk/pb_plast_regs_chk.sv
rtl/chk/pb_plast_binds.sv
