// ============================================================================
// dld_fe_cdc_checker.sv : tuner FIFO pointer and overflow assertions
// ============================================================================

module dld_fe_cdc_checker (
    input logic       clk,
    input logic       adc_clk,
    input logic       wr_rst_n,
    input logic       rd_rst_n,
    input logic       adc_valid,
    input logic       full,
    input logic       empty,
    input logic       out_valid,
    input logic       out_ready,
    input logic       overflow_toggle,
    input logic [4:0] wr_gray,
    input logic [4:0] rd_gray
);

  // Failures are counted so that the testbench can fail the test on them
  int unsigned failures = 0;

  overflow_flagged :
  assert property (@(posedge adc_clk) disable iff (!wr_rst_n)
    adc_valid && full |=> overflow_toggle != $past(
      overflow_toggle
  ))
  else begin
    failures++;
    $error("overflow_flagged");
  end

  write_gray_step :
  assert property (@(posedge adc_clk) disable iff (!wr_rst_n) $countones(
      wr_gray ^ $past(wr_gray)
  ) <= 1)
  else begin
    failures++;
    $error("write_gray_step");
  end

  read_gray_step :
  assert property (@(posedge clk) disable iff (!rd_rst_n) $countones(rd_gray ^ $past(rd_gray)) <= 1)
  else begin
    failures++;
    $error("read_gray_step");
  end

  no_pop_when_empty :
  assert property (@(posedge clk) disable iff (!rd_rst_n) out_valid && out_ready |-> !empty)
  else begin
    failures++;
    $error("no_pop_when_empty");
  end

endmodule
