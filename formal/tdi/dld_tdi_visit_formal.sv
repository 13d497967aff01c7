// ============================================================================
// dld_tdi_visit_formal.sv : visit and pointer arithmetic at full size
// ============================================================================

module dld_tdi_visit_formal
  import dld_pkg::*;
  import dld_tdi_pkg::*;
#(
    parameter int unsigned BRANCH_COUNT = BRANCHES,
    parameter int unsigned FRAME_LEN = DATA_LEN,
    parameter int unsigned BURST_BEATS = 4,
    parameter int unsigned M_MAX = TDI_M_MAX,
    parameter int unsigned LOCAL_MAX = 4 * BURST_BEATS * BEAT_WORDS - 1,
    localparam int unsigned BURST_WORDS = BURST_BEATS * BEAT_WORDS,
    localparam int unsigned WORD_PTR_W = $clog2(2 * BURST_WORDS),
    localparam int unsigned BRANCH_W = $clog2(BRANCH_COUNT),
    localparam int unsigned BEAT_W = $clog2(BURST_BEATS),
    localparam int unsigned ROW_W = BRANCH_W + 1 + BEAT_W,
    localparam int unsigned DEPTH_W = $clog2((BRANCH_COUNT - 1) * M_MAX + 1),
    localparam int unsigned POS_W = $clog2(FRAME_LEN),
    localparam int unsigned LANE_W = $clog2(BEAT_WORDS),
    localparam int unsigned RING_W = $clog2(ring_bursts(0, BRANCH_COUNT, M_MAX, BURST_WORDS) + 1)
) (
    input logic                clk,
    input logic                restart_in,
    input logic                accept_in,
    input logic                wr_commit_valid,
    input logic [BRANCH_W-1:0] wr_commit_branch,
    input logic                wr_commit_slot,
    input logic                wr_ok_valid,
    input logic [BRANCH_W-1:0] wr_ok_branch,
    input logic                wr_ok_slot,
    input logic                rd_commit_valid,
    input logic [BRANCH_W-1:0] rd_commit_branch,
    input logic                rd_done_valid,
    input logic [BRANCH_W-1:0] rd_done_branch,
    input logic                rd_done_slot,
    input logic                rd_done_erase
);

  // ==========================================================================
  // Reset, fill starts and visits
  // ==========================================================================
  // M is held for the whole trace, as the control holds it from a fill's
  // first frame start. A restart clears the branches and arms the counters
  // in one cycle. Visits come at any time after the first arm, and the
  // AXI-side events of the branches are free.
  logic [TDI_M_W-1:0] m_value;

  logic [        1:0] reset_count = '0;
  logic               rst_n;
  logic               armed;
  logic               arm;
  logic               accept;

  assign rst_n = (reset_count == 2'd3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_count <= reset_count + 1'b1;
    end
  end

  // A register that only holds itself starts from any value and keeps it
  always_ff @(posedge clk) begin
    m_value <= m_value;
  end

  always_comb begin
    assume (m_value >= TDI_M_W'(1) && m_value <= TDI_M_W'(M_MAX));
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed <= 1'b0;
    end else if (arm) begin
      armed <= 1'b1;
    end
  end

  assign arm    = rst_n && restart_in;
  assign accept = rst_n && armed && !arm && accept_in;

  // ==========================================================================
  // Design: visit counters and branch pointers, wired as in the unit
  // ==========================================================================
  logic           [     DEPTH_W-1:0]                 m51_value;
  logic           [BRANCH_COUNT-1:0][WORD_PTR_W-1:0] branch_wr_word;
  logic           [BRANCH_COUNT-1:0]                 branch_wr_half;
  logic           [BRANCH_COUNT-1:0][WORD_PTR_W-1:0] branch_rd_word;
  dld_tdi_wslot_e [BRANCH_COUNT-1:0][           1:0] branch_wslot;
  logic           [BRANCH_COUNT-1:0]                 branch_head;
  logic           [BRANCH_COUNT-1:0][    RING_W-1:0] branch_wr_ring;
  logic           [BRANCH_COUNT-1:0][    RING_W-1:0] branch_rd_ring;
  logic           [BRANCH_COUNT-1:0]                 branch_ok_any;
  logic           [BRANCH_COUNT-1:0][           1:0] branch_rb_used;
  logic           [BRANCH_COUNT-1:0]                 branch_rb_next;
  logic           [BRANCH_COUNT-1:0][           1:0] branch_rb_avail;
  logic           [BRANCH_COUNT-1:0][           1:0] branch_rb_erase;
  logic           [    BRANCH_W-1:0]                 cur_branch;
  logic           [       POS_W-1:0]                 cur_pos;
  logic                                              cur_filled;
  logic                                              cur_first;
  logic                                              pre_ok;
  logic                                              pre_write;
  logic                                              pre_local;
  logic                                              pre_wr_rbuf;
  dld_tdi_src_e                                      pre_src;
  logic           [       ROW_W-1:0]                 pre_wr_row;
  logic           [      LANE_W-1:0]                 pre_wr_lane;
  logic           [       ROW_W-1:0]                 pre_rd_row;
  logic           [      LANE_W-1:0]                 pre_rd_lane;
  logic                                              pre_erase;

  // Same product as the control's
  assign m51_value = DEPTH_W'(m_value) * DEPTH_W'(BRANCH_COUNT - 1);

  dld_tdi_branches #(
      .BRANCH_COUNT(BRANCH_COUNT),
      .BURST_BEATS (BURST_BEATS),
      .M_MAX       (M_MAX)
  ) u_branches (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (arm),
      .visit_valid     (accept),
      .visit_branch    (cur_branch),
      .visit_write     (pre_write),
      .visit_local     (pre_local),
      .visit_read      ((pre_src == SRC_RBUF) && !pre_local),
      .wr_commit_valid (wr_commit_valid),
      .wr_commit_branch(wr_commit_branch),
      .wr_commit_slot  (wr_commit_slot),
      .wr_ok_valid     (wr_ok_valid),
      .wr_ok_branch    (wr_ok_branch),
      .wr_ok_slot      (wr_ok_slot),
      .rd_commit_valid (rd_commit_valid),
      .rd_commit_branch(rd_commit_branch),
      .rd_done_valid   (rd_done_valid),
      .rd_done_branch  (rd_done_branch),
      .rd_done_slot    (rd_done_slot),
      .rd_done_erase   (rd_done_erase),
      .branch_wr_word  (branch_wr_word),
      .branch_wr_half  (branch_wr_half),
      .branch_rd_word  (branch_rd_word),
      .branch_wslot    (branch_wslot),
      .branch_head     (branch_head),
      .branch_wr_ring  (branch_wr_ring),
      .branch_rd_ring  (branch_rd_ring),
      .branch_ok_any   (branch_ok_any),
      .branch_rb_used  (branch_rb_used),
      .branch_rb_next  (branch_rb_next),
      .branch_rb_avail (branch_rb_avail),
      .branch_rb_erase (branch_rb_erase)
  );

  dld_tdi_visit #(
      .BRANCH_COUNT(BRANCH_COUNT),
      .FRAME_LEN   (FRAME_LEN),
      .BURST_BEATS (BURST_BEATS),
      .M_MAX       (M_MAX),
      .LOCAL_MAX   (LOCAL_MAX)
  ) u_visit (
      .clk            (clk),
      .rst_n          (rst_n),
      .arm            (arm),
      .accept         (accept),
      .m_value        (m_value),
      .m51_value      (m51_value),
      .branch_wr_word (branch_wr_word),
      .branch_wr_half (branch_wr_half),
      .branch_rd_word (branch_rd_word),
      .branch_wslot   (branch_wslot),
      .branch_rb_avail(branch_rb_avail),
      .branch_rb_erase(branch_rb_erase),
      .cur_branch     (cur_branch),
      .cur_pos        (cur_pos),
      .cur_filled     (cur_filled),
      .cur_first      (cur_first),
      .pre_ok         (pre_ok),
      .pre_write      (pre_write),
      .pre_local      (pre_local),
      .pre_wr_rbuf    (pre_wr_rbuf),
      .pre_src        (pre_src),
      .pre_wr_row     (pre_wr_row),
      .pre_wr_lane    (pre_wr_lane),
      .pre_rd_row     (pre_rd_row),
      .pre_rd_lane    (pre_rd_lane),
      .pre_erase      (pre_erase)
  );

  // ==========================================================================
  // Rules: the checker of the unit's simulations
  // ==========================================================================
  dld_tdi_visit_checker #(
      .BRANCH_COUNT(BRANCH_COUNT),
      .BURST_BEATS (BURST_BEATS),
      .M_MAX       (M_MAX),
      .LOCAL_MAX   (LOCAL_MAX)
  ) u_visit_checker (
      .clk           (clk),
      .rst_n         (rst_n),
      .arm           (arm),
      .clear         (arm),
      .accept        (accept),
      .m_value       (m_value),
      .cur_round     (u_visit.cur_round),
      .cur_ahead     (u_visit.cur_ahead),
      .cur_depth     (u_visit.cur_depth),
      .cur_branch    (cur_branch),
      .cur_filled    (cur_filled),
      .pre_write     (pre_write),
      .pre_local     (pre_local),
      .pre_wr_rbuf   (pre_wr_rbuf),
      .pre_src       (pre_src),
      .pre_wr_row    (pre_wr_row),
      .pre_wr_lane   (pre_wr_lane),
      .pre_rd_row    (pre_rd_row),
      .pre_rd_lane   (pre_rd_lane),
      .branch_wr_word(branch_wr_word),
      .branch_wr_half(branch_wr_half),
      .branch_rd_word(branch_rd_word)
  );

endmodule
