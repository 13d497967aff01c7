// ============================================================================
// dld_tdi_visit.sv : visit counters and next-visit decision
// ============================================================================

module dld_tdi_visit
  import dld_pkg::*;
  import dld_tdi_pkg::*;
#(
    parameter  int unsigned BRANCH_COUNT = BRANCHES,
    parameter  int unsigned FRAME_LEN    = DATA_LEN,
    parameter  int unsigned BURST_BEATS  = 4,
    parameter  int unsigned M_MAX        = TDI_M_MAX,
    parameter  int unsigned LOCAL_MAX    = 4 * BURST_BEATS * BEAT_WORDS - 1,
    localparam int unsigned BURST_WORDS  = BURST_BEATS * BEAT_WORDS,
    localparam int unsigned WORD_PTR_W   = $clog2(2 * BURST_WORDS),
    localparam int unsigned BRANCH_W     = $clog2(BRANCH_COUNT),
    localparam int unsigned BEAT_W       = $clog2(BURST_BEATS),
    localparam int unsigned ROW_W        = BRANCH_W + 1 + BEAT_W,
    localparam int unsigned DEPTH_W      = $clog2((BRANCH_COUNT - 1) * M_MAX + 1),
    localparam int unsigned POS_W        = $clog2(FRAME_LEN),
    localparam int unsigned LANE_W       = $clog2(BEAT_WORDS),
    localparam int unsigned LOCAL_W      = WORD_PTR_W + 1,
    localparam int unsigned CMP_W        = (DEPTH_W > LOCAL_W) ? DEPTH_W : LOCAL_W,
    localparam bit          TWO_HALVES   = (LOCAL_MAX >= 2 * BURST_WORDS)
) (
    input logic clk,
    input logic rst_n,
    input logic arm,
    input logic accept,

    // Interleaver depth of the fill
    input logic [TDI_M_W-1:0] m_value,
    input logic [DEPTH_W-1:0] m51_value,

    // Branch state
    input logic           [BRANCH_COUNT-1:0][WORD_PTR_W-1:0] branch_wr_word,
    input logic           [BRANCH_COUNT-1:0]                 branch_wr_half,
    input logic           [BRANCH_COUNT-1:0][WORD_PTR_W-1:0] branch_rd_word,
    input dld_tdi_wslot_e [BRANCH_COUNT-1:0][           1:0] branch_wslot,
    input logic           [BRANCH_COUNT-1:0][           1:0] branch_rb_avail,
    input logic           [BRANCH_COUNT-1:0][           1:0] branch_rb_erase,

    // Current visit, decided one cycle ahead
    output logic         [BRANCH_W-1:0] cur_branch,
    output logic         [   POS_W-1:0] cur_pos,
    output logic                        cur_filled,
    output logic                        cur_first,
    output logic                        pre_ok,
    output logic                        pre_write,
    output logic                        pre_local,
    output logic                        pre_wr_rbuf,
    output dld_tdi_src_e                pre_src,
    output logic         [   ROW_W-1:0] pre_wr_row,
    output logic         [  LANE_W-1:0] pre_wr_lane,
    output logic         [   ROW_W-1:0] pre_rd_row,
    output logic         [  LANE_W-1:0] pre_rd_lane,
    output logic                        pre_erase
);

  typedef logic signed [DEPTH_W:0] ahead_t;

  logic   [ DEPTH_W-1:0] cur_round;
  ahead_t                cur_ahead;
  logic   [ DEPTH_W-1:0] cur_depth;

  // ==========================================================================
  // Visit counters
  // ==========================================================================
  logic   [BRANCH_W-1:0] next_branch;
  logic   [ DEPTH_W-1:0] next_round;
  ahead_t                next_ahead;
  logic   [ DEPTH_W-1:0] next_depth;
  logic                  next_filled;
  logic                  last_branch;

  assign last_branch = (cur_branch == BRANCH_W'(BRANCH_COUNT - 1));

  always_comb begin
    next_branch = cur_branch;
    next_round  = cur_round;
    next_ahead  = cur_ahead;
    next_depth  = cur_depth;
    next_filled = cur_filled;
    if (accept) begin
      if (last_branch) begin
        next_branch = '0;
        next_round  = cur_filled ? cur_round : cur_round + 1'b1;
        next_ahead  = ahead_t'(next_round);
        next_depth  = m51_value;
        next_filled = cur_filled || (cur_round + 1'b1 == m51_value);
      end else begin
        next_branch = cur_branch + 1'b1;
        next_ahead  = cur_ahead - ahead_t'(m_value);
        next_depth  = cur_depth - DEPTH_W'(m_value);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_branch <= '0;
      cur_round  <= '0;
      cur_ahead  <= '0;
      cur_depth  <= '0;
      cur_filled <= 1'b0;
      cur_first  <= 1'b0;
      cur_pos    <= '0;
    end else if (arm) begin
      cur_branch <= '0;
      cur_round  <= '0;
      cur_ahead  <= '0;
      cur_depth  <= m51_value;
      cur_filled <= 1'b0;
      cur_first  <= 1'b1;
      cur_pos    <= '0;
    end else if (accept) begin
      cur_branch <= next_branch;
      cur_round  <= next_round;
      cur_ahead  <= next_ahead;
      cur_depth  <= next_depth;
      cur_filled <= next_filled;
      cur_first  <= 1'b0;
      cur_pos    <= (cur_pos == POS_W'(FRAME_LEN - 1)) ? '0 : cur_pos + 1'b1;
    end
  end

  // Branch indexes come from counters and searches that stay below
  // BRANCH_COUNT. Reads past the last branch are tied off, so that no
  // netlist depends on an undefined value.
  function automatic logic branch_valid(logic [BRANCH_W-1:0] branch);
    return 32'(branch) < BRANCH_COUNT;
  endfunction

  // ==========================================================================
  // Next visit: buffer positions and whether it can complete
  // ==========================================================================
  logic         [WORD_PTR_W-1:0] nx_wr_word;
  logic         [WORD_PTR_W-1:0] nx_rd_word;
  logic         [   LOCAL_W-1:0] nx_local_index;
  logic         [   LOCAL_W-1:0] nx_local_word;
  logic                          nx_rd_upper;
  logic                          nx_wr_upper;
  logic                          nx_write;
  logic                          nx_local;
  logic                          nx_bypass;
  logic                          nx_wr_ok;
  logic                          nx_rd_ok;
  dld_tdi_src_e                  nx_src;

  assign nx_wr_word = branch_valid(next_branch) ? branch_wr_word[next_branch] : '0;
  assign nx_rd_word = branch_valid(next_branch) ? branch_rd_word[next_branch] : '0;
  assign nx_local_word = nx_local_index - LOCAL_W'(next_depth);

  // Local circle of 64 words over both buffers, or of 32 in the write buffer
  // where no local branch is deeper than that
  if (TWO_HALVES) begin : g_two_halves
    assign nx_local_index = {branch_valid(next_branch) && branch_wr_half[next_branch], nx_wr_word};
    assign nx_rd_upper    = nx_local_word[LOCAL_W-1];
    assign nx_wr_upper    = nx_local_index[LOCAL_W-1];
  end else begin : g_one_half
    logic unused_half;

    assign unused_half    = ^{branch_wr_half, nx_local_word[LOCAL_W-1]};
    assign nx_local_index = {1'b0, nx_wr_word};
    assign nx_rd_upper    = 1'b0;
    assign nx_wr_upper    = 1'b0;
  end
  assign nx_write = !next_ahead[DEPTH_W];
  assign nx_local = (CMP_W'(next_depth) <= CMP_W'(LOCAL_MAX));
  assign nx_bypass = (next_depth == '0);

  assign nx_wr_ok = !nx_write || nx_local || (nx_wr_word[WORD_PTR_W-2:0] != '0) ||
                    (branch_valid(next_branch) &&
                     branch_wslot[next_branch][nx_wr_word[WORD_PTR_W-1]] == WSLOT_FREE);
  assign nx_rd_ok = !next_filled || nx_local ||
                    (branch_valid(next_branch) && branch_rb_avail[next_branch][nx_rd_word[WORD_PTR_W-1]]);

  always_comb begin
    if (!next_filled) begin
      nx_src = SRC_NONE;
    end else if (nx_bypass) begin
      nx_src = SRC_BYPASS;
    end else if (nx_local && !nx_rd_upper) begin
      nx_src = SRC_WBUF;
    end else begin
      nx_src = SRC_RBUF;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_ok      <= 1'b0;
      pre_write   <= 1'b0;
      pre_local   <= 1'b0;
      pre_wr_rbuf <= 1'b0;
      pre_src     <= SRC_NONE;
      pre_wr_row  <= '0;
      pre_wr_lane <= '0;
      pre_rd_row  <= '0;
      pre_rd_lane <= '0;
      pre_erase   <= 1'b0;
    end else if (arm) begin
      // Branch 0 of a fresh fill always writes and never reads
      pre_ok      <= 1'b1;
      pre_write   <= 1'b1;
      pre_local   <= (CMP_W'(m51_value) <= CMP_W'(LOCAL_MAX));
      pre_wr_rbuf <= 1'b0;
      pre_src     <= SRC_NONE;
      pre_wr_row  <= '0;
      pre_wr_lane <= '0;
      pre_rd_row  <= '0;
      pre_rd_lane <= '0;
      pre_erase   <= 1'b0;
    end else begin
      pre_ok      <= nx_wr_ok && nx_rd_ok;
      pre_write   <= nx_write;
      pre_local   <= nx_local;
      pre_wr_rbuf <= nx_local && nx_wr_upper;
      pre_src     <= nx_src;
      pre_wr_row  <= {next_branch, nx_wr_word[WORD_PTR_W-1:LANE_W]};
      pre_wr_lane <= nx_wr_word[LANE_W-1:0];
      if (nx_local) begin
        pre_rd_row  <= {next_branch, nx_local_word[WORD_PTR_W-1:LANE_W]};
        pre_rd_lane <= nx_local_word[LANE_W-1:0];
      end else begin
        pre_rd_row  <= {next_branch, nx_rd_word[WORD_PTR_W-1:LANE_W]};
        pre_rd_lane <= nx_rd_word[LANE_W-1:0];
      end
      pre_erase <= branch_valid(next_branch) && branch_rb_erase[next_branch][nx_rd_word[WORD_PTR_W-1]];
    end
  end

endmodule
