// ============================================================================
// dld_ldpc_pkg.sv : LDPC decoder constants and internal types
// ============================================================================

package dld_ldpc_pkg;

  import dld_pkg::*;

  // ==========================================================================
  // Code geometry
  // ==========================================================================
  localparam int unsigned CIRC = 127;
  localparam int unsigned BLOCK_COLS = 59;
  localparam int unsigned PUNCTURED = 5;
  localparam int unsigned LAYER_CIRC_MAX = 40;
  localparam int unsigned RATE_CIRC_MAX = 440;
  localparam int unsigned LAYERS_MAX = 35;
  localparam int unsigned RATES = 3;
  localparam int unsigned RATE_STRIDE = 512;
  localparam int unsigned TBL_WORDS = 3 * RATE_STRIDE;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned COL_W = 6;
  localparam int unsigned SHIFT_W = 7;
  localparam int unsigned APP_W = 8;
  localparam int unsigned MAG_W = 5;
  localparam int unsigned EDGE_W = 6;
  localparam int unsigned CIRC_IDX_W = 9;
  localparam int unsigned LAYER_W = 6;
  localparam int unsigned TBL_LIN_W = 11;
  localparam int unsigned APP_WORD_W = CIRC * APP_W;
  localparam int unsigned CHAN_WORD_W = CIRC * LLR_W;
  localparam int unsigned RT_BUDGET_SHIFT = 10;

  localparam logic [MAG_W-1:0] MAG_MAX = '1;
  localparam logic signed [APP_W-1:0] APP_MAX = 8'sd127;

  // ==========================================================================
  // Types
  // ==========================================================================
  // Shift table entry as stored
  typedef struct packed {
    logic               last_rate;
    logic               last_layer;
    logic [COL_W-1:0]   col;
    logic [SHIFT_W-1:0] shift;
  } dld_ldpc_circ_t;

  // Compressed check message of one row
  typedef struct packed {
    logic [MAG_W-1:0]  min1;
    logic [MAG_W-1:0]  min2;
    logic [EDGE_W-1:0] idx;
  } dld_ldpc_cmp_t;

  // Q buffer lane: variable-to-check message and the hard decision it came from
  typedef struct packed {
    logic                    hd;
    logic signed [APP_W-1:0] q;
  } dld_ldpc_qent_t;

  // Layer handed from the read phase to the write phase
  typedef struct packed {
    logic [EDGE_W-1:0]     count;
    logic [CIRC_IDX_W-1:0] edge_base;
    logic [LAYER_W-1:0]    layer;
    logic                  last_rate;
    logic [ITER_W-1:0]     iter;
  } dld_ldpc_layer_t;

  // Codeword result toward the output stage
  typedef struct packed {
    dld_rate_e         rate;
    logic              disc;
    logic              converged;
    logic [ITER_W-1:0] iters;
  } dld_ldpc_result_t;

  // Information block columns per rate
  function automatic logic [COL_W-1:0] info_cols(input dld_rate_e rate);
    case (rate)
      RATE_04: return COL_W'(24);
      RATE_06: return COL_W'(36);
      default: return COL_W'(48);
    endcase
  endfunction

endpackage
