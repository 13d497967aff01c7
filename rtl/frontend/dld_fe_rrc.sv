// ============================================================================
// dld_fe_rrc.sv : symmetric root-raised-cosine matched filter
// ============================================================================

module dld_fe_rrc
  import dld_pkg::*;
#(
    parameter int unsigned COEFS = 65
) (
    input logic               clk,
    input logic               rst_n,
    input logic               enable,
    input logic        [ 7:0] taps,
    input logic signed [15:0] coef  [COEFS],

    input  logic        in_valid,
    output logic        in_ready,
    input  dld_cplx12_t in_sample,
    input  logic        in_on_time,

    output logic        out_valid,
    output dld_cplx12_t out_sample,
    output logic        out_on_time,

    output logic busy
);

  localparam int unsigned LINE = 2 * COEFS - 1;
  localparam int unsigned CENTER = COEFS - 1;
  localparam int unsigned LANES = 4;
  localparam int unsigned ISSUES = (COEFS + LANES - 1) / LANES;
  localparam int unsigned ISSUE_W = $clog2(ISSUES);
  localparam int unsigned PAIR_W = SAMPLE_W + 1;
  localparam int unsigned COEF_W = 16;
  localparam int unsigned PROD_W = PAIR_W + COEF_W;
  localparam int unsigned ACC_W = 36;
  localparam int unsigned STAGES = 6;

  typedef logic signed [PAIR_W-1:0] pair_t;
  typedef logic signed [PROD_W-1:0] prod_t;
  typedef logic signed [ACC_W-1:0] acc_t;

  function automatic int unsigned tap_limit(int unsigned n);
    return (n > CENTER) ? CENTER : n;
  endfunction

  typedef struct packed {
    logic first;
    logic last;
    logic on_time;
  } tag_t;

  // ==========================================================================
  // Delay line and issue control
  // ==========================================================================
  dld_cplx12_t               line         [LINE];
  logic        [        7:0] fill;
  logic                      issuing;
  logic        [ISSUE_W-1:0] issue;
  logic        [ ISSUES-1:0] issue_hot;
  logic                      last_issue;
  logic                      accept;
  logic                      on_time_line;
  logic        [        6:0] half_taps;

  // Tap counts are odd, so bit 0 is not needed
  logic                      unused_taps;

  assign unused_taps = taps[0];
  assign last_issue  = issuing && (issue == ISSUE_W'(ISSUES - 1));
  assign in_ready    = enable && (!issuing || last_issue);
  assign accept      = in_valid && in_ready;
  assign half_taps   = (taps[7:1] > 7'(CENTER)) ? 7'(CENTER) : taps[7:1];

  // The delay line has no reset and keeps its samples through a stop. The
  // samples taken since the last reset or stop are counted instead, and an
  // older position reads as zero at the pre-add, as a cleared line would.
  always_ff @(posedge clk) begin
    if (accept) begin
      line[0] <= in_sample;
      for (int k = 1; k < LINE; k++) begin
        line[k] <= line[k-1];
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill         <= '0;
      issuing      <= 1'b0;
      issue        <= '0;
      issue_hot    <= ISSUES'(1);
      on_time_line <= 1'b0;
    end else if (!enable) begin
      fill      <= '0;
      issuing   <= 1'b0;
      issue     <= '0;
      issue_hot <= ISSUES'(1);
    end else begin
      if (accept) begin
        if (fill != 8'(LINE)) begin
          fill <= fill + 8'd1;
        end
        on_time_line <= in_on_time;
        issuing      <= 1'b1;
        issue        <= '0;
        issue_hot    <= ISSUES'(1);
      end else if (last_issue) begin
        issuing <= 1'b0;
      end else if (issuing) begin
        issue     <= issue + ISSUE_W'(1);
        issue_hot <= issue_hot << 1;
      end
    end
  end

  // ==========================================================================
  // Pre-add of symmetric pairs, lane l takes tap n = 4 * issue + l
  // ==========================================================================
  pair_t                    pair_re     [LANES];
  pair_t                    pair_im     [LANES];
  logic signed [COEF_W-1:0] coef_lane   [LANES];
  dld_cplx12_t              near        [LANES];
  dld_cplx12_t              far         [LANES];
  logic signed [COEF_W-1:0] coef_sel    [LANES];
  logic        [       7:0] tap_index   [LANES];
  logic        [ LANES-1:0] near_filled;
  logic        [ LANES-1:0] far_filled;
  tag_t                     tag_p;

  // Operand select with constant indices, one input per issue. The issue is
  // also held one-hot, so that the select is an AND-OR with no decode ahead
  // of the pre-add.
  always_comb begin
    for (int l = 0; l < LANES; l++) begin
      near[l]      = '0;
      far[l]       = '0;
      coef_sel[l]  = '0;
      tap_index[l] = 8'(LANES * int'(issue) + l);
      for (int j = 0; j < ISSUES; j++) begin
        near[l] = near[l] |
            ({$bits(dld_cplx12_t) {issue_hot[j]}} & line[CENTER-tap_limit(LANES*j+l)]);
        if (LANES * j + l != 0) begin
          far[l] = far[l] |
              ({$bits(dld_cplx12_t) {issue_hot[j]}} & line[CENTER+tap_limit(LANES*j+l)]);
        end
        coef_sel[l] = coef_sel[l] | ({COEF_W{issue_hot[j]}} & coef[tap_limit(LANES*j+l)]);
      end

      // Positions past the fill read as zero. Lanes past the center are
      // dropped by the tap count, so the clamp of their index needs no care.
      near_filled[l] = (9'(fill) + 9'(tap_index[l])) > 9'(CENTER);
      far_filled[l]  = 9'(fill) > (9'(tap_index[l]) + 9'(CENTER));
      if (!near_filled[l]) begin
        near[l] = '0;
      end
      if (!far_filled[l]) begin
        far[l] = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_p <= '0;
    end else begin
      tag_p.first   <= enable && issuing && (issue == '0);
      tag_p.last    <= enable && last_issue;
      tag_p.on_time <= on_time_line;
    end
  end

  // Operands and partial products carry no reset, because the accumulator
  // takes its first sum only after they have been loaded
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      if (issuing && (tap_index[l] <= {1'b0, half_taps})) begin
        pair_re[l]   <= PAIR_W'(near[l].re) + PAIR_W'(far[l].re);
        pair_im[l]   <= PAIR_W'(near[l].im) + PAIR_W'(far[l].im);
        coef_lane[l] <= coef_sel[l];
      end else begin
        pair_re[l]   <= '0;
        pair_im[l]   <= '0;
        coef_lane[l] <= '0;
      end
    end
  end

  // ==========================================================================
  // Multiply in two stages, lane tree, accumulate, round
  // ==========================================================================
  // The 13 x 16 product is split at bits 5 and 11 of the coefficient, so
  // that each partial product takes at most six coefficient bits.
  logic signed [PAIR_W+8:0] low_re   [ LANES];
  logic signed [PAIR_W+8:0] low_im   [ LANES];
  logic signed [PAIR_W+8:0] mid_re   [ LANES];
  logic signed [PAIR_W+8:0] mid_im   [ LANES];
  logic signed [PAIR_W+8:0] high_re  [ LANES];
  logic signed [PAIR_W+8:0] high_im  [ LANES];
  prod_t                    prod_re  [ LANES];
  prod_t                    prod_im  [ LANES];
  acc_t                     half_re  [     2];
  acc_t                     half_im  [     2];
  acc_t                     sum_re;
  acc_t                     sum_im;
  acc_t                     acc_re;
  acc_t                     acc_im;
  acc_t                     round_re;
  acc_t                     round_im;
  tag_t                     tag_pipe [STAGES];
  logic                     out_held;

  function automatic logic signed [SAMPLE_W-1:0] sat12(acc_t value);
    acc_t shifted;
    shifted = value >>> 15;
    if (shifted > ACC_W'(2047)) begin
      return SAMPLE_W'(2047);
    end else if (shifted < -ACC_W'(2048)) begin
      return SAMPLE_W'(-2048);
    end
    return shifted[SAMPLE_W-1:0];
  endfunction

  // Partial products
  always_ff @(posedge clk) begin
    for (int l = 0; l < LANES; l++) begin
      low_re[l]  <= pair_re[l] * $signed({1'b0, coef_lane[l][4:0]});
      low_im[l]  <= pair_im[l] * $signed({1'b0, coef_lane[l][4:0]});
      mid_re[l]  <= pair_re[l] * $signed({1'b0, coef_lane[l][10:5]});
      mid_im[l]  <= pair_im[l] * $signed({1'b0, coef_lane[l][10:5]});
      high_re[l] <= pair_re[l] * $signed(coef_lane[l][COEF_W-1:11]);
      high_im[l] <= pair_im[l] * $signed(coef_lane[l][COEF_W-1:11]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_re     <= '{default: '0};
      prod_im     <= '{default: '0};
      half_re     <= '{default: '0};
      half_im     <= '{default: '0};
      sum_re      <= '0;
      sum_im      <= '0;
      acc_re      <= '0;
      acc_im      <= '0;
      round_re    <= '0;
      round_im    <= '0;
      tag_pipe    <= '{default: '0};
      out_held    <= 1'b0;
      out_sample  <= '0;
      out_on_time <= 1'b0;
    end else begin
      tag_pipe[0] <= enable ? tag_p : '0;
      for (int s = 1; s < STAGES; s++) begin
        tag_pipe[s] <= enable ? tag_pipe[s-1] : '0;
      end

      // Products
      for (int l = 0; l < LANES; l++) begin
        prod_re[l] <= (PROD_W'(high_re[l]) <<< 11) + (PROD_W'(mid_re[l]) <<< 5) +
                      PROD_W'(low_re[l]);
        prod_im[l] <= (PROD_W'(high_im[l]) <<< 11) + (PROD_W'(mid_im[l]) <<< 5) +
                      PROD_W'(low_im[l]);
      end

      // Lane tree
      half_re[0] <= ACC_W'(prod_re[0]) + ACC_W'(prod_re[1]);
      half_re[1] <= ACC_W'(prod_re[2]) + ACC_W'(prod_re[3]);
      half_im[0] <= ACC_W'(prod_im[0]) + ACC_W'(prod_im[1]);
      half_im[1] <= ACC_W'(prod_im[2]) + ACC_W'(prod_im[3]);
      sum_re     <= half_re[0] + half_re[1];
      sum_im     <= half_im[0] + half_im[1];

      // Accumulate over the issues of one output
      if (tag_pipe[3].first) begin
        acc_re <= sum_re;
        acc_im <= sum_im;
      end else begin
        acc_re <= acc_re + sum_re;
        acc_im <= acc_im + sum_im;
      end

      // Round half up, then saturate
      if (tag_pipe[4].last) begin
        round_re <= acc_re + ACC_W'(1 << 14);
        round_im <= acc_im + ACC_W'(1 << 14);
      end
      out_held <= tag_pipe[5].last && enable;
      if (tag_pipe[5].last) begin
        out_sample.re <= sat12(round_re);
        out_sample.im <= sat12(round_im);
        out_on_time   <= tag_pipe[5].on_time;
      end
    end
  end

  // An output registered in the last enabled cycle is not offered after the
  // stop, and it counts as busy until it has gone
  assign out_valid = out_held && enable;

  always_comb begin
    busy = issuing || tag_p.last || out_held;
    for (int s = 0; s < STAGES; s++) begin
      busy = busy || tag_pipe[s].last;
    end
  end

endmodule
