// ============================================================================
// dld_chest_pkg.sv : channel estimator widths, types and mode constants
// ============================================================================

package dld_chest_pkg;

  import dld_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned LANES = 16;
  localparam int unsigned LANE_W = 4;
  localparam int unsigned LAG_W = 10;
  localparam int unsigned CORR_W = 22;
  localparam int unsigned RES_W = 24;
  localparam int unsigned MAG_W = RES_W + 1;
  localparam int unsigned SUM_W = 34;
  localparam int unsigned THR_W = 28;
  localparam int unsigned ACORR_W = 12;
  localparam int unsigned COEF_W = 17;
  localparam int unsigned CAND_IDX_W = 7;
  localparam int unsigned CAND_CNT_W = 8;
  localparam int unsigned GROUP_W = 6;
  localparam int unsigned STEP_W = 10;
  localparam int unsigned DIFF_W = 12;
  localparam int unsigned NOISE_SUM_W = 32;
  localparam int unsigned NOISE_PAIR_W = 9;
  localparam int unsigned NOISE_RECIP_W = 11;
  localparam int unsigned FEED_OUTSTANDING_W = 6;
  localparam int unsigned HDR_WORDS = 30;
  localparam int unsigned HDR_MODES = 3;
  localparam int unsigned CAND_MAX = MAX_TAPS;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef logic [LAG_W-1:0] lag_t;

  typedef struct packed {
    logic signed [CORR_W-1:0] re;
    logic signed [CORR_W-1:0] im;
  } corr_t;

  typedef struct packed {
    logic signed [RES_W-1:0] re;
    logic signed [RES_W-1:0] im;
  } res_t;

  typedef struct packed {
    lag_t lag;
    res_t res;
  } cand_t;

  typedef struct packed {
    logic signed [COEF_W-1:0] re;
    logic signed [COEF_W-1:0] im;
  } coef_t;

  typedef struct packed {
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
    dld_frame_num_t          frame;
  } track_t;

  typedef struct packed {
    lag_t                    pos;
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } tap_entry_t;

  // ==========================================================================
  // Header mode constants
  // ==========================================================================
  function automatic lag_t hdr_len(input dld_hdr_mode_e mode);
    case (mode)
      HDR_PN595: return lag_t'(HDR595_LEN);
      HDR_PN945: return lag_t'(HDR945_LEN);
      default:   return lag_t'(HDR420_LEN);
    endcase
  endfunction

  function automatic lag_t hdr_core(input dld_hdr_mode_e mode);
    case (mode)
      HDR_PN595: return lag_t'(595);
      HDR_PN945: return lag_t'(511);
      default:   return lag_t'(255);
    endcase
  endfunction

  function automatic lag_t hdr_post(input dld_hdr_mode_e mode);
    case (mode)
      HDR_PN595: return lag_t'(0);
      HDR_PN945: return lag_t'(217);
      default:   return lag_t'(83);
    endcase
  endfunction

  // round(2^20 / L)
  function automatic logic [11:0] recip_mean(input dld_hdr_mode_e mode);
    case (mode)
      HDR_PN595: return 12'd1762;
      HDR_PN945: return 12'd1110;
      default:   return 12'd2497;
    endcase
  endfunction

  // round(2^19 / L)
  function automatic logic [10:0] recip_tap(input dld_hdr_mode_e mode);
    case (mode)
      HDR_PN595: return 11'd881;
      HDR_PN945: return 11'd555;
      default:   return 11'd1248;
    endcase
  endfunction

  // ==========================================================================
  // Noise window
  // ==========================================================================
  typedef struct packed {
    lag_t                     first;
    logic [NOISE_PAIR_W-1:0]  pairs;
    logic [NOISE_RECIP_W-1:0] recip;
  } noise_win_t;

  // The window ends where the header stops being periodic (L - N) and starts
  // at or after the last tap, so no echo of earlier data or of the header
  // edge enters a pair. The shortest window is kept when none clears the
  // last tap. Recip is round(2^16 / (2 pairs)).
  function automatic noise_win_t noise_window(input dld_hdr_mode_e mode, input lag_t span);
    case (mode)
      HDR_PN595: return '{first: lag_t'(0), pairs: '0, recip: '0};
      HDR_PN945: begin
        if (span <= lag_t'(217)) begin
          return '{first: lag_t'(217), pairs: NOISE_PAIR_W'(217), recip: NOISE_RECIP_W'(151)};
        end else if (span <= lag_t'(306)) begin
          return '{first: lag_t'(306), pairs: NOISE_PAIR_W'(128), recip: NOISE_RECIP_W'(256)};
        end else if (span <= lag_t'(370)) begin
          return '{first: lag_t'(370), pairs: NOISE_PAIR_W'(64), recip: NOISE_RECIP_W'(512)};
        end
        return '{first: lag_t'(402), pairs: NOISE_PAIR_W'(32), recip: NOISE_RECIP_W'(1024)};
      end
      default: begin
        if (span <= lag_t'(82)) begin
          return '{first: lag_t'(82), pairs: NOISE_PAIR_W'(83), recip: NOISE_RECIP_W'(395)};
        end else if (span <= lag_t'(101)) begin
          return '{first: lag_t'(101), pairs: NOISE_PAIR_W'(64), recip: NOISE_RECIP_W'(512)};
        end
        return '{first: lag_t'(133), pairs: NOISE_PAIR_W'(32), recip: NOISE_RECIP_W'(1024)};
      end
    endcase
  endfunction

endpackage
