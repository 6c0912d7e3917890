// ============================================================================
// tb_mesh_link_chk.sv : credit and flit checks on one mesh link
// ============================================================================

module tb_mesh_link_chk
  import pb_mesh_pkg::*;
#(
    parameter int unsigned                  TILE   = 0,
    parameter int unsigned                  PORT   = 0,
    parameter logic        [MESH_TILES-1:0] REGION = '0
) (
    input logic          clk,
    input logic          enable,
    input logic          sender_live,
    input logic          receiver_live,
    input logic          link_valid,
    input pb_mesh_flit_t link_flit,
    input logic          link_credit
);

  // Flits on the wire or in the receiver's buffer. Both ends start empty
  // once both are live again, because a reset lasts at least 4 cycles.
  int outstanding;
  int outstanding_next;

  assign outstanding_next = outstanding + int'(link_valid) - int'(link_credit);

  initial outstanding = 0;

  always @(posedge clk) begin
    if (!enable || !sender_live || !receiver_live) begin
      outstanding <= 0;
    end else begin
      outstanding <= outstanding_next;

      assert (!link_credit || outstanding > 0)
      else $error("tile %0d port %0d: credit returned with no flit outstanding", TILE, PORT);
      assert (outstanding_next <= LINK_DEPTH)
      else
        $error("tile %0d port %0d: %0d flits sent against 8 credits", TILE, PORT, outstanding_next);

      if (link_valid && link_flit.kind == FLIT_EVENT) begin
        assert (link_flit.mask != 0 && (link_flit.mask & ~REGION) == 0)
        else
          $error(
              "tile %0d port %0d: event mask %016h outside the region %016h",
              TILE,
              PORT,
              link_flit.mask,
              REGION
          );
      end
      if (link_valid && link_flit.kind == FLIT_MARKER) begin
        assert (link_flit.mask == 0 && link_flit.axon == 0)
        else $error("tile %0d port %0d: marker with axon or mask set", TILE, PORT);
      end
    end
  end

endmodule
