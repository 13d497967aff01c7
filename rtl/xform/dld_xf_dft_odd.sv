// ============================================================================
// dld_xf_dft_odd.sv : odd-length kernel in pair-symmetric form
// ============================================================================

module dld_xf_dft_odd
  import dld_xform_pkg::*;
#(
    parameter int unsigned N = 7
) (
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  dld_xf_wide_t in_data  [N],
    output logic         out_valid,
    output dld_xf_wide_t out_data [N]
);

  localparam int unsigned HALF = (N - 1) / 2;

  logic [4:0] valid_pipe;

  dld_xf_wide_t first_s1;
  dld_xf_wide_t sum_s1[HALF];
  dld_xf_wide_t diff_s1[HALF];

  dld_xf_wide_t dc_s2;

  dld_xf_wide_t dc_s3;
  dld_xf_wide_t cos_s3[HALF][HALF];
  dld_xf_wide_t sin_s3[HALF][HALF];

  dld_xf_wide_t dc_s4;
  dld_xf_wide_t even_s4[HALF];
  dld_xf_wide_t odd_s4[HALF];

  // ==========================================================================
  // Valid pipeline
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_pipe <= '0;
    end else begin
      valid_pipe <= {valid_pipe[3:0], in_valid};
    end
  end

  assign out_valid = valid_pipe[4];

  // ==========================================================================
  // Stage 1: pair sums and differences
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (in_valid) begin
      first_s1 <= in_data[0];
      for (int i = 0; i < HALF; i++) begin
        sum_s1[i].re  <= in_data[i+1].re + in_data[N-1-i].re;
        sum_s1[i].im  <= in_data[i+1].im + in_data[N-1-i].im;
        diff_s1[i].re <= in_data[i+1].re - in_data[N-1-i].re;
        diff_s1[i].im <= in_data[i+1].im - in_data[N-1-i].im;
      end
    end
  end

  // ==========================================================================
  // Stages 2 and 3: constant products, then rounding
  // ==========================================================================
  logic signed [WIDE_W-1:0] dc_re_s1;
  logic signed [WIDE_W-1:0] dc_im_s1;

  always_comb begin
    dc_re_s1 = first_s1.re;
    dc_im_s1 = first_s1.im;
    for (int i = 0; i < HALF; i++) begin
      dc_re_s1 = dc_re_s1 + sum_s1[i].re;
      dc_im_s1 = dc_im_s1 + sum_s1[i].im;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[0]) begin
      dc_s2.re <= dc_re_s1;
      dc_s2.im <= dc_im_s1;
    end
  end

  // x0 + sum of rc(s_i, C_i) equals the DC sum plus the sum of
  // rc(s_i, C_i - 1.0) exactly, so the cosine sums start from the DC sum and
  // x0 needs no delay to stage 4
  for (genvar k = 0; k < HALF; k++) begin : g_out
    for (genvar i = 0; i < HALF; i++) begin : g_term
      localparam logic signed [COEF_W-1:0] Cos = COEF_W'(int'(dld_xf_const_pkg::kernel_cos(
          N, ((k + 1) * (i + 1)) % N
      )) - (1 << COEF_FRAC));
      localparam logic signed [COEF_W-1:0] Sin = dld_xf_const_pkg::kernel_sin(
          N, ((k + 1) * (i + 1)) % N
      );

      dld_xf_cmul #(
          .COEF(Cos)
      ) u_cos_re (
          .clk      (clk),
          .first_en (valid_pipe[0]),
          .second_en(valid_pipe[1]),
          .value    (sum_s1[i].re),
          .result   (cos_s3[k][i].re)
      );

      dld_xf_cmul #(
          .COEF(Cos)
      ) u_cos_im (
          .clk      (clk),
          .first_en (valid_pipe[0]),
          .second_en(valid_pipe[1]),
          .value    (sum_s1[i].im),
          .result   (cos_s3[k][i].im)
      );

      dld_xf_cmul #(
          .COEF(Sin)
      ) u_sin_re (
          .clk      (clk),
          .first_en (valid_pipe[0]),
          .second_en(valid_pipe[1]),
          .value    (diff_s1[i].re),
          .result   (sin_s3[k][i].re)
      );

      dld_xf_cmul #(
          .COEF(Sin)
      ) u_sin_im (
          .clk      (clk),
          .first_en (valid_pipe[0]),
          .second_en(valid_pipe[1]),
          .value    (diff_s1[i].im),
          .result   (sin_s3[k][i].im)
      );
    end
  end

  always_ff @(posedge clk) begin
    if (valid_pipe[1]) begin
      dc_s3 <= dc_s2;
    end
  end

  // ==========================================================================
  // Stage 4: cosine and sine sums
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (valid_pipe[2]) begin
      dc_s4 <= dc_s3;
      for (int k = 0; k < HALF; k++) begin
        even_s4[k] <= sum_terms(dc_s3, cos_s3[k]);
        odd_s4[k]  <= sum_terms('0, sin_s3[k]);
      end
    end
  end

  function automatic dld_xf_wide_t sum_terms(dld_xf_wide_t start, dld_xf_wide_t terms[HALF]);
    dld_xf_wide_t total;
    total = start;
    for (int i = 0; i < HALF; i++) begin
      total.re = total.re + terms[i].re;
      total.im = total.im + terms[i].im;
    end
    return total;
  endfunction

  // ==========================================================================
  // Stage 5: mirrored outputs
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (valid_pipe[3]) begin
      out_data[0] <= dc_s4;
      for (int k = 0; k < HALF; k++) begin
        out_data[k+1].re   <= even_s4[k].re + odd_s4[k].im;
        out_data[k+1].im   <= even_s4[k].im - odd_s4[k].re;
        out_data[N-1-k].re <= even_s4[k].re - odd_s4[k].im;
        out_data[N-1-k].im <= even_s4[k].im + odd_s4[k].re;
      end
    end
  end

endmodule
