// ============================================================================
// dld_tdi_pkg.sv : time deinterleaver private types
// ============================================================================

package dld_tdi_pkg;

  // ==========================================================================
  // Bursts and AXI limits
  // ==========================================================================
  localparam int unsigned BEAT_WORDS = 4;
  localparam int unsigned MAX_OUTSTANDING = 16;
  localparam int unsigned OUT_FIFO_DEPTH = 4;
  localparam int unsigned MODEQ_DEPTH = 8;
  localparam int unsigned MODEQ_FRAME_W = 12;
  localparam int unsigned RING_SLACK = 2;
  localparam int unsigned TICK_CYCLES = 16;
  localparam int unsigned TICK_W = 17;

  // ==========================================================================
  // Control state
  // ==========================================================================
  typedef enum logic [2:0] {
    ST_IDLE  = 3'd0,
    ST_SYNC  = 3'd1,
    ST_ARM   = 3'd2,
    ST_RUN   = 3'd3,
    ST_DRAIN = 3'd4,
    ST_HUNG  = 3'd5
  } dld_tdi_state_e;

  // Write buffer slot: filling counts as free
  typedef enum logic [1:0] {
    WSLOT_FREE = 2'd0,
    WSLOT_FULL = 2'd1,
    WSLOT_SENT = 2'd2,
    WSLOT_DONE = 2'd3
  } dld_tdi_wslot_e;

  // Where a visit finds the word it reads
  typedef enum logic [1:0] {
    SRC_NONE   = 2'd0,
    SRC_BYPASS = 2'd1,
    SRC_WBUF   = 2'd2,
    SRC_RBUF   = 2'd3
  } dld_tdi_src_e;

  // ==========================================================================
  // Ring sizes in bursts, fixed by the largest M of the build
  // ==========================================================================
  function automatic int unsigned ring_bursts(int unsigned branch, int unsigned branches,
                                              int unsigned m_max, int unsigned burst_words);
    int unsigned per_m;
    per_m = (m_max + burst_words - 1) / burst_words;
    return (branches - 1 - branch) * per_m + RING_SLACK;
  endfunction

  function automatic int unsigned ring_offset(int unsigned branch, int unsigned branches,
                                              int unsigned m_max, int unsigned burst_words);
    int unsigned sum;
    sum = 0;
    for (int unsigned j = 0; j < branch; j++) begin
      sum += ring_bursts(j, branches, m_max, burst_words);
    end
    return sum;
  endfunction

endpackage
