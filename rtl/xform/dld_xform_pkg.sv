// ============================================================================
// dld_xform_pkg.sv : transform engine private types
// ============================================================================

package dld_xform_pkg;

  import dld_pkg::*;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned WIDE_W = 24;
  localparam int unsigned MID_W = 20;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned COEF_FRAC = 14;
  localparam int unsigned PROD_W = WIDE_W + COEF_W;
  localparam int unsigned PEAK_W = XF_W - 1;
  localparam int unsigned SHIFT_W = 4;
  localparam int unsigned PEAK_MARGIN = 8;
  localparam int unsigned DRY_MARGIN = 14;
  localparam int unsigned DRY_PEAK_W = WIDE_W - 1;
  localparam int unsigned TW_EXP_W = 12;
  localparam int unsigned WS_ADDR_W = 7;
  localparam int unsigned GROUPS_A = 60;
  localparam int unsigned GROUPS_B = 63;

  // ==========================================================================
  // Datapath words
  // ==========================================================================
  typedef struct packed {
    logic signed [WIDE_W-1:0] re;
    logic signed [WIDE_W-1:0] im;
  } dld_xf_wide_t;

  typedef struct packed {
    logic signed [MID_W-1:0] re;
    logic signed [MID_W-1:0] im;
  } dld_xf_mid_t;

  // Pass A: 63 points at stride 60 (7 x 9). Pass B: 60 contiguous (4 x 15).
  typedef enum logic {
    PASS_A = 1'b0,
    PASS_B = 1'b1
  } dld_xf_pass_e;

  typedef struct packed {
    dld_xf_pass_e       pass;
    logic               inverse;
    logic               twiddle;
    logic               dry;
    logic [SHIFT_W-1:0] shift;
  } dld_xf_pass_cfg_t;

  // ==========================================================================
  // Sequencer job list entries
  // ==========================================================================
  typedef enum logic [1:0] {
    CLIENT_NONE  = 2'd0,
    CLIENT_CHEST = 2'd1,
    CLIENT_HDRRM = 2'd2,
    CLIENT_EQ    = 2'd3
  } dld_xf_client_e;

  typedef enum logic [1:0] {
    GRANT_NONE  = 2'd0,
    GRANT_HDRRM = 2'd1,
    GRANT_EQ    = 2'd2,
    GRANT_FDI   = 2'd3
  } dld_xf_grant_e;

  typedef enum logic [1:0] {
    JOB_NONE = 2'd0,
    JOB_FWD  = 2'd1,
    JOB_INV  = 2'd2,
    JOB_RMW  = 2'd3
  } dld_xf_job_e;

  typedef struct packed {
    dld_xf_client_e client;
    logic [2:0]     step;
    dld_xf_job_e    job;
    dld_xf_grant_e  grant;
    logic           last;
  } dld_xf_entry_t;

  // ==========================================================================
  // Helpers
  // ==========================================================================
  function automatic dld_xf_wide_t widen(dld_cplx16_t value);
    dld_xf_wide_t result;
    result.re = WIDE_W'(value.re);
    result.im = WIDE_W'(value.im);
    return result;
  endfunction

  function automatic dld_xf_wide_t swap_iq(dld_xf_wide_t value);
    dld_xf_wide_t result;
    result.re = value.im;
    result.im = value.re;
    return result;
  endfunction

  // Round half up at the coefficient point, keep the data width
  function automatic logic signed [WIDE_W-1:0] round_coef(logic signed [PROD_W-1:0] product);
    return WIDE_W'((product + PROD_W'(1 << (COEF_FRAC - 1))) >>> COEF_FRAC);
  endfunction

endpackage
