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

  localparam int unsigned TABLE_BITS = 1 << LAG_W;

  dld_tbl_req_t                  tbl_q;
  logic                          wr_hit;
  logic         [           1:0] wr_mode;
  logic         [           5:0] wr_word;
  logic         [HDR420_LEN-1:0] bits_420;
  logic         [HDR595_LEN-1:0] bits_595;
  logic         [HDR945_LEN-1:0] bits_945;
  logic         [TABLE_BITS-1:0] table_420;
  logic         [TABLE_BITS-1:0] table_595;
  logic         [TABLE_BITS-1:0] table_945;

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

  // Table copy, the symbols of each header only. Words past a header's
  // length still count as header writes for the autocorrelation table.
  for (genvar word = 0; word * 32 < HDR420_LEN; word++) begin : g_word_420
    localparam int unsigned WIDTH = (HDR420_LEN - word * 32 < 32) ? HDR420_LEN - word * 32 : 32;
    always_ff @(posedge clk) begin
      if (wr_hit && (wr_mode == 2'(HDR_PN420)) && (wr_word == 6'(word))) begin
        bits_420[word*32+:WIDTH] <= tbl_q.wdata[WIDTH-1:0];
      end
    end
  end

  for (genvar word = 0; word * 32 < HDR595_LEN; word++) begin : g_word_595
    localparam int unsigned WIDTH = (HDR595_LEN - word * 32 < 32) ? HDR595_LEN - word * 32 : 32;
    always_ff @(posedge clk) begin
      if (wr_hit && (wr_mode == 2'(HDR_PN595)) && (wr_word == 6'(word))) begin
        bits_595[word*32+:WIDTH] <= tbl_q.wdata[WIDTH-1:0];
      end
    end
  end

  for (genvar word = 0; word * 32 < HDR945_LEN; word++) begin : g_word_945
    localparam int unsigned WIDTH = (HDR945_LEN - word * 32 < 32) ? HDR945_LEN - word * 32 : 32;
    always_ff @(posedge clk) begin
      if (wr_hit && (wr_mode == 2'(HDR_PN945)) && (wr_word == 6'(word))) begin
        bits_945[word*32+:WIDTH] <= tbl_q.wdata[WIDTH-1:0];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      hdr_written <= 1'b0;
    end else begin
      hdr_written <= wr_hit;
    end
  end

  // Lookups. An index at or past the header length reads zero, and every
  // user masks or never makes such a lookup.
  assign table_420 = TABLE_BITS'(bits_420);
  assign table_595 = TABLE_BITS'(bits_595);
  assign table_945 = TABLE_BITS'(bits_945);

  assign bit_a = (mode == HDR_PN945) ? table_945[idx_a] :
                 (mode == HDR_PN595) ? table_595[idx_a] : table_420[idx_a];
  assign bit_b = (mode == HDR_PN945) ? table_945[idx_b] :
                 (mode == HDR_PN595) ? table_595[idx_b] : table_420[idx_b];

endmodule
