// ============================================================================
// dld_outer_syn.sv : input serializer, BCH buffer writes and syndromes
// ============================================================================

module dld_outer_syn
  import dld_pkg::*;
  import dld_outer_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             rx_enable,
    input logic [      1:0] bch_t,
    input logic [   GF_M:0] field_poly,
    input logic [GEN_W-1:0] gen_poly,

    // Information bits from the LDPC decoder
    input  logic            ldpc_outer_valid,
    output logic            outer_ldpc_ready,
    input  dld_ldpc_outer_t ldpc_outer_data,

    // BCH buffer write port
    output logic                  syn_buf_wr_en,
    output logic [BUF_ADDR_W-1:0] syn_buf_wr_addr,
    output logic [          31:0] syn_buf_wr_data,

    // Finished words toward the Chien stage
    output logic                        syn_chien_valid,
    input  logic                        chien_syn_ready,
    output dld_outer_word_t             syn_chien_word,
    input  logic            [BANKS-1:0] chien_syn_bank_free,

    output logic syn_idle
);

  // ==========================================================================
  // Beat registers: the next beat waits behind the one being taken apart
  // ==========================================================================
  dld_ldpc_outer_t       beat_q;
  logic                  beat_valid_q;
  logic            [4:0] beat_idx_q;
  dld_ldpc_outer_t       next_q;
  logic                  next_valid_q;
  logic                  in_cw_q;
  logic                  step;
  logic                  beat_last_bit;
  logic                  beat_free;
  logic                  take_beat;
  logic                  drop_beat;
  logic                  bit_value;
  logic                  awake_q;

  logic                  unused_beat;

  // Rate and iteration count are not needed, the word count follows cw_last
  assign unused_beat = ^{beat_q.rate, beat_q.iters};
  assign bit_value = beat_q.bits[beat_idx_q];
  assign beat_last_bit = ({1'b0, beat_idx_q} == beat_q.nbits - 6'd1);
  assign beat_free = !beat_valid_q || (step && beat_last_bit);

  // A stop takes effect at a codeword boundary, so no codeword is cut.
  // Outside a codeword every beat is then taken and dropped.
  // awake_q holds ready low in reset and in the first cycle after it.
  assign drop_beat = !rx_enable && !in_cw_q;
  assign outer_ldpc_ready = awake_q && (!next_valid_q || drop_beat);
  assign take_beat = ldpc_outer_valid && outer_ldpc_ready && !drop_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_q       <= '0;
      beat_valid_q <= 1'b0;
      beat_idx_q   <= '0;
      next_q       <= '0;
      next_valid_q <= 1'b0;
      in_cw_q      <= 1'b0;
      awake_q      <= 1'b0;
    end else begin
      awake_q <= 1'b1;

      if (take_beat) begin
        next_q <= ldpc_outer_data;
        if (ldpc_outer_data.cw_start) begin
          in_cw_q <= 1'b1;
        end
        if (ldpc_outer_data.cw_last) begin
          in_cw_q <= 1'b0;
        end
      end
      next_valid_q <= (next_valid_q && !beat_free) || take_beat;

      if (beat_free) begin
        beat_valid_q <= next_valid_q;
        beat_idx_q   <= '0;
        if (next_valid_q) begin
          beat_q <= next_q;
        end
      end else if (step) begin
        beat_idx_q <= beat_idx_q + 5'd1;
      end
    end
  end

  // ==========================================================================
  // Word position and bank
  // ==========================================================================
  logic [BCH_POS_W-1:0] pos_q;
  logic [   BANK_W-1:0] bank_q;
  logic [    BANKS-1:0] bank_busy_q;
  logic [    BANKS-1:0] bank_bit;
  logic                 word_start;
  logic                 word_end;
  logic                 cut;
  logic                 cut_q;
  logic                 first_q;
  logic                 disc_q;
  logic                 t2_q;
  logic [         30:0] pack_q;
  logic [         31:0] pack_next;

  // Position flags are registered to keep the compares off the step path
  logic                 word_start_q;
  logic                 word_end_q;

  assign word_start = word_start_q;
  assign word_end = word_end_q;

  // A codeword start inside a word drops that word and starts a new one in
  // its bank, so every codeword begins on a word boundary.
  assign cut = beat_valid_q && beat_q.cw_start && (beat_idx_q == '0) && !word_start;

  assign bank_bit = BANKS'(1) << bank_q;

  // Position 0 waits for a free bank, the last position for the Chien stage.
  // The bank is tested through its one-hot bit, because bank_q can encode a
  // fourth bank that does not exist.
  assign step = beat_valid_q && !cut &&
                (!word_start || ((bank_busy_q & bank_bit) == '0)) &&
                (!word_end || chien_syn_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pos_q        <= '0;
      word_start_q <= 1'b1;
      word_end_q   <= 1'b0;
      bank_q       <= '0;
      bank_busy_q  <= '0;
      first_q      <= 1'b0;
      disc_q       <= 1'b0;
      cut_q        <= 1'b0;
      t2_q         <= 1'b1;
      pack_q       <= '0;
    end else begin
      bank_busy_q <= (bank_busy_q & ~chien_syn_bank_free & ~(cut ? bank_bit : '0)) |
                     ((step && word_start) ? bank_bit : '0);
      if (cut) begin
        pos_q        <= '0;
        word_start_q <= 1'b1;
        word_end_q   <= 1'b0;
        cut_q        <= 1'b1;
      end
      if (step) begin
        pack_q <= pack_next[31:1];
        // The codeword after a dropped word carries disc to the packetizer
        if (word_start) begin
          first_q <= beat_q.cw_start && (beat_idx_q == '0);
          disc_q  <= beat_q.disc || cut_q;
          t2_q    <= (bch_t != 2'd1);
          cut_q   <= 1'b0;
        end
        word_start_q <= word_end;
        word_end_q   <= (pos_q == BCH_POS_W'(BCH_N - 2));
        if (word_end) begin
          pos_q  <= '0;
          bank_q <= (bank_q == BANK_W'(BANKS - 1)) ? '0 : bank_q + 1'b1;
        end else begin
          pos_q <= pos_q + 1'b1;
        end
      end
    end
  end

  // ==========================================================================
  // Buffer write, 32 positions a word, bit 0 first
  // ==========================================================================
  assign pack_next = {bit_value, pack_q};

  always_comb begin
    syn_buf_wr_en   = step && ((pos_q[4:0] == 5'd31) || word_end);
    syn_buf_wr_addr = {bank_q, pos_q[9:5]};
    syn_buf_wr_data = word_end ? (pack_next >> (31 - ((BCH_N - 1) % 32))) : pack_next;
  end

  // ==========================================================================
  // Syndromes over alpha^-j, j the arrival position
  // ==========================================================================
  gf_t s1_q;
  gf_t s3_q;
  gf_t p1_q;
  gf_t p3_q;
  gf_t s1_base;
  gf_t s3_base;
  gf_t p1_base;
  gf_t p3_base;
  gf_t s1_next;
  gf_t s3_next;

  // Generator remainder of the received word. Position 0 shifts into a
  // cleared remainder, so the stale t2_q of that cycle cannot reduce it.
  logic [REM_W-1:0] rem_q;
  logic [REM_W-1:0] rem_next;

  assign rem_next = gen_step(word_start ? '0 : rem_q, bit_value, t2_q, gen_poly);

  assign s1_base = word_start ? '0 : s1_q;
  assign s3_base = word_start ? '0 : s3_q;
  assign p1_base = word_start ? gf_t'(1) : p1_q;
  assign p3_base = word_start ? gf_t'(1) : p3_q;
  assign s1_next = s1_base ^ (bit_value ? p1_base : '0);
  assign s3_next = s3_base ^ (bit_value ? p3_base : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_q  <= '0;
      s3_q  <= '0;
      p1_q  <= '0;
      p3_q  <= '0;
      rem_q <= '0;
    end else if (step) begin
      s1_q  <= s1_next;
      s3_q  <= s3_next;
      rem_q <= rem_next;
      p1_q <= gf_divx(p1_base, field_poly);
      p3_q <= gf_divx(gf_divx(gf_divx(p3_base, field_poly), field_poly), field_poly);
    end
  end

  // ==========================================================================
  // Hand-over on the last position
  // ==========================================================================
  always_comb begin
    syn_chien_valid          = beat_valid_q && word_end;
    syn_chien_word           = '0;
    syn_chien_word.bank      = bank_q;
    syn_chien_word.s1        = s1_next;
    syn_chien_word.s3        = s3_next;
    syn_chien_word.rem       = rem_next;
    syn_chien_word.t2        = t2_q;
    syn_chien_word.cw_first  = first_q;
    syn_chien_word.disc      = disc_q;
    syn_chien_word.cw_last   = beat_q.cw_last && beat_last_bit;
    syn_chien_word.converged = beat_q.converged;
  end

  assign syn_idle = !beat_valid_q && !next_valid_q && word_start && !in_cw_q;

endmodule
