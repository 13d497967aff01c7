// ============================================================================
// dld_eq_frame.sv : equalizer frame and pass constants
// ============================================================================

module dld_eq_frame
  import dld_pkg::*;
#(
    parameter bit SMALL = 1'b0,
    localparam int unsigned H_W     = 12,
    localparam int unsigned POW_W   = 2 * H_W,
    localparam int unsigned LEAD_W  = $clog2(POW_W + 1),
    localparam int unsigned HEXP_W  = EXP_W + 1,
    localparam int unsigned SHIFT_W = 8,
    localparam int unsigned NOISE_W = 16
) (
    input logic clk,
    input logic rst_n,

    // Step pulses taken, frame tags and levels
    input dld_cfg_rx_t                     cfg_rx,
    input logic                            output_take,
    input logic                            pass_take,
    input logic                            pass_slice,
    input dld_ring_frame_t                 frame,
    input logic            [  NOISE_W-1:0] chest_eq_noise_var,
    input dld_exp_t                        xf_eq_result_exp,
    input logic signed     [ HEXP_W-1:0]   h_exp,

    // Constants of the carrier pipeline
    output logic        [  POW_W-1:0] noise_mant,
    output logic        [ LEAD_W-1:0] noise_lead,
    output logic                      noise_zero,
    output logic signed [SHIFT_W-1:0] exp_offset,

    // Output step
    output logic           single,
    output logic           frame_lost,
    output logic           frame_disc,
    output logic           auto_mode,
    output dld_data_mode_t manual_mode,
    output dld_frame_num_t last_frame_num
);

  localparam int unsigned NOISE_FRAC = 0;
  localparam int unsigned EXP_BIAS = 9;

  logic        [NOISE_W-1:0] noise_var;
  logic signed [   HEXP_W:0] noise_shift;
  logic                      single_take;
  logic                      have_frame;

  function automatic logic [POW_W-1:0] shift_noise(input logic [NOISE_W-1:0] value,
                                                   input logic signed [HEXP_W:0] shift);
    logic [NOISE_W+POW_W-1:0] wide;
    if (shift >= 0) begin
      if (shift >= (HEXP_W + 1)'(POW_W)) begin
        wide = (value == '0) ? '0 : '1;
      end else begin
        wide = (NOISE_W + POW_W)'(value) << shift;
      end
    end else begin
      wide = (NOISE_W + POW_W)'(value) >> (-shift);
    end
    if (wide > (NOISE_W + POW_W)'(2 ** POW_W - 1)) begin
      shift_noise = '1;
    end else begin
      shift_noise = POW_W'(wide);
    end
  endfunction

  function automatic logic [LEAD_W-1:0] lead_one(input logic [POW_W-1:0] value);
    lead_one = '0;
    for (int i = 0; i < POW_W; i++) begin
      if (value[i]) begin
        lead_one = LEAD_W'(i);
      end
    end
  endfunction

  // ==========================================================================
  // Carrier mode of the output step and the slice pass
  // ==========================================================================
  assign single_take = !SMALL && (output_take || (pass_take && pass_slice))
                    && (frame.mode.carrier == CARRIER_SINGLE);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      single <= 1'b0;
    end else if (output_take || pass_take) begin
      single <= single_take;
    end
  end

  // ==========================================================================
  // Noise, exponent fold and frame tags
  // ==========================================================================
  // The constants are read only in the step or pass that loaded them
  always_ff @(posedge clk) begin
    if (output_take || pass_take) begin
      noise_var   <= chest_eq_noise_var;
      noise_shift <= -(HEXP_W + 1)'(NOISE_FRAC) - ((HEXP_W + 1)'(h_exp) <<< 1);
      exp_offset  <= SHIFT_W'(xf_eq_result_exp) - SHIFT_W'(h_exp) + SHIFT_W'(EXP_BIAS);
    end

    // A single-carrier output or slice pass runs the carrier arithmetic
    // with H = 1, no noise and eH = 0
    if (single_take) begin
      noise_var   <= '0;
      noise_shift <= '0;
      exp_offset  <= SHIFT_W'(xf_eq_result_exp) + SHIFT_W'(EXP_BIAS);
    end
    if (output_take) begin
      last_frame_num <= frame.frame_num;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_lost  <= 1'b0;
      frame_disc  <= 1'b0;
      auto_mode   <= 1'b0;
      manual_mode <= '0;
      have_frame  <= 1'b0;
    end else begin
      if (!cfg_rx.rx_enable) begin
        have_frame <= 1'b0;
      end
      if (output_take) begin
        frame_lost  <= frame.lost;
        frame_disc  <= !have_frame || (frame.frame_num != last_frame_num + 1'b1);
        auto_mode   <= cfg_rx.auto_mode;
        manual_mode <= frame.mode;
        have_frame  <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    noise_mant <= shift_noise(noise_var, noise_shift);
    noise_lead <= lead_one(noise_mant);
    noise_zero <= (noise_mant == '0);
  end

  logic unused_ok;
  assign unused_ok = ^{cfg_rx.hdr_auto, cfg_rx.hdr_forced, cfg_rx.two_iter, cfg_rx.mode,
                       frame.two_iter, frame.hdr_base, frame.next_base, frame.hdr_mode};

endmodule
