// ============================================================================
// dld_fdi_checker.sv : deinterleaver credits, reads and output stream
// ============================================================================

module dld_fdi_checker
  import dld_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input dld_tbl_req_t          tbl_req,
    input logic           [31:0] fdi_ctrl_tbl_rdata,
    input logic                  fdi_xf_rd_en,
    input dld_body_addr_t        fdi_xf_rd_addr,
    input logic           [ 5:0] outstanding,
    input logic                  fdi_tdi_valid,
    input logic                  tdi_fdi_ready,
    input dld_eq_tdi_t           fdi_tdi_data,
    input logic                  fdi_eq_ready
);

  default clocking cb @(posedge clk);
  endclocking

  // Failed assertions, read by the testbench at the end of each test
  int unsigned failures = 0;

  // No transfer is accepted in reset
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !fdi_eq_ready)
  else begin
    $error("%m: %s failed", "a_no_ready_in_reset");
    failures++;
  end

  default disable iff (!rst_n); a_credit_limit :
  assert property (outstanding <= 6'd32)
  else begin
    $error("%m: %s failed", "a_credit_limit");
    failures++;
  end
  a_read_in_range :
  assert property (fdi_xf_rd_en |-> fdi_xf_rd_addr < BODY_ADDR_W'(BODY_LEN))
  else begin
    $error("%m: %s failed", "a_read_in_range");
    failures++;
  end
  a_tdi_hold :
  assert property (fdi_tdi_valid && !tdi_fdi_ready |=> fdi_tdi_valid && $stable(fdi_tdi_data))
  else begin
    $error("%m: %s failed", "a_tdi_hold");
    failures++;
  end
  a_tbl_quiet :
  assert property (fdi_ctrl_tbl_rdata != '0 |-> $past(
      tbl_req.valid && !tbl_req.write
                                      && tbl_req.sel inside {TBL_PERM0, TBL_PERM1, TBL_PERM2,
                                                             TBL_PERM3},
      2
  ))
  else begin
    $error("%m: %s failed", "a_tbl_quiet");
    failures++;
  end

endmodule
