// ============================================================================
// dld_chest_pkg.sv : channel estimator widths, types and mode constants
// ============================================================================

package dld_chest_pkg;

  import dld_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned LANES = 32;
  localparam int unsigned LANE_W = 5;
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
  localparam int unsigned NOISE_RECIP_W = 12;
  localparam int unsigned ECHO_W = TAP_W + CAND_IDX_W + 2;
  localparam int unsigned FEED_OUTSTANDING_W = 6;
  localparam int unsigned HDR_WORDS = 30;
  localparam int unsigned HDR_MODES = 3;
  localparam int unsigned CAND_MAX = MAX_TAPS;

  // Autocorrelation table rows of four lags, each lag with the valid bit of
  // its tracked tap
  localparam int unsigned HISTORY_SLOTS = 4;
  localparam int unsigned HISTORY_SLOT_W = 2;
  localparam int unsigned ACORR_ROWS = (HDR_MAX_LEN + HISTORY_SLOTS - 1) / HISTORY_SLOTS;

  // Local threshold groups of 32 lags. Their magnitude sums are kept in the
  // correlation RAM past the last lag, one word a group, in units of 64.
  localparam int unsigned GRP_LAGS_W = 5;
  localparam int unsigned GRP_IDX_W = LAG_W - GRP_LAGS_W;
  localparam int unsigned GRP_MAX = HDR_MAX_LEN >> GRP_LAGS_W;
  localparam int unsigned GSUM_W = 28;
  localparam int unsigned GSUM_DROP = 6;
  localparam int unsigned GSUM_KEEP_W = GSUM_W - GSUM_DROP;
  localparam int unsigned GSUM_BASE = HDR_MAX_LEN;
  localparam int unsigned CORR_WORDS = HDR_MAX_LEN + GRP_MAX;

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
    logic [HISTORY_SLOTS-1:0]              valid;
    logic [HISTORY_SLOTS-1:0][ACORR_W-1:0] value;
  } acorr_row_t;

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
    logic                     valid;
    lag_t                     first;
    logic [NOISE_PAIR_W-1:0]  pairs;
    logic [NOISE_RECIP_W-1:0] recip;
    logic                     residual;
  } noise_win_t;

  typedef logic signed [LAG_W+1:0] span_t;

  localparam span_t SPAN_NONE = span_t'(2 * HDR_MAX_LEN);

  // One entry of the table: W pairs ending at offset last, accepted when
  // they start at or after the early taps. Recip is round(2^16 / (2 W)).
  function automatic noise_win_t noise_entry(input span_t last, input span_t early,
                                             input logic [NOISE_PAIR_W-1:0] pairs,
                                             input logic [NOISE_RECIP_W-1:0] recip);
    span_t first;
    first = last - span_t'(pairs) + span_t'(1);
    return '{valid: (first >= early), first: first[LAG_W-1:0], pairs: pairs, recip: recip,
             residual: 1'b0};
  endfunction

  // Pairs end at L - N - 1, where the header stops being periodic, or N + 1
  // before the earliest late tap, and start at or after the early taps. The
  // longest window that fits is taken. None fits when late is below N + 1.
  function automatic noise_win_t noise_window(input dld_hdr_mode_e mode, input span_t early,
                                              input span_t late);
    span_t      last;
    noise_win_t win;
    last = span_t'(hdr_len(mode)) - span_t'(hdr_core(mode)) - span_t'(1);
    if (late - span_t'(hdr_core(mode)) - span_t'(1) < last) begin
      last = late - span_t'(hdr_core(mode)) - span_t'(1);
    end
    win = '0;
    case (mode)
      HDR_PN945: begin
        win = noise_entry(last, early, 9'd32, 12'd1024);
        if (noise_entry(last, early, 9'd64, 12'd512).valid)
          win = noise_entry(last, early, 9'd64, 12'd512);
        if (noise_entry(last, early, 9'd128, 12'd256).valid)
          win = noise_entry(last, early, 9'd128, 12'd256);
        if (noise_entry(last, early, 9'd217, 12'd151).valid)
          win = noise_entry(last, early, 9'd217, 12'd151);
      end
      HDR_PN420: begin
        win = noise_entry(last, early, 9'd32, 12'd1024);
        if (noise_entry(last, early, 9'd64, 12'd512).valid)
          win = noise_entry(last, early, 9'd64, 12'd512);
        if (noise_entry(last, early, 9'd83, 12'd395).valid)
          win = noise_entry(last, early, 9'd83, 12'd395);
      end
      default: win = '0;
    endcase
    return win;
  endfunction

  // W single samples ending at offset L - 1, accepted when they start at or
  // after the last tap. Recip is round(2^16 / W).
  function automatic noise_win_t residual_entry(input dld_hdr_mode_e mode, input span_t last_tap,
                                                input logic [NOISE_PAIR_W-1:0] count,
                                                input logic [NOISE_RECIP_W-1:0] recip);
    span_t first;
    first = span_t'(hdr_len(mode)) - span_t'(count);
    return '{valid: (first >= last_tap), first: first[LAG_W-1:0], pairs: count, recip: recip,
             residual: 1'b1};
  endfunction

  // The longest residual window past the last tap
  function automatic noise_win_t residual_window(input dld_hdr_mode_e mode, input span_t last_tap);
    noise_win_t win;
    win = '0;
    case (mode)
      HDR_PN945: begin
        win = residual_entry(mode, last_tap, 9'd32, 12'd2048);
        if (residual_entry(mode, last_tap, 9'd64, 12'd1024).valid)
          win = residual_entry(mode, last_tap, 9'd64, 12'd1024);
        if (residual_entry(mode, last_tap, 9'd128, 12'd512).valid)
          win = residual_entry(mode, last_tap, 9'd128, 12'd512);
      end
      HDR_PN420: begin
        win = residual_entry(mode, last_tap, 9'd32, 12'd2048);
        if (residual_entry(mode, last_tap, 9'd64, 12'd1024).valid)
          win = residual_entry(mode, last_tap, 9'd64, 12'd1024);
      end
      default: win = '0;
    endcase
    return win;
  endfunction

endpackage
