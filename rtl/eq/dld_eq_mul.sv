// ============================================================================
// dld_eq_mul.sv : two-stage signed multiplier
// ============================================================================

module dld_eq_mul #(
    parameter  int unsigned A_W  = 16,
    parameter  int unsigned B_W  = 12,
    localparam int unsigned P_W  = A_W + B_W,
    localparam int unsigned LO_W = B_W / 2,
    localparam int unsigned HI_W = B_W - LO_W
) (
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  in_valid,
    input  logic signed [A_W-1:0] a,
    input  logic signed [B_W-1:0] b,
    output logic signed [P_W-1:0] product
);

  // The multiplier is split on b into two partial products so that each
  // stage holds less than one 12 x 12 multiply.
  logic signed [  A_W+LO_W:0] low_partial;
  logic signed [A_W+HI_W-1:0] high_partial;
  logic                       mid_valid;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      low_partial  <= a * $signed({1'b0, b[LO_W-1:0]});
      high_partial <= a * $signed(b[B_W-1:LO_W]);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mid_valid <= 1'b0;
    end else begin
      mid_valid <= in_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (mid_valid) begin
      product <= (P_W'(high_partial) <<< LO_W) + P_W'(low_partial);
    end
  end

endmodule
