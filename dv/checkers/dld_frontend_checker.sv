// ============================================================================
// dld_frontend_checker.sv : front end stage handshake assertions
// ============================================================================

module dld_frontend_checker
  import dld_pkg::*;
(
    input logic        clk,
    input logic        dsp_rst_n,
    input logic        enable,
    input logic        agc_valid,
    input logic        halfband_in_ready,
    input dld_cplx12_t agc_sample,
    input logic        halfband_valid,
    input logic        farrow_in_ready,
    input dld_cplx12_t halfband_sample,
    input logic        farrow_valid,
    input logic        nco_in_ready,
    input dld_cplx12_t farrow_sample,
    input logic        nco_valid,
    input logic        rrc_in_ready,
    input dld_cplx12_t nco_sample,
    input logic        fe_acq_valid,
    input logic        fe_ctrl_idle
);

  // Failures are counted so that the testbench can fail the test on them
  int unsigned failures = 0;

  // ==========================================================================
  // Stage handshakes hold their payload while enabled
  // ==========================================================================
  agc_held :
  assert property (@(posedge clk) disable iff (!dsp_rst_n || !enable)
    agc_valid && !halfband_in_ready |=> !enable || (agc_valid && $stable(
      agc_sample
  )))
  else begin
    failures++;
    $error("agc_held");
  end

  halfband_held :
  assert property (@(posedge clk) disable iff (!dsp_rst_n || !enable)
    halfband_valid && !farrow_in_ready |=> !enable || (halfband_valid && $stable(
      halfband_sample
  )))
  else begin
    failures++;
    $error("halfband_held");
  end

  farrow_held :
  assert property (@(posedge clk) disable iff (!dsp_rst_n || !enable)
    farrow_valid && !nco_in_ready |=> !enable || (farrow_valid && $stable(
      farrow_sample
  )))
  else begin
    failures++;
    $error("farrow_held");
  end

  nco_held :
  assert property (@(posedge clk) disable iff (!dsp_rst_n || !enable)
    nco_valid && !rrc_in_ready |=> !enable || (nco_valid && $stable(
      nco_sample
  )))
  else begin
    failures++;
    $error("nco_held");
  end

  // ==========================================================================
  // Output rate and stop
  // ==========================================================================
  output_spacing :
  assert property (@(posedge clk) disable iff (!dsp_rst_n) fe_acq_valid |=> !fe_acq_valid [* 16])
  else begin
    failures++;
    $error("output_spacing");
  end

  idle_quiet :
  assert property (@(posedge clk) disable iff (!dsp_rst_n) fe_ctrl_idle |-> !fe_acq_valid)
  else begin
    failures++;
    $error("idle_quiet");
  end

endmodule
