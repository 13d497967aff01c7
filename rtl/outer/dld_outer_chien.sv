// ============================================================================
// dld_outer_chien.sv : BCH error locator and Chien search
// ============================================================================

module dld_outer_chien
  import dld_pkg::*;
  import dld_outer_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic [   GF_M:0] field_poly,
    input logic [GEN_W-1:0] gen_poly,

    // Words from the syndrome stage
    input  logic                        syn_chien_valid,
    output logic                        chien_syn_ready,
    input  dld_outer_word_t             syn_chien_word,
    output logic            [BANKS-1:0] chien_syn_bank_free,

    // BCH buffer read port
    output logic                  chien_buf_rd_en,
    output logic [BUF_ADDR_W-1:0] chien_buf_rd_addr,
    input  logic [          31:0] buf_chien_rd_data,

    // Corrected bits toward the packetizer
    output logic           chien_pkt_valid,
    output dld_outer_bit_t chien_pkt_bit,

    output logic chien_idle
);

  // ==========================================================================
  // Locator: sigma0 = S1, sigma1 = S1^2, sigma2 = S3 + S1^3
  // ==========================================================================
  typedef enum logic [1:0] {
    KEY_IDLE,
    KEY_SQUARE,
    KEY_CUBE,
    KEY_DONE
  } key_state_e;

  key_state_e             key_state_q;
  dld_outer_word_t        key_word_q;
  gf_t                    mul_acc_q;
  gf_t                    square_q;
  logic            [ 3:0] mul_bit_q;
  gf_t                    mul_a;
  gf_t                    mul_b;
  gf_t                    mul_next;
  logic            [15:0] mul_b_wide;
  logic                   run_take;

  assign chien_syn_ready = (key_state_q == KEY_IDLE);

  // Bit-serial product, multiplier bits from the top
  assign mul_a    = key_word_q.s1;
  assign mul_b    = (key_state_q == KEY_SQUARE) ? key_word_q.s1 : square_q;
  assign mul_next = gf_mulx(mul_acc_q, field_poly) ^ (mul_b_wide[mul_bit_q] ? mul_a : '0);
  assign mul_b_wide = 16'(mul_b);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      key_state_q <= KEY_IDLE;
      key_word_q  <= '0;
      mul_acc_q   <= '0;
      square_q    <= '0;
      mul_bit_q   <= '0;
    end else begin
      case (key_state_q)
        KEY_IDLE: begin
          if (syn_chien_valid) begin
            key_word_q  <= syn_chien_word;
            key_state_q <= KEY_SQUARE;
            mul_acc_q   <= '0;
            mul_bit_q   <= 4'(GF_M - 1);
          end
        end
        KEY_SQUARE, KEY_CUBE: begin
          mul_acc_q <= mul_next;
          mul_bit_q <= mul_bit_q - 4'd1;
          if (mul_bit_q == '0) begin
            mul_acc_q <= '0;
            mul_bit_q <= 4'(GF_M - 1);
            if (key_state_q == KEY_SQUARE) begin
              square_q    <= mul_next;
              key_state_q <= KEY_CUBE;
            end else begin
              mul_acc_q   <= mul_next;
              key_state_q <= KEY_DONE;
            end
          end
        end
        default: begin
          if (run_take) begin
            key_state_q <= KEY_IDLE;
          end
        end
      endcase
    end
  end

  // ==========================================================================
  // Degree and early failure
  // ==========================================================================
  gf_t        sigma2;
  logic [1:0] degree;
  logic       early_fail;

  always_comb begin
    sigma2     = key_word_q.t2 ? (key_word_q.s3 ^ mul_acc_q) : '0;
    early_fail = 1'b0;
    if (key_word_q.s1 == '0) begin
      degree     = 2'd0;
      early_fail = key_word_q.t2 && (key_word_q.s3 != '0);
    end else if (sigma2 == '0) begin
      degree = 2'd1;
    end else begin
      degree = 2'd2;
    end
  end

  // ==========================================================================
  // Chien search, one position a cycle in arrival order
  // ==========================================================================
  // Each word is searched twice. The count pass only counts the roots, and
  // the output pass reads the word and inverts its roots when the count
  // matched the degree, so that a failed word leaves uncorrected. The two
  // passes work on consecutive words at the same time.
  logic                            count_q;
  dld_outer_word_t                 count_word_q;
  gf_t                             count_sigma0_q;
  gf_t                             count_term1_q;
  gf_t                             count_term2_q;
  gf_t                             start_term1_q;
  gf_t                             start_term2_q;
  logic                            count_search_q;
  logic            [          1:0] degree_q;
  logic                            early_fail_q;
  logic            [          1:0] roots_q;
  logic            [BCH_POS_W-1:0] count_pos_q;
  logic                            count_root;
  logic                            count_last;
  logic            [          2:0] roots_total;
  logic                            count_fail;
  logic                            hand_over;
  logic            [    REM_W-1:0] err_rem_q;
  logic            [    REM_W-1:0] err_rem_next;
  logic                            gen_fail;
  logic                            word_fail;

  logic                            run_q;
  dld_outer_word_t                 run_word_q;
  gf_t                             sigma0_q;
  gf_t                             term1_q;
  gf_t                             term2_q;
  logic                            search_q;
  logic                            fail_q;
  logic                            corrected_q;
  logic            [BCH_POS_W-1:0] pos_q;
  logic                            root;
  logic                            last_pos;
  logic            [BCH_POS_W-1:0] info_len;
  logic                            unused_run_word;

  assign unused_run_word = ^{run_word_q.s1, run_word_q.s3, run_word_q.rem, count_word_q.s1,
                             count_word_q.s3};

  // Count pass
  assign run_take = (key_state_q == KEY_DONE) && !count_q;
  assign count_last = (count_pos_q == BCH_POS_W'(BCH_N - 1));
  assign count_root = count_search_q && ((count_sigma0_q ^ count_term1_q ^ count_term2_q) == '0);
  assign roots_total = {1'b0, roots_q} + 3'(count_root);
  assign count_fail = early_fail_q || (roots_total != {1'b0, degree_q});

  // The generator check is linear: the corrected word leaves a remainder
  // when the received word and the pattern of roots leave different ones.
  // Deciding it here keeps a word that fails only this check uncorrected.
  assign err_rem_next = gen_step(err_rem_q, count_root, count_word_q.t2, gen_poly);
  assign gen_fail = (err_rem_next != count_word_q.rem);
  assign word_fail = count_fail || gen_fail;
  assign hand_over = count_q && count_last && !run_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count_q        <= 1'b0;
      count_word_q   <= '0;
      count_sigma0_q <= '0;
      count_term1_q  <= '0;
      count_term2_q  <= '0;
      start_term1_q  <= '0;
      start_term2_q  <= '0;
      count_search_q <= 1'b0;
      degree_q       <= '0;
      early_fail_q   <= 1'b0;
      roots_q        <= '0;
      count_pos_q    <= '0;
      err_rem_q      <= '0;
    end else begin
      if (run_take) begin
        count_q        <= 1'b1;
        count_word_q   <= key_word_q;
        count_sigma0_q <= key_word_q.s1;
        count_term1_q  <= square_q;
        count_term2_q  <= sigma2;
        start_term1_q  <= square_q;
        start_term2_q  <= sigma2;
        count_search_q <= (degree != 2'd0) && !early_fail;
        degree_q       <= degree;
        early_fail_q   <= early_fail;
        roots_q        <= '0;
        count_pos_q    <= '0;
        err_rem_q      <= '0;
      end else if (count_q && !count_last) begin
        count_term1_q <= gf_mulx(count_term1_q, field_poly);
        count_term2_q <= gf_mulx(gf_mulx(count_term2_q, field_poly), field_poly);
        roots_q       <= roots_total[1:0];
        err_rem_q     <= err_rem_next;
        count_pos_q   <= count_pos_q + 1'b1;
      end else if (hand_over) begin
        count_q <= 1'b0;
      end
    end
  end

  // Output pass, started by the hand-over of a counted word
  assign last_pos = (pos_q == BCH_POS_W'(BCH_N - 1));
  assign root     = search_q && !fail_q && ((sigma0_q ^ term1_q ^ term2_q) == '0);
  assign info_len = run_word_q.t2 ? BCH_POS_W'(BCH_K_T2) : BCH_POS_W'(BCH_K_T1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run_q       <= 1'b0;
      run_word_q  <= '0;
      sigma0_q    <= '0;
      term1_q     <= '0;
      term2_q     <= '0;
      search_q    <= 1'b0;
      fail_q      <= 1'b0;
      corrected_q <= 1'b0;
      pos_q       <= '0;
    end else begin
      if (hand_over) begin
        run_q       <= 1'b1;
        run_word_q  <= count_word_q;
        sigma0_q    <= count_sigma0_q;
        term1_q     <= start_term1_q;
        term2_q     <= start_term2_q;
        search_q    <= count_search_q;
        fail_q      <= word_fail;
        corrected_q <= !word_fail && (roots_total != '0);
        pos_q       <= '0;
      end else if (run_q) begin
        term1_q <= gf_mulx(term1_q, field_poly);
        term2_q <= gf_mulx(gf_mulx(term2_q, field_poly), field_poly);
        pos_q   <= pos_q + 1'b1;
        if (last_pos) begin
          run_q <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Buffer reads: word 0 at the hand-over, then one ahead of use
  // ==========================================================================
  logic stepping;

  assign stepping = run_q;
  assign chien_buf_rd_en = hand_over || (stepping && (pos_q[4:0] == 5'd31) && !last_pos);
  assign chien_buf_rd_addr   = hand_over ? {count_word_q.bank, 5'd0} :
                                           {run_word_q.bank, pos_q[9:5] + 5'd1};
  assign chien_syn_bank_free = (stepping && last_pos) ? (BANKS'(1) << run_word_q.bank) : '0;

  // ==========================================================================
  // Output register
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chien_pkt_valid <= 1'b0;
      chien_pkt_bit   <= '0;
    end else begin
      chien_pkt_valid <= stepping;
      if (stepping) begin
        chien_pkt_bit.bit_value  <= buf_chien_rd_data[pos_q[4:0]] ^ root;
        chien_pkt_bit.info       <= (pos_q < info_len);
        chien_pkt_bit.word_start <= (pos_q == '0);
        chien_pkt_bit.head       <= (pos_q < BCH_POS_W'(7));
        chien_pkt_bit.cw_first   <= run_word_q.cw_first;
        chien_pkt_bit.disc       <= run_word_q.cw_first && run_word_q.disc && (pos_q == '0);
        chien_pkt_bit.word_end   <= last_pos;
        chien_pkt_bit.word_fail  <= fail_q;
        chien_pkt_bit.corrected  <= corrected_q;
        chien_pkt_bit.cw_last    <= run_word_q.cw_last;
        chien_pkt_bit.cw_bad     <= !run_word_q.converged;
      end
    end
  end

  assign chien_idle = (key_state_q == KEY_IDLE) && !count_q && !run_q;

endmodule
