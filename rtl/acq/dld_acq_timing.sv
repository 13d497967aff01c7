// ============================================================================
// dld_acq_timing.sv : Gardner timing loop steering the resampler
// ============================================================================

module dld_acq_timing
  import dld_pkg::*;
(
    input logic       clk,
    input logic       rst_n,
    input logic       enable,
    input logic [3:0] kp_shift,
    input logic [3:0] ki_shift,

    input logic        fe_acq_valid,
    input dld_fe_acq_t fe_acq_data,

    input logic frame_sync,
    input logic frame_tick,
    input logic burst_hold,
    input logic move_run,

    output logic signed [23:0] timing_step,
    output logic               timing_lock,
    output logic               timing_moved
);

  localparam int unsigned DIFF_W = SAMPLE_W + 1;
  localparam int unsigned PROD_W = DIFF_W + SAMPLE_W;
  localparam int unsigned ERR_W = PROD_W + 1;
  localparam int unsigned PROP_W = ERR_W + 6;
  localparam int unsigned INTEG_W = 40;
  localparam int unsigned FRAME_W = 40;

  localparam logic signed [INTEG_W-1:0] INTEG_MAX = {2'b00, {(INTEG_W - 2) {1'b1}}};
  localparam logic signed [INTEG_W-1:0] INTEG_MIN = -INTEG_MAX;
  localparam int unsigned LOCK_SHIFT = 7;
  localparam int unsigned GEAR_PROP = 2;
  localparam int unsigned GEAR_INTEG = 2;
  localparam int unsigned GAIN_W = ERR_W + GEAR_INTEG;
  localparam int unsigned MOVE_W = 26;
  localparam logic signed [MOVE_W-1:0] QUARTER = MOVE_W'(1 << 23);

  typedef enum logic [2:0] {
    TL_IDLE,
    TL_MUL_RE,
    TL_MUL_IM,
    TL_ERROR,
    TL_INTEG,
    TL_STEP
  } timing_state_e;

  timing_state_e               state;
  dld_cplx12_t                 previous;
  dld_cplx12_t                 middle;
  logic signed   [ DIFF_W-1:0] diff_re;
  logic signed   [ DIFF_W-1:0] diff_im;
  logic signed   [ PROD_W-1:0] product;
  logic signed   [ PROD_W-1:0] product_re;
  logic signed   [  ERR_W-1:0] error;
  logic signed   [INTEG_W-1:0] integ;
  logic signed   [  INTEG_W:0] integ_sum;
  logic signed   [  INTEG_W:0] step_sum;
  logic signed   [FRAME_W-1:0] frame_error;
  logic                        have_previous;
  logic                        have_middle;
  logic signed   [INTEG_W-1:0] integ_part;
  logic signed   [ PROP_W-1:0] prop_part;
  logic signed   [FRAME_W-1:0] frame_abs;
  logic          [FRAME_W-1:0] frame_magnitude;
  logic          [  ERR_W-1:0] error_ones;
  logic                        error_sign;
  logic signed   [  ERR_W-1:0] error_next;
  logic signed   [ GAIN_W-1:0] error_gain;
  logic                        gear_high;
  logic          [        4:0] prop_shift;
  logic signed   [       23:0] prop_step;
  logic signed   [ MOVE_W-1:0] move_sum;
  logic signed   [       23:0] integ_step;
  logic signed   [       23:0] move_base;
  logic                        move_started;
  logic                        integ_held;
  logic                        move_take;
  logic signed   [       23:0] move_prop;
  logic signed   [       24:0] move_integ;

  // Until frame sync both terms take the error four times larger
  assign error_gain = gear_high ? (GAIN_W'(error) <<< GEAR_INTEG) : GAIN_W'(error);
  assign integ_sum  = (INTEG_W + 1)'(integ) + (INTEG_W + 1)'(error_gain);
  // The shifts are offset so that their reset values follow a tuner 100 ppm
  // off at the reset AGC target, where the detector's gain is small.
  assign integ_part = integ >>> ({1'b0, ki_shift} + 5'd2);
  assign prop_part  = (PROP_W'(error) <<< (4 + GEAR_PROP)) >>> prop_shift;
  assign step_sum   = (INTEG_W + 1)'(integ_part) + (burst_hold ? '0 : (INTEG_W + 1)'(prop_part));
  assign frame_abs  = frame_error[FRAME_W-1] ? -frame_error : frame_error;

  // Moves summed over a search span, a quarter symbol being 2^23 in units of
  // the step applied to two spacings: the proportional term and, once the
  // loop has held frame sync since the integrator was cleared, the change of
  // the integrator's term since the span's first update, each limited as the
  // step is. Both are registered at the update and added in the next cycle.
  assign prop_step = (prop_part > PROP_W'(24'sh7fffff)) ? 24'sh7fffff :
      (prop_part < -PROP_W'(24'sh7fffff)) ? -24'sh7fffff : prop_part[23:0];
  assign integ_step = (integ_part > INTEG_W'(24'sh7fffff)) ? 24'sh7fffff :
      (integ_part < -INTEG_W'(24'sh7fffff)) ? -24'sh7fffff : integ_part[23:0];
  assign timing_moved = (move_sum >= QUARTER) || (move_sum <= -QUARTER);
  // Magnitude as the ones' complement plus the sign, which enters the
  // frame sum as its carry, so no negation precedes the 40-bit add. The
  // sign comes from a copy of error's top bit that loads in every cycle, so
  // that error's own sign bit does not also drive the 26 inversions; the
  // products hold from TL_ERROR to TL_INTEG, so the copy equals it there
  // (checked by the bound checker).
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      error_sign <= 1'b0;
    end else begin
      error_sign <= error_next[ERR_W-1];
    end
  end
  assign error_next = ERR_W'(product_re) + ERR_W'(product);
  assign error_ones = error ^ {ERR_W{error_sign}};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= TL_IDLE;
      previous        <= '0;
      middle          <= '0;
      diff_re         <= '0;
      diff_im         <= '0;
      product         <= '0;
      product_re      <= '0;
      error           <= '0;
      integ           <= '0;
      frame_error     <= '0;
      frame_magnitude <= '0;
      have_previous   <= 1'b0;
      have_middle     <= 1'b0;
      gear_high       <= 1'b1;
      prop_shift      <= '0;
      move_sum        <= '0;
      move_base       <= '0;
      move_started    <= 1'b0;
      integ_held      <= 1'b0;
      move_take       <= 1'b0;
      move_prop       <= '0;
      move_integ      <= '0;
      timing_step     <= '0;
      timing_lock     <= 1'b0;
    end else if (!enable) begin
      move_sum        <= '0;
      move_started    <= 1'b0;
      integ_held      <= 1'b0;
      move_take       <= 1'b0;
      state           <= TL_IDLE;
      integ           <= '0;
      frame_error     <= '0;
      frame_magnitude <= '0;
      have_previous   <= 1'b0;
      have_middle     <= 1'b0;
      timing_step     <= '0;
      timing_lock     <= 1'b0;
    end else begin
      // Lock is judged on the error summed over one frame against the sum
      // of its magnitudes, since both scale with the square of the level
      if (frame_tick) begin
        timing_lock <= frame_sync &&
            (((FRAME_W + LOCK_SHIFT)'(frame_abs) << LOCK_SHIFT) <
             (FRAME_W + LOCK_SHIFT)'(frame_magnitude));
        frame_error <= '0;
        frame_magnitude <= '0;
      end else if (state == TL_INTEG && !burst_hold) begin
        frame_error     <= frame_error + FRAME_W'(error);
        frame_magnitude <= frame_magnitude + FRAME_W'(error_ones) + FRAME_W'(error_sign);
      end
      if (!frame_sync) begin
        timing_lock <= 1'b0;
      end
      if (frame_sync) begin
        integ_held <= 1'b1;
      end
      move_take <= 1'b0;
      if (!move_run) begin
        move_sum     <= '0;
        move_started <= 1'b0;
      end else if (move_take) begin
        move_sum <= move_sum + MOVE_W'(move_prop) + MOVE_W'(move_integ);
      end

      unique case (state)
        // e = Re{(r[n-1] - r[n]) conj(m[n])}
        TL_IDLE: begin
          if (fe_acq_valid && !fe_acq_data.on_time) begin
            middle      <= fe_acq_data.sample;
            have_middle <= have_previous;
          end else if (fe_acq_valid) begin
            diff_re       <= DIFF_W'(previous.re) - DIFF_W'(fe_acq_data.sample.re);
            diff_im       <= DIFF_W'(previous.im) - DIFF_W'(fe_acq_data.sample.im);
            previous      <= fe_acq_data.sample;
            have_previous <= 1'b1;
            gear_high     <= !frame_sync;
            prop_shift    <= {1'b0, kp_shift} + (frame_sync ? 5'(GEAR_PROP) : 5'd0);
            if (have_middle) begin
              state <= TL_MUL_RE;
            end
          end
        end

        TL_MUL_RE: begin
          product <= diff_re * middle.re;
          state   <= TL_MUL_IM;
        end

        TL_MUL_IM: begin
          product_re <= product;
          product    <= diff_im * middle.im;
          state      <= TL_ERROR;
        end

        TL_ERROR: begin
          error <= error_next;
          state <= TL_INTEG;
        end

        // A burst holds the integrator and drops the proportional term
        TL_INTEG: begin
          if (!burst_hold) begin
            if (integ_sum > (INTEG_W + 1)'(INTEG_MAX)) begin
              integ <= INTEG_MAX;
            end else if (integ_sum < (INTEG_W + 1)'(INTEG_MIN)) begin
              integ <= INTEG_MIN;
            end else begin
              integ <= integ_sum[INTEG_W-1:0];
            end
          end
          state <= TL_STEP;
        end

        TL_STEP: begin
          if (move_run && !burst_hold && !timing_moved) begin
            move_take  <= 1'b1;
            move_prop  <= prop_step;
            move_integ <= (move_started && integ_held) ? 25'(integ_step) - 25'(move_base) : '0;
            if (!move_started) begin
              move_base    <= integ_step;
              move_started <= 1'b1;
            end
          end
          if (step_sum > (INTEG_W + 1)'(24'sh7fffff)) begin
            timing_step <= 24'sh7fffff;
          end else if (step_sum < -(INTEG_W + 1)'(24'sh7fffff)) begin
            timing_step <= -24'sh7fffff;
          end else begin
            timing_step <= step_sum[23:0];
          end
          have_middle <= 1'b0;
          state       <= TL_IDLE;
        end

        default: state <= TL_IDLE;
      endcase
    end
  end

endmodule
