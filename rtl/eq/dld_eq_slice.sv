// ============================================================================
// dld_eq_slice.sv : hard decision of one equalized symbol
// ============================================================================

module dld_eq_slice
  import dld_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic signed [SYM_IQ_W-1:0] sym_re,
    input  logic signed [SYM_IQ_W-1:0] sym_im,
    input  dld_qam_e                   qam,
    input  logic                       in_time,
    output logic signed [    XF_W-1:0] level_re,
    output logic signed [    XF_W-1:0] level_im
);

  // Symbol-format levels and the time-domain levels of a single-carrier
  // slice, round(level x 4,096 / 1,066)
  localparam int unsigned LEVEL_4 = 2896;
  localparam int unsigned LEVEL_16_INNER = 1295;
  localparam int unsigned LEVEL_16_OUTER = 3885;
  localparam int unsigned DECISION_16 = 2590;
  localparam int unsigned LEVEL_64_1 = 632;
  localparam int unsigned LEVEL_64_3 = 1896;
  localparam int unsigned LEVEL_64_5 = 3160;
  localparam int unsigned LEVEL_64_7 = 4424;
  localparam int unsigned DECISION_64_2 = 1264;
  localparam int unsigned DECISION_64_4 = 2528;
  localparam int unsigned DECISION_64_6 = 3792;
  localparam int unsigned LEVEL_32_1 = 916;
  localparam int unsigned LEVEL_32_3 = 2748;
  localparam int unsigned LEVEL_32_5 = 4580;
  localparam int unsigned DECISION_32_2 = 1832;
  localparam int unsigned DECISION_32_4 = 3664;

  localparam int unsigned TIME_4 = 11128;
  localparam int unsigned TIME_16_INNER = 4976;
  localparam int unsigned TIME_16_OUTER = 14928;
  localparam int unsigned TIME_64_1 = 2428;
  localparam int unsigned TIME_64_3 = 7285;
  localparam int unsigned TIME_64_5 = 12142;
  localparam int unsigned TIME_64_7 = 16999;
  localparam int unsigned TIME_32_1 = 3520;
  localparam int unsigned TIME_32_3 = 10559;
  localparam int unsigned TIME_32_5 = 17598;

  typedef enum logic [1:0] {
    CROSS_1,
    CROSS_3,
    CROSS_5
  } cross_e;

  logic   [SYM_IQ_W-1:0] mag_re;
  logic   [SYM_IQ_W-1:0] mag_im;
  logic   [    XF_W-1:0] square_re;
  logic   [    XF_W-1:0] square_im;
  logic   [    XF_W-1:0] cross_level_re;
  logic   [    XF_W-1:0] cross_level_im;
  logic   [    XF_W-1:0] mag_level_re;
  logic   [    XF_W-1:0] mag_level_im;

  assign mag_re = sym_re[SYM_IQ_W-1] ? SYM_IQ_W'(-sym_re) : SYM_IQ_W'(sym_re);
  assign mag_im = sym_im[SYM_IQ_W-1] ? SYM_IQ_W'(-sym_im) : SYM_IQ_W'(sym_im);

  // ==========================================================================
  // Square constellations, one axis at a time
  // ==========================================================================
  function automatic logic [XF_W-1:0] square_level(input logic [SYM_IQ_W-1:0] magnitude,
                                                   input dld_qam_e qam_code, input logic time_level);
    logic [XF_W-1:0] level;
    case (qam_code)
      QAM_4, QAM_4NR: level = time_level ? XF_W'(TIME_4) : XF_W'(LEVEL_4);
      QAM_16: begin
        if (magnitude >= SYM_IQ_W'(DECISION_16)) begin
          level = time_level ? XF_W'(TIME_16_OUTER) : XF_W'(LEVEL_16_OUTER);
        end else begin
          level = time_level ? XF_W'(TIME_16_INNER) : XF_W'(LEVEL_16_INNER);
        end
      end
      QAM_64: begin
        if (magnitude >= SYM_IQ_W'(DECISION_64_6)) begin
          level = time_level ? XF_W'(TIME_64_7) : XF_W'(LEVEL_64_7);
        end else if (magnitude >= SYM_IQ_W'(DECISION_64_4)) begin
          level = time_level ? XF_W'(TIME_64_5) : XF_W'(LEVEL_64_5);
        end else if (magnitude >= SYM_IQ_W'(DECISION_64_2)) begin
          level = time_level ? XF_W'(TIME_64_3) : XF_W'(LEVEL_64_3);
        end else begin
          level = time_level ? XF_W'(TIME_64_1) : XF_W'(LEVEL_64_1);
        end
      end
      default: level = '0;
    endcase
    return level;
  endfunction

  function automatic cross_e cross_axis(input logic [SYM_IQ_W-1:0] magnitude);
    if (magnitude >= SYM_IQ_W'(DECISION_32_4)) begin
      return CROSS_5;
    end else if (magnitude >= SYM_IQ_W'(DECISION_32_2)) begin
      return CROSS_3;
    end
    return CROSS_1;
  endfunction

  function automatic logic [XF_W-1:0] cross_level(input cross_e index, input logic time_level);
    case (index)
      CROSS_5: return time_level ? XF_W'(TIME_32_5) : XF_W'(LEVEL_32_5);
      CROSS_3: return time_level ? XF_W'(TIME_32_3) : XF_W'(LEVEL_32_3);
      default: return time_level ? XF_W'(TIME_32_1) : XF_W'(LEVEL_32_1);
    endcase
  endfunction

  assign square_re = square_level(mag_re, qam, in_time);
  assign square_im = square_level(mag_im, qam, in_time);

  // ==========================================================================
  // 32QAM cross
  // ==========================================================================
  // The corners (5, 5) are not points. Where both axes pass the outer
  // decision the smaller magnitude steps in to 3, Q on a tie.
  if (SMALL) begin : g_no_cross
    assign cross_level_re = '0;
    assign cross_level_im = '0;
  end else begin : g_cross
    cross_e axis_re;
    cross_e axis_im;
    cross_e cross_re;
    cross_e cross_im;

    always_comb begin
      axis_re  = cross_axis(mag_re);
      axis_im  = cross_axis(mag_im);
      cross_re = axis_re;
      cross_im = axis_im;
      if ((axis_re == CROSS_5) && (axis_im == CROSS_5)) begin
        if (mag_re >= mag_im) begin
          cross_im = CROSS_3;
        end else begin
          cross_re = CROSS_3;
        end
      end
    end

    assign cross_level_re = cross_level(cross_re, in_time);
    assign cross_level_im = cross_level(cross_im, in_time);
  end

  // ==========================================================================
  // Decision with the sign of the symbol
  // ==========================================================================
  assign mag_level_re = (qam == QAM_32) ? cross_level_re : square_re;
  assign mag_level_im = (qam == QAM_32) ? cross_level_im : square_im;
  assign level_re     = sym_re[SYM_IQ_W-1] ? -$signed(mag_level_re) : $signed(mag_level_re);
  assign level_im     = sym_im[SYM_IQ_W-1] ? -$signed(mag_level_im) : $signed(mag_level_im);

endmodule
