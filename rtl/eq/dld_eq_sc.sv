// ============================================================================
// dld_eq_sc.sv : single-carrier frame CSI from the MMSE weights
// ============================================================================

module dld_eq_sc
  import dld_pkg::*;
#(
    localparam int unsigned POW_W    = 24,
    localparam int unsigned LEAD_W   = $clog2(POW_W + 1),
    localparam int unsigned RECIP_W  = 12,
    localparam int unsigned MANT_W   = 12,
    localparam int unsigned SHARE_W  = 19,
    localparam int unsigned TOTAL_W  = 32
) (
    input logic clk,
    input logic rst_n,

    // Multiply-by-W pass
    input logic pass_start,
    input logic pass_done,

    // Frame constants and the carrier pipeline's reciprocal
    input logic [ POW_W-1:0] noise_mant,
    input logic [LEAD_W-1:0] noise_lead,
    input logic [LEAD_W-1:0] denom_lead,
    input logic              recip_valid,
    input logic [RECIP_W-1:0] recip,

    output logic [CSI_W-1:0] frame_csi
);

  localparam int unsigned SHARE_BITS = 18;
  localparam int unsigned LEAD_DELAY = 6;
  localparam int unsigned PROD_W = MANT_W + RECIP_W;
  localparam int unsigned AMOUNT_W = LEAD_W + 2;
  localparam int unsigned CSI_MAX = 2 ** CSI_W - 1;
  localparam logic [TOTAL_W-1:0] SHARE_FULL = TOTAL_W'(BODY_LEN) << SHARE_BITS;

  function automatic logic [5:0] lead_one(input logic [TOTAL_W-1:0] value);
    lead_one = '0;
    for (int i = 0; i < TOTAL_W; i++) begin
      if (value[i]) begin
        lead_one = 6'(i);
      end
    end
  endfunction

  // ==========================================================================
  // Noise mantissa to 12 bits, a frame constant
  // ==========================================================================
  logic [MANT_W-1:0] noise_top;

  always_ff @(posedge clk) begin
    if (noise_lead >= LEAD_W'(MANT_W - 1)) begin
      noise_top <= MANT_W'(noise_mant >> (noise_lead - LEAD_W'(MANT_W - 1)));
    end else begin
      noise_top <= MANT_W'(noise_mant << (LEAD_W'(MANT_W - 1) - noise_lead));
    end
  end

  // ==========================================================================
  // Noise share of each carrier, in units of 2^-18
  // ==========================================================================
  // The shift is never negative, because the noise is part of the
  // denominator and its leading one cannot lie above the denominator's.
  // The leading one of the denominator leaves the reciprocal six cycles
  // before the reciprocal itself, and the carrier pipeline never stalls.
  logic [LEAD_W-1:0] lead_pipe[LEAD_DELAY];

  always_ff @(posedge clk) begin
    lead_pipe[0] <= denom_lead;
    for (int s = 1; s < LEAD_DELAY; s++) begin
      lead_pipe[s] <= lead_pipe[s-1];
    end
  end

  logic                       counting;
  logic                       product_valid;
  logic                       share_valid;
  logic        [  PROD_W-1:0] product;
  logic        [AMOUNT_W-1:0] amount;
  logic        [ SHARE_W-1:0] share;
  logic        [ TOTAL_W-1:0] total;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      counting      <= 1'b0;
      product_valid <= 1'b0;
      share_valid   <= 1'b0;
    end else begin
      if (pass_start) begin
        counting <= 1'b1;
      end else if (pass_done) begin
        counting <= 1'b0;
      end
      product_valid <= recip_valid && counting;
      share_valid   <= product_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (recip_valid) begin
      product <= PROD_W'(noise_top) * PROD_W'(recip);
      amount  <= AMOUNT_W'(lead_pipe[LEAD_DELAY-1]) + AMOUNT_W'(22 - SHARE_BITS)
               - AMOUNT_W'(noise_lead);
    end
    if (product_valid) begin
      if (amount >= AMOUNT_W'(PROD_W)) begin
        share <= '0;
      end else begin
        share <= SHARE_W'(product >> amount);
      end
    end
  end

  // The CSI is taken only from a total cleared at its own pass start
  always_ff @(posedge clk) begin
    if (pass_start) begin
      total <= '0;
    end else if (share_valid) begin
      total <= total + TOTAL_W'(share);
    end
  end

  // ==========================================================================
  // CSI at the end of the pass
  // ==========================================================================
  logic                      done_r1;
  logic                      total_zero_r1;
  logic                      signal_pos_r1;
  logic        [        5:0] total_lead_r1;
  logic        [        5:0] signal_lead_r1;
  logic        [TOTAL_W-1:0] signal;
  logic signed [        6:0] csi_diff;

  assign signal   = SHARE_FULL - total;
  assign csi_diff = $signed({1'b0, signal_lead_r1}) - $signed({1'b0, total_lead_r1});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_r1   <= 1'b0;
      frame_csi <= '0;
    end else begin
      done_r1 <= pass_done && counting;
      if (done_r1) begin
        if (total_zero_r1) begin
          frame_csi <= CSI_W'(CSI_MAX);
        end else if (!signal_pos_r1 || csi_diff < 0) begin
          frame_csi <= '0;
        end else if (csi_diff > 7'(CSI_MAX)) begin
          frame_csi <= CSI_W'(CSI_MAX);
        end else begin
          frame_csi <= CSI_W'(csi_diff);
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (pass_done) begin
      total_zero_r1  <= (total == '0);
      signal_pos_r1  <= (total < SHARE_FULL);
      total_lead_r1  <= lead_one(total);
      signal_lead_r1 <= lead_one(signal);
    end
  end

endmodule
