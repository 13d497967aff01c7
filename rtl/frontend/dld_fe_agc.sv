// ============================================================================
// dld_fe_agc.sv : automatic gain control at the input rate
// ============================================================================

module dld_fe_agc
  import dld_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        enable,
    input logic        freeze,
    input logic [11:0] target,
    input logic [ 3:0] loop_shift,

    input  logic        in_valid,
    output logic        in_ready,
    input  dld_cplx12_t in_sample,

    output logic        out_valid,
    input  logic        out_ready,
    output dld_cplx12_t out_sample,

    output logic [11:0] gain,
    output logic        busy
);

  localparam int unsigned GAIN_W = 12;
  localparam int unsigned GAIN_ACC_W = 20;
  localparam int unsigned PROD_W = SAMPLE_W + GAIN_W + 1;
  localparam int unsigned PART_W = SAMPLE_W + 7;
  localparam int unsigned MAG_W = SAMPLE_W + 1;
  localparam int unsigned ERR_W = MAG_W + 1;
  localparam int unsigned STEP_W = ERR_W + 8;

  localparam logic [GAIN_ACC_W-1:0] GAIN_UNITY = GAIN_ACC_W'(1 << 16);
  localparam logic [GAIN_ACC_W-1:0] GAIN_MAX = '1;

  typedef enum logic [2:0] {
    AGC_IDLE,
    AGC_MUL_RE,
    AGC_MUL_IM,
    AGC_ROUND_IM,
    AGC_MAG,
    AGC_STEP,
    AGC_UPDATE
  } agc_state_e;

  function automatic logic signed [SAMPLE_W-1:0] round_sat(logic signed [PROD_W-1:0] value);
    logic signed [PROD_W-1:0] rounded;
    rounded = (value + PROD_W'(128)) >>> 8;
    if (rounded > PROD_W'(2047)) begin
      return SAMPLE_W'(2047);
    end else if (rounded < -PROD_W'(2048)) begin
      return SAMPLE_W'(-2048);
    end
    return rounded[SAMPLE_W-1:0];
  endfunction

  function automatic logic [MAG_W-1:0] magnitude(logic signed [SAMPLE_W-1:0] value);
    return value[SAMPLE_W-1] ? MAG_W'(-value) : MAG_W'(value);
  endfunction

  agc_state_e                   state;
  logic signed [  SAMPLE_W-1:0] sample_im;
  logic signed [    PART_W-1:0] product_high;
  logic signed [    PART_W-1:0] product_low;
  logic signed [    PROD_W-1:0] product;
  logic        [GAIN_ACC_W-1:0] gain_acc;
  logic        [     MAG_W-1:0] mag_est;
  logic signed [    STEP_W-1:0] gain_step;
  logic signed [GAIN_ACC_W+1:0] gain_next;
  logic        [     MAG_W-1:0] mag_re;
  logic        [     MAG_W-1:0] mag_im;
  logic signed [  SAMPLE_W-1:0] mul_operand;
  logic signed [    STEP_W-1:0] gain_step_q;

  assign gain = gain_acc[GAIN_ACC_W-1-:GAIN_W];
  assign product = (PROD_W'(product_high) <<< 6) + PROD_W'(product_low);
  assign in_ready = (state == AGC_IDLE) && !out_valid && enable;
  assign busy = (state != AGC_IDLE) || out_valid;
  assign mag_re = magnitude(out_sample.re);
  assign mag_im = magnitude(out_sample.im);

  // Error scaled by 2^8 then shifted right by the loop shift (floor)
  assign gain_step = (STEP_W'($signed(
      {1'b0, target}
  )) - STEP_W'($signed(
      {1'b0, mag_est}
  ))) <<< 8 >>> loop_shift;
  assign gain_next = $signed({2'b00, gain_acc}) + (GAIN_ACC_W + 2)'(gain_step_q);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state       <= AGC_IDLE;
      sample_im   <= '0;
      mul_operand <= '0;
      gain_step_q <= '0;
      product_high <= '0;
      product_low  <= '0;
      gain_acc    <= GAIN_UNITY;
      mag_est     <= '0;
      out_sample  <= '0;
      out_valid   <= 1'b0;
    end else if (!enable) begin
      state     <= AGC_IDLE;
      gain_acc  <= GAIN_UNITY;
      out_valid <= 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        out_valid <= 1'b0;
      end

      unique case (state)
        AGC_IDLE: begin
          if (in_valid && in_ready) begin
            sample_im   <= in_sample.im;
            mul_operand <= in_sample.re;
            state       <= AGC_MUL_RE;
          end
        end

        // One multiplier shared by I and Q, its operand from a register. The
        // product is split at bit 6 of the gain, and the two halves are added
        // inside the rounding of the next state, which keeps the multiply
        // alone in its stage.
        AGC_MUL_RE: begin
          product_high <= mul_operand * $signed({1'b0, gain[GAIN_W-1:6]});
          product_low  <= mul_operand * $signed({1'b0, gain[5:0]});
          mul_operand  <= sample_im;
          state        <= AGC_MUL_IM;
        end

        AGC_MUL_IM: begin
          out_sample.re <= round_sat(product);
          product_high  <= mul_operand * $signed({1'b0, gain[GAIN_W-1:6]});
          product_low   <= mul_operand * $signed({1'b0, gain[5:0]});
          state         <= AGC_ROUND_IM;
        end

        AGC_ROUND_IM: begin
          out_sample.im <= round_sat(product);
          state         <= AGC_MAG;
        end

        // Magnitude estimate max + min/2
        AGC_MAG: begin
          if (mag_re > mag_im) begin
            mag_est <= mag_re + (mag_im >> 1);
          end else begin
            mag_est <= mag_im + (mag_re >> 1);
          end
          out_valid <= 1'b1;
          state     <= AGC_STEP;
        end

        AGC_STEP: begin
          gain_step_q <= gain_step;
          state       <= AGC_UPDATE;
        end

        AGC_UPDATE: begin
          if (!freeze) begin
            if (gain_next < 0) begin
              gain_acc <= '0;
            end else if (gain_next > $signed({2'b00, GAIN_MAX})) begin
              gain_acc <= GAIN_MAX;
            end else begin
              gain_acc <= gain_next[GAIN_ACC_W-1:0];
            end
          end
          state <= AGC_IDLE;
        end

        default: state <= AGC_IDLE;
      endcase
    end
  end

endmodule
