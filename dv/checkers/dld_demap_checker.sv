// ============================================================================
// dld_demap_checker.sv : demapper handshakes and gearbox bounds
// ============================================================================

module dld_demap_checker
  import dld_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic                  clk,
    input logic                  rst_n,
    input logic                  rx_enable,
    input logic                  demap_tdi_ready,
    input logic                  demap_ldpc_valid,
    input logic                  ldpc_demap_ready,
    input dld_demap_ldpc_t       demap_ldpc_data,
    input logic            [4:0] slot_count,
    input logic                  ldpc_demap_cw_done,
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

  default disable iff (!rst_n);

  // Stop: symbols dropped and the gearbox emptied
  a_stop_takes_symbols :
  assert property ($past(rst_n) && !rx_enable |-> demap_tdi_ready)
  else begin
    $error("%m: %s failed", "a_stop_takes_symbols");
    failures++;
  end

  a_stop_empties_gearbox :
  assert property (!rx_enable |=> slot_count == '0)
  else begin
    $error("%m: %s failed", "a_stop_empties_gearbox");
    failures++;
  end

  a_ldpc_hold :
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

  // ==========================================================================
  // Decoder results still due
  // ==========================================================================
  // The phase search keeps the results due in three bits. The decoder holds
  // at most two codewords it has not reported, one being decoded and one in
  // its second channel buffer, so the count stays at three or below as long
  // as no more than one codeword is complete here and not yet passed on.
  // Codewords passed on are counted from their beats.
  if (!SMALL) begin : g_results_due
    logic [9:0] beat_count;
    logic [9:0] beat_next;
    logic       beat_taken;
    logic       cw_passed;
    logic [3:0] passed_due;

    assign beat_taken = demap_ldpc_valid && ldpc_demap_ready;
    assign beat_next  = demap_ldpc_data.cw_start ? 10'd1 : beat_count + 10'd1;
    assign cw_passed  = beat_taken && (beat_next == 10'(CW_BEATS));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        beat_count <= '0;
        passed_due <= '0;
      end else begin
        if (beat_taken) begin
          beat_count <= beat_next;
        end
        passed_due <= passed_due + 4'(cw_passed)
                    - 4'(ldpc_demap_cw_done && (passed_due != '0));
      end
    end

    a_results_due_bound :
    assert property (4'(dld_demap.g_phase.due) <= passed_due + 4'd1)
    else begin
      $error("%m: %s failed", "a_results_due_bound");
      failures++;
    end
  end else begin : g_no_results_due
    logic unused_done;
    assign unused_done = ldpc_demap_cw_done;
  end

endmodule
