rtl/pb_mesh_pkg.sv
rtl/common/pb_ram_sp_2048x39.sv
rtl/common/pb_fifo.sv
rtl/pb_mesh_inject.sv
rtl/pb_mesh_input.sv
rtl/pb_mesh_switch.sv
rtl/pb_mesh_output.sv
rtl/pb_mesh_eject.sv
rtl/pb_mesh_barrier.sv
rtl/pb_mesh_regs.sv
rtl/pb_mesh_router.sv
