// ============================================================================
// dld_eq_rmw.sv : slice and multiply passes over the engine buffer
// ============================================================================

module dld_eq_rmw
  import dld_pkg::*;
#(
    parameter bit SMALL = 1'b0,
    localparam int unsigned H_W      = 12,
    localparam int unsigned HEXP_W   = EXP_W + 1,
    localparam int unsigned MMSE_LAT = 14,
    localparam int unsigned SUM_W    = XF_W + H_W + 1
) (
    input logic clk,
    input logic rst_n,

    // Pass control
    input  logic                        pass_start,
    input  dld_eq_step_e                pass_step,
    input  logic                        pass_single,
    input  dld_qam_e                    pass_qam,
    input  logic                        pass_auto,
    input  dld_frame_num_t              pass_frame,
    input  dld_tdi_m_t                  pass_tdi_m,
    input  dld_exp_t                    buffer_exp,
    input  logic signed    [HEXP_W-1:0] h_exp,
    output logic                        pass_active,
    output logic                        pass_done,

    // Decided frames for the constellation history
    input logic           decide_valid,
    input dld_frame_num_t decide_frame,
    input dld_qam_e       decide_qam,
    input logic           history_clear,

    // Engine streams
    input  logic        xf_eq_rmw_valid,
    output logic        eq_xf_rmw_ready,
    output logic        eq_xf_rmw_valid,
    input  logic        xf_eq_rmw_ready,
    output dld_xf_rmw_t eq_xf_rmw_data,

    // Taken word toward the H store and the carrier pipeline
    output logic           word_take,
    output dld_body_addr_t word_carrier,
    input  dld_body_addr_t word_addr,

    // Inverse permutation
    output logic           eq_fdi_pos_rd_en,
    output dld_body_addr_t eq_fdi_pos_rd_carrier,
    input  dld_body_addr_t fdi_eq_pos,

    // Shared carrier pipeline
    input  logic                    carrier_valid_r1,
    input  logic                    carrier_valid_r2,
    output logic                    mul_h_active,
    input  logic signed [SUM_W-1:0] cross_re,
    input  logic signed [SUM_W-1:0] cross_im,
    input  logic                    mmse_valid,
    input  dld_sym_t                mmse_sym,
    input  dld_cplx16_t             mmse_wide
);

  localparam int unsigned K1_MAX = 63;
  localparam int unsigned K2_MAX = 60;

  // A word is taken from the engine only while the return buffer has room
  // for it and for every word still in the pipeline, which cannot stall.
  localparam int unsigned RMW_DEPTH = 16;
  localparam int unsigned RMW_CNT_W = $clog2(RMW_DEPTH + 1);
  localparam int unsigned MUL_H_SHIFT = 12;
  localparam dld_exp_t SYMBOL_EXP = -EXP_W'(12);
  localparam dld_exp_t DECISION_EXP = -EXP_W'(8);
  localparam dld_body_addr_t LAST_ADDR = BODY_ADDR_W'(BODY_LEN - 1);

  dld_eq_step_e                   rmw_step;
  dld_qam_e                       slice_qam;
  dld_exp_t                       rmw_exp;
  logic           [RMW_CNT_W-1:0] rmw_used;
  logic           [          5:0] rmw_k1;
  logic           [          5:0] rmw_k2;
  dld_body_addr_t                 rmw_out_addr;
  logic                           rmw_pop;
  logic                           rmw_slice;
  logic                           rmw_mul_h;
  logic                           slice_time;

  assign rmw_slice       = (rmw_step == EQ_STEP_SLICE);
  assign rmw_mul_h       = (rmw_step == EQ_STEP_MUL_H);
  assign eq_xf_rmw_ready = pass_active && (rmw_used < RMW_CNT_W'(RMW_DEPTH));
  assign word_take       = xf_eq_rmw_valid && eq_xf_rmw_ready;

  // The result exponent of a multiply by H saturates to the range of
  // dld_exp_t, and the product is shifted by the difference to keep its
  // value. Shifts beyond these limits give the same words.
  localparam int unsigned WIDE_EXP_W = HEXP_W + 2;
  localparam int unsigned AMOUNT_W = WIDE_EXP_W + 1;
  localparam int signed AMOUNT_MIN = -16;
  localparam int signed AMOUNT_MAX = 29;
  localparam int signed EXP_MAX = 2 ** (EXP_W - 1) - 1;
  localparam int signed EXP_MIN = -(2 ** (EXP_W - 1));
  localparam int unsigned SHIFTED_W = SUM_W - AMOUNT_MIN;
  localparam int unsigned LEFT_MAX = -AMOUNT_MIN;

  logic signed [WIDE_EXP_W-1:0] exact_exp;
  dld_exp_t                     mul_h_exp;
  logic signed [  AMOUNT_W-1:0] amount_full;
  logic signed [           6:0] amount_next;
  logic                         mul_h_right;
  logic        [           5:0] mul_h_shift;

  assign exact_exp = WIDE_EXP_W'(buffer_exp) + WIDE_EXP_W'(h_exp) + WIDE_EXP_W'(MUL_H_SHIFT);

  always_comb begin
    if (exact_exp > WIDE_EXP_W'(EXP_MAX)) begin
      mul_h_exp = dld_exp_t'(EXP_MAX);
    end else if (exact_exp < WIDE_EXP_W'(EXP_MIN)) begin
      mul_h_exp = dld_exp_t'(EXP_MIN);
    end else begin
      mul_h_exp = dld_exp_t'(exact_exp);
    end
    amount_full = AMOUNT_W'(MUL_H_SHIFT) + AMOUNT_W'(mul_h_exp) - AMOUNT_W'(exact_exp);
    if (amount_full > AMOUNT_W'(AMOUNT_MAX)) begin
      amount_next = 7'(AMOUNT_MAX);
    end else if (amount_full < AMOUNT_W'(AMOUNT_MIN)) begin
      amount_next = 7'(AMOUNT_MIN);
    end else begin
      amount_next = 7'(amount_full);
    end
  end

  // Pass constants
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pass_active <= 1'b0;
      rmw_step    <= EQ_STEP_SLICE;
      rmw_exp     <= '0;
      slice_time  <= 1'b0;
    end else if (pass_start) begin
      pass_active <= 1'b1;
      rmw_step    <= pass_step;
      slice_time  <= pass_single && (pass_step == EQ_STEP_SLICE);
      if (pass_step == EQ_STEP_MUL_H) begin
        rmw_exp <= mul_h_exp;
      end else if (pass_single && (pass_step == EQ_STEP_SLICE)) begin
        rmw_exp <= DECISION_EXP;
      end else begin
        rmw_exp <= SYMBOL_EXP;
      end
    end else if (pass_done) begin
      pass_active <= 1'b0;
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      slice_qam   <= pass_qam;
      mul_h_right <= (amount_next > 0);
      mul_h_shift <= (amount_next > 0) ? 6'(amount_next + 7'(LEFT_MAX) - 7'sd1) :
                                         6'(amount_next + 7'(LEFT_MAX));
    end
  end

  // Physical address 60 k1 + k2 holds carrier k1 + 63 k2
  always_ff @(posedge clk) begin
    if (pass_start) begin
      rmw_k1 <= '0;
      rmw_k2 <= '0;
    end else if (word_take && (rmw_k2 == 6'(K2_MAX - 1))) begin
      rmw_k2 <= '0;
      rmw_k1 <= rmw_k1 + 1'b1;
    end else if (word_take) begin
      rmw_k2 <= rmw_k2 + 1'b1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      word_carrier <= '0;
      rmw_out_addr <= '0;
      rmw_used     <= '0;
    end else begin
      if (pass_start) begin
        word_carrier <= '0;
      end else if (word_take && (rmw_k2 == 6'(K2_MAX - 1))) begin
        word_carrier <= BODY_ADDR_W'(rmw_k1) + 1'b1;
      end else if (word_take) begin
        word_carrier <= word_carrier + BODY_ADDR_W'(K1_MAX);
      end

      if (pass_start) begin
        rmw_out_addr <= '0;
      end else if (rmw_pop) begin
        rmw_out_addr <= rmw_out_addr + 1'b1;
      end

      rmw_used <= rmw_used + RMW_CNT_W'(word_take) - RMW_CNT_W'(rmw_pop);
    end
  end

  // Body position of each word, aligned with the MMSE output. A
  // multi-carrier slice takes it through the inverse permutation, and a
  // single-carrier slice runs on the inverse, which is in time order.
  logic                si_r2;
  logic [MMSE_LAT-1:0] si_pipe;
  dld_body_addr_t      time_r1;
  dld_body_addr_t      position_r1;

  assign eq_fdi_pos_rd_en      = word_take && rmw_slice && !slice_time;
  assign eq_fdi_pos_rd_carrier = word_carrier;
  assign position_r1           = slice_time ? time_r1 : fdi_eq_pos;

  always_ff @(posedge clk) begin
    if (word_take) begin
      time_r1 <= word_addr;
    end
    if (carrier_valid_r1) begin
      si_r2 <= (position_r1 < BODY_ADDR_W'(SI_LEN));
    end
    si_pipe <= {si_pipe[MMSE_LAT-2:0], si_r2};
  end

  // ==========================================================================
  // Constellation history
  // ==========================================================================
  // Entry 0 holds the newest constellation change. A change pushes the
  // oldest entry out.
  localparam int unsigned HISTORY_DEPTH = 4;

  logic           history_valid[HISTORY_DEPTH];
  dld_frame_num_t history_frame[HISTORY_DEPTH];
  dld_qam_e       history_qam  [HISTORY_DEPTH];
  logic           history_push;

  assign history_push = decide_valid && (!history_valid[0] || (history_qam[0] != decide_qam));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int i = 0; i < HISTORY_DEPTH; i++) begin
        history_valid[i] <= 1'b0;
      end
    end else if (history_clear && !pass_active) begin
      for (int i = 0; i < HISTORY_DEPTH; i++) begin
        history_valid[i] <= 1'b0;
      end
    end else if (history_push) begin
      history_valid[0] <= 1'b1;
      for (int i = 1; i < HISTORY_DEPTH; i++) begin
        history_valid[i] <= history_valid[i-1];
      end
    end
  end

  // An entry is read only while it is valid
  always_ff @(posedge clk) begin
    if (history_push) begin
      history_frame[0] <= decide_frame;
      history_qam[0]   <= decide_qam;
      for (int i = 1; i < HISTORY_DEPTH; i++) begin
        history_frame[i] <= history_frame[i-1];
        history_qam[i]   <= history_qam[i-1];
      end
    end
  end

  // ==========================================================================
  // Constellation of each data carrier
  // ==========================================================================
  // Data symbol d = j - 36 sits on branch b = d mod 52 at visit q = d div 52
  // and was mapped ceil((b M - q) / 72) frames before the frame in the
  // buffer. The divisions are exact multiplications for these ranges.
  localparam int unsigned INDEX_W = BODY_ADDR_W;
  localparam int unsigned DIV52_MUL = 2521;
  localparam int unsigned DIV52_SHIFT = 17;
  localparam int unsigned VISIT_W = 7;
  localparam int unsigned BRANCH_W = 6;
  localparam int unsigned VISITS = 72;
  localparam int unsigned SPAN_W = 16;
  localparam int unsigned DIV72_MUL = 58255;
  localparam int unsigned DIV72_SHIFT = 22;
  localparam int unsigned HALF_W = 8;
  localparam int unsigned DIV72_PROD_W = SPAN_W + 2 * HALF_W;
  localparam int unsigned DELAY_W = 10;
  localparam int unsigned HISTORY_LAT = 8;
  localparam int unsigned QAM_DELAY = MMSE_LAT - HISTORY_LAT;

  logic                               use_history;
  dld_frame_num_t                     frame_in_buffer;
  dld_tdi_m_t                         tdi_m;
  logic           [      INDEX_W-1:0] index_r2;
  logic           [      INDEX_W-1:0] index_r3;
  logic           [      VISIT_W-1:0] visit_r3;
  logic           [      VISIT_W-1:0] visit_r4;
  logic           [     BRANCH_W-1:0] branch_r4;
  logic           [       SPAN_W-1:0] span_r5;
  logic           [ DIV72_PROD_W-1:0] span_low_r6;
  logic           [ DIV72_PROD_W-1:0] span_high_r6;
  logic           [      DELAY_W-1:0] delay_r7;
  dld_frame_num_t                     mapped_r8;
  logic           [HISTORY_DEPTH-1:0] match_r9;
  dld_qam_e                           history_qam_r10;
  dld_qam_e                           qam_pipe        [QAM_DELAY];
  logic           [    2*INDEX_W-1:0] visit_prod;
  logic           [ DIV72_PROD_W-1:0] delay_sum;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      use_history <= 1'b0;
    end else if (pass_start) begin
      use_history <= pass_auto && history_valid[0];
    end
  end

  always_ff @(posedge clk) begin
    if (pass_start) begin
      frame_in_buffer <= pass_frame;
      tdi_m           <= pass_tdi_m;
    end
  end

  // Serial order of 16-bit frame numbers
  function automatic logic at_or_before(input dld_frame_num_t first, input dld_frame_num_t frame);
    dld_frame_num_t distance;
    distance = frame - first;
    return !distance[FRAME_NUM_W-1];
  endfunction

  assign visit_prod = (2 * INDEX_W)'(index_r2) * (2 * INDEX_W)'(DIV52_MUL);
  assign delay_sum  = span_low_r6 + (span_high_r6 << HALF_W);

  always_ff @(posedge clk) begin
    if (carrier_valid_r1) begin
      index_r2 <= position_r1 - INDEX_W'(SI_LEN);
    end
    index_r3     <= index_r2;
    visit_r3     <= VISIT_W'(visit_prod >> DIV52_SHIFT);
    visit_r4     <= visit_r3;
    branch_r4    <= BRANCH_W'(index_r3 - INDEX_W'(visit_r3) * INDEX_W'(BRANCHES));
    span_r5      <= SPAN_W'(branch_r4) * SPAN_W'(tdi_m) + SPAN_W'(VISITS - 1) - SPAN_W'(visit_r4);
    span_low_r6  <= DIV72_PROD_W'(span_r5) * DIV72_PROD_W'(DIV72_MUL % (2 ** HALF_W));
    span_high_r6 <= DIV72_PROD_W'(span_r5) * DIV72_PROD_W'(DIV72_MUL / (2 ** HALF_W));
    delay_r7     <= DELAY_W'(delay_sum >> DIV72_SHIFT);
    mapped_r8    <= frame_in_buffer - FRAME_NUM_W'(delay_r7);
    for (int i = 0; i < HISTORY_DEPTH; i++) begin
      match_r9[i] <= history_valid[i] && at_or_before(history_frame[i], mapped_r8);
    end
    qam_pipe[0] <= history_qam_r10;
    for (int s = 1; s < QAM_DELAY; s++) begin
      qam_pipe[s] <= qam_pipe[s-1];
    end
  end

  // Newest entry at or before the mapped frame, else the oldest entry
  always_ff @(posedge clk) begin
    history_qam_r10 <= history_qam[0];
    for (int i = 1; i < HISTORY_DEPTH; i++) begin
      if (history_valid[i]) begin
        history_qam_r10 <= history_qam[i];
      end
    end
    for (int i = HISTORY_DEPTH - 1; i >= 0; i--) begin
      if (match_r9[i]) begin
        history_qam_r10 <= history_qam[i];
      end
    end
  end

  // ==========================================================================
  // Multiply by H
  // ==========================================================================
  // The carrier pipeline forms the products, with the signs of Y H during
  // this pass, and its exact sums arrive with mul_valid[4]. The rounding of
  // a shift by t > 0 is taken as a shift by t - 1, an increment and a shift
  // by one, so no stage adds three operands.
  localparam int unsigned CLAMP_W = XF_W + 2;

  logic                       mul_in;
  logic        [         5:0] mul_valid;
  logic signed [ CLAMP_W-1:0] scaled_re_r8;
  logic signed [ CLAMP_W-1:0] scaled_im_r8;

  assign mul_in       = carrier_valid_r2 && pass_active && rmw_mul_h;
  assign mul_h_active = pass_active && rmw_mul_h;

  // Sum shifted right by t - 1 for t > 0, or left by -t, clamped to 18 bits.
  // Both shifts are one right shift of the sum placed LEFT_MAX bits up, so
  // that the direction is no select in the data path.
  // The clamp keeps every saturation of the final 16 bits. Overflow is found
  // from the bits above the result, so no stage compares wide values.
  function automatic logic signed [CLAMP_W-1:0] clamp_wide(
      input logic signed [SHIFTED_W-1:0] value);
    logic negative;
    logic above;
    negative = value[SHIFTED_W-1];
    above    = negative ? !(&value[SHIFTED_W-2:CLAMP_W-1]) : (|value[SHIFTED_W-2:CLAMP_W-1]);
    if (above) begin
      return negative ? {1'b1, {(CLAMP_W - 1) {1'b0}}} : {1'b0, {(CLAMP_W - 1) {1'b1}}};
    end
    return value[CLAMP_W-1:0];
  endfunction

  // Last rounding step and saturation to 16 bits
  function automatic logic signed [XF_W-1:0] saturate_product(
      input logic signed [CLAMP_W-1:0] scaled, input logic round_step);
    logic signed [CLAMP_W:0] value;
    logic                    negative;
    logic                    above;
    value    = round_step ? ((CLAMP_W + 1)'(scaled) + (CLAMP_W + 1)'(1)) >>> 1
                          : (CLAMP_W + 1)'(scaled);
    negative = value[CLAMP_W];
    above    = negative ? !(&value[CLAMP_W-1:XF_W-1]) : (|value[CLAMP_W-1:XF_W-1]);
    if (above) begin
      return negative ? {1'b1, {(XF_W - 1) {1'b0}}} : {1'b0, {(XF_W - 1) {1'b1}}};
    end
    return value[XF_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (mul_valid[4]) begin
      scaled_re_r8 <= clamp_wide((SHIFTED_W'(cross_re) <<< LEFT_MAX) >>> mul_h_shift);
      scaled_im_r8 <= clamp_wide((SHIFTED_W'(cross_im) <<< LEFT_MAX) >>> mul_h_shift);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mul_valid <= '0;
    end else begin
      mul_valid <= {mul_valid[4:0], mul_in};
    end
  end

  // ==========================================================================
  // Result and return buffer
  // ==========================================================================
  dld_qam_e                    carrier_qam;
  logic                        result_valid;
  dld_cplx16_t                 result;
  logic                        return_ready;
  dld_cplx16_t                 return_data;
  logic        [RMW_CNT_W-1:0] return_count;
  dld_cplx16_t                 decision;

  always_comb begin
    if (si_pipe[MMSE_LAT-1]) begin
      carrier_qam = QAM_4;
    end else if (use_history) begin
      carrier_qam = qam_pipe[QAM_DELAY-1];
    end else begin
      carrier_qam = slice_qam;
    end
  end

  dld_eq_slice #(
      .SMALL(SMALL)
  ) u_slice (
      .sym_re  (mmse_sym.re),
      .sym_im  (mmse_sym.im),
      .qam     (carrier_qam),
      .in_time (slice_time),
      .level_re(decision.re),
      .level_im(decision.im)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      result_valid <= 1'b0;
    end else begin
      result_valid <= pass_active && (rmw_mul_h ? mul_valid[5] : mmse_valid);
    end
  end

  always_ff @(posedge clk) begin
    if (rmw_mul_h) begin
      result.re <= saturate_product(scaled_re_r8, mul_h_right);
      result.im <= saturate_product(scaled_im_r8, mul_h_right);
    end else if (rmw_slice) begin
      result <= decision;
    end else begin
      result <= mmse_wide;
    end
  end

  dld_fifo #(
      .WIDTH($bits(dld_cplx16_t)),
      .DEPTH(RMW_DEPTH)
  ) u_return_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (result_valid),
      .in_ready (return_ready),
      .in_data  (result),
      .out_valid(eq_xf_rmw_valid),
      .out_ready(xf_eq_rmw_ready),
      .out_data (return_data),
      .count    (return_count)
  );

  always_comb begin
    eq_xf_rmw_data.addr = rmw_out_addr;
    eq_xf_rmw_data.data = return_data;
    eq_xf_rmw_data.exp  = rmw_exp;
    eq_xf_rmw_data.last = (rmw_out_addr == LAST_ADDR);
  end

  assign rmw_pop   = eq_xf_rmw_valid && xf_eq_rmw_ready;
  assign pass_done = rmw_pop && eq_xf_rmw_data.last;

  // The return buffer cannot overflow because of the credit count
  logic unused_ok;
  assign unused_ok = ^{mmse_sym.csi, return_ready, return_count};

endmodule
