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

`ifdef DLD_IMMEDIATE_CHECKS
  // ==========================================================================
  // Clocked immediate form
  // ==========================================================================
  // The compiled simulator runs concurrent assertions only in its slower form,
  // so long runs build these checks of the same properties instead. The *_last
  // registers follow every edge of their clock, in reset too, as $past does.
  logic       overflow_pending;
  logic       toggle_last;
  logic [4:0] wr_gray_last;
  logic [4:0] rd_gray_last;

  always @(posedge adc_clk) begin
    toggle_last  <= overflow_toggle;
    wr_gray_last <= wr_gray;
  end

  always @(posedge clk) begin
    rd_gray_last <= rd_gray;
  end

  always @(posedge adc_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      overflow_pending <= 1'b0;
    end else begin
      overflow_pending <= adc_valid && full;

      overflow_flagged :
      assert (!overflow_pending || overflow_toggle != toggle_last)
      else begin
        failures++;
        $error("overflow_flagged");
      end

      write_gray_step :
      assert ($countones(wr_gray ^ wr_gray_last) <= 1)
      else begin
        failures++;
        $error("write_gray_step");
      end
    end
  end

  always @(posedge clk) begin
    if (rd_rst_n) begin
      read_gray_step :
      assert ($countones(rd_gray ^ rd_gray_last) <= 1)
      else begin
        failures++;
        $error("read_gray_step");
      end

      no_pop_when_empty :
      assert (!(out_valid && out_ready) || !empty)
      else begin
        failures++;
        $error("no_pop_when_empty");
      end
    end
  end

`else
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

`endif

endmodule
