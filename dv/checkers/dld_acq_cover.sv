// ============================================================================
// dld_acq_cover.sv : cover points of frame sync per header mode
// ============================================================================

module dld_acq_cover
  import dld_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input dld_acq_status_t acq_ctrl_status
);

  covergroup acq_cover_cg @(posedge clk iff rst_n);
    c_sync : coverpoint acq_ctrl_status.hdr_mode iff (acq_ctrl_status.frame_sync) {
      bins pn420 = {HDR_PN420};
      bins pn595 = {HDR_PN595};
      bins pn945 = {HDR_PN945};
    }
  endgroup

  acq_cover_cg points = new();

endmodule
