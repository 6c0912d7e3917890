# ============================================================================
# mesh_flow.sby : mesh router flit flow, order and arbitration
# ============================================================================

[tasks]
flow_sw    flow sw
flow_ne    flow ne
order_sw   order sw
order_ne   order ne
arbiter
cover      sw

[options]
flow: mode bmc
flow: depth 12
order: mode bmc
order: depth 14
arbiter: mode prove
arbiter: depth 3
cover: mode cover
cover: depth 16

[engines]
smtbmc yices

[script]
sw: read_slang -G TILE_X=0 -G TILE_Y=0 --top mesh_flow_harness pb_mesh_pkg.sv pb_mesh_input.sv pb_mesh_switch.sv pb_mesh_output.sv pb_mesh_eject.sv pb_mesh_barrier.sv mesh_flow_harness.sv
ne: read_slang -G TILE_X=1 -G TILE_Y=1 --top mesh_flow_harness pb_mesh_pkg.sv pb_mesh_input.sv pb_mesh_switch.sv pb_mesh_output.sv pb_mesh_eject.sv pb_mesh_barrier.sv mesh_flow_harness.sv
arbiter: read_slang --top mesh_flow_switch pb_mesh_pkg.sv pb_mesh_switch.sv mesh_flow_switch.sv
~arbiter: prep -top mesh_flow_harness
arbiter: prep -top mesh_flow_switch
flow: chformal -remove -cover
flow: chformal -remove c:*a_marker*
order: chformal -remove -cover
order: chformal -remove c:*a_flow* c:*m_watch*

[files]
../rtl/pb_mesh_pkg.sv
../rtl/pb_mesh_input.sv
../rtl/pb_mesh_switch.sv
../rtl/pb_mesh_output.sv
../rtl/pb_mesh_eject.sv
../rtl/pb_mesh_barrier.sv
mesh_flow_harness.sv
mesh_flow_switch.sv
