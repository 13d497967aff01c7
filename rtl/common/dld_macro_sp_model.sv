// ============================================================================
// dld_macro_sp_model.sv : behaviour of a one-port RAM macro
// ============================================================================

module dld_macro_sp_model #(
    parameter  int unsigned DEPTH  = 256,
    parameter  int unsigned BITS   = 32,
    localparam int unsigned ADDR_W = $clog2(DEPTH)
) (
  input  logic              clk,
  input  logic              ce_in,
  input  logic              we_in,
  input  logic [ADDR_W-1:0] addr_in,
  input  logic [  BITS-1:0] wd_in,
  output logic [  BITS-1:0] rd_out
);

  logic [BITS-1:0] mem[DEPTH];

  // A write or an idle cycle leaves rd_out as it was. The wrappers take the
  // output latch of the macro for granted instead of adding flops.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem[addr_in] <= wd_in;
      end else begin
        rd_out <= mem[addr_in];
      end
    end
  end

endmodule
