rtl/pb_plast_pkg.sv
rtl/common/pb_fifo.sv
rtl/common/pb_sync.sv
rtl/common/pb_ram_sp_2048x39.sv
rtl/common/pb_ram_sp_256x32.sv
rtl/pb_plast_tap.sv
rtl/pb_plast_seq.sv
rtl/pb_plast_trace.sv
rtl/pb_plast_sweep.sv
rtl/pb_plast_wb_port.sv
rtl/pb_plast_wb.sv
rtl/pb_plast_regs.sv
rtl/pb_plast.sv
