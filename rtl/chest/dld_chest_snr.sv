// ============================================================================
// dld_chest_snr.sv : tap power and SNR in dB
// ============================================================================

module dld_chest_snr
  import dld_pkg::*;
(
    input  logic                    clk,
    input  logic                    rst_n,
    input  logic                    clear,
    input  logic                    tap_fire,
    input  logic signed [TAP_W-1:0] tap_re,
    input  logic signed [TAP_W-1:0] tap_im,
    input  logic                    finish,
    input  logic        [     15:0] noise_var,
    output logic        [     15:0] snr_db_q8,
    output logic        [     15:0] noise_start,
    output logic                    done
);

  localparam int unsigned POWER_W = 40;
  localparam int unsigned LOG_W = 14;
  localparam int unsigned DRAIN = 4;
  localparam logic [LOG_W-1:0] TAP_SCALE = LOG_W'(5 * 256);
  localparam logic [9:0] DB_PER_OCTAVE = 10'd771;
  localparam int unsigned START_SHIFT = 12;

  // Power pipeline: magnitudes, partial squares, accumulate
  logic                      abs_valid;
  logic        [  TAP_W-2:0] abs_re;
  logic        [  TAP_W-2:0] abs_im;
  logic                      part_valid;
  logic                      part_high;
  logic        [        7:0] byte_re;
  logic        [        7:0] byte_im;
  logic        [2*TAP_W-1:0] part_re;
  logic        [2*TAP_W-1:0] part_im;
  logic        [POWER_W-1:0] part_sum;
  logic        [POWER_W-1:0] power;

  // Log stages
  logic        [  DRAIN-1:0] drain;
  logic                      log_valid;
  logic        [  LOG_W-1:0] log_power;
  logic        [  LOG_W-1:0] log_noise;
  logic                      power_zero;
  logic                      noise_zero;
  logic                      diff_valid;
  logic signed [    LOG_W:0] log_diff;
  logic signed [ LOG_W+10:0] db_product;

  function automatic logic [TAP_W-2:0] magnitude(input logic signed [TAP_W-1:0] value);
    return value[TAP_W-1] ? (TAP_W - 1)'(-value) : (TAP_W - 1)'(value);
  endfunction

  // log2 in 8.8 format with a linear mantissa, for a value other than zero
  function automatic logic [LOG_W-1:0] log2_q8(input logic [POWER_W-1:0] value);
    logic [        5:0] msb;
    logic [POWER_W-1:0] normalized;
    msb = '0;
    for (int i = 0; i < POWER_W; i++) begin
      if (value[i]) begin
        msb = 6'(i);
      end
    end
    normalized = value << (6'(POWER_W - 1) - msb);
    return {msb, 8'(normalized >> (POWER_W - 9))};
  endfunction

  // Noise start: 2^-12 of the tap power, at least 1
  function automatic logic [15:0] start_value(input logic [POWER_W-START_SHIFT-1:0] value);
    if (value[POWER_W-START_SHIFT-1:16] != '0) begin
      return 16'hFFFF;
    end else if (value[15:0] == '0) begin
      return 16'd1;
    end
    return value[15:0];
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_valid  <= 1'b0;
      part_valid <= 1'b0;
      part_high  <= 1'b0;
    end else begin
      abs_valid  <= tap_fire && !clear;
      part_valid <= abs_valid && !clear;
      part_high  <= part_valid && !clear;
    end
  end

  // Each square takes two cycles on one multiplier, the low byte of the
  // magnitude and then its high bits. Taps are sent at least eight cycles
  // apart and held until the next, so the magnitude is the same in both
  // cycles, and the power is complete two cycles before the earliest read
  // of the start value.
  assign byte_re  = abs_valid ? abs_re[7:0] : 8'(abs_re[TAP_W-2:8]);
  assign byte_im  = abs_valid ? abs_im[7:0] : 8'(abs_im[TAP_W-2:8]);
  assign part_sum = POWER_W'(part_re) + POWER_W'(part_im);

  // The power is cleared with every tracking pass, ahead of the taps and of
  // every read of the power or the start value
  always_ff @(posedge clk) begin
    abs_re  <= magnitude(tap_re);
    abs_im  <= magnitude(tap_im);
    part_re <= (2 * TAP_W)'(abs_re) * (2 * TAP_W)'(byte_re);
    part_im <= (2 * TAP_W)'(abs_im) * (2 * TAP_W)'(byte_im);
    if (clear) begin
      power <= '0;
    end else if (part_valid) begin
      power <= power + part_sum;
    end else if (part_high) begin
      power <= power + (part_sum << 8);
    end
    noise_start <= start_value(power[POWER_W-1:START_SHIFT]);
  end

  // Logs once the last tap has passed the pipeline
  always_ff @(posedge clk) begin
    log_power  <= log2_q8(power);
    log_noise  <= log2_q8(POWER_W'(noise_var));
    power_zero <= (power == '0);
    noise_zero <= (noise_var == '0);
    log_diff   <= (LOG_W + 1)'(log_power) - (LOG_W + 1)'(TAP_SCALE) - (LOG_W + 1)'(log_noise);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain      <= '0;
      log_valid  <= 1'b0;
      diff_valid <= 1'b0;
      done       <= 1'b0;
      snr_db_q8  <= '0;
    end else begin
      drain      <= clear ? '0 : {drain[DRAIN-2:0], finish};
      log_valid  <= drain[DRAIN-1] && !clear;
      diff_valid <= log_valid && !clear;
      done       <= diff_valid && !clear;
      if (diff_valid && !clear) begin
        if (power_zero) begin
          snr_db_q8 <= '0;
        end else if (noise_zero) begin
          snr_db_q8 <= 16'hFFFF;
        end else if (db_product < 0) begin
          snr_db_q8 <= '0;
        end else if (db_product > (LOG_W + 11)'(32'hFFFF << 8)) begin
          snr_db_q8 <= 16'hFFFF;
        end else begin
          snr_db_q8 <= 16'(db_product >>> 8);
        end
      end
    end
  end

  assign db_product = (LOG_W + 11)'(log_diff) * $signed({1'b0, DB_PER_OCTAVE});

endmodule
