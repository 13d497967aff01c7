// ============================================================================
// dld_xf_dft9.sv : nine-point kernel (3 x 3 with internal twiddles)
// ============================================================================

module dld_xf_dft9
  import dld_xform_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  dld_xf_wide_t in_data  [9],
    output logic         out_valid,
    output dld_xf_wide_t out_data [9]
);

  logic               inner_valid[3];
  dld_xf_wide_t       inner_in   [3] [3];
  dld_xf_wide_t       inner_out  [3] [3];
  logic         [1:0] turn_valid;
  logic               outer_valid[3];
  dld_xf_wide_t       outer_in   [3] [3];
  dld_xf_wide_t       outer_out  [3] [3];

  // First 3-point kernels over n1, input index 3 n1 + n2
  for (genvar n2 = 0; n2 < 3; n2++) begin : g_inner
    for (genvar n1 = 0; n1 < 3; n1++) begin : g_in
      assign inner_in[n2][n1] = in_data[3*n1+n2];
    end

    dld_xf_dft_odd #(
        .N(3)
    ) u_dft3 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_data  (inner_in[n2]),
        .out_valid(inner_valid[n2]),
        .out_data (inner_out[n2])
    );
  end

  // Twiddles exp(-j 2 pi n2 k1 / 9), one rounding per component
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_valid <= '0;
    end else begin
      turn_valid <= {turn_valid[0], inner_valid[0]};
    end
  end

  for (genvar n2 = 0; n2 < 3; n2++) begin : g_turn
    for (genvar k1 = 0; k1 < 3; k1++) begin : g_bin
      if (n2 * k1 == 0) begin : g_plain
        dld_xf_wide_t delay;

        always_ff @(posedge clk) begin
          if (inner_valid[0]) begin
            delay <= inner_out[n2][k1];
          end
          if (turn_valid[0]) begin
            outer_in[k1][n2] <= delay;
          end
        end
      end else begin : g_rotate
        localparam logic signed [COEF_W-1:0] Cos = dld_xf_const_pkg::kernel_cos(9, n2 * k1);
        localparam logic signed [COEF_W-1:0] Sin = dld_xf_const_pkg::kernel_sin(9, n2 * k1);

        localparam logic signed [8:0] CosHigh = 9'($signed(Cos[COEF_W-1:8]));
        localparam logic signed [8:0] CosLow = $signed({1'b0, Cos[7:0]});
        localparam logic signed [8:0] SinHigh = 9'($signed(Sin[COEF_W-1:8]));
        localparam logic signed [8:0] SinLow = $signed({1'b0, Sin[7:0]});

        dld_xf_wide_t              value;
        logic signed  [PROD_W-1:0] re_part;
        logic signed  [PROD_W-1:0] im_part;
        logic signed  [PROD_W-1:0] re_cos_high;
        logic signed  [PROD_W-1:0] re_cos_low;
        logic signed  [PROD_W-1:0] im_sin_high;
        logic signed  [PROD_W-1:0] im_sin_low;
        logic signed  [PROD_W-1:0] im_cos_high;
        logic signed  [PROD_W-1:0] im_cos_low;
        logic signed  [PROD_W-1:0] re_sin_high;
        logic signed  [PROD_W-1:0] re_sin_low;

        assign value = inner_out[n2][k1];

        // Products split at bit 8 of the constant, one rounding per component
        always_ff @(posedge clk) begin
          if (inner_valid[0]) begin
            re_cos_high <= PROD_W'(value.re) * PROD_W'(CosHigh);
            re_cos_low  <= PROD_W'(value.re) * PROD_W'(CosLow);
            im_sin_high <= PROD_W'(value.im) * PROD_W'(SinHigh);
            im_sin_low  <= PROD_W'(value.im) * PROD_W'(SinLow);
            im_cos_high <= PROD_W'(value.im) * PROD_W'(CosHigh);
            im_cos_low  <= PROD_W'(value.im) * PROD_W'(CosLow);
            re_sin_high <= PROD_W'(value.re) * PROD_W'(SinHigh);
            re_sin_low  <= PROD_W'(value.re) * PROD_W'(SinLow);
          end
          if (turn_valid[0]) begin
            outer_in[k1][n2].re <= round_coef(re_part);
            outer_in[k1][n2].im <= round_coef(im_part);
          end
        end

        assign re_part = ((re_cos_high + im_sin_high) <<< 8) + re_cos_low + im_sin_low;
        assign im_part = ((im_cos_high - re_sin_high) <<< 8) + im_cos_low - re_sin_low;
      end
    end
  end

  // Second 3-point kernels over n2, output index k1 + 3 k2
  for (genvar k1 = 0; k1 < 3; k1++) begin : g_outer
    dld_xf_dft_odd #(
        .N(3)
    ) u_dft3 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (turn_valid[1]),
        .in_data  (outer_in[k1]),
        .out_valid(outer_valid[k1]),
        .out_data (outer_out[k1])
    );

    for (genvar k2 = 0; k2 < 3; k2++) begin : g_out
      assign out_data[k1+3*k2] = outer_out[k1][k2];
    end
  end

  assign out_valid = outer_valid[0];

  // Every kernel of a column starts in the same cycle
  logic unused_valid;

  assign unused_valid = ^{inner_valid[1], inner_valid[2], outer_valid[1], outer_valid[2]};

endmodule
