// ============================================================================
// dld_fe_nco.sv : NCO derotator after the resampler
// ============================================================================

module dld_fe_nco
  import dld_pkg::*;
(
    input logic               clk,
    input logic               rst_n,
    input logic               enable,
    input logic signed [23:0] nco_freq,
    input logic signed [23:0] nco_phase,
    input logic               nco_phase_valid,

    input  logic        in_valid,
    output logic        in_ready,
    input  dld_cplx12_t in_sample,
    input  logic        in_on_time,

    output logic        out_valid,
    input  logic        out_ready,
    output dld_cplx12_t out_sample,
    output logic        out_on_time,

    output logic busy
);

  localparam int unsigned PHASE_W = 24;
  localparam int unsigned TRIG_W = 12;
  localparam int unsigned PROD_W = SAMPLE_W + TRIG_W;
  localparam int unsigned SUM_W = PROD_W + 1;

  typedef enum logic [2:0] {
    NCO_IDLE,
    NCO_LOOKUP,
    NCO_MUL_A,
    NCO_MUL_B,
    NCO_SUM,
    NCO_ROUND
  } nco_state_e;

  function automatic logic signed [SAMPLE_W-1:0] round_sat(logic signed [SUM_W-1:0] value);
    logic signed [SUM_W-1:0] rounded;
    rounded = (value + SUM_W'(1024)) >>> 11;
    if (rounded > SUM_W'(2047)) begin
      return SAMPLE_W'(2047);
    end else if (rounded < -SUM_W'(2048)) begin
      return SAMPLE_W'(-2048);
    end
    return rounded[SAMPLE_W-1:0];
  endfunction

  nco_state_e                 state;
  logic        [ PHASE_W-1:0] phase;
  logic        [         9:0] phase_used;
  dld_cplx12_t                sample_in;
  logic                       on_time_in;
  logic signed [  TRIG_W-1:0] cos_value;
  logic signed [  TRIG_W-1:0] sin_value;
  logic signed [  PROD_W-1:0] prod_a;
  logic signed [  PROD_W-1:0] prod_b;
  logic signed [SAMPLE_W-1:0] mul_a_x;
  logic signed [SAMPLE_W-1:0] mul_b_x;
  logic signed [   SUM_W-1:0] sum_re;
  logic                       accept;
  logic                       step;

  assign in_ready = (state == NCO_IDLE) && !out_valid && enable;
  assign busy     = (state != NCO_IDLE) || out_valid;
  assign accept   = in_valid && in_ready;

  // The receiver enable resets the accumulator ahead of any step, so it is
  // left out of the step select to keep it off the adder path.
  assign step     = in_valid && (state == NCO_IDLE) && !out_valid;

  // ==========================================================================
  // Quarter-wave lookup
  // ==========================================================================
  logic [1:0] quadrant;
  logic [7:0] fine;
  logic [10:0] rom_direct;
  logic [10:0] rom_mirror;
  logic signed [TRIG_W-1:0] direct;
  logic signed [TRIG_W-1:0] mirror;

  assign quadrant = phase_used[9:8];
  assign fine     = phase_used[7:0];
  assign direct   = $signed({1'b0, rom_direct});
  assign mirror   = $signed({1'b0, rom_mirror});

  dld_fe_sin_rom u_rom_direct (
      .index(fine),
      .value(rom_direct)
  );

  dld_fe_sin_rom u_rom_mirror (
      .index(~fine),
      .value(rom_mirror)
  );

  // ==========================================================================
  // Products
  // ==========================================================================
  // Both products are taken in every cycle from registers alone, without an
  // enable, because the state decode ahead of the product flops missed
  // timing. Each is split at bit 6 of the trigonometric value and summed a
  // cycle later, so a product is ready two cycles after its operands.
  logic signed [PROD_W-1:0] part_a_high;
  logic signed [PROD_W-1:0] part_a_low;
  logic signed [PROD_W-1:0] part_b_high;
  logic signed [PROD_W-1:0] part_b_low;

  always_ff @(posedge clk) begin
    part_a_high <= PROD_W'(mul_a_x) * PROD_W'($signed(cos_value[TRIG_W-1:6]));
    part_a_low  <= PROD_W'(mul_a_x) * PROD_W'($signed({1'b0, cos_value[5:0]}));
    part_b_high <= PROD_W'(mul_b_x) * PROD_W'($signed(sin_value[TRIG_W-1:6]));
    part_b_low  <= PROD_W'(mul_b_x) * PROD_W'($signed({1'b0, sin_value[5:0]}));
    prod_a      <= (part_a_high <<< 6) + part_a_low;
    prod_b      <= (part_b_high <<< 6) + part_b_low;
  end

  // ==========================================================================
  // Phase accumulator and rotation by -phase
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= NCO_IDLE;
      phase       <= '0;
      phase_used  <= '0;
      sample_in   <= '0;
      on_time_in  <= 1'b0;
      cos_value   <= '0;
      sin_value   <= '0;
      mul_a_x     <= '0;
      mul_b_x     <= '0;
      sum_re      <= '0;
      out_sample  <= '0;
      out_on_time <= 1'b0;
      out_valid   <= 1'b0;
    end else if (!enable) begin
      state     <= NCO_IDLE;
      phase     <= '0;
      out_valid <= 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        out_valid <= 1'b0;
      end

      // Frequency per accepted sample, correction in the cycle it is valid
      phase <= phase + (step ? PHASE_W'(nco_freq) : '0) +
          (nco_phase_valid ? PHASE_W'(nco_phase) : '0);

      unique case (state)
        NCO_IDLE: begin
          if (accept) begin
            sample_in  <= in_sample;
            mul_a_x    <= in_sample.re;
            mul_b_x    <= in_sample.im;
            on_time_in <= in_on_time;
            phase_used <= phase[PHASE_W-1-:10];
            state      <= NCO_LOOKUP;
          end
        end

        NCO_LOOKUP: begin
          unique case (quadrant)
            2'd0: begin
              sin_value <= direct;
              cos_value <= mirror;
            end
            2'd1: begin
              sin_value <= mirror;
              cos_value <= -direct;
            end
            2'd2: begin
              sin_value <= -direct;
              cos_value <= -mirror;
            end
            default: begin
              sin_value <= -mirror;
              cos_value <= direct;
            end
          endcase
          state <= NCO_MUL_A;
        end

        // Multiplier operands come from registers only
        NCO_MUL_A: begin
          mul_a_x <= sample_in.im;
          mul_b_x <= sample_in.re;
          state   <= NCO_MUL_B;
        end

        NCO_MUL_B: begin
          state <= NCO_SUM;
        end

        NCO_SUM: begin
          sum_re <= SUM_W'(prod_a) + SUM_W'(prod_b);
          state  <= NCO_ROUND;
        end

        NCO_ROUND: begin
          out_sample.re <= round_sat(sum_re);
          out_sample.im <= round_sat(SUM_W'(prod_a) - SUM_W'(prod_b));
          out_on_time   <= on_time_in;
          out_valid     <= 1'b1;
          state         <= NCO_IDLE;
        end

        default: state <= NCO_IDLE;
      endcase
    end
  end

endmodule
