// ============================================================================
// dld_acq_burst.sv : burst detector holding the loops and AGC
// ============================================================================

module dld_acq_burst
  import dld_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,
    input logic frame_sync,
    input logic hdr_near,

    input logic        fe_acq_valid,
    input dld_fe_acq_t fe_acq_data,

    output logic burst_hold
);

  localparam int unsigned MAG_W = SAMPLE_W + 1;
  localparam int unsigned SHORT_SHIFT = 6;
  localparam int unsigned LONG_SHIFT = 10;
  localparam int unsigned SHORT_W = MAG_W + SHORT_SHIFT;
  localparam int unsigned LONG_W = MAG_W + LONG_SHIFT;
  localparam int unsigned HOLD_W = 13;

  logic                sample_s0;
  logic                sample_s1;
  logic                sample_s2;
  logic [   MAG_W-1:0] magnitude_s1;
  logic [SAMPLE_W-1:0] abs_re;
  logic [SAMPLE_W-1:0] abs_im;
  logic [ SHORT_W-1:0] short_sum;
  logic [  LONG_W-1:0] long_sum;
  logic [  HOLD_W-1:0] hold_count;
  logic                hold_full;
  logic [  LONG_W+1:0] short_scaled;
  logic [  LONG_W+1:0] long_scaled;

  assign sample_s0 = enable && fe_acq_valid && fe_acq_data.on_time;
  assign abs_re = fe_acq_data.sample.re[SAMPLE_W-1] ? SAMPLE_W'(-fe_acq_data.sample.re) :
      SAMPLE_W'(fe_acq_data.sample.re);
  assign abs_im = fe_acq_data.sample.im[SAMPLE_W-1] ? SAMPLE_W'(-fe_acq_data.sample.im) :
      SAMPLE_W'(fe_acq_data.sample.im);
  assign hold_full = (hold_count == '1);

  // 32 S >= 3 R compares the means at a ratio of 1.5
  assign short_scaled = (LONG_W + 2)'(short_sum) << (LONG_SHIFT - SHORT_SHIFT + 1);
  assign long_scaled = ((LONG_W + 2)'(long_sum) << 1) + (LONG_W + 2)'(long_sum);

  // A hold that lasts 8,192 symbols away from headers is a change of level
  // rather than a burst, so the long average is reloaded from the short one
  // and the hold ends.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sample_s1    <= 1'b0;
      sample_s2    <= 1'b0;
      magnitude_s1 <= '0;
      short_sum    <= '0;
      long_sum     <= '0;
      hold_count   <= '0;
      burst_hold   <= 1'b0;
    end else if (!enable) begin
      sample_s1  <= 1'b0;
      sample_s2  <= 1'b0;
      short_sum  <= '0;
      long_sum   <= '0;
      hold_count <= '0;
      burst_hold <= 1'b0;
    end else begin
      // Magnitude estimate max + min/2 of each on-time sample
      sample_s1 <= sample_s0;
      if (sample_s0) begin
        magnitude_s1 <= (abs_re > abs_im) ? MAG_W'(abs_re) + MAG_W'(abs_im >> 1) :
            MAG_W'(abs_im) + MAG_W'(abs_re >> 1);
      end

      // Averages over 64 and 1,024 symbols. Near a header the long one and
      // the hold are kept, because the header lies 3 dB above the body.
      sample_s2 <= sample_s1;
      if (sample_s1) begin
        short_sum <= short_sum - (short_sum >> SHORT_SHIFT) + SHORT_W'(magnitude_s1);
        if (!hdr_near && burst_hold && hold_full) begin
          long_sum   <= LONG_W'(short_sum) << (LONG_SHIFT - SHORT_SHIFT);
          hold_count <= '0;
        end else if (!hdr_near && burst_hold) begin
          hold_count <= hold_count + HOLD_W'(1);
        end else if (!hdr_near) begin
          long_sum   <= long_sum - (long_sum >> LONG_SHIFT) + LONG_W'(magnitude_s1);
          hold_count <= '0;
        end
      end

      // Short mean at least 1.5 times the long mean
      if (sample_s2 && !hdr_near) begin
        burst_hold <= frame_sync && (short_scaled >= long_scaled);
      end
      if (!frame_sync) begin
        burst_hold <= 1'b0;
      end
    end
  end

endmodule
