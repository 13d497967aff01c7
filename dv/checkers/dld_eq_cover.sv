// ============================================================================
// dld_eq_cover.sv : cover point of a mode change
// ============================================================================

module dld_eq_cover
  import dld_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           si_done,
    input logic           active_valid,
    input dld_data_mode_t active_mode,
    input dld_data_mode_t frame_mode
);

  logic mode_change;

  assign mode_change = si_done && active_valid && (frame_mode != active_mode);

  covergroup eq_cover_cg @(posedge clk iff rst_n);
    c_mode_change : coverpoint mode_change {bins hit = {1'b1};}
  endgroup

  eq_cover_cg points = new();

endmodule
