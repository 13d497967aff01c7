// ============================================================================
// dld_outer_cover.sv : cover points of BCH outcomes and TS drops
// ============================================================================

module dld_outer_cover
  import dld_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input dld_outer_evt_t outer_ctrl_evt
);

  covergroup outer_cover_cg @(posedge clk iff rst_n);
    c_ts_drop       : coverpoint outer_ctrl_evt.ts_drop {bins hit = {1'b1};}
    c_bch_corrected : coverpoint outer_ctrl_evt.bch_corrected {bins hit = {1'b1};}
    c_bch_fail      : coverpoint outer_ctrl_evt.bch_fail {bins hit = {1'b1};}
  endgroup

  outer_cover_cg points = new();

endmodule
