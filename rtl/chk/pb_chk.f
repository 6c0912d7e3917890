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
