// ============================================================================
// dld_xf_dft15.sv : fifteen-point prime-factor kernel (3 x 5)
// ============================================================================

module dld_xf_dft15
  import dld_xform_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  dld_xf_wide_t in_data  [15],
    output logic         out_valid,
    output dld_xf_wide_t out_data [15]
);

  logic         inner_valid[5];
  dld_xf_wide_t inner_in   [5] [3];
  dld_xf_wide_t inner_out  [5] [3];
  logic         outer_valid[3];
  dld_xf_wide_t outer_in   [3] [5];
  dld_xf_wide_t outer_out  [3] [5];

  // Three-point columns, input index (5 c + 3 d) mod 15
  for (genvar d = 0; d < 5; d++) begin : g_inner
    for (genvar c = 0; c < 3; c++) begin : g_in
      assign inner_in[d][c] = in_data[(5*c+3*d)%15];
    end

    dld_xf_dft_odd #(
        .N(3)
    ) u_dft3 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (in_valid),
        .in_data  (inner_in[d]),
        .out_valid(inner_valid[d]),
        .out_data (inner_out[d])
    );
  end

  // Five-point rows, output index (10 kc + 6 kd) mod 15
  for (genvar kc = 0; kc < 3; kc++) begin : g_outer
    for (genvar d = 0; d < 5; d++) begin : g_in
      assign outer_in[kc][d] = inner_out[d][kc];
    end

    dld_xf_dft5 u_dft5 (
        .clk      (clk),
        .rst_n    (rst_n),
        .in_valid (inner_valid[0]),
        .in_data  (outer_in[kc]),
        .out_valid(outer_valid[kc]),
        .out_data (outer_out[kc])
    );

    for (genvar kd = 0; kd < 5; kd++) begin : g_out
      assign out_data[(10*kc+6*kd)%15] = outer_out[kc][kd];
    end
  end

  assign out_valid = outer_valid[0];

  // Every kernel of a column starts in the same cycle
  logic unused_valid;

  assign unused_valid = ^{inner_valid[1], inner_valid[2], inner_valid[3], inner_valid[4],
                          outer_valid[1], outer_valid[2]};

endmodule
