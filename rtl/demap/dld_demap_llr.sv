// ============================================================================
// dld_demap_llr.sv : CSI-weighted max-log LLRs for 4 to 64QAM
// ============================================================================

module dld_demap_llr
  import dld_pkg::*;
#(
    parameter  bit          SMALL    = 1'b0,
    localparam int unsigned MAX_BITS = 6,
    localparam int unsigned STAGES   = SMALL ? 6 : 10
) (
    input logic clk,
    input logic rst_n,
    input logic advance,
    input logic clear,

    input logic     in_valid,
    input dld_sym_t in_sym,
    input dld_qam_e in_qam,

    output logic                           busy,
    output logic                           out_valid,
    output logic [MAX_BITS-1:0][LLR_W-1:0] out_llr,
    output dld_qam_e                       out_qam
);

  localparam int unsigned METRIC_W = SYM_IQ_W + 2;
  localparam int unsigned WEIGHT_W = METRIC_W + CSI_W + 1;
  localparam int unsigned METRIC_STAGE = STAGES - 3;
  localparam int unsigned SQUARE_BASE = METRIC_STAGE - 3;
  localparam int signed LLR_MAX = 2 ** (LLR_W - 1) - 1;

  // Decision thresholds in the symbol format (1.0 = 4096)
  localparam int unsigned T16_INNER = 2590;
  localparam int unsigned T64_OUTER = 2528;
  localparam int unsigned T64_INNER = 1264;

  localparam int unsigned SHIFT_QAM4 = 10;
  localparam int unsigned SHIFT_QAM16 = 9;
  localparam int unsigned SHIFT_QAM32 = 10;
  localparam int unsigned SHIFT_QAM64 = 8;

  typedef logic signed [METRIC_W-1:0] metric_t;

  logic     [ STAGES:1] valid_r;
  dld_qam_e             qam_r   [1:STAGES];
  logic     [CSI_W-1:0] csi_r   [1:METRIC_STAGE];

  // ==========================================================================
  // Valid and tag chain
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else if (clear) begin
      valid_r <= '0;
    end else if (advance) begin
      valid_r <= {valid_r[STAGES-1:1], in_valid};
    end
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      qam_r[1] <= in_qam;
      csi_r[1] <= in_sym.csi;
      for (int s = 2; s <= STAGES; s++) begin
        qam_r[s] <= qam_r[s-1];
      end
      for (int s = 2; s <= METRIC_STAGE; s++) begin
        csi_r[s] <= csi_r[s-1];
      end
    end
  end

  // ==========================================================================
  // Square-constellation input
  // ==========================================================================
  // In the large build the square path starts SQUARE_BASE stages late, so
  // that its metrics meet the 32QAM metrics. Its stages are counted from its
  // own input.
  logic signed [SYM_IQ_W-1:0] square_re;
  logic signed [SYM_IQ_W-1:0] square_im;

  if (SMALL) begin : g_square_direct
    assign square_re = in_sym.re;
    assign square_im = in_sym.im;
  end else begin : g_square_delay
    logic signed [SYM_IQ_W-1:0] re_dly[SQUARE_BASE];
    logic signed [SYM_IQ_W-1:0] im_dly[SQUARE_BASE];

    always_ff @(posedge clk) begin
      if (advance) begin
        re_dly[0] <= in_sym.re;
        im_dly[0] <= in_sym.im;
        for (int s = 1; s < SQUARE_BASE; s++) begin
          re_dly[s] <= re_dly[s-1];
          im_dly[s] <= im_dly[s-1];
        end
      end
    end

    assign square_re = re_dly[SQUARE_BASE-1];
    assign square_im = im_dly[SQUARE_BASE-1];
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
      re_s1     <= METRIC_W'(square_re);
      im_s1     <= METRIC_W'(square_im);
      re_abs_s1 <= square_re[SYM_IQ_W-1] ? -METRIC_W'(square_re) : METRIC_W'(square_re);
      im_abs_s1 <= square_im[SYM_IQ_W-1] ? -METRIC_W'(square_im) : METRIC_W'(square_im);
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
      if (qam_r[SQUARE_BASE+1] == QAM_64) begin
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
      case (qam_r[SQUARE_BASE+2])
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
  // 32QAM metrics
  // ==========================================================================
  metric_t metric_w[MAX_BITS];

  if (SMALL) begin : g_square_only
    assign metric_w = metric_s3;
  end else begin : g_qam32
    logic [4:0][METRIC_W-1:0] qam32_metric;

    dld_demap_qam32 #(
        .METRIC_W(METRIC_W)
    ) u_qam32 (
        .clk       (clk),
        .advance   (advance),
        .in_re     (in_sym.re),
        .in_im     (in_sym.im),
        .out_metric(qam32_metric)
    );

    always_comb begin
      metric_w = metric_s3;
      if (qam_r[METRIC_STAGE] == QAM_32) begin
        for (int b = 0; b < 5; b++) begin
          metric_w[b] = metric_t'(qam32_metric[b]);
        end
        metric_w[5] = '0;
      end
    end
  end

  // ==========================================================================
  // CSI weight as two partial products, rounding added
  // ==========================================================================
  logic signed [WEIGHT_W-1:0] weight_low_m1 [MAX_BITS];
  logic signed [WEIGHT_W-1:0] weight_high_m1[MAX_BITS];
  logic signed [WEIGHT_W-1:0] weighted_m2   [MAX_BITS];

  logic signed [WEIGHT_W-1:0] round_half;

  always_comb begin
    case (qam_r[METRIC_STAGE+1])
      QAM_4:   round_half = WEIGHT_W'(2 ** (SHIFT_QAM4 - 1));
      QAM_16:  round_half = WEIGHT_W'(2 ** (SHIFT_QAM16 - 1));
      QAM_32:  round_half = WEIGHT_W'(2 ** (SHIFT_QAM32 - 1));
      default: round_half = WEIGHT_W'(2 ** (SHIFT_QAM64 - 1));
    endcase
  end

  always_ff @(posedge clk) begin
    if (advance) begin
      for (int b = 0; b < MAX_BITS; b++) begin
        weight_low_m1[b]  <= metric_w[b] * $signed({1'b0, csi_r[METRIC_STAGE][1:0]});
        weight_high_m1[b] <= metric_w[b] * $signed({1'b0, csi_r[METRIC_STAGE][3:2]});
        weighted_m2[b]    <= weight_low_m1[b] + (weight_high_m1[b] <<< 2) + round_half;
      end
    end
  end

  // ==========================================================================
  // Last stage: shift and saturate
  // ==========================================================================
  function automatic logic [LLR_W-1:0] round_llr(input logic signed [WEIGHT_W-1:0] value,
                                                 input dld_qam_e qam);
    logic signed [WEIGHT_W-1:0] shifted;
    case (qam)
      QAM_4:   shifted = value >>> SHIFT_QAM4;
      QAM_16:  shifted = value >>> SHIFT_QAM16;
      QAM_32:  shifted = value >>> SHIFT_QAM32;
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
        out_llr[b] <= round_llr(weighted_m2[b], qam_r[STAGES-1]);
      end
    end
  end

  assign out_valid = valid_r[STAGES];
  assign out_qam   = qam_r[STAGES];
  assign busy      = (valid_r != '0);

endmodule
