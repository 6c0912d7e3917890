# ============================================================================
# m05.eqy : mutant m05 against the RTL, synapse fetch
# ============================================================================

# The extra pass of the end-of-list check reads entry 4 of a row, which does
# not exist, and its value is left free in the mutant. The pass can only flag
# a row whose offset and count reach past entry 3, which the requester never
# issues, so the proof takes the whole fetch unit with the row banks as a
# black box. The packer alone is not equivalent.

# ============================================================================
# Designs
# ============================================================================
[gold]
read_slang --ignore-assertions --blackboxed-module pb_syn_fetch_mem --top pb_syn_fetch gold/rtl/pb_pkg.sv gold/rtl/common/pb_ram_sp_2048x39.sv gold/rtl/pb_syn_fetch_req.sv gold/rtl/pb_syn_fetch_mem.sv gold/rtl/pb_syn_fetch_pack.sv gold/rtl/pb_syn_fetch.sv
prep -top pb_syn_fetch
flatten
memory_map
opt_clean

# Undefined values of the mutant are made free before any optimization
[gate]
read_slang --ignore-assertions --blackboxed-module pb_syn_fetch_mem --top pb_syn_fetch gate/rtl/pb_pkg.sv gate/rtl/common/pb_ram_sp_2048x39.sv gate/rtl/pb_syn_fetch_req.sv gate/rtl/pb_syn_fetch_mem.sv gate/rtl/pb_syn_fetch_pack.sv gate/rtl/pb_syn_fetch.sv
proc
setundef -anyseq
prep -top pb_syn_fetch
flatten
memory_map
opt_clean

# ============================================================================
# Requester outputs and packer stage 1, unmatched
# ============================================================================
# These signals are proved as one with the list state of the requester, so
# that the check sees only rows the requester can issue.
[match *]
gold-nomatch /u_req\.([ab]_.*|issue_[ab]_s0|both_count_s0)/
gold-nomatch /(u_req\.|u_pack\.)?req_pack_.*/
gold-nomatch /u_pack\.(way_valid_s1|way_offset_s1|way_count_s1|way_eol_error_s1|way_aligned_s1|count_a_s1|count_b_s1|write_count_s1|packed_s1|way0_error_s1|error_open_after0_s1|way1_error_s1|error_open_next_s1|list_error_s1)(\[[0-9]+\])?/
gate-nomatch /u_req\.([ab]_.*|issue_[ab]_s0|both_count_s0)/
gate-nomatch /(u_req\.|u_pack\.)?req_pack_.*/
gate-nomatch /u_pack\.(way_valid_s1|way_offset_s1|way_count_s1|way_eol_error_s1|way_aligned_s1|count_a_s1|count_b_s1|write_count_s1|packed_s1|way0_error_s1|error_open_after0_s1|way1_error_s1|error_open_next_s1|list_error_s1)(\[[0-9]+\])?/

# ============================================================================
# Strategy
# ============================================================================
[strategy sat]
use sat
depth 3
