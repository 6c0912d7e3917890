rtl/chk/pb_mesh_eject_chk.sv
rtl/chk/pb_mesh_barrier_chk.sv
rtl/chk/pb_mesh_router_chk.sv
rtl/chk/pb_mesh_inject_chk.sv
rtl/chk/pb_mesh_regs_chk.sv
rtl/chk/pb_mesh_input_chk.sv
rtl/chk/pb_mesh_switch_chk.sv
rtl/chk/pb_mesh_output_chk.sv
rtl/chk/pb_mesh_binds.sv
