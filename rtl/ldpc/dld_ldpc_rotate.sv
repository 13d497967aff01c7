// ============================================================================
// dld_ldpc_rotate.sv : cyclic rotator over one circulant word
// ============================================================================

module dld_ldpc_rotate
  import dld_ldpc_pkg::*;
#(
    parameter int unsigned WIDTH = APP_W
) (
    input  logic [   CIRC-1:0][WIDTH-1:0] in_word,
    input  logic [SHIFT_W-1:0]            shift,
    output logic [   CIRC-1:0][WIDTH-1:0] out_word
);

  // out_word[r] = in_word[(r + shift) mod 127]. A shift of 127 is identity.
  // The largest step comes first, so that a user of only the low rows keeps
  // few multiplexers in every stage.
  logic [SHIFT_W:0][CIRC-1:0][WIDTH-1:0] stage;

  assign stage[0] = in_word;

  for (genvar s = 0; s < SHIFT_W; s++) begin : g_stage
    localparam int unsigned STEP = 1 << (SHIFT_W - 1 - s);

    for (genvar r = 0; r < CIRC; r++) begin : g_lane
      assign stage[s+1][r] = shift[SHIFT_W-1-s] ? stage[s][(r+STEP)%CIRC] : stage[s][r];
    end
  end

  assign out_word = stage[SHIFT_W];

endmodule
