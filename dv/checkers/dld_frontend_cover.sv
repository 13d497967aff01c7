// ============================================================================
// dld_frontend_cover.sv : cover points of each reset alone
// ============================================================================

module dld_frontend_cover (
    input logic clk,
    input logic rst_n,
    input logic adc_rst_n
);

  // Sampled in reset, on the core clock
  covergroup frontend_cover_cg @(posedge clk);
    c_tuner_reset_alone : coverpoint (rst_n && !adc_rst_n) {bins hit = {1'b1};}
    c_core_reset_alone  : coverpoint (!rst_n && adc_rst_n) {bins hit = {1'b1};}
  endgroup

  frontend_cover_cg points = new();

endmodule
