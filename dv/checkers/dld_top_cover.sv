// ============================================================================
// dld_top_cover.sv : cover points of the top-level test plan
// ============================================================================

module dld_top_cover
  import dld_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic adc_rst_n,

    // Lock and modes
    input logic            lock,
    input dld_acq_status_t acq_status,
    input logic            acq_frame_start,
    input dld_data_mode_t  eq_active_mode,
    input logic            mode_refuse,

    // Demapper codewords
    input logic           demap_accept,
    input logic           demap_frame_start,
    input logic           demap_in_codeword,
    input logic           demap_realign,
    input logic           demap_cw_end,
    input dld_qam_e       demap_cw_qam,
    input dld_rate_e      demap_cw_rate,
    input dld_demap_evt_t demap_evt,

    // Decoder and outer code
    input dld_ldpc_evt_t  ldpc_evt,
    input dld_outer_evt_t outer_evt,

    // AXI channels
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic wr_open,
    input logic rd_open
);

  // ==========================================================================
  // Header modes locked
  // ==========================================================================
  c_lock_pn420 :
  cover property (@(posedge clk) lock && (acq_status.hdr_mode == HDR_PN420));
  c_lock_pn595 :
  cover property (@(posedge clk) lock && (acq_status.hdr_mode == HDR_PN595));
  c_lock_pn945 :
  cover property (@(posedge clk) lock && (acq_status.hdr_mode == HDR_PN945));

  // ==========================================================================
  // Codewords of every constellation and rate
  // ==========================================================================
  // Each pair is written out, because the cover points of a generate loop
  // are merged into one by Verilator
  c_cw_qam4nr_r04 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_4NR) && (demap_cw_rate == RATE_04));
  c_cw_qam4nr_r06 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_4NR) && (demap_cw_rate == RATE_06));
  c_cw_qam4nr_r08 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_4NR) && (demap_cw_rate == RATE_08));
  c_cw_qam4_r04 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_4) && (demap_cw_rate == RATE_04));
  c_cw_qam4_r06 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_4) && (demap_cw_rate == RATE_06));
  c_cw_qam4_r08 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_4) && (demap_cw_rate == RATE_08));
  c_cw_qam16_r04 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_16) && (demap_cw_rate == RATE_04));
  c_cw_qam16_r06 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_16) && (demap_cw_rate == RATE_06));
  c_cw_qam16_r08 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_16) && (demap_cw_rate == RATE_08));
  c_cw_qam32_r04 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_32) && (demap_cw_rate == RATE_04));
  c_cw_qam32_r06 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_32) && (demap_cw_rate == RATE_06));
  c_cw_qam32_r08 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_32) && (demap_cw_rate == RATE_08));
  c_cw_qam64_r04 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_64) && (demap_cw_rate == RATE_04));
  c_cw_qam64_r06 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_64) && (demap_cw_rate == RATE_06));
  c_cw_qam64_r08 :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_cw_end && (demap_cw_qam == QAM_64) && (demap_cw_rate == RATE_08));

  c_ldpc_converged :
  cover property (@(posedge clk) disable iff (!rst_n) ldpc_evt.cw_done && !ldpc_evt.cw_fail);

  // A codeword that goes on across a frame start
  c_straddle :
  cover property (@(posedge clk) disable iff (!rst_n)
                  demap_accept && demap_frame_start && demap_in_codeword && !demap_realign);

  c_phase_switch :
  cover property (@(posedge clk) disable iff (!rst_n) demap_evt.phase_switch);

  // ==========================================================================
  // Mode register writes and mode changes
  // ==========================================================================
  c_mode_refused :
  cover property (@(posedge clk) disable iff (!rst_n) mode_refuse);

  dld_data_mode_t mode_seen;
  logic           mode_known;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_seen  <= '0;
      mode_known <= 1'b0;
    end else if (acq_frame_start) begin
      mode_seen  <= eq_active_mode;
      mode_known <= 1'b1;
    end
  end

  c_mode_change :
  cover property (@(posedge clk) disable iff (!rst_n)
                  acq_frame_start && mode_known && (eq_active_mode != mode_seen));

  // ==========================================================================
  // AXI pauses, by the DRAM on its own channels and within open bursts
  // ==========================================================================
  c_aw_pause :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_awvalid && !m_axi_awready);
  c_w_pause :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_wvalid && !m_axi_wready);
  c_b_pause :
  cover property (@(posedge clk) disable iff (!rst_n) wr_open && m_axi_bready && !m_axi_bvalid);
  c_ar_pause :
  cover property (@(posedge clk) disable iff (!rst_n) m_axi_arvalid && !m_axi_arready);
  c_r_pause :
  cover property (@(posedge clk) disable iff (!rst_n) rd_open && m_axi_rready && !m_axi_rvalid);

  // ==========================================================================
  // Transport stream, resets, decoder limits
  // ==========================================================================
  c_ts_drop :
  cover property (@(posedge clk) disable iff (!rst_n) outer_evt.ts_drop);

  c_tuner_reset_alone :
  cover property (@(posedge clk) rst_n && !adc_rst_n);
  c_core_reset_alone :
  cover property (@(posedge clk) !rst_n && adc_rst_n);

  c_ldpc_limit :
  cover property (@(posedge clk) disable iff (!rst_n)
                  ldpc_evt.cw_done && ldpc_evt.cw_fail && !ldpc_evt.rt_abort);

  c_bch_corrected :
  cover property (@(posedge clk) disable iff (!rst_n) outer_evt.bch_corrected);
  c_bch_fail :
  cover property (@(posedge clk) disable iff (!rst_n) outer_evt.bch_fail);

endmodule
