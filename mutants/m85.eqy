# ============================================================================
# m85.eqy : mutant m85 against the RTL, plasticity writer
# ============================================================================

# The mutant sets the skip flag of a flight entry when its read is issued,
# where the RTL clears it. The flag is read only through the entry's done
# flag, which the same issue clears, and the returning read writes both, so
# no output can see the difference.

# ============================================================================
# Designs
# ============================================================================
# Both flag arrays are given their reset value of zero as initial value,
# because PDR proves the unmatched arrays from their initial values.
[gold]
read_slang --ignore-assertions --top pb_plast_wb gold/rtl/pb_plast_pkg.sv gold/rtl/common/pb_fifo.sv gold/rtl/common/pb_sync.sv gold/rtl/pb_plast_wb_port.sv gold/rtl/pb_plast_wb.sv
prep -top pb_plast_wb
flatten
memory_map
opt_clean
setattr -set init 32'b0 w:flight_done_q w:flight_skip_q

[gate]
read_slang --ignore-assertions --top pb_plast_wb gate/rtl/pb_plast_pkg.sv gate/rtl/common/pb_fifo.sv gate/rtl/common/pb_sync.sv gate/rtl/pb_plast_wb_port.sv gate/rtl/pb_plast_wb.sv
prep -top pb_plast_wb
flatten
memory_map
opt_clean
setattr -set init 32'b0 w:flight_done_q w:flight_skip_q

# ============================================================================
# Flight flags, unmatched
# ============================================================================
# The skip flags differ on entries that are not done, so the done and skip
# arrays and the head entry's view of them are proved as one.
[match *]
gold-nomatch /(flight_done_q|flight_skip_q|head_skip|head_ready)/
gate-nomatch /(flight_done_q|flight_skip_q|head_skip|head_ready)/

# ============================================================================
# Strategies
# ============================================================================
# Induction proves every matched part. The two parts that read the flags
# need the invariant that a done entry has equal skip flags, which PDR finds.
[strategy sat]
use sat
depth 3

[strategy pdr]
use sby
engine abc pdr
xprop off
