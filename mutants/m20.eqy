# ============================================================================
# m20.eqy : mutant m20 against the RTL, neuron lane
# ============================================================================

# The lane is proved with its state macro at the reduced size, where eight
# words are addressed. The memory is mapped to flops and split into bits, so
# that every bit of the macro is matched except the padding bits above the
# odd state, which the fault sets. A padding bit that reached a matched
# signal or a port would fall inside a partition and fail it.

# ============================================================================
# Designs
# ============================================================================
[gold]
read_slang --ignore-assertions -D PB_SMALL --top pb_neuron_lane gold/rtl/pb_pkg.sv gold/rtl/common/pb_ram_sp_256x128.sv gold/rtl/pb_neuron_lane.sv
prep -top pb_neuron_lane
flatten
memory_map
opt -full
splitnets w:u_state_ram.mem* w:write_data_s* w:ram_wdata w:u_state_ram.wdata w:u_state_ram.rdata w:ram_rdata
opt_clean

# The mutant is read like the RTL, because its only undefined values come
# from the macro model, which the fault does not touch
[gate]
read_slang --ignore-assertions -D PB_SMALL --top pb_neuron_lane gate/rtl/pb_pkg.sv gate/rtl/common/pb_ram_sp_256x128.sv gate/rtl/pb_neuron_lane.sv
prep -top pb_neuron_lane
flatten
memory_map
opt -full
splitnets w:u_state_ram.mem* w:write_data_s* w:ram_wdata w:u_state_ram.wdata w:u_state_ram.rdata w:ram_rdata
opt_clean

# ============================================================================
# Padding bits 100 to 127, above the odd state, unmatched
# ============================================================================
[match *]
gold-nomatch /(write_data_s4|write_data_s5|ram_wdata|u_state_ram\.wdata|u_state_ram\.rdata|ram_rdata|u_state_ram\.mem\[[0-9]+\])\[1(0[0-9]|1[0-9]|2[0-7])\]/
gate-nomatch /(write_data_s4|write_data_s5|ram_wdata|u_state_ram\.wdata|u_state_ram\.rdata|ram_rdata|u_state_ram\.mem\[[0-9]+\])\[1(0[0-9]|1[0-9]|2[0-7])\]/

# ============================================================================
# Strategy
# ============================================================================
[strategy sat]
use sat
depth 3
