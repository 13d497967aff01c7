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

  logic signed [PROD_W-1:0] high;
  logic signed [PROD_W-1:0] low;

  // The product is split at bit 8 of the constant to keep one stage short
  always_ff @(posedge clk) begin
    if (first_en) begin
      high <= PROD_W'(value) * PROD_W'(COEF_HIGH);
      low  <= PROD_W'(value) * PROD_W'(COEF_LOW);
    end
    if (second_en) begin
      result <= round_coef((high <<< 8) + low);
    end
  end

endmodule
