// ============================================================================
// tb_mesh_evt_chk.sv : AXI4-Stream rules on one event port
// ============================================================================

module tb_mesh_evt_chk
  import pb_mesh_pkg::*;
#(
    parameter int unsigned TILE = 0
) (
    input logic                clk,
    input logic                rst_n,
    input logic                evt_tvalid,
    input logic                evt_tready,
    input logic [STREAM_W-1:0] evt_tdata
);

  // A beat offered without its ready must stay offered, unchanged, whatever
  // CTRL does. Only the reset of the router ends it.
  logic                beat_waiting;
  logic [STREAM_W-1:0] beat_waiting_data;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_waiting      <= 1'b0;
      beat_waiting_data <= '0;
    end else begin
      if (beat_waiting) begin
        assert (evt_tvalid === 1'b1)
        else
          $error(
              "tile %0d: event beat %08h withdrawn before its handshake", TILE, beat_waiting_data
          );
        assert (evt_tvalid !== 1'b1 || evt_tdata === beat_waiting_data)
        else
          $error(
              "tile %0d: event beat changed from %08h to %08h before its handshake",
              TILE,
              beat_waiting_data,
              evt_tdata
          );
      end
      beat_waiting      <= evt_tvalid === 1'b1 && evt_tready !== 1'b1;
      beat_waiting_data <= evt_tdata;
    end
  end

endmodule
