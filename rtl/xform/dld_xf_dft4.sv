// ============================================================================
// dld_xf_dft4.sv : four-point kernel
// ============================================================================

module dld_xf_dft4
  import dld_xform_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  dld_xf_wide_t in_data  [4],
    output logic         out_valid,
    output dld_xf_wide_t out_data [4]
);

  logic         valid_s1;
  dld_xf_wide_t sum02_s1;
  dld_xf_wide_t diff02_s1;
  dld_xf_wide_t sum13_s1;
  dld_xf_wide_t diff13_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1  <= 1'b0;
      out_valid <= 1'b0;
    end else begin
      valid_s1  <= in_valid;
      out_valid <= valid_s1;
    end
  end

  // Butterflies
  always_ff @(posedge clk) begin
    if (in_valid) begin
      sum02_s1.re  <= in_data[0].re + in_data[2].re;
      sum02_s1.im  <= in_data[0].im + in_data[2].im;
      diff02_s1.re <= in_data[0].re - in_data[2].re;
      diff02_s1.im <= in_data[0].im - in_data[2].im;
      sum13_s1.re  <= in_data[1].re + in_data[3].re;
      sum13_s1.im  <= in_data[1].im + in_data[3].im;
      diff13_s1.re <= in_data[1].re - in_data[3].re;
      diff13_s1.im <= in_data[1].im - in_data[3].im;
    end
  end

  // Outputs, odd bins rotated by -j
  always_ff @(posedge clk) begin
    if (valid_s1) begin
      out_data[0].re <= sum02_s1.re + sum13_s1.re;
      out_data[0].im <= sum02_s1.im + sum13_s1.im;
      out_data[1].re <= diff02_s1.re + diff13_s1.im;
      out_data[1].im <= diff02_s1.im - diff13_s1.re;
      out_data[2].re <= sum02_s1.re - sum13_s1.re;
      out_data[2].im <= sum02_s1.im - sum13_s1.im;
      out_data[3].re <= diff02_s1.re - diff13_s1.im;
      out_data[3].im <= diff02_s1.im + diff13_s1.re;
    end
  end

endmodule
