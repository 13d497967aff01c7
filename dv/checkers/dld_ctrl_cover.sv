// ============================================================================
// dld_ctrl_cover.sv : cover point of refused mode writes
// ============================================================================

module dld_ctrl_cover (
    input logic clk,
    input logic rst_n,
    input logic regs_apb_refuse
);

  covergroup ctrl_cover_cg @(posedge clk iff rst_n);
    c_mode_refused : coverpoint regs_apb_refuse {bins hit = {1'b1};}
  endgroup

  ctrl_cover_cg points = new();

endmodule
