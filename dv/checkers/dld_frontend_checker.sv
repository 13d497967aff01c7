// ============================================================================
// dld_frontend_checker.sv : front end stage handshake assertions
// ============================================================================

module dld_frontend_checker
  import dld_pkg::*;
(
    input logic              clk,
    input logic              dsp_rst_n,
    input logic              enable,
    input logic              agc_valid,
    input logic              halfband_in_ready,
    input dld_cplx12_t       agc_sample,
    input logic              halfband_valid,
    input logic              farrow_in_ready,
    input dld_cplx12_t       halfband_sample,
    input logic              farrow_valid,
    input logic              nco_in_ready,
    input dld_cplx12_t       farrow_sample,
    input logic              nco_valid,
    input logic              rrc_in_ready,
    input dld_cplx12_t       nco_sample,
    input logic              fe_acq_valid,
    input logic              fe_ctrl_idle,
    input logic              farrow_copy_used,
    input logic              farrow_copy_match,
    input logic        [7:0] rrc_fill
);

  // Failures are counted so that the testbench can fail the test on them
  int unsigned failures = 0;

  // ==========================================================================
  // Matched filter fill
  // ==========================================================================
  // The delay line has no reset, so the filter counts the samples it has taken
  // since a reset or stop, up to the 129 of the line, and zeroes the rest
  localparam logic [7:0] RRC_LINE = 8'd129;

  logic [7:0] rrc_taken;
  logic       rrc_fill_ok;

  always @(posedge clk or negedge dsp_rst_n) begin
    if (!dsp_rst_n) begin
      rrc_taken <= '0;
    end else if (!enable) begin
      rrc_taken <= '0;
    end else if (nco_valid && rrc_in_ready && (rrc_taken != RRC_LINE)) begin
      rrc_taken <= rrc_taken + 8'd1;
    end
  end

  assign rrc_fill_ok = (rrc_fill == rrc_taken);

`ifdef DLD_IMMEDIATE_CHECKS
  // ==========================================================================
  // Clocked immediate form
  // ==========================================================================
  // The compiled simulator runs concurrent assertions only in its slower form,
  // so long runs build these checks of the same properties instead. A stalled
  // stage is held in *_pending with its payload for the next cycle, and
  // quiet_left counts the cycles after an output that must stay quiet.
  logic              agc_pending;
  logic              halfband_pending;
  logic              farrow_pending;
  logic              nco_pending;
  dld_cplx12_t       agc_last;
  dld_cplx12_t       halfband_last;
  dld_cplx12_t       farrow_last;
  dld_cplx12_t       nco_last;
  logic        [4:0] quiet_left;

  always @(posedge clk) begin
    agc_last      <= agc_sample;
    halfband_last <= halfband_sample;
    farrow_last   <= farrow_sample;
    nco_last      <= nco_sample;
  end

  always @(posedge clk or negedge dsp_rst_n) begin
    if (!dsp_rst_n) begin
      agc_pending      <= 1'b0;
      halfband_pending <= 1'b0;
      farrow_pending   <= 1'b0;
      nco_pending      <= 1'b0;
      quiet_left       <= '0;
    end else begin
      agc_pending      <= enable && agc_valid && !halfband_in_ready;
      halfband_pending <= enable && halfband_valid && !farrow_in_ready;
      farrow_pending   <= enable && farrow_valid && !nco_in_ready;
      nco_pending      <= enable && nco_valid && !rrc_in_ready;
      if (fe_acq_valid) begin
        quiet_left <= 5'd16;
      end else if (quiet_left != '0) begin
        quiet_left <= quiet_left - 5'd1;
      end

      agc_held :
      assert (!(agc_pending && enable) || (agc_valid && agc_sample === agc_last))
      else begin
        failures++;
        $error("agc_held");
      end

      halfband_held :
      assert (!(halfband_pending && enable) || (halfband_valid && halfband_sample === halfband_last))
      else begin
        failures++;
        $error("halfband_held");
      end

      farrow_held :
      assert (!(farrow_pending && enable) || (farrow_valid && farrow_sample === farrow_last))
      else begin
        failures++;
        $error("farrow_held");
      end

      nco_held :
      assert (!(nco_pending && enable) || (nco_valid && nco_sample === nco_last))
      else begin
        failures++;
        $error("nco_held");
      end

      output_spacing :
      assert (quiet_left == '0 || !fe_acq_valid)
      else begin
        failures++;
        $error("output_spacing");
      end

      idle_quiet :
      assert (!fe_ctrl_idle || !fe_acq_valid)
      else begin
        failures++;
        $error("idle_quiet");
      end

      farrow_factor_copy :
      assert (!farrow_copy_used || farrow_copy_match)
      else begin
        failures++;
        $error("farrow_factor_copy");
      end

      rrc_fill_count :
      assert (rrc_fill_ok)
      else begin
        failures++;
        $error("rrc_fill_count");
      end
    end
  end

`else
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

  // The resampler's copy of its factor equals the factor
  farrow_factor_copy :
  assert property (@(posedge clk) disable iff (!dsp_rst_n) farrow_copy_used |-> farrow_copy_match)
  else begin
    failures++;
    $error("farrow_factor_copy");
  end

  rrc_fill_count :
  assert property (@(posedge clk) disable iff (!dsp_rst_n) rrc_fill_ok)
  else begin
    failures++;
    $error("rrc_fill_count");
  end

`endif

endmodule
