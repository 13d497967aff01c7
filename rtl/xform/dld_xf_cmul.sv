// ============================================================================
// dld_xf_cmul.sv : constant product with rounding over two stages
// ============================================================================

module dld_xf_cmul
  import dld_xform_pkg::*;
#(
    parameter logic signed [COEF_W-1:0] COEF = '0
) (
    input  logic                     clk,
    input  logic                     first_en,
    input  logic                     second_en,
    input  logic signed [WIDE_W-1:0] value,
    output logic signed [WIDE_W-1:0] result
);

  localparam logic signed [8:0] COEF_HIGH = 9'($signed(COEF[COEF_W-1:8]));
  localparam logic signed [8:0] COEF_LOW = $signed({1'b0, COEF[7:0]});

  localparam int unsigned PART_W = WIDE_W + 9;

  logic signed [PART_W-1:0] high;
  logic signed [PART_W-1:0] low;

  // The product is split at bit 8 of the constant to keep one stage short,
  // and each half is held at its own width
  always_ff @(posedge clk) begin
    if (first_en) begin
      high <= PART_W'(value) * PART_W'(COEF_HIGH);
      low  <= PART_W'(value) * PART_W'(COEF_LOW);
    end
    if (second_en) begin
      result <= round_coef((PROD_W'(high) <<< 8) + PROD_W'(low));
    end
  end

endmodule
