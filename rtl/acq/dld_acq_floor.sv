// ============================================================================
// dld_acq_floor.sv : first path floor at the present AGC gain
// ============================================================================

module dld_acq_floor #(
    parameter int unsigned SUM_W  = 22,
    parameter int unsigned GAIN_W = 12
) (
    input logic clk,
    input logic rst_n,

    // Search peak and the gain it was taken at
    input logic              peak_take,
    input logic [SUM_W-1:0]  peak_mag,
    input logic [GAIN_W-1:0] gain,

    output logic [SUM_W:0] floor_mag
);

  localparam int unsigned SQ_W = 2 * GAIN_W;
  localparam int unsigned MCAND_W = SUM_W + 3;
  localparam int unsigned ACC_W = MCAND_W + SQ_W;
  localparam int unsigned QUOT_W = SUM_W;
  localparam int unsigned DEN_W = SQ_W + 3;
  localparam int unsigned REM_W = DEN_W + 1;
  localparam int unsigned STEP_W = $clog2(SQ_W + 1);

  typedef enum logic [2:0] {
    FL_SQUARE_PEAK,
    FL_SQUARE_NOW,
    FL_MULTIPLY,
    FL_LIMIT,
    FL_DIVIDE,
    FL_ROUND
  } floor_phase_e;

  // ==========================================================================
  // Search peak
  // ==========================================================================
  logic [MCAND_W-1:0] peak_five;
  logic [ GAIN_W-1:0] peak_gain;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_five <= '0;
      peak_gain <= '0;
    end else if (peak_take) begin
      peak_five <= (MCAND_W'(peak_mag) << 2) + MCAND_W'(peak_mag);
      peak_gain <= gain;
    end
  end

  // ==========================================================================
  // Serial rounds
  // ==========================================================================
  // Each round forms ceil(5 M g^2 / (8 g0^2)) one bit a cycle in 75 cycles,
  // so the floor follows the gain within two results. A new peak restarts
  // the round.
  floor_phase_e               phase;
  logic         [ STEP_W-1:0] step;
  logic         [ GAIN_W-1:0] gain_held;
  logic         [ GAIN_W-1:0] square_src;
  logic         [   SQ_W-1:0] mplier;
  logic         [  ACC_W-1:0] acc;
  logic         [  ACC_W-1:0] acc_sum;
  logic         [MCAND_W-1:0] mcand;
  logic         [   SQ_W-1:0] peak_square;
  logic         [  DEN_W-1:0] den;
  logic         [  REM_W-1:0] rem;
  logic         [  REM_W-1:0] rem_shift;
  logic                       rem_fits;
  logic                       limit_hit;

  assign square_src = (phase == FL_SQUARE_PEAK) ? peak_gain : gain_held;
  assign mcand = (phase == FL_MULTIPLY) ? peak_five : MCAND_W'(square_src);
  assign acc_sum = (acc << 1) + (mplier[SQ_W-1] ? ACC_W'(mcand) : '0);

  assign den = {peak_square, 3'b000};
  assign rem_shift = {rem[REM_W-2:0], acc[QUOT_W-1]};
  assign rem_fits = (rem_shift >= REM_W'(den));
  assign limit_hit = (acc[ACC_W-1:QUOT_W] >= den);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      phase       <= FL_SQUARE_PEAK;
      step        <= '0;
      gain_held   <= '0;
      mplier      <= '0;
      acc         <= '0;
      peak_square <= '0;
      rem         <= '0;
      floor_mag   <= '1;
    end else if (peak_take) begin
      phase <= FL_SQUARE_PEAK;
      step  <= '0;
    end else begin
      step <= step + STEP_W'(1);

      unique case (phase)
        // Squares of both gains, multiplier bits taken MSB first
        FL_SQUARE_PEAK, FL_SQUARE_NOW: begin
          if (step == '0) begin
            acc    <= '0;
            mplier <= {square_src, GAIN_W'(0)};
          end else begin
            acc    <= acc_sum;
            mplier <= mplier << 1;
          end
          if (step == STEP_W'(GAIN_W)) begin
            step <= '0;
            if (phase == FL_SQUARE_PEAK) begin
              peak_square <= SQ_W'(acc_sum);
              gain_held   <= gain;
              phase       <= FL_SQUARE_NOW;
            end else begin
              phase <= FL_MULTIPLY;
            end
          end
        end

        // 5 M times the present square
        FL_MULTIPLY: begin
          if (step == '0) begin
            mplier <= SQ_W'(acc);
            acc    <= '0;
          end else begin
            acc    <= acc_sum;
            mplier <= mplier << 1;
          end
          if (step == STEP_W'(SQ_W)) begin
            step  <= '0;
            phase <= FL_LIMIT;
          end
        end

        // A quotient of more than SUM_W bits leaves the floor above every result
        FL_LIMIT: begin
          step <= '0;
          rem  <= REM_W'(acc[ACC_W-1:QUOT_W]);
          if (limit_hit) begin
            floor_mag <= '1;
            phase     <= FL_SQUARE_PEAK;
          end else begin
            phase <= FL_DIVIDE;
          end
        end

        // Restoring division, quotient bits shifted into the free low end
        FL_DIVIDE: begin
          rem <= rem_fits ? rem_shift - REM_W'(den) : rem_shift;
          acc <= {acc[ACC_W-2:0], rem_fits};
          if (step == STEP_W'(QUOT_W - 1)) begin
            step  <= '0;
            phase <= FL_ROUND;
          end
        end

        // Rounded up
        default: begin
          step      <= '0;
          floor_mag <= (SUM_W + 1)'(acc[QUOT_W-1:0]) + (SUM_W + 1)'(rem != '0);
          phase     <= FL_SQUARE_PEAK;
        end
      endcase
    end
  end

endmodule
