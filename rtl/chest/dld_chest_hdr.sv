// ============================================================================
// dld_chest_hdr.sv : captured header table with two bit lookups
// ============================================================================

module dld_chest_hdr
  import dld_pkg::*;
  import dld_chest_pkg::*;
(
    input  logic          clk,
    input  logic          rst_n,
    input  dld_tbl_req_t  tbl_req,
    input  dld_hdr_mode_e mode,
    input  lag_t          idx_a,
    output logic          bit_a,
    input  lag_t          idx_b,
    output logic          bit_b,
    output logic          hdr_written
);

  logic         [TBL_DATA_W-1:0] words   [HDR_MODES][32];
  dld_tbl_req_t                  tbl_q;
  logic                          wr_hit;
  logic         [           1:0] wr_mode;
  logic         [           5:0] wr_word;
  logic         [           1:0] rd_mode;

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

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_written <= 1'b0;
    end else begin
      hdr_written <= wr_hit;
    end
  end

  // Lookups

  assign bit_a = (rd_mode == 2'd2) ? words[2][idx_a[9:5]][idx_a[4:0]] :
                       (rd_mode == 2'd1) ? words[1][idx_a[9:5]][idx_a[4:0]] :
                       words[0][idx_a[9:5]][idx_a[4:0]];
  assign bit_b = (rd_mode == 2'd2) ? words[2][idx_b[9:5]][idx_b[4:0]] :
                       (rd_mode == 2'd1) ? words[1][idx_b[9:5]][idx_b[4:0]] :
                       words[0][idx_b[9:5]][idx_b[4:0]];

endmodule
