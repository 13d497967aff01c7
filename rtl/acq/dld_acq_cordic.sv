// ============================================================================
// dld_acq_cordic.sv : vectoring CORDIC for correlation angles
// ============================================================================

module dld_acq_cordic #(
    parameter int unsigned IN_W = 22
) (
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   start,
    input  logic signed [IN_W-1:0] in_re,
    input  logic signed [IN_W-1:0] in_im,
    output logic                   done,
    output logic signed [    23:0] angle
);

  localparam int unsigned ITERATIONS = 16;
  localparam int unsigned WORK_W = IN_W + 3;

  // atan(2^-i) in turns times 2^24
  localparam logic [23:0] ATAN[ITERATIONS] = '{
      24'd2097152,
      24'd1238021,
      24'd654136,
      24'd332050,
      24'd166669,
      24'd83416,
      24'd41718,
      24'd20860,
      24'd10430,
      24'd5215,
      24'd2608,
      24'd1304,
      24'd652,
      24'd326,
      24'd163,
      24'd81
  };

  logic                     running;
  logic                     shifted;
  logic        [       3:0] step;
  logic signed [WORK_W-1:0] x;
  logic signed [WORK_W-1:0] y;
  logic signed [WORK_W-1:0] x_shift;
  logic signed [WORK_W-1:0] y_shift;
  logic signed [      23:0] z;
  logic        [      23:0] atan_step;
  logic        [      23:0] atan_q;

  always_comb begin
    atan_step = '0;
    for (int i = 0; i < ITERATIONS; i++) begin
      if (step == 4'(i)) begin
        atan_step = ATAN[i];
      end
    end
  end

  // The angle holds from done until the next start
  assign angle = z;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      shifted <= 1'b0;
      step    <= '0;
      x       <= '0;
      y       <= '0;
      x_shift <= '0;
      y_shift <= '0;
      atan_q  <= '0;
      z       <= '0;
      done    <= 1'b0;
    end else begin
      done <= 1'b0;

      // Left half-plane inputs are turned by half a turn first
      if (start) begin
        running <= 1'b1;
        shifted <= 1'b0;
        step    <= '0;
        if (in_re < 0) begin
          x <= -WORK_W'(in_re);
          y <= -WORK_W'(in_im);
          z <= 24'sh800000;
        end else begin
          x <= WORK_W'(in_re);
          y <= WORK_W'(in_im);
          z <= '0;
        end
      end else if (running && !shifted) begin
        // Each step takes two cycles, so the variable shift and the angle
        // lookup sit in a stage ahead of the adders
        x_shift <= x >>> step;
        y_shift <= y >>> step;
        atan_q  <= atan_step;
        shifted <= 1'b1;
      end else if (running) begin
        if (y >= 0) begin
          x <= x + y_shift;
          y <= y - x_shift;
          z <= z + $signed(atan_q);
        end else begin
          x <= x - y_shift;
          y <= y + x_shift;
          z <= z - $signed(atan_q);
        end
        shifted <= 1'b0;
        step    <= step + 4'd1;
        if (step == 4'(ITERATIONS - 1)) begin
          running <= 1'b0;
          done    <= 1'b1;
        end
      end
    end
  end

endmodule
