# ============================================================================
# m84.eqy : mutant m84 against the RTL, plasticity writer
# ============================================================================

# The clamp takes WMAX for a floored sum above WMAX, and the mutant also for
# a sum equal to it, where the sum cast to a weight is WMAX as well. The
# writer is proved alone, with its port.

# ============================================================================
# Designs
# ============================================================================
[gold]
read_slang --ignore-assertions --top pb_plast_wb gold/rtl/pb_plast_pkg.sv gold/rtl/common/pb_fifo.sv gold/rtl/common/pb_sync.sv gold/rtl/pb_plast_wb_port.sv gold/rtl/pb_plast_wb.sv
prep -top pb_plast_wb
flatten
memory_map
opt_clean

[gate]
read_slang --ignore-assertions --top pb_plast_wb gate/rtl/pb_plast_pkg.sv gate/rtl/common/pb_fifo.sv gate/rtl/common/pb_sync.sv gate/rtl/pb_plast_wb_port.sv gate/rtl/pb_plast_wb.sv
prep -top pb_plast_wb
flatten
memory_map
opt_clean

# ============================================================================
# Strategy
# ============================================================================
[strategy sat]
use sat
depth 3
