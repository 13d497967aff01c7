// ============================================================================
// dld_ldpc_input.sv : channel LLR aligner and double buffer
// ============================================================================

module dld_ldpc_input
  import dld_pkg::*;
  import dld_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic rx_enable,

    // Demapper stream
    input  logic            demap_ldpc_valid,
    output logic            ldpc_demap_ready,
    input  dld_demap_ldpc_t demap_ldpc_data,

    // Complete codeword toward the decoder
    output logic                        cw_ready,
    output dld_rate_e                   cw_rate,
    output logic                        cw_disc,
    input  logic                        cw_take,
    input  logic                        chan_rd_en,
    input  logic      [      COL_W-1:0] chan_rd_col,
    output logic      [CHAN_WORD_W-1:0] chan_rd_data
);

  localparam int unsigned SLOTS = CIRC + LLR_PER_BEAT - 1;
  localparam int unsigned FILL_W = $clog2(SLOTS + 1);
  localparam int unsigned CHAN_WORDS = 2 * BLOCK_COLS;
  localparam int unsigned CHAN_ADDR_W = $clog2(CHAN_WORDS);

  logic                                         running;
  logic                                         open_cw;
  logic            [      SLOTS-1:0][LLR_W-1:0] slot;
  logic            [     FILL_W-1:0]            fill;
  logic            [      COL_W-1:0]            col;
  logic                                         wr_bank;
  logic                                         rd_bank;
  logic            [            1:0]            bank_full;
  dld_rate_e       [            1:0]            bank_rate;
  logic            [            1:0]            bank_disc;
  dld_rate_e                                    open_rate;
  dld_rate_e                                    beat_rate;

  logic                                         accept;
  logic                                         in_valid;
  dld_demap_ldpc_t                              in_beat;
  logic                                         beat_used;
  logic            [      SLOTS-1:0][LLR_W-1:0] base_slot;
  logic            [     FILL_W-1:0]            base_fill;
  logic            [      COL_W-1:0]            base_col;
  logic            [      SLOTS-1:0][LLR_W-1:0] merged;
  logic            [     FILL_W-1:0]            merged_fill;
  logic                                         word_done;
  logic                                         cw_done;
  logic            [     FILL_W-1:0]            carry_at;
  logic            [      SLOTS-1:0][LLR_W-1:0] carried;

  logic                                         chan_we;
  logic            [CHAN_ADDR_W-1:0]            chan_wr_addr;
  logic            [CHAN_ADDR_W-1:0]            chan_rd_addr;
  logic            [CHAN_WORD_W-1:0]            chan_wr_data;

  // Beats are registered before they are placed, to keep the port off the
  // placement path. Ready drops for the cycle in which the registered beat
  // completes a codeword, because the next beat would go to the other half.
  // While the enable is clear every beat is taken and dropped.
  assign ldpc_demap_ready = running && (!rx_enable || (!bank_full[wr_bank]
                                                     && !(beat_used && cw_done)));
  assign accept = demap_ldpc_valid && ldpc_demap_ready && rx_enable;
  assign beat_used = in_valid && (in_beat.cw_start || open_cw);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_valid <= 1'b0;
      in_beat  <= '0;
    end else begin
      in_valid <= accept;
      if (accept) begin
        in_beat <= demap_ldpc_data;
      end
    end
  end

  // ==========================================================================
  // Place eight LLRs at the fill point
  // ==========================================================================
  // A beat with cw_start drops any partial codeword and starts from slot 0.
  always_comb begin
    base_slot = in_beat.cw_start ? '0 : slot;
    base_fill = in_beat.cw_start ? '0 : fill;
    base_col  = in_beat.cw_start ? '0 : col;
    merged    = base_slot;
    for (int p = 0; p < SLOTS; p++) begin
      for (int j = 0; j < LLR_PER_BEAT; j++) begin
        if (FILL_W'(p) == base_fill + FILL_W'(j)) begin
          merged[p] = in_beat.llr[j];
        end
      end
    end
    merged_fill = base_fill + FILL_W'(LLR_PER_BEAT);
  end

  // The five punctured positions open the first parity column, so the carry
  // into that column starts at slot 5 behind zero LLRs.
  assign word_done = (merged_fill >= FILL_W'(CIRC));
  assign cw_done   = word_done && (base_col == COL_W'(BLOCK_COLS - 1));
  assign beat_rate = in_beat.cw_start ? in_beat.rate : open_rate;
  assign carry_at  = (base_col == info_cols(beat_rate) - 1'b1) ? FILL_W'(PUNCTURED) : '0;

  always_comb begin
    carried = '0;
    for (int p = 0; p < SLOTS; p++) begin
      for (int j = 0; j < LLR_PER_BEAT - 1; j++) begin
        if (FILL_W'(p) == carry_at + FILL_W'(j)) begin
          carried[p] = merged[CIRC+j];
        end
      end
    end
  end

  // ==========================================================================
  // Aligner state
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running   <= 1'b0;
      open_cw   <= 1'b0;
      fill      <= '0;
      col       <= '0;
      open_rate <= RATE_04;
      wr_bank   <= 1'b0;
    end else if (!rx_enable) begin
      running <= 1'b1;
      open_cw <= 1'b0;
      fill    <= '0;
      col     <= '0;
      wr_bank <= 1'b0;
    end else begin
      running <= 1'b1;
      if (beat_used) begin
        if (in_beat.cw_start) begin
          open_rate <= in_beat.rate;
        end
        if (cw_done) begin
          open_cw <= 1'b0;
          fill    <= '0;
          col     <= '0;
          wr_bank <= !wr_bank;
        end else if (word_done) begin
          open_cw <= 1'b1;
          fill    <= merged_fill - FILL_W'(CIRC) + carry_at;
          col     <= base_col + 1'b1;
        end else begin
          open_cw <= 1'b1;
          fill    <= merged_fill;
          col     <= base_col;
        end
      end
    end
  end

  // The slots have no reset and are left as they are at the end of a
  // codeword, because a codeword's first beat places itself into zeros
  always_ff @(posedge clk) begin
    if (rx_enable && beat_used && !cw_done) begin
      slot <= word_done ? carried : merged;
    end
  end

  // ==========================================================================
  // Bank flags
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_full <= '0;
      bank_rate <= '{default: RATE_04};
      bank_disc <= '0;
      rd_bank   <= 1'b0;
    end else if (!rx_enable) begin
      bank_full <= '0;
      rd_bank   <= 1'b0;
    end else begin
      if (beat_used && in_beat.cw_start) begin
        bank_rate[wr_bank] <= in_beat.rate;
        bank_disc[wr_bank] <= in_beat.disc;
      end
      if (beat_used && cw_done) begin
        bank_full[wr_bank] <= 1'b1;
      end
      if (cw_take) begin
        bank_full[rd_bank] <= 1'b0;
        rd_bank            <= !rd_bank;
      end
    end
  end

  assign cw_ready = bank_full[rd_bank];
  assign cw_rate = bank_rate[rd_bank];
  assign cw_disc = bank_disc[rd_bank];

  // ==========================================================================
  // Channel buffer
  // ==========================================================================
  assign chan_we = beat_used && word_done;
  assign chan_wr_addr = wr_bank ? CHAN_ADDR_W'(base_col) + CHAN_ADDR_W'(BLOCK_COLS)
                                : CHAN_ADDR_W'(base_col);
  assign chan_rd_addr = rd_bank ? CHAN_ADDR_W'(chan_rd_col) + CHAN_ADDR_W'(BLOCK_COLS)
                                : CHAN_ADDR_W'(chan_rd_col);

  always_comb begin
    for (int p = 0; p < CIRC; p++) begin
      chan_wr_data[p*LLR_W+:LLR_W] = merged[p];
    end
  end

  dld_ram_1r1w #(
      .WORDS(CHAN_WORDS),
      .WIDTH(CHAN_WORD_W)
  ) u_chan (
      .clk    (clk),
      .wr_en  (chan_we),
      .wr_addr(chan_wr_addr),
      .wr_data(chan_wr_data),
      .rd_en  (chan_rd_en),
      .rd_addr(chan_rd_addr),
      .rd_data(chan_rd_data)
  );

endmodule
