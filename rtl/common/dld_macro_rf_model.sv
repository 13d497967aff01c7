// ============================================================================
// dld_macro_rf_model.sv : behaviour of a two-port register-file macro
// ============================================================================

module dld_macro_rf_model #(
    parameter  int unsigned DEPTH  = 64,
    parameter  int unsigned BITS   = 64,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              wclk,
  input  logic              wen_in,
  input  logic [ADDR_W-1:0] waddr_in,
  input  logic [  BITS-1:0] wdata_in,
  input  logic [  BITS-1:0] wmask_in,
  input  logic              rclk,
  input  logic              ren_in,
  input  logic [ADDR_W-1:0] raddr_in,
  output logic [  BITS-1:0] rdata_out
);

  logic [BITS-1:0] mem[DEPTH];

  // Write under mask
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      for (int unsigned bit_index = 0; bit_index < BITS; bit_index++) begin
        if (wmask_in[bit_index]) begin
          mem[waddr_in][bit_index] <= wdata_in[bit_index];
        end
      end
    end
  end

  // Read, old word on a same-address write
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem[raddr_in];
    end
  end

endmodule
