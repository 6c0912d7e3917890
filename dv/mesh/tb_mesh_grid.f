dv/mesh/tb_mesh_link_chk.sv
dv/mesh/tb_mesh_evt_chk.sv
dv/mesh/tb_mesh_tile.sv
dv/mesh/tb_mesh_grid.sv
