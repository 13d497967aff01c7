// ============================================================================
// dld_hdrrm_hdr.sv : captured header table with a wrapped 8-symbol window
// ============================================================================

module dld_hdrrm_hdr
  import dld_pkg::*;
  import dld_hdrrm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  dld_tbl_req_t                   tbl_req,
    input  dld_hdr_mode_e                  mode,
    input  pos_t                           length,
    input  logic                           start_en,
    input  pos_t                           start,
    output logic          [ECHO_LANES-1:0] bits
);

  logic         [TBL_DATA_W-1:0] words     [HDR_MODES][32];
  dld_tbl_req_t                  tbl_q;
  logic                          wr_hit;
  logic         [           1:0] wr_mode;
  logic         [           5:0] wr_word;
  logic         [           1:0] rd_mode;
  logic         [           1:0] rd_mode_q;

  // Table writes are registered once to keep them off the decode fanout
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_q <= '0;
    end else begin
      tbl_q <= tbl_req;
    end
  end

  assign wr_mode = tbl_q.addr[7:6];
  assign wr_word = tbl_q.addr[5:0];
  assign wr_hit  = tbl_q.valid && tbl_q.write && (tbl_q.sel == TBL_HDR) &&
                   (tbl_q.addr[9:8] == 2'd0) && (wr_mode < 2'(HDR_MODES)) &&
                   (wr_word < 6'(HDR_WORDS));
  assign rd_mode = (mode == HDR_PN945) ? 2'd2 : (mode == HDR_PN595) ? 2'd1 : 2'd0;

  // Table copy
  always_ff @(posedge clk) begin
    if (wr_hit) begin
      words[wr_mode][wr_word[4:0]] <= tbl_q.wdata;
    end
  end


  // Window of symbols start .. start + 7, modulo the header length. The
  // wrapped index is registered, so the bits follow start by one cycle.
  always_ff @(posedge clk) begin
    if (start_en) begin
      rd_mode_q <= rd_mode;
    end
  end

  for (genvar lane = 0; lane < ECHO_LANES; lane++) begin : g_lane
    logic [POS_W:0] index_raw;
    pos_t           index;
    pos_t           index_q;

    assign index_raw = (POS_W + 1)'(start) + (POS_W + 1)'(lane);
    assign index      = (index_raw >= (POS_W + 1)'(length)) ? pos_t'(index_raw - (POS_W + 1)'(length)) :
                                                              pos_t'(index_raw);

    always_ff @(posedge clk) begin
      if (start_en) begin
        index_q <= index;
      end
    end

    assign bits[lane] = (rd_mode_q == 2'd2) ? words[2][index_q[9:5]][index_q[4:0]] :
                       (rd_mode_q == 2'd1) ? words[1][index_q[9:5]][index_q[4:0]] :
                       words[0][index_q[9:5]][index_q[4:0]];
  end

endmodule
