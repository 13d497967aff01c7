// ============================================================================
// dld_acq_path_checker.sv : first-path check latency assertion
// ============================================================================

module dld_acq_path_checker (
    input logic       clk,
    input logic       rst_n,
    input logic       path_clear,
    input logic       corr_valid,
    input logic [1:0] path_state,
    input logic [1:0] path_count,
    input logic       check_done
);

  localparam logic [1:0] STATE_WAIT = 2'd2;

  // Failures are counted so that the testbench can fail the test on them
  int unsigned failures = 0;

  logic verdict;

  assign verdict = !path_clear && corr_valid && (path_state == STATE_WAIT) && (path_count == 2'd1);

`ifdef DLD_IMMEDIATE_CHECKS
  // ==========================================================================
  // Clocked immediate form
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      check_done_at_verdict :
      assert (!verdict || check_done)
      else begin
        failures++;
        $error("check_done_at_verdict");
      end
    end
  end

`else
  check_done_at_verdict :
  assert property (@(posedge clk) disable iff (!rst_n) verdict |-> check_done)
  else begin
    failures++;
    $error("check_done_at_verdict");
  end

`endif

endmodule
