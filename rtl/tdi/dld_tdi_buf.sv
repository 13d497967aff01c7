// ============================================================================
// dld_tdi_buf.sv : branch write and read buffers
// ============================================================================

module dld_tdi_buf
  import dld_pkg::*;
  import dld_tdi_pkg::*;
#(
    parameter  int unsigned BRANCH_COUNT = BRANCHES,
    parameter  int unsigned BURST_BEATS  = 4,
    localparam int unsigned BRANCH_W     = $clog2(BRANCH_COUNT),
    localparam int unsigned BEAT_W       = $clog2(BURST_BEATS),
    localparam int unsigned ROW_W        = BRANCH_W + 1 + BEAT_W,
    localparam int unsigned BUF_ROWS     = BRANCH_COUNT << (1 + BEAT_W),
    localparam int unsigned LANE_W       = $clog2(BEAT_WORDS)
) (
    input logic clk,

    // Visit in its buffer stage
    input logic                s1_valid,
    input logic                s1_write,
    input logic                s1_wr_rbuf,
    input logic [   ROW_W-1:0] s1_wr_row,
    input logic [  LANE_W-1:0] s1_wr_lane,
    input dld_sym_t            s1_sym,
    input dld_tdi_src_e        s1_src,
    input logic [   ROW_W-1:0] s1_rd_row,

    // Write-burst fetch and read beats
    input logic                  fetch_wbuf_en,
    input logic [     ROW_W-1:0] fetch_wbuf_row,
    input logic                  rbuf_wr_en,
    input logic [     ROW_W-1:0] rbuf_wr_row,
    input logic [AXI_DATA_W-1:0] rbuf_wr_data,

    output logic                  visit_wbuf_busy,
    output logic                  visit_rbuf_write,
    output logic [AXI_DATA_W-1:0] wbuf_rd_data,
    output logic [AXI_DATA_W-1:0] rbuf_rd_data
);

  logic [AXI_DATA_W-1:0] word_wr_data;
  logic [AXI_DATA_W-1:0] word_wr_mask;

  // Both buffers span the whole row address, 512 rows for 416 used, because
  // that maps them to eight 128 x 64 register files each, which take less
  // area than the fourteen 64 x 64 files of 416 rows.

  assign visit_wbuf_busy = s1_valid && (s1_src == SRC_WBUF);

  // A local branch keeps the second half of its 64-word circle in the read
  // buffer, which then takes the word in place of a read beat. The read side
  // drops RREADY for that cycle, except while draining, when beats are
  // discarded and never written.
  assign visit_rbuf_write = s1_valid && s1_write && s1_wr_rbuf;

  // One word lane per visit write, by the macros' bit mask
  assign word_wr_data = {BEAT_WORDS{s1_sym}};

  for (genvar lane = 0; lane < BEAT_WORDS; lane++) begin : g_lane_mask
    assign word_wr_mask[lane*$bits(dld_sym_t)+:$bits(dld_sym_t)] =
        {$bits(dld_sym_t){s1_wr_lane == LANE_W'(lane)}};
  end

  // ==========================================================================
  // Write buffer
  // ==========================================================================
  dld_ram_1r1w_mask #(
      .WORDS(BUF_ROWS),
      .WIDTH(AXI_DATA_W)
  ) u_wbuf (
      .clk    (clk),
      .wr_en  (s1_valid && s1_write && !s1_wr_rbuf),
      .wr_addr(s1_wr_row),
      .wr_data(word_wr_data),
      .wr_mask(word_wr_mask),
      .rd_en  (visit_wbuf_busy || fetch_wbuf_en),
      .rd_addr(visit_wbuf_busy ? s1_rd_row : fetch_wbuf_row),
      .rd_data(wbuf_rd_data)
  );

  // ==========================================================================
  // Read buffer
  // ==========================================================================
  dld_ram_1r1w_mask #(
      .WORDS(BUF_ROWS),
      .WIDTH(AXI_DATA_W)
  ) u_rbuf (
      .clk    (clk),
      .wr_en  (visit_rbuf_write || rbuf_wr_en),
      .wr_addr(visit_rbuf_write ? s1_wr_row : rbuf_wr_row),
      .wr_data(visit_rbuf_write ? word_wr_data : rbuf_wr_data),
      .wr_mask(visit_rbuf_write ? word_wr_mask : '1),
      .rd_en  (s1_valid && (s1_src == SRC_RBUF)),
      .rd_addr(s1_rd_row),
      .rd_data(rbuf_rd_data)
  );

endmodule
