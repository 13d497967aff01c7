// ============================================================================
// dld_acq_corr_checker.sv : correlator valid-term assertion
// ============================================================================

module dld_acq_corr_checker #(
    parameter  int unsigned WINDOW = 512,
    parameter  int unsigned LANES  = 8,
    localparam int unsigned ROW_W  = $clog2(WINDOW / LANES)
) (
    input logic             clk,
    input logic             rst_n,
    input logic             clear,
    input logic             ref_load,
    input logic             long_core,
    input logic             ref_turn,
    input logic             row_read,
    input logic [ROW_W-1:0] row,
    input logic [LANES-1:0] row_valid
);

  // Failures are counted so that the testbench can fail the test on them
  int unsigned failures = 0;

  // ==========================================================================
  // Reference rotation of the valid terms
  // ==========================================================================
  // Position j holds term (j + L - 1) mod WINDOW at the load and turns with
  // the signs, as the correlator's sign rotation does
  function automatic logic [WINDOW-1:0] loaded_valid(logic long);
    int unsigned       length;
    int unsigned       k;
    logic [WINDOW-1:0] valid;
    length = long ? WINDOW - 1 : 255;
    for (int j = 0; j < WINDOW; j++) begin
      k        = (j + length - 1) % WINDOW;
      valid[j] = (k >= 1) && (k < length);
    end
    return valid;
  endfunction

  logic [WINDOW-1:0] valid_rot;
  logic [ LANES-1:0] expected_valid;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_rot <= '0;
    end else if (clear) begin
      if (ref_load) begin
        valid_rot <= loaded_valid(long_core);
      end
    end else if (ref_turn) begin
      valid_rot <= {valid_rot[WINDOW-2:0], valid_rot[WINDOW-1]};
    end
  end

  assign expected_valid = valid_rot[LANES*row+:LANES];

`ifdef DLD_IMMEDIATE_CHECKS
  // ==========================================================================
  // Clocked immediate form
  // ==========================================================================
  always @(posedge clk) begin
    if (rst_n) begin
      valid_terms_match :
      assert (!row_read || row_valid == expected_valid)
      else begin
        failures++;
        $error("valid_terms_match");
      end
    end
  end

`else
  // The valid terms that the correlator derives from the core length and its
  // turn count match the rotation loaded with the reference
  valid_terms_match :
  assert property (@(posedge clk) disable iff (!rst_n) row_read |-> row_valid == expected_valid)
  else begin
    failures++;
    $error("valid_terms_match");
  end

`endif

endmodule
