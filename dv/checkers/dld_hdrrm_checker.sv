// ============================================================================
// dld_hdrrm_checker.sv : header removal handshakes and invariants
// ============================================================================

module dld_hdrrm_checker
  import dld_pkg::*;
(
    input logic                 clk,
    input logic                 rst_n,
    input logic                 rx_enable,
    input logic                 fseq_hdrrm_step_valid,
    input logic                 hdrrm_fseq_done,
    input logic                 hdrrm_ctrl_idle,
    input logic                 hdrrm_fring_rd_valid,
    input logic                 fring_hdrrm_rd_ready,
    input dld_ring_addr_t       hdrrm_fring_rd_addr,
    input logic                 fring_hdrrm_rd_data_valid,
    input logic           [3:0] outstanding,
    input logic                 fifo_push,
    input logic                 fifo_in_ready,
    input logic           [4:0] fifo_credit,
    input logic                 fifo_streaming,
    input logic                 ring_fifo_push,
    input logic                 ring_fifo_in_ready,
    input logic           [4:0] ring_fifo_credit,
    input logic                 ring_fifo_streaming,
    input logic                 chest_hdrrm_tap_valid,
    input logic                 hdrrm_chest_tap_ready,
    input dld_tap_t             chest_hdrrm_tap,
    input logic                 list_full,
    input logic                 hdr_write,
    input logic                 hdr_read,
    input logic           [7:0] tap_wr_idx,
    input logic                 hdrrm_xf_load_valid,
    input logic                 xf_hdrrm_load_ready,
    input dld_xf_load_t         hdrrm_xf_load_data,
    input logic                 hdrrm_chest_win_valid,
    input logic                 chest_hdrrm_win_ready,
    input dld_cplx16_t          hdrrm_chest_win_data,
    input logic                 hdrrm_xf_rd_en,
    input logic                 rot_form,
    input logic          [11:0] rot_turn_high,
    input logic          [11:0] rot_turn_same,
    input logic          [11:0] rot_turn_cross
);

  logic [12:0] load_words;

  // The simulator logs a failed assertion without failing the cocotb test,
  // so the testbench reads this count at the end of every test.
  int unsigned failures = 0;

  // ==========================================================================
  // Load rotation: both copies of the turn's high bits equal the turn
  // whenever a word's products are formed
  // ==========================================================================
  rot_turn_copies :
  assert property (@(posedge clk) disable iff (!rst_n)
    rot_form |-> (rot_turn_same == rot_turn_high) && (rot_turn_cross == rot_turn_high))
  else failures++;

  // ==========================================================================
  // Ring reads and the sample FIFO
  // ==========================================================================
  ring_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdrrm_fring_rd_valid && !fring_hdrrm_rd_ready |=>
      hdrrm_fring_rd_valid && $stable(
      hdrrm_fring_rd_addr
  ))
  else failures++;

  ring_addr_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdrrm_fring_rd_valid |-> hdrrm_fring_rd_addr < dld_ring_addr_t'(RING_WORDS))
  else failures++;

  ring_no_unrequested_data :
  assert property (@(posedge clk) disable iff (!rst_n)
    fring_hdrrm_rd_data_valid |-> outstanding != '0)
  else failures++;

  fifo_never_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_push |-> fifo_in_ready)
  else failures++;

  // The sample and ring FIFOs hold 7 words, which the read credit of 7
  // never exceeds: open reads, held words and the request on offer
  fifo_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n) fifo_streaming |-> fifo_credit <= 5'd7)
  else failures++;

  ring_fifo_never_refuses :
  assert property (@(posedge clk) disable iff (!rst_n) ring_fifo_push |-> ring_fifo_in_ready)
  else failures++;

  ring_fifo_credit_bound :
  assert property (@(posedge clk) disable iff (!rst_n)
    ring_fifo_streaming |-> ring_fifo_credit <= 5'd7)
  else failures++;

  // ==========================================================================
  // Tap intake
  // ==========================================================================
  tap_closed_when_full :
  assert property (@(posedge clk) disable iff (!rst_n) list_full |-> !hdrrm_chest_tap_ready)
  else failures++;

  tap_list_length :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_hdrrm_tap_valid && hdrrm_chest_tap_ready && !chest_hdrrm_tap.last |->
      tap_wr_idx < 8'(MAX_TAPS - 1))
  else failures++;

  // ==========================================================================
  // Header table: the small build keeps it on a one-port RAM, so a table
  // write never meets a window read
  // ==========================================================================
  hdr_write_apart_from_read :
  assert property (@(posedge clk) disable iff (!rst_n) !(hdr_write && hdr_read))
  else failures++;

  // ==========================================================================
  // Engine load stream
  // ==========================================================================
  load_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdrrm_xf_load_valid && !xf_hdrrm_load_ready |=>
      hdrrm_xf_load_valid && $stable(
      hdrrm_xf_load_data
  ))
  else failures++;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_words <= '0;
    end else if (!rx_enable) begin
      load_words <= '0;
    end else if (hdrrm_xf_load_valid && xf_hdrrm_load_ready) begin
      load_words <= hdrrm_xf_load_data.last ? '0 : load_words + 1'b1;
    end
  end

  load_last_at_end :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdrrm_xf_load_valid |->
      (hdrrm_xf_load_data.last == (load_words == 13'(BODY_LEN - 1))))
  else failures++;

  // ==========================================================================
  // Steps
  // ==========================================================================
  step_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) fseq_hdrrm_step_valid |-> hdrrm_ctrl_idle)
  else failures++;

  done_is_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) hdrrm_fseq_done |=> !hdrrm_fseq_done)
  else failures++;

  engine_reads_idle :
  assert property (@(posedge clk) disable iff (!rst_n) hdrrm_ctrl_idle |-> !hdrrm_xf_rd_en)
  else failures++;

  // ==========================================================================
  // Cleaned window toward chest
  // ==========================================================================
  win_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdrrm_chest_win_valid && !chest_hdrrm_win_ready |=>
      hdrrm_chest_win_valid && $stable(
      hdrrm_chest_win_data
  ))
  else failures++;

endmodule
