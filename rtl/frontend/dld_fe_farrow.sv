// ============================================================================
// dld_fe_farrow.sv : cubic Farrow resampler, 4 to 2 samples per symbol
// ============================================================================

module dld_fe_farrow
  import dld_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               enable,
    input logic signed [23:0] timing_step,

    input  logic        in_valid,
    output logic        in_ready,
    input  dld_cplx12_t in_sample,

    output logic        out_valid,
    input  logic        out_ready,
    output dld_cplx12_t out_sample,
    output logic        out_on_time,

    output logic busy
);

  localparam int unsigned OFFSET_W = 27;
  localparam int unsigned MU_W = 12;
  localparam int unsigned TERM_W = 18;
  localparam int unsigned PROD_W = TERM_W + MU_W + 1;
  localparam int unsigned PART_W = TERM_W + 7;
  localparam int unsigned WIDE_W = PROD_W + 2;

  localparam logic signed [OFFSET_W-1:0] ONE_SAMPLE = OFFSET_W'(1 << 24);
  localparam logic signed [OFFSET_W-1:0] TWO_SAMPLES = OFFSET_W'(1 << 25);
  localparam logic [MU_W-1:0] SIXTH = MU_W'(2731);

  typedef enum logic [3:0] {
    FR_IDLE,
    FR_TERMS,
    FR_MUL3,
    FR_ADD2,
    FR_MUL2,
    FR_ADD1,
    FR_MUL1,
    FR_SCALE,
    FR_MUL6,
    FR_SUM
  } farrow_state_e;

  typedef struct packed {
    logic signed [TERM_W-1:0] t1;
    logic signed [TERM_W-1:0] t2;
    logic signed [TERM_W-1:0] t3;
  } terms_t;

  function automatic logic signed [TERM_W-1:0] ext(logic signed [SAMPLE_W-1:0] value);
    return TERM_W'(value);
  endfunction

  // Lagrange terms times six: a = x[-1], b = x[0], c = x[1], d = x[2]
  function automatic terms_t lagrange(logic signed [SAMPLE_W-1:0] a, logic signed [SAMPLE_W-1:0] b,
                                      logic signed [SAMPLE_W-1:0] c, logic signed [SAMPLE_W-1:0] d);
    terms_t terms;
    terms.t1 = -(ext(a) <<< 1) - ext(b) - (ext(b) <<< 1) + (ext(c) <<< 2) + (ext(c) <<< 1) - ext(d);
    terms.t2 = ext(a) + (ext(a) <<< 1) - (ext(b) <<< 2) - (ext(b) <<< 1) + ext(c) + (ext(c) <<< 1);
    terms.t3 = -ext(a) + ext(b) + (ext(b) <<< 1) - ext(c) - (ext(c) <<< 1) + ext(d);
    return terms;
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] sat12(logic signed [TERM_W:0] value);
    if (value > (TERM_W + 1)'(2047)) begin
      return SAMPLE_W'(2047);
    end else if (value < -(TERM_W + 1)'(2048)) begin
      return SAMPLE_W'(-2048);
    end
    return value[SAMPLE_W-1:0];
  endfunction

  // ==========================================================================
  // Delay line and output timing
  // ==========================================================================
  farrow_state_e                state;
  dld_cplx12_t                  taps         [4];
  logic signed   [OFFSET_W-1:0] offset;
  logic signed   [OFFSET_W-1:0] offset_dec;
  logic signed   [        23:0] step_held;
  logic          [    MU_W-1:0] mul_factor;
  logic          [    MU_W-1:0] mul_factor_im;
  logic                         on_time_next;
  logic                         accept;
  logic                         emit;

  assign in_ready   = (state == FR_IDLE) && !out_valid && enable;
  assign busy       = (state != FR_IDLE) || out_valid;
  assign accept     = in_valid && in_ready;
  assign offset_dec = offset - ONE_SAMPLE;
  assign emit       = (offset_dec < ONE_SAMPLE);

  // ==========================================================================
  // Datapath, one multiplier per rail
  // ==========================================================================
  logic signed [  TERM_W-1:0] term1_re;
  logic signed [  TERM_W-1:0] term1_im;
  logic signed [  TERM_W-1:0] term2_re;
  logic signed [  TERM_W-1:0] term2_im;
  logic signed [  TERM_W-1:0] addend_re;
  logic signed [  TERM_W-1:0] addend_im;
  logic signed [  TERM_W-1:0] horner_re;
  logic signed [  TERM_W-1:0] horner_im;
  logic signed [  PART_W-1:0] part_high_re;
  logic signed [  PART_W-1:0] part_high_im;
  logic signed [  PART_W-1:0] part_low_re;
  logic signed [  PART_W-1:0] part_low_im;
  logic signed [SAMPLE_W-1:0] center_re;
  logic signed [SAMPLE_W-1:0] center_im;
  terms_t                     next_terms_re;
  terms_t                     next_terms_im;

  assign next_terms_re = lagrange(taps[3].re, taps[2].re, taps[1].re, taps[0].re);
  assign next_terms_im = lagrange(taps[3].im, taps[2].im, taps[1].im, taps[0].im);

  // Both products are taken in every cycle from registers alone, without an
  // enable, because the state decode ahead of the product flops missed
  // timing. Each is read only in the state after a multiply state. A product
  // is split at bit 6 of the factor, and its halves are added inside the
  // Horner or final sum, so that the multiply stage holds the partial
  // products alone.
  // The imaginary products read a copy of the factor, so that no factor bit
  // drives both products. The copy loads with the factor and also, with the
  // factor's own value, in FR_TERMS, so that synthesis keeps the two apart;
  // it equals the factor in every cycle (checked by the bound checker).
  always_ff @(posedge clk) begin
    part_high_re  <= horner_re * $signed({1'b0, mul_factor[MU_W-1:6]});
    part_high_im  <= horner_im * $signed({1'b0, mul_factor_im[MU_W-1:6]});
    part_low_re   <= horner_re * $signed({1'b0, mul_factor[5:0]});
    part_low_im   <= horner_im * $signed({1'b0, mul_factor_im[5:0]});
  end

  // Horner step: addend + product / 2^12, with the halves in one sum
  function automatic logic signed [TERM_W-1:0] horner_step(logic signed [TERM_W-1:0] addend,
                                                           logic signed [PART_W-1:0] high,
                                                           logic signed [PART_W-1:0] low);
    logic signed [WIDE_W-1:0] total;
    total = (WIDE_W'(addend) <<< MU_W) + (WIDE_W'(high) <<< 6) + WIDE_W'(low);
    return TERM_W'(total >>> MU_W);
  endfunction

  // Final sum: center + product / 2^14
  function automatic logic signed [TERM_W:0] center_sum(logic signed [SAMPLE_W-1:0] center,
                                                        logic signed [PART_W-1:0] high,
                                                        logic signed [PART_W-1:0] low);
    logic signed [WIDE_W-1:0] total;
    total = (WIDE_W'(center) <<< 14) + (WIDE_W'(high) <<< 6) + WIDE_W'(low);
    return (TERM_W + 1)'(total >>> 14);
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= FR_IDLE;
      taps          <= '{default: '0};
      offset        <= ONE_SAMPLE;
      step_held     <= '0;
      mul_factor    <= '0;
      mul_factor_im <= '0;
      on_time_next  <= 1'b1;
      term1_re      <= '0;
      term1_im      <= '0;
      term2_re      <= '0;
      term2_im      <= '0;
      addend_re     <= '0;
      addend_im     <= '0;
      horner_re     <= '0;
      horner_im     <= '0;
      center_re     <= '0;
      center_im     <= '0;
      out_sample    <= '0;
      out_on_time   <= 1'b0;
      out_valid     <= 1'b0;
    end else if (!enable) begin
      state        <= FR_IDLE;
      taps         <= '{default: '0};
      offset       <= ONE_SAMPLE;
      step_held    <= '0;
      on_time_next <= 1'b1;
      out_valid    <= 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        out_valid <= 1'b0;
      end

      unique case (state)
        // Shift in a sample and decide whether an output falls before it
        FR_IDLE: begin
          if (accept) begin
            taps[0] <= in_sample;
            taps[1] <= taps[0];
            taps[2] <= taps[1];
            taps[3] <= taps[2];
            // A mid output takes the step held at the on-time output before
            // it. Acquisition updates the step within a few cycles of the
            // mid output, and a step read there would be applied once or
            // three times whenever the input phase moves a sample.
            if (emit) begin
              mul_factor    <= offset_dec[23-:MU_W];
              mul_factor_im <= offset_dec[23-:MU_W];
              offset <= offset_dec + TWO_SAMPLES +
                  OFFSET_W'(on_time_next ? timing_step : step_held);
              if (on_time_next) begin
                step_held <= timing_step;
              end
              state <= FR_TERMS;
            end else begin
              offset <= offset_dec;
            end
          end
        end

        // The third term also goes to the Horner register, so that every
        // multiply state takes its operands from registers alone
        FR_TERMS: begin
          mul_factor_im <= mul_factor;
          term1_re      <= next_terms_re.t1;
          term1_im      <= next_terms_im.t1;
          term2_re      <= next_terms_re.t2;
          term2_im      <= next_terms_im.t2;
          horner_re     <= next_terms_re.t3;
          horner_im     <= next_terms_im.t3;
          center_re     <= taps[2].re;
          center_im     <= taps[2].im;
          state         <= FR_MUL3;
        end

        // Each multiply state loads the term of the next Horner step, so that
        // the add takes its operands from registers alone
        FR_MUL3: begin
          addend_re <= term2_re;
          addend_im <= term2_im;
          state     <= FR_ADD2;
        end

        FR_ADD2: begin
          horner_re <= horner_step(addend_re, part_high_re, part_low_re);
          horner_im <= horner_step(addend_im, part_high_im, part_low_im);
          state     <= FR_MUL2;
        end

        FR_MUL2: begin
          addend_re <= term1_re;
          addend_im <= term1_im;
          state     <= FR_ADD1;
        end

        FR_ADD1: begin
          horner_re <= horner_step(addend_re, part_high_re, part_low_re);
          horner_im <= horner_step(addend_im, part_high_im, part_low_im);
          state     <= FR_MUL1;
        end

        FR_MUL1: begin
          addend_re <= '0;
          addend_im <= '0;
          state     <= FR_SCALE;
        end

        FR_SCALE: begin
          horner_re     <= horner_step(addend_re, part_high_re, part_low_re);
          horner_im     <= horner_step(addend_im, part_high_im, part_low_im);
          mul_factor    <= SIXTH;
          mul_factor_im <= SIXTH;
          state         <= FR_MUL6;
        end

        // Divide by six as a multiply by 2731 / 2^14
        FR_MUL6: begin
          state <= FR_SUM;
        end

        FR_SUM: begin
          out_sample.re <= sat12(center_sum(center_re, part_high_re, part_low_re));
          out_sample.im <= sat12(center_sum(center_im, part_high_im, part_low_im));
          out_on_time   <= on_time_next;
          on_time_next  <= !on_time_next;
          out_valid     <= 1'b1;
          state         <= FR_IDLE;
        end

        default: state <= FR_IDLE;
      endcase
    end
  end

endmodule
