// ============================================================================
// dld_ldpc_cover.sv : cover points of decoder outcomes
// ============================================================================

module dld_ldpc_cover
  import dld_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input dld_ldpc_evt_t ldpc_ctrl_evt
);

  logic converged;
  logic limit;

  assign converged = ldpc_ctrl_evt.cw_done && !ldpc_ctrl_evt.cw_fail;
  assign limit     = ldpc_ctrl_evt.cw_done && ldpc_ctrl_evt.cw_fail && !ldpc_ctrl_evt.rt_abort;

  covergroup ldpc_cover_cg @(posedge clk iff rst_n);
    c_converged : coverpoint converged {bins hit = {1'b1};}
    c_limit     : coverpoint limit {bins hit = {1'b1};}
  endgroup

  ldpc_cover_cg points = new();

endmodule
