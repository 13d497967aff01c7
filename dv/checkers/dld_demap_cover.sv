// ============================================================================
// dld_demap_cover.sv : cover points of demapped codewords
// ============================================================================

module dld_demap_cover
  import dld_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           accept,
    input logic           frame_start,
    input logic           supported,
    input logic           in_codeword,
    input logic           realign,
    input logic           cw_complete,
    input dld_qam_e       cw_qam,
    input dld_rate_e      cw_rate,
    input dld_demap_evt_t demap_ctrl_evt
);

  logic cw_end;
  logic straddle;

  assign cw_end   = accept && supported && cw_complete;
  assign straddle = accept && frame_start && in_codeword && !realign;

  // A codeword that goes on across a frame start is a straddle
  covergroup demap_cover_cg @(posedge clk iff rst_n);
    cw_qam_point : coverpoint cw_qam iff (cw_end) {
      bins qam4nr = {QAM_4NR};
      bins qam4   = {QAM_4};
      bins qam16  = {QAM_16};
      bins qam32  = {QAM_32};
      bins qam64  = {QAM_64};
    }
    cw_rate_point : coverpoint cw_rate iff (cw_end) {
      bins r04 = {RATE_04};
      bins r06 = {RATE_06};
      bins r08 = {RATE_08};
    }
    c_cw           : cross cw_qam_point, cw_rate_point;
    c_straddle     : coverpoint straddle {bins hit = {1'b1};}
    c_phase_switch : coverpoint demap_ctrl_evt.phase_switch {bins hit = {1'b1};}
  endgroup

  demap_cover_cg points = new();

endmodule
