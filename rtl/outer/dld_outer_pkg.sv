// ============================================================================
// dld_outer_pkg.sv : outer decoder constants and field helpers
// ============================================================================

package dld_outer_pkg;

  import dld_pkg::*;

  // ==========================================================================
  // BCH and TS numerology
  // ==========================================================================
  localparam int unsigned GF_M = 10;
  localparam int unsigned BCH_N = 762;
  localparam int unsigned BCH_K_T1 = 752;
  localparam int unsigned BCH_K_T2 = 742;
  localparam int unsigned BCH_POS_W = 10;
  localparam int unsigned BANK_WORDS = (BCH_N + 31) / 32;
  localparam int unsigned BANKS = 3;
  localparam int unsigned BANK_W = 2;
  localparam int unsigned BUF_ADDR_W = BANK_W + 5;
  localparam int unsigned GEN_W = 21;
  localparam int unsigned REM_W = GEN_W - 1;
  localparam int unsigned SCR_W = 24;

  localparam int unsigned TS_PKT_BYTES = 188;
  localparam int unsigned TS_PKT_WORDS = 47;
  localparam int unsigned TS_SLOTS = TS_FIFO_PKTS;
  localparam int unsigned TS_SLOT_W = $clog2(TS_SLOTS);
  localparam int unsigned TS_CNT_W = $clog2(TS_SLOTS + 1);
  localparam int unsigned TS_RAM_WORDS = TS_SLOTS * TS_PKT_WORDS;
  localparam int unsigned TS_ADDR_W = $clog2(TS_RAM_WORDS);
  localparam logic [7:0] TS_SYNC = 8'h47;

  typedef logic [GF_M-1:0] gf_t;

  // ==========================================================================
  // Multiply by alpha and by alpha^-1 modulo the loaded field polynomial
  // ==========================================================================
  function automatic gf_t gf_mulx(input gf_t a, input logic [GF_M:0] poly);
    logic [GF_M:0] wide;
    wide = {a, 1'b0};
    if (wide[GF_M]) begin
      wide = wide ^ poly;
    end
    return wide[GF_M-1:0];
  endfunction

  function automatic gf_t gf_divx(input gf_t a, input logic [GF_M:0] poly);
    logic [GF_M:0] wide;
    wide = {1'b0, a};
    if (wide[0]) begin
      wide = wide ^ poly;
    end
    return wide[GF_M:1];
  endfunction

  // ==========================================================================
  // One step of the division by the loaded generator, top bit 10t
  // ==========================================================================
  function automatic logic [REM_W-1:0] gen_step(input logic [REM_W-1:0] rem, input logic bit_in,
                                                input logic t2, input logic [GEN_W-1:0] poly);
    logic [GEN_W-1:0] wide;
    logic             top;
    wide = {rem, bit_in};
    top  = t2 ? wide[2*GF_M] : wide[GF_M];
    if (top) begin
      wide = wide ^ poly;
    end
    return wide[REM_W-1:0];
  endfunction

  // ==========================================================================
  // Word handed from the syndrome stage to the Chien stage
  // ==========================================================================
  typedef struct packed {
    logic [BANK_W-1:0] bank;
    gf_t               s1;
    gf_t               s3;
    logic [REM_W-1:0]  rem;        // received word modulo the generator
    logic              t2;         // two-error code
    logic              cw_first;   // first BCH word of an LDPC codeword
    logic              disc;       // valid with cw_first
    logic              cw_last;
    logic              converged;  // valid with cw_last
  } dld_outer_word_t;

  // Bit from the Chien stage to the packetizer
  typedef struct packed {
    logic bit_value;
    logic info;        // information bit, descrambled and packed
    logic word_start;  // position 0 of a BCH word
    logic head;        // position 0 to 6 of a BCH word
    logic cw_first;
    logic disc;
    logic word_end;
    logic word_fail;   // valid with word_end
    logic corrected;   // valid with word_end
    logic cw_last;
    logic cw_bad;      // valid with word_end and cw_last
  } dld_outer_bit_t;

endpackage
