// ============================================================================
// pb_gate.f : cell and macro models for netlist simulation
// ============================================================================

// Cell models without their timing checks
-nospecify
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_AO_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_INVBUF_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_OA_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SEQ_RVT_TT_220101.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/asap7sc7p5t_SIMPLE_RVT_TT_201020.v
${FLOW_HOME}/platforms/asap7/verilog/stdcell/empty.v

// Macros
dv/gate/pb_gate_sp_ram.sv
dv/gate/fakeram7_2048x39.sv
dv/gate/fakeram_256x128.sv
dv/gate/fakeregfile_128x64.sv
