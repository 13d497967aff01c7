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
    input  logic                           start_en,
    input  pos_t                           start,
    output logic          [ECHO_LANES-1:0] bits
);

  localparam int unsigned CHUNKS_W = 2 * ECHO_LANES;
  localparam int unsigned PAIR_ADDR_W = POS_W - $clog2(CHUNKS_W);
  localparam int unsigned OFFSET_W = $clog2(ECHO_LANES);

  dld_tbl_req_t                         tbl_q;
  logic                                 wr_hit;
  logic         [                  1:0] wr_mode;
  logic         [                  5:0] wr_word;
  logic         [                  1:0] rd_mode;
  logic         [                  1:0] rd_mode_q;
  logic         [      PAIR_ADDR_W-1:0] even_addr_q;
  logic         [      PAIR_ADDR_W-1:0] odd_addr_q;
  logic                                 swap_q;
  logic         [         OFFSET_W-1:0] offset_q;
  logic         [ECHO_LANES-1:0]        even_chunk     [HDR_MODES];
  logic         [ECHO_LANES-1:0]        odd_chunk      [HDR_MODES];
  logic         [ECHO_LANES-1:0]        even_sel;
  logic         [ECHO_LANES-1:0]        odd_sel;
  logic         [       CHUNKS_W-1:0]     window;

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
                   (tbl_q.addr[9:8] == 2'd0);
  assign rd_mode = (mode == HDR_PN945) ? 2'd2 : (mode == HDR_PN595) ? 2'd1 : 2'd0;

  // ==========================================================================
  // Window position
  // ==========================================================================
  // The table is read as pairs of 8-symbol chunks, even chunks in one bank
  // and odd chunks in the other, so the chunk of the start and the next one
  // are read from different banks. The bits follow start by one cycle.
  always_ff @(posedge clk) begin
    if (start_en) begin
      rd_mode_q   <= rd_mode;
      even_addr_q <= start[POS_W-1:OFFSET_W+1] + PAIR_ADDR_W'(start[OFFSET_W]);
      odd_addr_q  <= start[POS_W-1:OFFSET_W+1];
      swap_q      <= start[OFFSET_W];
      offset_q    <= start[OFFSET_W-1:0];
    end
  end

  // ==========================================================================
  // Symbols of each header mode
  // ==========================================================================
  // Only the symbols of the header are stored. The first seven follow the
  // last one again, so a window that wraps past the end needs no second
  // index.
  for (genvar m = 0; m < HDR_MODES; m++) begin : g_mode
    localparam int unsigned LEN = (m == 2) ? HDR945_LEN : (m == 1) ? HDR595_LEN : HDR420_LEN;
    localparam int unsigned WORDS = (LEN + TBL_DATA_W - 1) / TBL_DATA_W;
    localparam int unsigned PAIRS = ((LEN - 1) / ECHO_LANES + 2 + 1) / 2;
    localparam int unsigned INDEX_W = $clog2(PAIRS);

    logic [        LEN-1:0] symbols;
    logic [PAIRS*CHUNKS_W-1:0] extended;
    logic [ ECHO_LANES-1:0] even_words[PAIRS];
    logic [ ECHO_LANES-1:0] odd_words [PAIRS];

    for (genvar w = 0; w < WORDS; w++) begin : g_word
      localparam int unsigned LOW = w * TBL_DATA_W;
      localparam int unsigned SIZE = (LEN - LOW < TBL_DATA_W) ? LEN - LOW : TBL_DATA_W;

      always_ff @(posedge clk) begin
        if (wr_hit && (wr_mode == 2'(m)) && (wr_word == 6'(w))) begin
          symbols[LOW+:SIZE] <= tbl_q.wdata[SIZE-1:0];
        end
      end
    end

    assign extended = (PAIRS * CHUNKS_W)'({symbols[ECHO_LANES-2:0], symbols});

    for (genvar p = 0; p < PAIRS; p++) begin : g_pair
      assign even_words[p] = extended[p*CHUNKS_W+:ECHO_LANES];
      assign odd_words[p]  = extended[p*CHUNKS_W+ECHO_LANES+:ECHO_LANES];
    end

    assign even_chunk[m] = even_words[even_addr_q[INDEX_W-1:0]];
    assign odd_chunk[m]  = odd_words[odd_addr_q[INDEX_W-1:0]];
  end

  // ==========================================================================
  // Window of symbols start .. start + 7
  // ==========================================================================
  assign even_sel = (rd_mode_q == 2'd2) ? even_chunk[2] :
                    (rd_mode_q == 2'd1) ? even_chunk[1] : even_chunk[0];
  assign odd_sel  = (rd_mode_q == 2'd2) ? odd_chunk[2] :
                    (rd_mode_q == 2'd1) ? odd_chunk[1] : odd_chunk[0];
  assign window   = swap_q ? {even_sel, odd_sel} : {odd_sel, even_sel};
  assign bits     = window[{1'b0, offset_q}+:ECHO_LANES];

endmodule
