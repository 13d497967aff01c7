// ============================================================================
// dld_demap_qam32.sv : max-log bit metrics of cross 32QAM
// ============================================================================

module dld_demap_qam32
  import dld_pkg::*;
#(
    parameter  int unsigned METRIC_W = SYM_IQ_W + 2,
    localparam int unsigned BITS     = 5,
    localparam int unsigned LAT      = 7
) (
    input logic clk,
    input logic advance,

    input  logic signed [SYM_IQ_W-1:0]                in_re,
    input  logic signed [SYM_IQ_W-1:0]                in_im,
    output logic signed [    BITS-1:0][METRIC_W-1:0]  out_metric
);

  localparam int unsigned POINTS = 8;
  localparam int unsigned SUM_W = SYM_IQ_W + 5;
  localparam int signed METRIC_MAX = 2 ** (METRIC_W - 1) - 1;

  typedef logic signed [SUM_W-1:0] sum_t;
  typedef logic [1:0] level_t;

  // First-quadrant points in label order (b2 b3 b4), axis level index 0, 1, 2
  // for 1, 3 and 5 units
  localparam level_t POINT_I[POINTS] = '{2'd0, 2'd1, 2'd2, 2'd2, 2'd0, 2'd1, 2'd0, 2'd1};
  localparam level_t POINT_Q[POINTS] = '{2'd0, 2'd0, 2'd0, 2'd1, 2'd1, 2'd1, 2'd2, 2'd2};

  // Energy term (i^2 + q^2) x 458, half the squared axis unit of 915.9
  localparam int PENALTY[POINTS] = '{916, 4580, 11908, 15572, 4580, 8244, 11908, 15572};

  function automatic sum_t max2(input sum_t a, input sum_t b);
    max2 = (a >= b) ? a : b;
  endfunction

  function automatic logic signed [METRIC_W-1:0] saturate(input sum_t value);
    if (value > SUM_W'(METRIC_MAX)) begin
      saturate = METRIC_W'(METRIC_MAX);
    end else if (value < -SUM_W'(METRIC_MAX)) begin
      saturate = METRIC_W'(-METRIC_MAX);
    end else begin
      saturate = METRIC_W'(value);
    end
  endfunction

  // ==========================================================================
  // Sign chain
  // ==========================================================================
  logic [LAT-1:1] re_neg_r;
  logic [LAT-1:1] im_neg_r;

  always_ff @(posedge clk) begin
    if (advance) begin
      re_neg_r <= {re_neg_r[LAT-2:1], in_re[SYM_IQ_W-1]};
      im_neg_r <= {im_neg_r[LAT-2:1], in_im[SYM_IQ_W-1]};
    end
  end

  // ==========================================================================
  // Stage 1: magnitudes
  // ==========================================================================
  sum_t re_abs_s1;
  sum_t im_abs_s1;

  always_ff @(posedge clk) begin
    if (advance) begin
      re_abs_s1 <= in_re[SYM_IQ_W-1] ? -SUM_W'(in_re) : SUM_W'(in_re);
      im_abs_s1 <= in_im[SYM_IQ_W-1] ? -SUM_W'(in_im) : SUM_W'(in_im);
    end
  end

  // ==========================================================================
  // Stage 2: one, three and five axis units
  // ==========================================================================
  sum_t re_level_s2[3];
  sum_t im_level_s2[3];

  always_ff @(posedge clk) begin
    if (advance) begin
      re_level_s2[0] <= re_abs_s1;
      re_level_s2[1] <= re_abs_s1 + (re_abs_s1 <<< 1);
      re_level_s2[2] <= re_abs_s1 + (re_abs_s1 <<< 2);
      im_level_s2[0] <= im_abs_s1;
      im_level_s2[1] <= im_abs_s1 + (im_abs_s1 <<< 1);
      im_level_s2[2] <= im_abs_s1 + (im_abs_s1 <<< 2);
    end
  end

  // ==========================================================================
  // Stage 3: point metrics, same quadrant and mirrored in I or Q
  // ==========================================================================
  sum_t same_s3  [POINTS];
  sum_t flip_i_s3[POINTS];
  sum_t flip_q_s3[POINTS];

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int p = 0; p < POINTS; p++) begin
        same_s3[p]   <= re_level_s2[POINT_I[p]] + im_level_s2[POINT_Q[p]] - SUM_W'(PENALTY[p]);
        flip_i_s3[p] <= im_level_s2[POINT_Q[p]] - re_level_s2[POINT_I[p]] - SUM_W'(PENALTY[p]);
        flip_q_s3[p] <= re_level_s2[POINT_I[p]] - im_level_s2[POINT_Q[p]] - SUM_W'(PENALTY[p]);
      end
    end
  end

  // ==========================================================================
  // Stage 4: pairs
  // ==========================================================================
  // Label bit b2 splits points 0-3 from 4-7, b3 splits {0,1,4,5} from
  // {2,3,6,7} and b4 splits {0,2,4,6} from {1,3,5,7}.
  sum_t same_pair_s4  [4];
  sum_t same_b3_s4    [4];
  sum_t same_b4_s4    [4];
  sum_t flip_i_pair_s4[4];
  sum_t flip_q_pair_s4[4];

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int n = 0; n < 4; n++) begin
        same_pair_s4[n]   <= max2(same_s3[2*n], same_s3[2*n+1]);
        flip_i_pair_s4[n] <= max2(flip_i_s3[2*n], flip_i_s3[2*n+1]);
        flip_q_pair_s4[n] <= max2(flip_q_s3[2*n], flip_q_s3[2*n+1]);
      end
      same_b4_s4[0] <= max2(same_s3[0], same_s3[2]);
      same_b4_s4[1] <= max2(same_s3[1], same_s3[3]);
      same_b4_s4[2] <= max2(same_s3[4], same_s3[6]);
      same_b4_s4[3] <= max2(same_s3[5], same_s3[7]);
      same_b3_s4[0] <= max2(same_s3[0], same_s3[4]);
      same_b3_s4[1] <= max2(same_s3[1], same_s3[5]);
      same_b3_s4[2] <= max2(same_s3[2], same_s3[6]);
      same_b3_s4[3] <= max2(same_s3[3], same_s3[7]);
    end
  end

  // ==========================================================================
  // Stage 5: maxima of four
  // ==========================================================================
  sum_t bit_max_s5 [3][2];
  sum_t flip_i_s5  [2];
  sum_t flip_q_s5  [2];

  always_ff @(posedge clk) begin
    if (advance) begin
      bit_max_s5[0][0] <= max2(same_pair_s4[0], same_pair_s4[1]);
      bit_max_s5[0][1] <= max2(same_pair_s4[2], same_pair_s4[3]);
      bit_max_s5[1][0] <= max2(same_b3_s4[0], same_b3_s4[1]);
      bit_max_s5[1][1] <= max2(same_b3_s4[2], same_b3_s4[3]);
      bit_max_s5[2][0] <= max2(same_b4_s4[0], same_b4_s4[2]);
      bit_max_s5[2][1] <= max2(same_b4_s4[1], same_b4_s4[3]);
      flip_i_s5[0]     <= max2(flip_i_pair_s4[0], flip_i_pair_s4[1]);
      flip_i_s5[1]     <= max2(flip_i_pair_s4[2], flip_i_pair_s4[3]);
      flip_q_s5[0]     <= max2(flip_q_pair_s4[0], flip_q_pair_s4[1]);
      flip_q_s5[1]     <= max2(flip_q_pair_s4[2], flip_q_pair_s4[3]);
    end
  end

  // ==========================================================================
  // Stage 6: label-bit metrics, maxima of eight
  // ==========================================================================
  logic signed [METRIC_W-1:0] label_metric_s6[3];
  sum_t                       same_max_s6;
  sum_t                       flip_i_max_s6;
  sum_t                       flip_q_max_s6;

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int b = 0; b < 3; b++) begin
        label_metric_s6[b] <= saturate(bit_max_s5[b][0] - bit_max_s5[b][1]);
      end
      same_max_s6   <= max2(bit_max_s5[0][0], bit_max_s5[0][1]);
      flip_i_max_s6 <= max2(flip_i_s5[0], flip_i_s5[1]);
      flip_q_max_s6 <= max2(flip_q_s5[0], flip_q_s5[1]);
    end
  end

  // ==========================================================================
  // Stage 7: sign-bit metrics
  // ==========================================================================
  sum_t sign_i_diff;
  sum_t sign_q_diff;

  // The sign of the input swaps the operands, which keeps a negation off the
  // path ahead of the saturation.
  assign sign_i_diff = re_neg_r[LAT-1] ? flip_i_max_s6 - same_max_s6
                                       : same_max_s6 - flip_i_max_s6;
  assign sign_q_diff = im_neg_r[LAT-1] ? flip_q_max_s6 - same_max_s6
                                       : same_max_s6 - flip_q_max_s6;

  always_ff @(posedge clk) begin
    if (advance) begin
      out_metric[0] <= saturate(sign_i_diff);
      out_metric[1] <= saturate(sign_q_diff);
      for (int b = 0; b < 3; b++) begin
        out_metric[b+2] <= label_metric_s6[b];
      end
    end
  end

endmodule
