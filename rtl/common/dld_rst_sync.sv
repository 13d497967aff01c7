// ============================================================================
// dld_rst_sync.sv : reset synchronizer wrapper
// ============================================================================

module dld_rst_sync #(
  parameter int unsigned STAGES = 2
) (
  input  logic clk,
  input  logic rst_n_in,
  output logic rst_n_out
);

  // Asserted asynchronously, released on the clock
  logic [STAGES-1:0] chain;

  always_ff @(posedge clk or negedge rst_n_in) begin
    if (!rst_n_in) begin
      chain <= '0;
    end else begin
      chain <= {chain[STAGES-2:0], 1'b1};
    end
  end

  assign rst_n_out = chain[STAGES-1];

endmodule
