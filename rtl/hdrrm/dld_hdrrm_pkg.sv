// ============================================================================
// dld_hdrrm_pkg.sv : header removal widths, types and mode constants
// ============================================================================

package dld_hdrrm_pkg;

  import dld_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned ECHO_LANES = 8;
  localparam int unsigned LANE_IDX_W = 3;
  localparam int unsigned POS_W = 10;
  localparam int unsigned PAIR_W = TAP_W + 1;
  localparam int unsigned ACC_W = PAIR_W + 8;
  localparam int unsigned ECHO_W = 18;
  localparam int unsigned ECHO_GROUPS = (HDR_MAX_LEN + ECHO_LANES - 1) / ECHO_LANES;
  localparam int unsigned GROUP_W = 7;
  localparam int unsigned TAP_IDX_W = 7;
  localparam int unsigned TAP_CNT_W = 8;
  localparam int unsigned HDR_MODES = 3;
  localparam int unsigned Z_W = SAMPLE_W + 7;
  localparam int unsigned PHASE_ACC_W = 36;
  localparam int unsigned NEXT_ECHO_SHIFT = 6;

  // ==========================================================================
  // Iteration 2: decisions of exponent -3, data echo scale 2^32 / N^1.5
  // ==========================================================================
  localparam int DEC_EXP = -3;
  localparam int DEC_LIMIT = 2047;
  localparam int unsigned DEC_SAT_SHIFT = 12;
  localparam int unsigned DEC_RND_MAX = 17;
  localparam int unsigned DEC_SPAN = HDR_MAX_LEN - 1;
  localparam int unsigned DEC_WORDS = 3 * DEC_SPAN;
  localparam int unsigned DEC_ADDR_W = 12;
  localparam int unsigned ECHO_SCALE = 18481;
  localparam int unsigned ECHO_SCALE_W = 15;
  localparam int unsigned ECHO_SHIFT = 32;
  localparam int ECHO_WORD_LIMIT = 30719;

  // ==========================================================================
  // Types
  // ==========================================================================
  typedef logic [POS_W-1:0] pos_t;

  typedef struct packed {
    pos_t                    pos;
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
  } tap_entry_t;

  typedef struct packed {
    logic signed [ECHO_W-1:0] re;
    logic signed [ECHO_W-1:0] im;
  } echo_t;

  typedef echo_t [ECHO_LANES-1:0] echo_word_t;

  // ==========================================================================
  // Header mode constants
  // ==========================================================================
  function automatic pos_t hdr_len(input dld_hdr_mode_e mode);
    case (mode)
      HDR_PN595: return pos_t'(HDR595_LEN);
      HDR_PN945: return pos_t'(HDR945_LEN);
      default:   return pos_t'(HDR420_LEN);
    endcase
  endfunction

endpackage
