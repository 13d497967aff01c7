// ============================================================================
// dld_eq_recip_checker.sv : reciprocal latency and valid chain
// ============================================================================

module dld_eq_recip_checker #(
    parameter int unsigned STAGES = 7
) (
    input logic clk,
    input logic rst_n,
    input logic in_valid,
    input logic out_valid
);

  default clocking cb @(posedge clk);
  endclocking

  // Failed assertions, read by the testbench at the end of each test
  int unsigned failures = 0;

  default disable iff (!rst_n);

  // Operands seen since reset, STAGES cycles back. The history is kept here
  // rather than with $past, which would reach into the cycles before reset.
  logic [STAGES-1:0] in_history;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) in_history <= '0;
    else in_history <= {in_history[STAGES-2:0], in_valid};
  end

  // Every result follows its operand by exactly STAGES cycles, and none
  // appears without one, also in the first cycles after reset
  a_latency :
  assert property (out_valid == in_history[STAGES-1])
  else begin
    $error("%m: %s failed", "a_latency");
    failures++;
  end

endmodule
