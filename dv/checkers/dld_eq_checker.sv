// ============================================================================
// dld_eq_checker.sv : equalizer handshakes, buffer and step rules
// ============================================================================

module dld_eq_checker
  import dld_pkg::*;
(
    input logic                clk,
    input logic                rst_n,
    input dld_tbl_req_t        tbl_req,
    input logic         [31:0] eq_ctrl_tbl_rdata,
    input logic                fseq_eq_step_valid,
    input logic                eq_fseq_done,
    input logic                h_read_active,
    input logic                eq_xf_rd_en,
    input dld_body_addr_t      eq_xf_rd_addr,
    input logic                output_active,
    input logic                rmw_active,
    input logic                fdi_eq_valid,
    input logic                eq_fdi_valid,
    input logic                fdi_eq_ready,
    input dld_sym_t            eq_fdi_sym,
    input logic                eq_fdi_disc,
    input logic                mmse_valid,
    input logic                fifo_in_ready,
    input logic                out_last_pushed,
    input logic                eq_xf_rmw_valid,
    input logic                xf_eq_rmw_ready,
    input dld_xf_rmw_t         eq_xf_rmw_data,
    input logic                rmw_result_valid,
    input logic                rmw_return_ready,
    input logic                rmw_output_overlap,
    input logic                si_done,
    input logic                si_busy
);

  default clocking cb @(posedge clk);
  endclocking

  // Failed assertions, read by the testbench at the end of each test
  int unsigned failures = 0;

  default disable iff (!rst_n);

  // Output buffer
  a_buffer_no_overflow :
  assert property (mmse_valid |-> fifo_in_ready)
  else begin
    $error("%m: %s failed", "a_buffer_no_overflow");
    failures++;
  end

  // The flags of a buffered symbol follow from its place in the step, so
  // no symbol of a step may follow its last
  a_buffer_last_final :
  assert property (out_last_pushed |-> !(mmse_valid && output_active))
  else begin
    $error("%m: %s failed", "a_buffer_last_final");
    failures++;
  end

  // Stream toward fdi
  a_fdi_hold :
  assert property (eq_fdi_valid && !fdi_eq_ready |=> eq_fdi_valid && $stable(
      eq_fdi_sym
  ) && $stable(
      eq_fdi_disc
  ))
  else begin
    $error("%m: %s failed", "a_fdi_hold");
    failures++;
  end

  // Carriers only during the output step
  a_carrier_in_step :
  assert property (fdi_eq_valid |-> output_active)
  else begin
    $error("%m: %s failed", "a_carrier_in_step");
    failures++;
  end

  // H_READ sweeps: reads only in the step, each sweep from 0 in address order
  a_h_read_in_step :
  assert property (eq_xf_rd_en |-> h_read_active)
  else begin
    $error("%m: %s failed", "a_h_read_in_step");
    failures++;
  end
  a_h_sweep_start :
  assert property ($rose(eq_xf_rd_en) |-> eq_xf_rd_addr == '0)
  else begin
    $error("%m: %s failed", "a_h_sweep_start");
    failures++;
  end
  a_h_sweep_order :
  assert property (eq_xf_rd_en && (eq_xf_rd_addr != BODY_ADDR_W'(BODY_LEN - 1)) |=> eq_xf_rd_en
                   && (eq_xf_rd_addr == $past(eq_xf_rd_addr) + 1'b1))
  else begin
    $error("%m: %s failed", "a_h_sweep_order");
    failures++;
  end

  // Steps are issued only while eq is free, and done is a pulse
  a_step_when_free :
  assert property (fseq_eq_step_valid |-> !h_read_active && !output_active && !rmw_active)
  else begin
    $error("%m: %s failed", "a_step_when_free");
    failures++;
  end
  a_done_pulse :
  assert property (eq_fseq_done |=> !eq_fseq_done)
  else begin
    $error("%m: %s failed", "a_done_pulse");
    failures++;
  end

  // Read-modify-write return stream
  a_rmw_hold :
  assert property (eq_xf_rmw_valid && !xf_eq_rmw_ready |=> eq_xf_rmw_valid && $stable(
      eq_xf_rmw_data
  ))
  else begin
    $error("%m: %s failed", "a_rmw_hold");
    failures++;
  end

  // The credit count keeps the return buffer from overflowing
  a_rmw_no_overflow :
  assert property (rmw_result_valid |-> rmw_return_ready)
  else begin
    $error("%m: %s failed", "a_rmw_no_overflow");
    failures++;
  end

  // An output step and a pass never share the carrier pipeline
  a_rmw_output_apart :
  assert property (!rmw_output_overlap)
  else begin
    $error("%m: %s failed", "a_rmw_output_apart");
    failures++;
  end

  // SI decision ends a busy correlation
  a_si_done_busy :
  assert property (si_done |-> si_busy)
  else begin
    $error("%m: %s failed", "a_si_done_busy");
    failures++;
  end

  // Table returns are zero except two cycles after a read of the SI region
  a_tbl_quiet :
  assert property (eq_ctrl_tbl_rdata != '0 |-> $past(
      tbl_req.valid && !tbl_req.write && tbl_req.sel == TBL_SI, 2
  ))
  else begin
    $error("%m: %s failed", "a_tbl_quiet");
    failures++;
  end

endmodule
