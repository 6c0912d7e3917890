rtl/pb_pkg.sv
rtl/common/pb_ram_sp_2048x39.sv
rtl/common/pb_ram_sp_256x128.sv
rtl/common/pb_ram_1r1w_128x64.sv
rtl/common/pb_fifo.sv
rtl/common/pb_skid.sv
rtl/pb_ingress.sv
rtl/pb_syn_fetch_req.sv
rtl/pb_syn_fetch_mem.sv
rtl/pb_syn_fetch_pack.sv
rtl/pb_syn_fetch.sv
rtl/pb_bank_router.sv
rtl/pb_ring_bank_issue.sv
rtl/pb_ring_bank_rmw.sv
rtl/pb_ring_bank.sv
rtl/pb_neuron_lane.sv
rtl/pb_spike_egress.sv
rtl/pb_step_seq.sv
rtl/pb_regs.sv
rtl/pb_table_port_dec.sv
rtl/pb_table_port_arb.sv
rtl/pb_table_port_rd.sv
rtl/pb_table_port_wr.sv
rtl/pb_table_port.sv
rtl/pb_core.sv
rtl/pb_plast_pkg.sv
rtl/common/pb_sync.sv
rtl/common/pb_ram_sp_256x32.sv
rtl/pb_plast_tap.sv
rtl/pb_plast_seq.sv
rtl/pb_plast_trace.sv
rtl/pb_plast_sweep.sv
rtl/pb_plast_wb_port.sv
rtl/pb_plast_wb.sv
rtl/pb_plast_regs.sv
rtl/pb_plast.sv
rtl/chk/pb_fifo_chk.sv
rtl/chk/pb_skid_chk.sv
rtl/chk/pb_ingress_chk.sv
rtl/chk/pb_syn_fetch_chk.sv
rtl/chk/pb_bank_router_chk.sv
rtl/chk/pb_ring_bank_chk.sv
rtl/chk/pb_neuron_lane_chk.sv
rtl/chk/pb_spike_egress_chk.sv
rtl/chk/pb_step_seq_chk.sv
rtl/chk/pb_regs_chk.sv
rtl/chk/pb_table_port_chk.sv
rtl/chk/pb_core_chk.sv
rtl/chk/pb_core_progress_chk.sv
rtl/chk/pb_binds.sv
rtl/chk/pb_plast_tap_chk.sv
rtl/chk/pb_plast_seq_chk.sv
rtl/chk/pb_plast_trace_chk.sv
rtl/chk/pb_plast_sweep_chk.sv
rtl/chk/pb_plast_wb_chk.sv
rtl/chk/pb_plast_chk.sv
rtl/chk/pb_plast_regs_chk.sv
rtl/chk/pb_plast_binds.sv
dv/plast/tb_plast_tile.sv
