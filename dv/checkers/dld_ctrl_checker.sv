// ============================================================================
// dld_ctrl_checker.sv : APB slave, table bus and interrupt assertions
// ============================================================================

module dld_ctrl_checker
  import dld_pkg::*;
(
    input logic                                     clk,
    input logic                                     rst_n,
    input logic                                     psel,
    input logic                                     penable,
    input logic                                     pwrite,
    input logic                                     pready,
    input logic         [           APB_DATA_W-1:0] prdata,
    input logic                                     pslverr,
    input dld_tbl_req_t                             ctrl_all_tbl_req,
    input logic                                     tbl_open,
    input logic                                     irq,
    input logic         [dld_ctrl_pkg::IRQ_NUM-1:0] irq_status_q,
    input logic         [dld_ctrl_pkg::IRQ_NUM-1:0] irq_enable_q,
    input logic                                     clear_one_q,
    input logic         [                      4:0] clear_index_q
);

  // The testbench reads this count, because the simulator reports a failed
  // assertion only in its log under cocotb
  int unsigned fail_count;

  initial fail_count = 0;

  // ==========================================================================
  // APB slave
  // ==========================================================================
  pready_in_access :
  assert property (@(posedge clk) disable iff (!rst_n) pready |-> psel && penable)
  else begin
    fail_count++;
    $error("%m failed");
  end

  pready_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) pready |=> !pready)
  else begin
    fail_count++;
    $error("%m failed");
  end

  pslverr_with_pready :
  assert property (@(posedge clk) disable iff (!rst_n) pslverr |-> pready)
  else begin
    fail_count++;
    $error("%m failed");
  end

  prdata_zero_unless_read :
  assert property (@(posedge clk) disable iff (!rst_n)
    (!pready || pwrite || pslverr) |-> (prdata == '0))
  else begin
    fail_count++;
    $error("%m failed");
  end

  no_pready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !pready && !ctrl_all_tbl_req.valid)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // ==========================================================================
  // Table bus
  // ==========================================================================
  tbl_req_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_all_tbl_req.valid |=> !ctrl_all_tbl_req.valid)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // The request follows the accepted access by one cycle
  tbl_req_only_stopped :
  assert property (@(posedge clk) disable iff (!rst_n) ctrl_all_tbl_req.valid |-> $past(tbl_open))
  else begin
    fail_count++;
    $error("%m failed");
  end

  tbl_req_region :
  assert property (@(posedge clk) disable iff (!rst_n)
    ctrl_all_tbl_req.valid |-> (ctrl_all_tbl_req.sel != TBL_NONE) &&
                               (ctrl_all_tbl_req.sel <= TBL_OUTER))
  else begin
    fail_count++;
    $error("%m failed");
  end

  // ==========================================================================
  // Interrupt
  // ==========================================================================
  irq_follows_status :
  assert property (@(posedge clk) disable iff (!rst_n) irq == $past(|(irq_status_q & irq_enable_q)))
  else begin
    fail_count++;
    $error("%m failed");
  end

  // ==========================================================================
  // Counters
  // ==========================================================================
  // A registered clear of one counter names a counter that exists
  clear_names_counter :
  assert property (@(posedge clk) disable iff (!rst_n)
    clear_one_q |-> (clear_index_q < 5'(dld_ctrl_pkg::CNT_NUM)))
  else begin
    fail_count++;
    $error("%m failed");
  end

endmodule
