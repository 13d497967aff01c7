// ============================================================================
// dld_hdrrm_hdr.sv : captured header table with a wrapped 8-symbol window
// ============================================================================

module dld_hdrrm_hdr
  import dld_pkg::*;
  import dld_hdrrm_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic                           clk,
    input  logic                           rst_n,
    input  dld_tbl_req_t                   tbl_req,
    input  dld_hdr_mode_e                  mode,
    input  logic                           start_en,
    input  pos_t                           start,
    output logic          [ECHO_LANES-1:0] bits
);

  localparam int unsigned HEAD_W = ECHO_LANES - 1;

  dld_tbl_req_t       tbl_q;
  logic                wr_hit;
  logic         [1:0]  wr_mode;
  logic         [5:0]  wr_word;
  logic         [1:0]  rd_mode;
  logic         [1:0]  rd_mode_q;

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

  always_ff @(posedge clk) begin
    if (start_en) begin
      rd_mode_q <= rd_mode;
    end
  end

  if (!SMALL) begin : g_flops
    localparam int unsigned CHUNKS_W = 2 * ECHO_LANES;
    localparam int unsigned PAIR_ADDR_W = POS_W - $clog2(CHUNKS_W);
    localparam int unsigned OFFSET_W = $clog2(ECHO_LANES);

    logic [PAIR_ADDR_W-1:0] even_addr_q;
    logic [PAIR_ADDR_W-1:0] odd_addr_q;
    logic                   swap_q;
    logic [   OFFSET_W-1:0] offset_q;
    logic [ ECHO_LANES-1:0] even_chunk[HDR_MODES];
    logic [ ECHO_LANES-1:0] odd_chunk [HDR_MODES];
    logic [ ECHO_LANES-1:0] even_sel;
    logic [ ECHO_LANES-1:0] odd_sel;
    logic [   CHUNKS_W-1:0] window;

    // ========================================================================
    // Window position
    // ========================================================================
    // The table is read as pairs of 8-symbol chunks, even chunks in one bank
    // and odd chunks in the other, so the chunk of the start and the next one
    // are read from different banks. The bits follow start by one cycle.
    always_ff @(posedge clk) begin
      if (start_en) begin
        even_addr_q <= start[POS_W-1:OFFSET_W+1] + PAIR_ADDR_W'(start[OFFSET_W]);
        odd_addr_q  <= start[POS_W-1:OFFSET_W+1];
        swap_q      <= start[OFFSET_W];
        offset_q    <= start[OFFSET_W-1:0];
      end
    end

    // ========================================================================
    // Symbols of each header mode
    // ========================================================================
    // Only the symbols of the header are stored. The first seven follow the
    // last one again, so a window that wraps past the end needs no second
    // index.
    for (genvar m = 0; m < HDR_MODES; m++) begin : g_mode
      localparam int unsigned LEN = (m == 2) ? HDR945_LEN : (m == 1) ? HDR595_LEN : HDR420_LEN;
      localparam int unsigned WORDS = (LEN + TBL_DATA_W - 1) / TBL_DATA_W;
      localparam int unsigned PAIRS = ((LEN - 1) / ECHO_LANES + 2 + 1) / 2;
      localparam int unsigned INDEX_W = $clog2(PAIRS);

      logic [          LEN-1:0] symbols;
      logic [PAIRS*CHUNKS_W-1:0] extended;
      logic [   ECHO_LANES-1:0] even_words[PAIRS];
      logic [   ECHO_LANES-1:0] odd_words [PAIRS];

      for (genvar w = 0; w < WORDS; w++) begin : g_word
        localparam int unsigned LOW = w * TBL_DATA_W;
        localparam int unsigned SIZE = (LEN - LOW < TBL_DATA_W) ? LEN - LOW : TBL_DATA_W;

        always_ff @(posedge clk) begin
          if (wr_hit && (wr_mode == 2'(m)) && (wr_word == 6'(w))) begin
            symbols[LOW+:SIZE] <= tbl_q.wdata[SIZE-1:0];
          end
        end
      end

      assign extended = (PAIRS * CHUNKS_W)'({symbols[HEAD_W-1:0], symbols});

      for (genvar p = 0; p < PAIRS; p++) begin : g_pair
        assign even_words[p] = extended[p*CHUNKS_W+:ECHO_LANES];
        assign odd_words[p]  = extended[p*CHUNKS_W+ECHO_LANES+:ECHO_LANES];
      end

      assign even_chunk[m] = even_words[even_addr_q[INDEX_W-1:0]];
      assign odd_chunk[m]  = odd_words[odd_addr_q[INDEX_W-1:0]];
    end

    // ========================================================================
    // Window of symbols start .. start + 7
    // ========================================================================
    assign even_sel = (rd_mode_q == 2'd2) ? even_chunk[2] :
                      (rd_mode_q == 2'd1) ? even_chunk[1] : even_chunk[0];
    assign odd_sel  = (rd_mode_q == 2'd2) ? odd_chunk[2] :
                      (rd_mode_q == 2'd1) ? odd_chunk[1] : odd_chunk[0];
    assign window   = swap_q ? {even_sel, odd_sel} : {odd_sel, even_sel};
    assign bits     = window[{1'b0, offset_q}+:ECHO_LANES];

  end else begin : g_macro
    localparam int unsigned ROWS = HDR_MODES * 64;
    localparam int unsigned ROW_ADDR_W = $clog2(ROWS);
    localparam int unsigned WORD_W = POS_W - $clog2(TBL_DATA_W);
    localparam int unsigned BIT_W = $clog2(TBL_DATA_W);
    localparam int unsigned TAIL_W = TBL_DATA_W - HEAD_W;

    logic                         ram_en;
    logic                         ram_we;
    logic [       ROW_ADDR_W-1:0] ram_addr;
    logic [           TAIL_W-1:0] row;
    logic [             WORD_W:0] word_q;
    logic [             WORD_W:0] next_word_q;
    logic [            BIT_W-1:0] offset_q;
    logic [                  3:0] remain_q;
    logic [           HEAD_W-1:0] word_head [HDR_MODES];
    logic [           HEAD_W-1:0] next_head [HDR_MODES];
    logic [           HEAD_W-1:0] first_head[HDR_MODES];
    logic [           HEAD_W-1:0] word_sel;
    logic [           HEAD_W-1:0] next_sel;
    logic [           HEAD_W-1:0] wrap_sel;
    logic [TBL_DATA_W+HEAD_W-1:0] window;
    logic [              POS_W:0] remain;

    // ========================================================================
    // Header words in a RAM macro
    // ========================================================================
    // Rows are the words of the table region less their first seven
    // symbols, which are kept in flops. Writes come only while the receiver
    // is stopped and reads only while it runs, so the one port is never
    // asked for both (checked by the bound checker). One tile is asked for,
    // because three 64x25 macros would be taken otherwise.
    assign ram_we   = wr_hit && (wr_mode < 2'(HDR_MODES));
    assign ram_en   = ram_we || start_en;
    assign ram_addr = ram_we ? tbl_q.addr[ROW_ADDR_W-1:0] : {rd_mode, 1'b0, start[POS_W-1:BIT_W]};

    dld_ram_sp #(
        .WORDS    (ROWS),
        .WIDTH    (TAIL_W),
        .MAX_TILES(1)
    ) u_ram (
        .clk  (clk),
        .en   (ram_en),
        .we   (ram_we),
        .addr (ram_addr),
        .wdata(tbl_q.wdata[TBL_DATA_W-1:HEAD_W]),
        .rdata(row)
    );

    // ========================================================================
    // Window position
    // ========================================================================
    // A window may run into the first seven symbols of the next word, or
    // past the end of the header, where it wraps to the first seven symbols
    // of word 0. The bits follow start by one cycle.
    assign remain = (POS_W + 1)'(hdr_len(mode)) - (POS_W + 1)'(start);

    always_ff @(posedge clk) begin
      if (start_en) begin
        word_q      <= (WORD_W + 1)'(start[POS_W-1:BIT_W]);
        next_word_q <= (WORD_W + 1)'(start[POS_W-1:BIT_W]) + 1'b1;
        offset_q    <= start[BIT_W-1:0];
        remain_q    <= (remain < (POS_W + 1)'(ECHO_LANES)) ? 4'(remain) : 4'(ECHO_LANES);
      end
    end

    // ========================================================================
    // First seven symbols of every word of each header mode
    // ========================================================================
    for (genvar m = 0; m < HDR_MODES; m++) begin : g_mode
      localparam int unsigned LEN = (m == 2) ? HDR945_LEN : (m == 1) ? HDR595_LEN : HDR420_LEN;
      localparam int unsigned WORDS = (LEN + TBL_DATA_W - 1) / TBL_DATA_W;
      localparam int unsigned INDEX_W = $clog2(WORDS);

      logic [HEAD_W-1:0] heads[WORDS];

      for (genvar w = 0; w < WORDS; w++) begin : g_word
        always_ff @(posedge clk) begin
          if (wr_hit && (wr_mode == 2'(m)) && (wr_word == 6'(w))) begin
            heads[w] <= tbl_q.wdata[HEAD_W-1:0];
          end
        end
      end

      assign word_head[m]  = (word_q < (WORD_W + 1)'(WORDS)) ? heads[word_q[INDEX_W-1:0]] : '0;
      assign next_head[m]  = (next_word_q < (WORD_W + 1)'(WORDS)) ?
                             heads[next_word_q[INDEX_W-1:0]] : '0;
      assign first_head[m] = heads[0];
    end

    // ========================================================================
    // Window of symbols start .. start + 7
    // ========================================================================
    assign word_sel = (rd_mode_q == 2'd2) ? word_head[2] :
                      (rd_mode_q == 2'd1) ? word_head[1] : word_head[0];
    assign next_sel = (rd_mode_q == 2'd2) ? next_head[2] :
                      (rd_mode_q == 2'd1) ? next_head[1] : next_head[0];
    assign wrap_sel = (rd_mode_q == 2'd2) ? first_head[2] :
                      (rd_mode_q == 2'd1) ? first_head[1] : first_head[0];
    assign window   = {next_sel, row, word_sel};

    for (genvar lane = 0; lane < ECHO_LANES; lane++) begin : g_lane
      assign bits[lane] = (4'(lane) < remain_q) ? window[6'(offset_q)+6'(lane)] :
                                                  wrap_sel[3'(4'(lane) - remain_q)];
    end
  end

endmodule
