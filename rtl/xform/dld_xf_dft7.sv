// ============================================================================
// dld_xf_dft7.sv : seven-point Winograd kernel
// ============================================================================

module dld_xf_dft7
  import dld_xform_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  dld_xf_wide_t in_data  [7],
    output logic         out_valid,
    output dld_xf_wide_t out_data [7]
);

  localparam int unsigned PRODUCTS = 8;

  // Cosine products 0 to 3, sine products 4 to 7
  localparam int unsigned COS_SUM = 0;
  localparam int unsigned COS_13 = 1;
  localparam int unsigned COS_23 = 2;
  localparam int unsigned COS_MIX = 3;
  localparam int unsigned SIN_ALT = 4;
  localparam int unsigned SIN_13 = 5;
  localparam int unsigned SIN_23 = 6;
  localparam int unsigned SIN_12 = 7;

  logic [6:0] valid_pipe;

  dld_xf_wide_t first_s1;
  dld_xf_wide_t sum_s1[3];
  dld_xf_wide_t diff_s1[3];

  dld_xf_wide_t factor_s2[PRODUCTS];

  dld_xf_wide_t dc_s3;

  dld_xf_wide_t rounded_s4[PRODUCTS];

  dld_xf_wide_t base_s5;
  dld_xf_wide_t even_part_s5[3];
  dld_xf_wide_t odd_s5[3];

  dld_xf_wide_t even_s6[3];

  // The pass gathers the seven inputs one a cycle, so inputs come at least
  // seven cycles apart and every stage register holds its value until the
  // next input reaches that stage. Later stages therefore read x0, the DC
  // term and the sine sums from the stage that formed them.

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[5:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[6];

  // ==========================================================================
  // Stages 1 and 2: pair sums, then product operands
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (in_valid) begin
      first_s1 <= in_data[0];
      for (int i = 0; i < 3; i++) begin
        sum_s1[i].re  <= in_data[i+1].re + in_data[6-i].re;
        sum_s1[i].im  <= in_data[i+1].im + in_data[6-i].im;
        diff_s1[i].re <= in_data[i+1].re - in_data[6-i].re;
        diff_s1[i].im <= in_data[i+1].im - in_data[6-i].im;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      factor_s2[COS_SUM].re <= sum_s1[0].re + sum_s1[1].re + sum_s1[2].re;
      factor_s2[COS_SUM].im <= sum_s1[0].im + sum_s1[1].im + sum_s1[2].im;
      factor_s2[COS_13].re  <= sum_s1[0].re - sum_s1[2].re;
      factor_s2[COS_13].im  <= sum_s1[0].im - sum_s1[2].im;
      factor_s2[COS_23].re  <= sum_s1[1].re - sum_s1[2].re;
      factor_s2[COS_23].im  <= sum_s1[1].im - sum_s1[2].im;
      factor_s2[COS_MIX].re <= sum_s1[0].re + sum_s1[1].re - (sum_s1[2].re <<< 1);
      factor_s2[COS_MIX].im <= sum_s1[0].im + sum_s1[1].im - (sum_s1[2].im <<< 1);
      factor_s2[SIN_ALT].re <= diff_s1[0].re + diff_s1[1].re - diff_s1[2].re;
      factor_s2[SIN_ALT].im <= diff_s1[0].im + diff_s1[1].im - diff_s1[2].im;
      factor_s2[SIN_13].re  <= diff_s1[0].re + diff_s1[2].re;
      factor_s2[SIN_13].im  <= diff_s1[0].im + diff_s1[2].im;
      factor_s2[SIN_23].re  <= diff_s1[1].re + diff_s1[2].re;
      factor_s2[SIN_23].im  <= diff_s1[1].im + diff_s1[2].im;
      factor_s2[SIN_12].re  <= diff_s1[0].re - diff_s1[1].re;
      factor_s2[SIN_12].im  <= diff_s1[0].im - diff_s1[1].im;
    end
  end

  // ==========================================================================
  // Stages 3 and 4: constant products, then rounding
  // ==========================================================================
  function automatic logic signed [COEF_W-1:0] constant_of(int index);
    case (index)
      COS_SUM: return dld_xf_const_pkg::W7_C0;
      COS_13:  return dld_xf_const_pkg::W7_C1;
      COS_23:  return dld_xf_const_pkg::W7_C2;
      COS_MIX: return dld_xf_const_pkg::W7_C3;
      SIN_ALT: return dld_xf_const_pkg::W7_S0;
      SIN_13:  return dld_xf_const_pkg::W7_S1;
      SIN_23:  return dld_xf_const_pkg::W7_S2;
      default: return dld_xf_const_pkg::W7_S3;
    endcase
  endfunction

  for (genvar p = 0; p < PRODUCTS; p++) begin : g_product
    localparam logic signed [COEF_W-1:0] Coef = constant_of(p);

    dld_xf_cmul #(
        .COEF(Coef)
    ) u_re (
        .clk      (clk),
        .first_en (valid_pipe[1]),
        .second_en(valid_pipe[2]),
        .value    (factor_s2[p].re),
        .result   (rounded_s4[p].re)
    );

    dld_xf_cmul #(
        .COEF(Coef)
    ) u_im (
        .clk      (clk),
        .first_en (valid_pipe[1]),
        .second_en(valid_pipe[2]),
        .value    (factor_s2[p].im),
        .result   (rounded_s4[p].im)
    );
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      dc_s3.re <= first_s1.re + factor_s2[COS_SUM].re;
      dc_s3.im <= first_s1.im + factor_s2[COS_SUM].im;
    end
  end

  // ==========================================================================
  // Stages 5 and 6: convolution outputs for bins 1, 2 and 3
  // ==========================================================================
  dld_xf_wide_t c_b;
  dld_xf_wide_t c_c;
  dld_xf_wide_t c_d;
  dld_xf_wide_t s_a;
  dld_xf_wide_t s_b;
  dld_xf_wide_t s_c;
  dld_xf_wide_t s_d;

  assign c_b = rounded_s4[COS_13];
  assign c_c = rounded_s4[COS_23];
  assign c_d = rounded_s4[COS_MIX];
  assign s_a = rounded_s4[SIN_ALT];
  assign s_b = rounded_s4[SIN_13];
  assign s_c = rounded_s4[SIN_23];
  assign s_d = rounded_s4[SIN_12];

  // Index 0, 1, 2 holds bins 1, 2, 3
  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      base_s5.re         <= first_s1.re + rounded_s4[COS_SUM].re;
      base_s5.im         <= first_s1.im + rounded_s4[COS_SUM].im;
      even_part_s5[0].re <= c_b.re - c_d.re;
      even_part_s5[0].im <= c_b.im - c_d.im;
      even_part_s5[1].re <= c_c.re - c_d.re;
      even_part_s5[1].im <= c_c.im - c_d.im;
      even_part_s5[2].re <= (c_d.re <<< 1) - c_b.re - c_c.re;
      even_part_s5[2].im <= (c_d.im <<< 1) - c_b.im - c_c.im;
      odd_s5[0].re       <= s_a.re + s_b.re - (s_c.re <<< 1) + s_d.re;
      odd_s5[0].im       <= s_a.im + s_b.im - (s_c.im <<< 1) + s_d.im;
      odd_s5[1].re       <= s_a.re - (s_b.re <<< 1) + s_c.re + s_d.re;
      odd_s5[1].im       <= s_a.im - (s_b.im <<< 1) + s_c.im + s_d.im;
      odd_s5[2].re       <= (s_d.re <<< 1) - s_a.re - s_b.re - s_c.re;
      odd_s5[2].im       <= (s_d.im <<< 1) - s_a.im - s_b.im - s_c.im;
    end
    if (valid_pipe[4]) begin
      for (int k = 0; k < 3; k++) begin
        even_s6[k].re <= base_s5.re + even_part_s5[k].re;
        even_s6[k].im <= base_s5.im + even_part_s5[k].im;
      end
    end
  end

  // ==========================================================================
  // Stage 7: mirrored outputs
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (valid_pipe[5]) begin
      out_data[0] <= dc_s3;
      for (int k = 0; k < 3; k++) begin
        out_data[k+1].re <= even_s6[k].re + odd_s5[k].im;
        out_data[k+1].im <= even_s6[k].im - odd_s5[k].re;
        out_data[6-k].re <= even_s6[k].re - odd_s5[k].im;
        out_data[6-k].im <= even_s6[k].im + odd_s5[k].re;
      end
    end
  end

endmodule
