// ============================================================================
// dld_demap_checker.sv : demapper handshakes and gearbox bounds
// ============================================================================

module dld_demap_checker
  import dld_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input logic                  demap_tdi_ready,
    input logic                  demap_ldpc_valid,
    input logic                  ldpc_demap_ready,
    input dld_demap_ldpc_t       demap_ldpc_data,
    input logic            [4:0] slot_count,
    input logic                  demap_ctrl_idle
);

  default clocking cb @(posedge clk);
  endclocking

  // Failed assertions, read by the testbench at the end of each test
  int unsigned failures = 0;

  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !demap_tdi_ready)
  else begin
    $error("%m: %s failed", "a_no_ready_in_reset");
    failures++;
  end

  default disable iff (!rst_n); a_ldpc_hold :
  assert property (demap_ldpc_valid && !ldpc_demap_ready |=> demap_ldpc_valid && $stable(
      demap_ldpc_data
  ))
  else begin
    $error("%m: %s failed", "a_ldpc_hold");
    failures++;
  end

  a_gearbox_bound :
  assert property (slot_count <= 5'd16)
  else begin
    $error("%m: %s failed", "a_gearbox_bound");
    failures++;
  end

  a_llr_symmetric :
  assert property (demap_ldpc_valid |-> !(demap_ldpc_data.llr[0] == 6'b100000))
  else begin
    $error("%m: %s failed", "a_llr_symmetric");
    failures++;
  end

  a_idle_no_beat :
  assert property (demap_ctrl_idle |-> !demap_ldpc_valid)
  else begin
    $error("%m: %s failed", "a_idle_no_beat");
    failures++;
  end

endmodule
