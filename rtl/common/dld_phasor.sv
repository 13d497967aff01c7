// ============================================================================
// dld_phasor.sv : unit phasor of a complex sum by CORDIC
// ============================================================================

module dld_phasor #(
    parameter int unsigned SUM_W = 36
) (
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    start,
    input  logic signed [SUM_W-1:0] sum_re,
    input  logic signed [SUM_W-1:0] sum_im,
    output logic signed [     11:0] phase_re,
    output logic signed [     11:0] phase_im,
    output logic                    done
);

  localparam int unsigned NORM_BITS = 14;
  localparam int unsigned ITERATIONS = 12;
  localparam int unsigned GUARD = 4;
  localparam int unsigned VEC_W = NORM_BITS + 4;
  localparam int unsigned OUT_W = 18;
  localparam int unsigned SHIFT_W = $clog2(SUM_W + 1);
  localparam logic signed [OUT_W-1:0] START = OUT_W'(9947);
  localparam logic signed [11:0] ONE = 12'sd1024;
  localparam logic signed [11:0] DEAD = 12'sd32;

  typedef enum logic [2:0] {
    PH_IDLE,
    PH_NORM,
    PH_SHIFT,
    PH_SIGN,
    PH_ITER,
    PH_ADD,
    PH_ROUND
  } phasor_state_e;

  phasor_state_e               state;
  logic signed   [  SUM_W-1:0] held_re;
  logic signed   [  SUM_W-1:0] held_im;
  logic signed   [  VEC_W-1:0] vec_x;
  logic signed   [  VEC_W-1:0] vec_y;
  logic signed   [  OUT_W-1:0] out_re;
  logic signed   [  OUT_W-1:0] out_im;
  logic          [        3:0] step;
  logic signed   [  VEC_W-1:0] shift_x;
  logic signed   [  VEC_W-1:0] shift_y;
  logic signed   [  OUT_W-1:0] shift_re;
  logic signed   [  OUT_W-1:0] shift_im;
  logic                        turn_neg;
  logic                        vec_neg;
  logic          [  SUM_W-1:0] magnitude;
  logic          [SHIFT_W-1:0] norm_shift;
  logic          [SHIFT_W-1:0] norm_shift_q;
  logic signed   [  VEC_W-1:0] norm_re;
  logic signed   [  VEC_W-1:0] norm_im;
  logic signed   [       11:0] round_re;
  logic signed   [       11:0] round_im;

  function automatic logic [SUM_W-1:0] abs_sum(input logic signed [SUM_W-1:0] value);
    return value[SUM_W-1] ? SUM_W'(-value) : SUM_W'(value);
  endfunction

  // Shift that leaves the larger magnitude below 2^NORM_BITS
  always_comb begin
    magnitude  = (abs_sum(held_re) > abs_sum(held_im)) ? abs_sum(held_re) : abs_sum(held_im);
    norm_shift = '0;
    for (int i = NORM_BITS; i < SUM_W; i++) begin
      if (magnitude[i]) begin
        norm_shift = SHIFT_W'(i - NORM_BITS + 1);
      end
    end
  end

  assign norm_re  = VEC_W'(held_re >>> norm_shift_q);
  assign norm_im  = VEC_W'(held_im >>> norm_shift_q);

  assign vec_neg  = vec_y[VEC_W-1];
  assign round_re = 12'((out_re + OUT_W'(1 << (GUARD - 1))) >>> GUARD);
  assign round_im = 12'((out_im + OUT_W'(1 << (GUARD - 1))) >>> GUARD);

  // ==========================================================================
  // Vectoring of the sum, start vector turned the other way
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state        <= PH_IDLE;
      held_re      <= '0;
      held_im      <= '0;
      vec_x        <= '0;
      vec_y        <= '0;
      out_re       <= '0;
      out_im       <= '0;
      step         <= '0;
      shift_x      <= '0;
      shift_y      <= '0;
      shift_re     <= '0;
      shift_im     <= '0;
      turn_neg     <= 1'b0;
      norm_shift_q <= '0;
      phase_re     <= ONE;
      phase_im     <= '0;
      done         <= 1'b0;
    end else begin
      done <= 1'b0;
      case (state)
        PH_IDLE: begin
          if (start) begin
            held_re <= sum_re;
            held_im <= sum_im;
            state   <= PH_NORM;
          end
        end

        // The shift, the shifted sum and its turn by half a circle each take
        // a cycle. The sign of the shifted sum is that of the sum.
        PH_NORM: begin
          step         <= '0;
          norm_shift_q <= norm_shift;
          if ((held_re == '0) && (held_im == '0)) begin
            phase_re <= ONE;
            phase_im <= '0;
            done     <= 1'b1;
            state    <= PH_IDLE;
          end else begin
            state <= PH_SHIFT;
          end
        end

        PH_SHIFT: begin
          vec_x <= norm_re;
          vec_y <= norm_im;
          state <= PH_SIGN;
        end

        PH_SIGN: begin
          if (held_re[SUM_W-1]) begin
            vec_x  <= -vec_x;
            vec_y  <= -vec_y;
            out_re <= -START;
            out_im <= '0;
            state  <= PH_ITER;
          end else begin
            out_re <= START;
            out_im <= '0;
            state  <= PH_ITER;
          end
        end

        // Each iteration shifts in one cycle and adds in the next, because
        // the barrel shift and the add together miss the clock. The shift
        // cycle also inverts each term that the add subtracts, so the add
        // takes a carry in instead of choosing its sign: with vec_y >= 0,
        // vec_x + y, vec_y - x, out_re - im and out_im + re, and the other
        // signs otherwise.
        PH_ITER: begin
          shift_x  <= (vec_x >>> step) ^ $signed({VEC_W{!vec_neg}});
          shift_y  <= (vec_y >>> step) ^ $signed({VEC_W{vec_neg}});
          shift_re <= (out_re >>> step) ^ $signed({OUT_W{vec_neg}});
          shift_im <= (out_im >>> step) ^ $signed({OUT_W{!vec_neg}});
          turn_neg <= vec_neg;
          state    <= PH_ADD;
        end

        PH_ADD: begin
          vec_x  <= vec_x + shift_y + VEC_W'(turn_neg);
          vec_y  <= vec_y + shift_x + VEC_W'(!turn_neg);
          out_re <= out_re + shift_im + OUT_W'(!turn_neg);
          out_im <= out_im + shift_re + OUT_W'(turn_neg);
          step <= step + 1'b1;
          if (step == 4'(ITERATIONS - 1)) begin
            state <= PH_ROUND;
          end else begin
            state <= PH_ITER;
          end
        end

        // Within the dead zone no turn is made, so estimation noise turns nothing
        PH_ROUND: begin
          if ((round_re > 0) && (round_im > -DEAD) && (round_im < DEAD)) begin
            phase_re <= ONE;
            phase_im <= '0;
          end else begin
            phase_re <= round_re;
            phase_im <= round_im;
          end
          done  <= 1'b1;
          state <= PH_IDLE;
        end

        default: state <= PH_IDLE;
      endcase
    end
  end

endmodule
