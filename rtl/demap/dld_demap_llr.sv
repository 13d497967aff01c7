// ============================================================================
// dld_demap_llr.sv : CSI-weighted max-log LLRs for 4, 16 and 64QAM
// ============================================================================

module dld_demap_llr
  import dld_pkg::*;
#(
    localparam int unsigned MAX_BITS = 6
) (
    input logic clk,
    input logic rst_n,
    input logic advance,

    input logic     in_valid,
    input dld_sym_t in_sym,
    input dld_qam_e in_qam,

    output logic                           busy,
    output logic                           out_valid,
    output logic [MAX_BITS-1:0][LLR_W-1:0] out_llr
);

  localparam int unsigned METRIC_W = SYM_IQ_W + 2;
  localparam int unsigned WEIGHT_W = METRIC_W + CSI_W + 1;
  localparam int unsigned STAGES = 6;
  localparam int signed LLR_MAX = 2 ** (LLR_W - 1) - 1;

  // Decision thresholds in the symbol format (1.0 = 4096)
  localparam int unsigned T16_INNER = 2590;
  localparam int unsigned T64_OUTER = 2528;
  localparam int unsigned T64_INNER = 1264;

  localparam int unsigned SHIFT_QAM4 = 10;
  localparam int unsigned SHIFT_QAM16 = 9;
  localparam int unsigned SHIFT_QAM64 = 8;

  typedef logic signed [METRIC_W-1:0] metric_t;

  logic     [ STAGES:1] valid_r;
  dld_qam_e             qam_r   [STAGES-1];
  logic     [CSI_W-1:0] csi_r   [       3];

  // ==========================================================================
  // Valid and tag chain
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else if (advance) begin
      valid_r <= {valid_r[STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      qam_r[0] <= in_qam;
      csi_r[0] <= in_sym.csi;
      for (int s = 1; s < STAGES - 1; s++) begin
        qam_r[s] <= qam_r[s-1];
      end
      for (int s = 1; s < 3; s++) begin
        csi_r[s] <= csi_r[s-1];
      end
    end
  end

  // ==========================================================================
  // Stage 1: magnitudes
  // ==========================================================================
  metric_t re_s1;
  metric_t im_s1;
  metric_t re_abs_s1;
  metric_t im_abs_s1;

  always_ff @(posedge clk) begin
    if (advance) begin
      re_s1     <= METRIC_W'(in_sym.re);
      im_s1     <= METRIC_W'(in_sym.im);
      re_abs_s1 <= in_sym.re[SYM_IQ_W-1] ? -METRIC_W'(in_sym.re) : METRIC_W'(in_sym.re);
      im_abs_s1 <= in_sym.im[SYM_IQ_W-1] ? -METRIC_W'(in_sym.im) : METRIC_W'(in_sym.im);
    end
  end

  // ==========================================================================
  // Stage 2: distance to the first threshold
  // ==========================================================================
  metric_t re_s2;
  metric_t im_s2;
  metric_t re_mid_s2;
  metric_t im_mid_s2;

  always_ff @(posedge clk) begin
    if (advance) begin
      re_s2 <= re_s1;
      im_s2 <= im_s1;
      if (qam_r[0] == QAM_64) begin
        re_mid_s2 <= re_abs_s1 - METRIC_W'(T64_OUTER);
        im_mid_s2 <= im_abs_s1 - METRIC_W'(T64_OUTER);
      end else begin
        re_mid_s2 <= re_abs_s1 - METRIC_W'(T16_INNER);
        im_mid_s2 <= im_abs_s1 - METRIC_W'(T16_INNER);
      end
    end
  end

  // ==========================================================================
  // Stage 3: distance to the second threshold, metric order
  // ==========================================================================
  metric_t metric_s3[MAX_BITS];

  function automatic metric_t inner_metric(input metric_t value);
    metric_t magnitude;
    magnitude    = value[METRIC_W-1] ? -value : value;
    inner_metric = magnitude - METRIC_W'(T64_INNER);
  endfunction

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int b = 0; b < MAX_BITS; b++) begin
        metric_s3[b] <= '0;
      end
      case (qam_r[1])
        QAM_4: begin
          metric_s3[0] <= re_s2;
          metric_s3[1] <= im_s2;
        end
        QAM_16: begin
          metric_s3[0] <= re_s2;
          metric_s3[1] <= re_mid_s2;
          metric_s3[2] <= im_s2;
          metric_s3[3] <= im_mid_s2;
        end
        QAM_64: begin
          metric_s3[0] <= re_s2;
          metric_s3[1] <= re_mid_s2;
          metric_s3[2] <= inner_metric(re_mid_s2);
          metric_s3[3] <= im_s2;
          metric_s3[4] <= im_mid_s2;
          metric_s3[5] <= inner_metric(im_mid_s2);
        end
        default: ;
      endcase
    end
  end

  // ==========================================================================
  // Stage 4 and 5: CSI weight as two partial products, rounding added
  // ==========================================================================
  logic signed [WEIGHT_W-1:0] weight_low_s4 [MAX_BITS];
  logic signed [WEIGHT_W-1:0] weight_high_s4[MAX_BITS];
  logic signed [WEIGHT_W-1:0] weighted_s5   [MAX_BITS];

  logic signed [WEIGHT_W-1:0] round_half;

  always_comb begin
    case (qam_r[3])
      QAM_4:   round_half = WEIGHT_W'(2 ** (SHIFT_QAM4 - 1));
      QAM_16:  round_half = WEIGHT_W'(2 ** (SHIFT_QAM16 - 1));
      default: round_half = WEIGHT_W'(2 ** (SHIFT_QAM64 - 1));
    endcase
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int b = 0; b < MAX_BITS; b++) begin
        weight_low_s4[b]  <= metric_s3[b] * $signed({1'b0, csi_r[2][1:0]});
        weight_high_s4[b] <= metric_s3[b] * $signed({1'b0, csi_r[2][3:2]});
        weighted_s5[b]    <= weight_low_s4[b] + (weight_high_s4[b] <<< 2) + round_half;
      end
    end
  end

  // ==========================================================================
  // Stage 6: shift and saturate
  // ==========================================================================
  function automatic logic [LLR_W-1:0] round_llr(input logic signed [WEIGHT_W-1:0] value,
                                                 input dld_qam_e qam);
    logic signed [WEIGHT_W-1:0] shifted;
    case (qam)
      QAM_4:   shifted = value >>> SHIFT_QAM4;
      QAM_16:  shifted = value >>> SHIFT_QAM16;
      default: shifted = value >>> SHIFT_QAM64;
    endcase
    if (shifted > WEIGHT_W'(LLR_MAX)) begin
      round_llr = LLR_W'(LLR_MAX);
    end else if (shifted < -WEIGHT_W'(LLR_MAX)) begin
      round_llr = LLR_W'(-LLR_MAX);
    end else begin
      round_llr = LLR_W'(shifted);
    end
  endfunction

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int b = 0; b < MAX_BITS; b++) begin
        out_llr[b] <= round_llr(weighted_s5[b], qam_r[4]);
      end
    end
  end

  assign out_valid = valid_r[STAGES];
  assign busy      = (valid_r != '0);

endmodule
