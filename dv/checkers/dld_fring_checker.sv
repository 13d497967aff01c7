// ============================================================================
// dld_fring_checker.sv : frame ring handshake and queue assertions
// ============================================================================

module dld_fring_checker
  import dld_pkg::*;
(
    input logic                  clk,
    input logic                  rst_n,
    input dld_cfg_rx_t           cfg_rx,
    input logic                  acq_ring_valid,
    input logic                  fring_acq_overrun,
    input logic                  fring_fseq_frame_valid,
    input logic                  fseq_fring_frame_ready,
    input dld_ring_frame_t       fring_fseq_frame,
    input logic                  chest_fring_rd_valid,
    input logic                  fring_chest_rd_ready,
    input dld_ring_addr_t        chest_fring_rd_addr,
    input logic                  fring_chest_rd_data_valid,
    input logic                  hdrrm_fring_rd_valid,
    input logic                  fring_hdrrm_rd_ready,
    input dld_ring_addr_t        hdrrm_fring_rd_addr,
    input logic                  fring_hdrrm_rd_data_valid,
    input logic            [2:0] rec_push_ptr,
    input logic            [2:0] rec_announce_ptr,
    input logic            [2:0] rec_release_ptr,
    input dld_ring_addr_t        wr_addr,
    input logic     [11:0] [7:0] bank_slot_hot
);

  // Failures are counted so that the testbench can fail the test on them
  int unsigned failures = 0;

  logic chest_grant;
  logic hdrrm_grant;

  assign chest_grant = chest_fring_rd_valid && fring_chest_rd_ready;
  assign hdrrm_grant = hdrrm_fring_rd_valid && fring_hdrrm_rd_ready;

  // ==========================================================================
  // Read ports
  // ==========================================================================
  write_blocks_reads :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_ring_valid |-> !fring_chest_rd_ready && !fring_hdrrm_rd_ready)
  else begin
    failures++;
    $error("write_blocks_reads");
  end

  one_grant :
  assert property (@(posedge clk) disable iff (!rst_n) !(chest_grant && hdrrm_grant))
  else begin
    failures++;
    $error("one_grant");
  end

  chest_data_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 fring_chest_rd_data_valid == $past(
      chest_grant
  ))
  else begin
    failures++;
    $error("chest_data_latency");
  end

  hdrrm_data_latency :
  assert property (@(posedge clk) disable iff (!rst_n) ##1 fring_hdrrm_rd_data_valid == $past(
      hdrrm_grant
  ))
  else begin
    failures++;
    $error("hdrrm_data_latency");
  end

  // Clients follow the stream convention
  chest_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    chest_fring_rd_valid && !fring_chest_rd_ready |=>
      chest_fring_rd_valid && $stable(
      chest_fring_rd_addr
  ))
  else begin
    failures++;
    $error("chest_request_held");
  end

  hdrrm_request_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    hdrrm_fring_rd_valid && !fring_hdrrm_rd_ready |=>
      hdrrm_fring_rd_valid && $stable(
      hdrrm_fring_rd_addr
  ))
  else begin
    failures++;
    $error("hdrrm_request_held");
  end

  // ==========================================================================
  // Announcements and records
  // ==========================================================================
  // A stop clears the queue, so the hold rule applies only while enabled
  announce_held :
  assert property (@(posedge clk) disable iff (!rst_n || !cfg_rx.rx_enable)
    fring_fseq_frame_valid && !fseq_fring_frame_ready |=>
      !cfg_rx.rx_enable || (fring_fseq_frame_valid && $stable(
      fring_fseq_frame
  )))
  else begin
    failures++;
    $error("announce_held");
  end

  records_bounded :
  assert property (@(posedge clk) disable iff (!rst_n)
    (3'(rec_push_ptr - rec_release_ptr) <= 3'd4) &&
    (3'(rec_announce_ptr - rec_release_ptr) <= 3'(rec_push_ptr - rec_release_ptr)))
  else begin
    failures++;
    $error("records_bounded");
  end

  overrun_after_sample :
  assert property (@(posedge clk) disable iff (!rst_n) fring_acq_overrun |-> $past(acq_ring_valid))
  else begin
    failures++;
    $error("overrun_after_sample");
  end

  // ==========================================================================
  // Write slot of each bank
  // ==========================================================================
  // The bank being written holds the slot of the write address
  bank_slot_follows_address :
  assert property (@(posedge clk) disable iff (!rst_n)
    bank_slot_hot[wr_addr[RING_ADDR_W-1-:4]] == 8'(1) << wr_addr[2:0])
  else begin
    failures++;
    $error("bank_slot_follows_address");
  end

endmodule
