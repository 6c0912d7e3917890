# ============================================================================
# m74.sby : mutants m74 and m75 against the RTL, plasticity sweep
# ============================================================================

# Both faults drop terms of the sweep's busy signal, whose only reader is the
# table window's issue, where it is ANDed with the window request. The proof
# shows on the mutant itself that a window request never meets a row in the
# sweep pipeline, so every dropped term is zero whenever it could be seen and
# the mutant issues exactly as the RTL.
#
# eqy cannot carry this invariant, because it cuts every matched flop and
# the invariant links the register file, the sequencer and the sweep. The
# proof therefore runs on the mutant alone, by PDR, from a reset in the first
# cycle, with every other input free.

# ============================================================================
# Options
# ============================================================================
[options]
mode prove

[engines]
abc pdr

# ============================================================================
# Design
# ============================================================================
# The taps, the trace unit, the writer and the macros are cut, so their
# outputs are free and the proof holds for any behaviour of them.
[script]
read_slang --blackboxed-module pb_ram_sp_2048x39 --blackboxed-module pb_ram_sp_256x32 --blackboxed-module pb_plast_tap --blackboxed-module pb_plast_trace --blackboxed-module pb_plast_wb --top pb_plast pb_plast_pkg.sv pb_fifo.sv pb_sync.sv pb_ram_sp_2048x39.sv pb_ram_sp_256x32.sv pb_plast_tap.sv pb_plast_seq.sv pb_plast_trace.sv pb_plast_sweep.sv pb_plast_wb_port.sv pb_plast_wb.sv pb_plast_regs.sv pb_plast.sv m74_window.sv
prep -top pb_plast
flatten
cutpoint -blackbox
hierarchy -top pb_plast
opt_clean

[files]
gate/rtl/pb_plast_pkg.sv
gate/rtl/common/pb_fifo.sv
gate/rtl/common/pb_sync.sv
gate/rtl/common/pb_ram_sp_2048x39.sv
gate/rtl/common/pb_ram_sp_256x32.sv
gate/rtl/pb_plast_tap.sv
gate/rtl/pb_plast_seq.sv
gate/rtl/pb_plast_trace.sv
gate/rtl/pb_plast_sweep.sv
gate/rtl/pb_plast_wb_port.sv
gate/rtl/pb_plast_wb.sv
gate/rtl/pb_plast_regs.sv
gate/rtl/pb_plast.sv

# ============================================================================
# Window request apart from the sweep pipeline
# ============================================================================
# The busy terms are spelled out from the flops, so the mutant's own busy
# signal plays no part in the property.
[file m74_window.sv]
module m74_window (
    input logic clk,
    input logic rst_n,
    input logic regs_sweep_win_req,
    input logic sweep_active_q,
    input logic row_valid_s1,
    input logic row_valid_s2,
    input logic row_valid_s3,
    input logic row_valid_s4,
    input logic row_valid_s5,
    input logic row_valid_s6,
    input logic row_valid_s7,
    input logic row_valid_s8
);

  logic first_q = 1'b1;

  always_ff @(posedge clk) first_q <= 1'b0;

  always_comb begin
    if (first_q) assume (!rst_n);
  end

  always_comb begin
    if (rst_n) begin
      assert (!(regs_sweep_win_req && (sweep_active_q || row_valid_s1 || row_valid_s2
          || row_valid_s3 || row_valid_s4 || row_valid_s5 || row_valid_s6 || row_valid_s7
          || row_valid_s8)));
    end
  end

endmodule

bind pb_plast_sweep m74_window u_m74_window (.*);
