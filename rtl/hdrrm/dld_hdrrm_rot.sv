// ============================================================================
// dld_hdrrm_rot.sv : tail turn, word rounding and load rotation
// ============================================================================

module dld_hdrrm_rot
  import dld_pkg::*;
  import dld_hdrrm_pkg::*;
(
    input  logic                           clk,
    input  logic                           rst_n,
    input  logic                           clear,
    input  logic                           acc_clear,
    input  logic                           in_valid,
    output logic                           in_ready,
    input  logic signed  [        Z_W-1:0] in_a_re,
    input  logic signed  [        Z_W-1:0] in_a_im,
    input  dld_cplx12_t                    in_tail,
    input  dld_cplx12_t                    in_turn,
    input  logic                           in_acc,
    input  logic                           in_last,
    input  dld_cplx12_t                    out_turn,
    output logic signed  [PHASE_ACC_W-1:0] sum_re,
    output logic signed  [PHASE_ACC_W-1:0] sum_im,
    output logic                           acc_busy,
    output logic                           out_valid,
    input  logic                           out_ready,
    output dld_xf_load_t                   out_data,
    output logic                           busy
);

  localparam int unsigned PROD_W = 2 * SAMPLE_W;
  localparam int unsigned SUM_W = PROD_W + 1;
  localparam int unsigned WORD_PROD_W = XF_W + SAMPLE_W;
  localparam int unsigned TURN_LOW_W = 6;
  localparam int unsigned HIGH_PROD_W = XF_W + SAMPLE_W - TURN_LOW_W;
  localparam int unsigned LOW_PROD_W = XF_W + TURN_LOW_W + 1;

  typedef struct packed {
    logic                  valid;
    logic                  acc;
    logic                  last;
    logic signed [Z_W-1:0] a_re;
    logic signed [Z_W-1:0] a_im;
  } carry_t;

  logic                                  enable;
  carry_t                                s0;
  dld_cplx12_t                           s0_tail;
  dld_cplx12_t                           s0_turn;
  carry_t                                s1;
  carry_t                                s2;
  logic signed [             PROD_W-1:0] p_rr;
  logic signed [             PROD_W-1:0] p_ii;
  logic signed [             PROD_W-1:0] p_ir;
  logic signed [             PROD_W-1:0] p_ri;
  logic signed [              SUM_W-1:0] s_re;
  logic signed [              SUM_W-1:0] s_im;
  logic                                  s3_valid;
  logic                                  s3_last;
  logic signed [               XF_W-1:0] w_re;
  logic signed [               XF_W-1:0] w_im;
  logic                                  s4_valid;
  logic                                  s4_last;
  logic signed [        HIGH_PROD_W-1:0] h_rr;
  logic signed [        HIGH_PROD_W-1:0] h_ii;
  logic signed [        HIGH_PROD_W-1:0] h_ri;
  logic signed [        HIGH_PROD_W-1:0] h_ir;
  logic signed [         LOW_PROD_W-1:0] l_rr;
  logic signed [         LOW_PROD_W-1:0] l_ii;
  logic signed [         LOW_PROD_W-1:0] l_ri;
  logic signed [         LOW_PROD_W-1:0] l_ir;
  logic signed [           TURN_LOW_W:0] turn_low_re;
  logic signed [           TURN_LOW_W:0] turn_low_im;
  logic signed [SAMPLE_W-TURN_LOW_W-1:0] turn_high_re;
  logic signed [SAMPLE_W-TURN_LOW_W-1:0] turn_high_im;
  logic signed [SAMPLE_W-TURN_LOW_W-1:0] turn_same_re;
  logic signed [SAMPLE_W-TURN_LOW_W-1:0] turn_same_im;
  logic signed [SAMPLE_W-TURN_LOW_W-1:0] turn_cross_re;
  logic signed [SAMPLE_W-TURN_LOW_W-1:0] turn_cross_im;
  logic                                  s5_valid;
  logic                                  s5_last;
  logic signed [        WORD_PROD_W-1:0] q_rr;
  logic signed [        WORD_PROD_W-1:0] q_ii;
  logic signed [        WORD_PROD_W-1:0] q_ri;
  logic signed [        WORD_PROD_W-1:0] q_ir;
  logic signed [                  Z_W:0] z_re;
  logic signed [                  Z_W:0] z_im;

  function automatic logic signed [XF_W-1:0] to_word(input logic signed [Z_W:0] value);
    logic signed [Z_W:0] rounded;
    rounded = (value + (Z_W + 1)'(1)) >>> 1;
    if (rounded > (Z_W + 1)'((1 << (XF_W - 1)) - 1)) begin
      return XF_W'((1 << (XF_W - 1)) - 1);
    end else if (rounded < -(Z_W + 1)'((1 << (XF_W - 1)) - 1)) begin
      return -XF_W'((1 << (XF_W - 1)) - 1);
    end
    return rounded[XF_W-1:0];
  endfunction

  function automatic logic signed [XF_W-1:0] turn_word(input logic signed [WORD_PROD_W:0] value);
    logic signed [WORD_PROD_W:0] rounded;
    rounded = (value + (WORD_PROD_W + 1)'(512)) >>> 10;
    if (rounded > (WORD_PROD_W + 1)'((1 << (XF_W - 1)) - 1)) begin
      return XF_W'((1 << (XF_W - 1)) - 1);
    end else if (rounded < -(WORD_PROD_W + 1)'((1 << (XF_W - 1)) - 1)) begin
      return -XF_W'((1 << (XF_W - 1)) - 1);
    end
    return rounded[XF_W-1:0];
  endfunction

  // Every stage moves together whenever the output register is free
  assign enable = !out_valid || out_ready;
  assign in_ready = enable;
  assign busy = s0.valid || s1.valid || s2.valid || s3_valid || s4_valid || s5_valid || out_valid;
  assign acc_busy = (s0.valid && s0.acc) || (s1.valid && s1.acc) || (s2.valid && s2.acc);

  assign z_re = (Z_W + 1)'(s2.a_re) + (Z_W + 1)'((s_re + SUM_W'(64)) >>> 7);
  assign z_im = (Z_W + 1)'(s2.a_im) + (Z_W + 1)'((s_im + SUM_W'(64)) >>> 7);

  // ==========================================================================
  // Tail times conj(turn), sums, then the word or the phase sum
  // ==========================================================================
  // The operands are registered first, because the word counter's head
  // compare and the source select ahead of them leave no time for a product.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s0       <= '0;
      s0_tail  <= '0;
      s0_turn  <= '0;
      s1       <= '0;
      s2       <= '0;
      p_rr     <= '0;
      p_ii     <= '0;
      p_ir     <= '0;
      p_ri     <= '0;
      s_re     <= '0;
      s_im     <= '0;
      s3_valid <= 1'b0;
      s3_last  <= 1'b0;
      w_re     <= '0;
      w_im     <= '0;
    end else if (clear) begin
      s0.valid <= 1'b0;
      s1.valid <= 1'b0;
      s2.valid <= 1'b0;
      s3_valid <= 1'b0;
    end else begin
      if (enable) begin
        s0       <= '{valid: in_valid, acc: in_acc, last: in_last, a_re: in_a_re, a_im: in_a_im};
        s0_tail  <= in_tail;
        s0_turn  <= in_turn;

        s1       <= s0;
        p_rr     <= s0_tail.re * s0_turn.re;
        p_ii     <= s0_tail.im * s0_turn.im;
        p_ir     <= s0_tail.im * s0_turn.re;
        p_ri     <= s0_tail.re * s0_turn.im;

        s2       <= s1;
        s_re     <= SUM_W'(p_rr) + SUM_W'(p_ii);
        s_im     <= SUM_W'(p_ir) - SUM_W'(p_ri);

        s3_valid <= s2.valid && !s2.acc;
        s3_last  <= s2.last;
        w_re     <= to_word(z_re);
        w_im     <= to_word(z_im);
      end
    end
  end

  // Phase sum of the header k+1 products, cleared after each echo synthesis
  always_ff @(posedge clk) begin
    if (!clear) begin
      if (acc_clear) begin
        sum_re <= '0;
        sum_im <= '0;
      end else if (enable && s2.valid && s2.acc) begin
        sum_re <= sum_re + PHASE_ACC_W'(s_re);
        sum_im <= sum_im + PHASE_ACC_W'(s_im);
      end
    end
  end

  // ==========================================================================
  // Word times the load turn
  // ==========================================================================
  // Each product is formed from the turn's high and low bits in one stage and
  // summed in the next, because a 16 x 12 product alone missed the clock.
  // The high bits reach their products through two copies, one for the
  // products of like components and one for the cross products, so that no
  // turn bit drives more than one product. The copies load under different
  // conditions so that synthesis keeps them apart. The turn changes only when
  // a step is accepted, with the rotation empty, so each copy equals the turn
  // whenever a word's products are formed (checked by the bound checker).
  assign turn_high_re = out_turn.re[SAMPLE_W-1:TURN_LOW_W];
  assign turn_high_im = out_turn.im[SAMPLE_W-1:TURN_LOW_W];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_same_re <= '0;
      turn_same_im <= '0;
    end else if (enable) begin
      turn_same_re <= turn_high_re;
      turn_same_im <= turn_high_im;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_cross_re <= '0;
      turn_cross_im <= '0;
    end else begin
      turn_cross_re <= turn_high_re;
      turn_cross_im <= turn_high_im;
    end
  end
  assign turn_low_re  = {1'b0, out_turn.re[TURN_LOW_W-1:0]};
  assign turn_low_im  = {1'b0, out_turn.im[TURN_LOW_W-1:0]};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s4_valid  <= 1'b0;
      s4_last   <= 1'b0;
      h_rr      <= '0;
      h_ii      <= '0;
      h_ri      <= '0;
      h_ir      <= '0;
      l_rr      <= '0;
      l_ii      <= '0;
      l_ri      <= '0;
      l_ir      <= '0;
      s5_valid  <= 1'b0;
      s5_last   <= 1'b0;
      q_rr      <= '0;
      q_ii      <= '0;
      q_ri      <= '0;
      q_ir      <= '0;
      out_valid <= 1'b0;
      out_data  <= '0;
    end else if (clear) begin
      s4_valid  <= 1'b0;
      s5_valid  <= 1'b0;
      out_valid <= out_valid && !out_ready;
    end else if (enable) begin
      s4_valid         <= s3_valid;
      s4_last          <= s3_last;
      h_rr             <= w_re * turn_same_re;
      h_ii             <= w_im * turn_same_im;
      h_ri             <= w_re * turn_cross_im;
      h_ir             <= w_im * turn_cross_re;
      l_rr             <= w_re * turn_low_re;
      l_ii             <= w_im * turn_low_im;
      l_ri             <= w_re * turn_low_im;
      l_ir             <= w_im * turn_low_re;

      s5_valid         <= s4_valid;
      s5_last          <= s4_last;
      q_rr             <= (WORD_PROD_W'(h_rr) <<< TURN_LOW_W) + WORD_PROD_W'(l_rr);
      q_ii             <= (WORD_PROD_W'(h_ii) <<< TURN_LOW_W) + WORD_PROD_W'(l_ii);
      q_ri             <= (WORD_PROD_W'(h_ri) <<< TURN_LOW_W) + WORD_PROD_W'(l_ri);
      q_ir             <= (WORD_PROD_W'(h_ir) <<< TURN_LOW_W) + WORD_PROD_W'(l_ir);

      out_valid        <= s5_valid;
      out_data.last    <= s5_last;
      out_data.data.re <= turn_word((WORD_PROD_W + 1)'(q_rr) - (WORD_PROD_W + 1)'(q_ii));
      out_data.data.im <= turn_word((WORD_PROD_W + 1)'(q_ri) + (WORD_PROD_W + 1)'(q_ir));
    end
  end

endmodule
