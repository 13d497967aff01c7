// ============================================================================
// dld_chest_checker.sv : channel estimator handshakes and invariants
// ============================================================================

module dld_chest_checker
  import dld_pkg::*;
  import dld_chest_pkg::NOISE_RECIP_W;
(
    input logic                               clk,
    input logic                               rst_n,
    input logic                               rx_enable,
    input logic                               fseq_chest_step_valid,
    input logic                               chest_fseq_done,
    input logic                               chest_ctrl_idle,
    input logic                               chest_fring_rd_valid,
    input logic                               fring_chest_rd_ready,
    input dld_ring_addr_t                     chest_fring_rd_addr,
    input logic                               fring_chest_rd_data_valid,
    input logic           [              5:0] outstanding,
    input logic                               chest_hdrrm_tap_valid,
    input logic                               hdrrm_chest_tap_ready,
    input dld_tap_t                           chest_hdrrm_tap,
    input logic                               chest_xf_load_valid,
    input logic                               xf_chest_load_ready,
    input dld_xf_load_t                       chest_xf_load_data,
    input logic           [              7:0] cand_count,
    input logic                               noise_scale,
    input logic           [NOISE_RECIP_W-1:0] noise_recip,
    input logic           [NOISE_RECIP_W-1:0] noise_recip_copy,
    input logic                               noise_acc_valid,
    input logic                               noise_acc_bit,
    input logic                               noise_acc_bit_im,
    input logic                               corr_res_valid,
    input logic                               gsum_wr,
    input logic                               cancel_rd,
    input logic                               corr_running,
    input logic                               corr_sample_valid,
    input logic                               corr_run_last,
    input logic                               acorr_wr,
    input logic                               acorr_rd,
    input logic                               history_rd,
    input logic                               history_wr,
    input logic                               snr_abs_valid,
    input logic                               snr_part_valid,
    input logic                   [TAP_W-2:0] snr_abs_re,
    input logic                   [TAP_W-2:0] snr_abs_im
);

  logic [7:0] taps_in_list;
  logic [9:0] last_pos;
  logic [12:0] load_words;

  // The simulator logs a failed assertion without failing the cocotb test,
  // so the testbench reads this count at the end of every test.
  int unsigned failures = 0;

  // ==========================================================================
  // Ring read requests
  // ==========================================================================
  ring_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_fring_rd_valid && !fring_chest_rd_ready |=>
      chest_fring_rd_valid && $stable(
      chest_fring_rd_addr
  ))
  else failures++;

  ring_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_fring_rd_valid |-> chest_fring_rd_addr < dld_ring_addr_t'(RING_WORDS))
  else failures++;

  ring_no_unrequested_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    fring_chest_rd_data_valid |-> outstanding != '0)
  else failures++;

  // ==========================================================================
  // Tap stream
  // ==========================================================================
  tap_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_hdrrm_tap_valid && !hdrrm_chest_tap_ready |=>
      chest_hdrrm_tap_valid && $stable(
      chest_hdrrm_tap
  ))
  else failures++;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      taps_in_list <= '0;
      last_pos     <= '0;
    end else if (!rx_enable) begin
      taps_in_list <= '0;
    end else if (chest_hdrrm_tap_valid && hdrrm_chest_tap_ready) begin
      taps_in_list <= chest_hdrrm_tap.last ? '0 : taps_in_list + 1'b1;
      last_pos     <= chest_hdrrm_tap.pos;
    end
  end

  tap_list_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_hdrrm_tap_valid |-> taps_in_list < 8'(MAX_TAPS))
  else failures++;

  tap_lag_order :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_hdrrm_tap_valid && (taps_in_list != '0) |-> chest_hdrrm_tap.pos > last_pos)
  else failures++;

  tap_lag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_hdrrm_tap_valid |-> chest_hdrrm_tap.pos < 10'(HDR_MAX_LEN))
  else failures++;

  candidate_limit :
  assert property (@(posedge clk) disable iff (!rst_n) cand_count <= 8'(MAX_TAPS))
  else failures++;

  // ==========================================================================
  // Engine load stream
  // ==========================================================================
  load_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_xf_load_valid && !xf_chest_load_ready |=>
      chest_xf_load_valid && $stable(
      chest_xf_load_data
  ))
  else failures++;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_words <= '0;
    end else if (!rx_enable) begin
      load_words <= '0;
    end else if (chest_xf_load_valid && xf_chest_load_ready) begin
      load_words <= chest_xf_load_data.last ? '0 : load_words + 1'b1;
    end
  end

  load_last_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_xf_load_valid |->
      (chest_xf_load_data.last == (load_words == 13'(BODY_LEN - 1))))
  else failures++;

  // ==========================================================================
  // Steps
  // ==========================================================================
  step_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fseq_chest_step_valid |-> chest_ctrl_idle)
  else failures++;

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) chest_fseq_done |=> !chest_fseq_done)
  else failures++;

  // ==========================================================================
  // Correlator
  // ==========================================================================
  // The lane accumulators and the header bit shift have no enable, so once a
  // run has its first sample every later step of the run must bring one
  corr_samples_consecutive :
  assert property (@(posedge clk) disable iff (!rst_n)
    corr_running && corr_sample_valid && !corr_run_last |=> corr_sample_valid || !corr_running)
  else failures++;

  // The valid bits of the tracked taps share the autocorrelation table's
  // rows, and their reads and writes must meet no access of the table
  history_apart_from_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    history_rd || history_wr |-> !acorr_rd && !acorr_wr)
  else failures++;

  // Each tap power takes two cycles on the SNR unit's multipliers, which
  // read the tap's magnitude in both
  snr_taps_apart :
  assert property (@(posedge clk) disable iff (!rst_n)
    snr_abs_valid |=> !snr_abs_valid)
  else failures++;

  snr_magnitude_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    snr_part_valid |-> $stable(snr_abs_re) && $stable(snr_abs_im))
  else failures++;

  // ==========================================================================
  // Noise scale
  // ==========================================================================
  // The low scale terms read a copy of the reciprocal that trails the noise
  // window by one cycle, so the window must not change just before scale
  noise_recip_copy_settled :
  assert property (@(posedge clk) disable iff (!rst_n)
    noise_scale |-> (noise_recip_copy == noise_recip))
  else failures++;

  // The scale is a sum of shifted terms for each reciprocal of the window
  // tables and is zero for any other value
  noise_recip_in_table :
  assert property (@(posedge clk) disable iff (!rst_n)
    noise_scale |-> noise_recip inside {12'd151, 12'd256, 12'd395, 12'd512, 12'd1024, 12'd2048})
  else failures++;

  // A group sum is written to the correlation RAM in a cycle of its own: a
  // correlation result in the same cycle would take the port, and a read
  // in a write cycle is dropped
  group_sum_write_alone :
  assert property (@(posedge clk) disable iff (!rst_n)
    gsum_wr |-> !corr_res_valid && !cancel_rd)
  else failures++;

  // The imaginary rail's copy of the header bit loads in every cycle and
  // must equal the real rail's wherever the echo adds
  noise_acc_bit_copy :
  assert property (@(posedge clk) disable iff (!rst_n)
    noise_acc_valid |-> (noise_acc_bit_im == noise_acc_bit))
  else failures++;

endmodule
