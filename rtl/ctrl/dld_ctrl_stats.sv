// ============================================================================
// dld_ctrl_stats.sv : event counters, interrupt and lock
// ============================================================================

module dld_ctrl_stats
  import dld_pkg::*;
  import dld_ctrl_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Register file port
    input  logic                  apb_reg_access,
    input  logic                  apb_reg_write,
    input  logic [REG_WORD_W-1:0] apb_reg_word,
    input  logic [APB_DATA_W-1:0] apb_reg_wdata,
    input  logic [           3:0] apb_reg_strb,
    output logic                  stats_apb_hit,
    output logic [APB_DATA_W-1:0] stats_apb_rdata,
    input  logic                  regs_stats_cnt_clear,
    input  logic                  apb_stats_error,
    input  logic [           3:0] regs_stats_relock_frames,
    output logic [          15:0] stats_regs_mer,

    // Events and status
    input dld_fe_evt_t     fe_ctrl_evt,
    input dld_acq_evt_t    acq_ctrl_evt,
    input dld_acq_status_t acq_ctrl_status,
    input dld_chest_evt_t  chest_ctrl_evt,
    input dld_eq_evt_t     eq_ctrl_evt,
    input dld_eq_status_t  eq_ctrl_status,
    input dld_tdi_evt_t    tdi_ctrl_evt,
    input dld_demap_evt_t  demap_ctrl_evt,
    input dld_ldpc_evt_t   ldpc_ctrl_evt,
    input dld_outer_evt_t  outer_ctrl_evt,

    // Outputs
    output logic irq,
    output logic lock,
    output logic ctrl_acq_relock
);

  logic reg_write;
  logic unused_inputs;

  // Frame starts, status words and the packet-level events below are read
  // by the register file or counted without an interrupt
  assign unused_inputs = ^{acq_ctrl_status.signal_lock, acq_ctrl_status.timing_lock,
                           acq_ctrl_status.hdr_mode, acq_ctrl_status.carrier_freq,
                           eq_ctrl_evt.si_ok, eq_ctrl_evt.frame_done,
                           eq_ctrl_status.active_mode, outer_ctrl_evt.bch_corrected};

  assign reg_write = apb_reg_access && apb_reg_write;

  // ==========================================================================
  // Lock
  // ==========================================================================
  logic lock_next;

  assign lock_next = acq_ctrl_status.frame_sync && eq_ctrl_status.si_lock &&
                     acq_ctrl_status.carrier_lock;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lock <= 1'b0;
    end else begin
      lock <= lock_next;
    end
  end

  // ==========================================================================
  // Return to acquisition without lock
  // ==========================================================================
  // Frames written in frame sync since sync was found or lock was lost. A
  // fine loop settled one frame rate off keeps frame sync and fails every
  // SI, so only a new search gets it out.
  logic [3:0] relock_count;
  logic       relock_due;

  assign relock_due = acq_ctrl_evt.frame_start && acq_ctrl_status.frame_sync && !lock_next &&
                      (regs_stats_relock_frames != '0) &&
                      (relock_count + 4'd1 >= regs_stats_relock_frames);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      relock_count <= '0;
    end else if (!acq_ctrl_status.frame_sync || lock_next || relock_due) begin
      relock_count <= '0;
    end else if (acq_ctrl_evt.frame_start) begin
      relock_count <= relock_count + 4'd1;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_acq_relock <= 1'b0;
    end else begin
      ctrl_acq_relock <= relock_due;
    end
  end

  // ==========================================================================
  // MER of the frames ended in lock
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stats_regs_mer <= '0;
    end else if (eq_ctrl_evt.mer_done && lock) begin
      stats_regs_mer <= eq_ctrl_status.mer_db_q8;
    end
  end

  // ==========================================================================
  // Interrupt causes
  // ==========================================================================
  logic [IRQ_NUM-1:0] irq_set;
  logic [IRQ_NUM-1:0] irq_status_q;
  logic [IRQ_NUM-1:0] irq_enable_q;
  logic [IRQ_NUM-1:0] irq_clear;
  logic [       31:0] byte_mask;

  always_comb begin
    irq_set                   = '0;
    irq_set[IRQ_FIFO_OVF]     = fe_ctrl_evt.fifo_overflow;
    irq_set[IRQ_SAMPLE_GAP]   = fe_ctrl_evt.sample_gap;
    irq_set[IRQ_RING_OVR]     = acq_ctrl_evt.ring_overrun;
    irq_set[IRQ_FRAME_LOST]   = acq_ctrl_evt.frame_lost;
    irq_set[IRQ_SYNC_LOST]    = acq_ctrl_evt.sync_lost;
    irq_set[IRQ_SYNC_FOUND]   = acq_ctrl_evt.sync_found;
    irq_set[IRQ_TAP_OVF]      = chest_ctrl_evt.tap_overflow;
    irq_set[IRQ_SI_FAIL]      = eq_ctrl_evt.si_fail;
    irq_set[IRQ_AXI_WR_ERR]   = tdi_ctrl_evt.axi_wr_err;
    irq_set[IRQ_AXI_RD_ERR]   = tdi_ctrl_evt.axi_rd_err;
    irq_set[IRQ_AXI_TIMEOUT]  = tdi_ctrl_evt.axi_timeout;
    irq_set[IRQ_TDI_RESTART]  = tdi_ctrl_evt.restart;
    irq_set[IRQ_MODEQ_OVF]    = tdi_ctrl_evt.modeq_overflow;
    irq_set[IRQ_CW_DROP]      = demap_ctrl_evt.cw_dropped;
    irq_set[IRQ_PHASE_SWITCH] = demap_ctrl_evt.phase_switch;
    irq_set[IRQ_CW_FAIL]      = ldpc_ctrl_evt.cw_fail;
    irq_set[IRQ_RT_ABORT]     = ldpc_ctrl_evt.rt_abort;
    irq_set[IRQ_BCH_FAIL]     = outer_ctrl_evt.bch_fail;
    irq_set[IRQ_PKT_ERR]      = outer_ctrl_evt.pkt_error;
    irq_set[IRQ_PKT_DISCARD]  = outer_ctrl_evt.pkt_discard;
    irq_set[IRQ_TS_DROP]      = outer_ctrl_evt.ts_drop;
    irq_set[IRQ_TS_SYNC_LOST] = outer_ctrl_evt.ts_sync_lost;
    irq_set[IRQ_LOCK_CHANGE]  = lock_next != lock;
    irq_set[IRQ_TDI_HUNG]     = tdi_ctrl_evt.axi_hung;
    irq_set[IRQ_LDPC_TBL]     = ldpc_ctrl_evt.tbl_error;
  end

  assign byte_mask = {
    {8{apb_reg_strb[3]}}, {8{apb_reg_strb[2]}}, {8{apb_reg_strb[1]}}, {8{apb_reg_strb[0]}}
  };
  assign irq_clear = (reg_write && (apb_reg_word == R_IRQ_STATUS)) ?
                     IRQ_NUM'(apb_reg_wdata & byte_mask) : '0;

  // A cause set in the same cycle as its W1C stays set
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_status_q <= '0;
    end else begin
      irq_status_q <= (irq_status_q & ~irq_clear) | irq_set;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq_enable_q <= '0;
    end else if (reg_write && (apb_reg_word == R_IRQ_ENABLE)) begin
      irq_enable_q <= (irq_enable_q & ~IRQ_NUM'(byte_mask)) | IRQ_NUM'(apb_reg_wdata & byte_mask);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      irq <= 1'b0;
    end else begin
      irq <= |(irq_status_q & irq_enable_q);
    end
  end

  // ==========================================================================
  // Event counters
  // ==========================================================================
  logic [CNT_NUM-1:0] cnt_inc;
  logic [       31:0] cnt_value [32];

  always_comb begin
    cnt_inc                  = '0;
    cnt_inc[CNT_CW]          = ldpc_ctrl_evt.cw_done;
    cnt_inc[CNT_CW_FAIL]     = ldpc_ctrl_evt.cw_fail;
    cnt_inc[CNT_PKT]         = outer_ctrl_evt.pkt_out;
    cnt_inc[CNT_PKT_ERR]     = outer_ctrl_evt.pkt_error;
    cnt_inc[CNT_FIFO_OVF]    = fe_ctrl_evt.fifo_overflow;
    cnt_inc[CNT_RING_OVR]    = acq_ctrl_evt.ring_overrun;
    cnt_inc[CNT_FRAME_LOST]  = acq_ctrl_evt.frame_lost;
    cnt_inc[CNT_SYNC_LOST]   = acq_ctrl_evt.sync_lost;
    cnt_inc[CNT_SI_FAIL]     = eq_ctrl_evt.si_fail;
    cnt_inc[CNT_AXI_WR_ERR]  = tdi_ctrl_evt.axi_wr_err;
    cnt_inc[CNT_AXI_RD_ERR]  = tdi_ctrl_evt.axi_rd_err;
    cnt_inc[CNT_AXI_TIMEOUT] = tdi_ctrl_evt.axi_timeout;
    cnt_inc[CNT_TDI_RESTART] = tdi_ctrl_evt.restart;
    cnt_inc[CNT_CW_DROP]     = demap_ctrl_evt.cw_dropped;
    cnt_inc[CNT_RT_ABORT]    = ldpc_ctrl_evt.rt_abort;
    cnt_inc[CNT_BCH_FAIL]    = outer_ctrl_evt.bch_fail;
    cnt_inc[CNT_PKT_DISCARD] = outer_ctrl_evt.pkt_discard;
    cnt_inc[CNT_TS_DROP]     = outer_ctrl_evt.ts_drop;
    cnt_inc[CNT_APB_ERR]     = apb_stats_error;
    cnt_inc[CNT_RELOCK]      = ctrl_acq_relock;
  end

  // The clear is registered as the written counter's index and acts one
  // cycle after the access, because the decode into the adders missed
  // timing. Events of the access cycle and of the cycle after it are kept.
  localparam int unsigned CNT_IDX_W = $clog2(CNT_NUM);

  logic [REG_WORD_W-1:0] cnt_index;
  logic                  clear_all_q;
  logic                  clear_one_q;
  logic [ CNT_IDX_W-1:0] clear_index_q;
  logic [   CNT_NUM-1:0] cnt_clear_q;
  logic [   CNT_NUM-1:0] cnt_inc_q;

  assign cnt_index = apb_reg_word - R_CNT_FIRST;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      clear_all_q <= 1'b0;
      clear_one_q <= 1'b0;
    end else begin
      clear_all_q <= regs_stats_cnt_clear;
      clear_one_q <= reg_write && (apb_reg_word >= R_CNT_FIRST) &&
                     (cnt_index < REG_WORD_W'(CNT_NUM));
    end
  end

  // Read only with a clear that was registered out of reset
  always_ff @(posedge clk) begin
    clear_index_q <= CNT_IDX_W'(cnt_index);
    cnt_inc_q     <= cnt_inc;
  end

  for (genvar c = 0; c < CNT_NUM; c++) begin : g_cnt
    localparam int unsigned W = (c < CNT_WIDE_NUM) ? CNT_WIDE_W : CNT_NARROW_W;

    logic [W-1:0] count_q;
    logic [  W:0] count_next;

    // The carry out of the increment marks a full counter, which stops
    assign cnt_clear_q[c] = clear_all_q || (clear_one_q && (clear_index_q == CNT_IDX_W'(c)));
    assign count_next     = {1'b0, count_q} + 1'b1;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        count_q <= '0;
      end else if (cnt_clear_q[c]) begin
        count_q <= W'(cnt_inc_q[c]) + W'(cnt_inc[c]);
      end else if (cnt_inc[c] && !count_next[W]) begin
        count_q <= count_next[W-1:0];
      end
    end

    assign cnt_value[c] = 32'(count_q);
  end

  for (genvar c = CNT_NUM; c < 32; c++) begin : g_cnt_none
    assign cnt_value[c] = '0;
  end

  // ==========================================================================
  // LDPC iterations
  // ==========================================================================
  logic [ITER_W-1:0] iter_last_q;
  logic [      31:0] iter_acc_q;
  logic              iter_acc_clear;
  logic              iter_acc_clear_q;
  logic              iter_done_q;
  logic [      31:0] iter_acc_base;
  logic [      32:0] iter_acc_sum;

  // Registered like the counter clears, keeping a codeword of the access cycle
  assign iter_acc_clear = regs_stats_cnt_clear || (reg_write && (apb_reg_word == R_LDPC_ITER_ACC));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_acc_clear_q <= 1'b0;
    end else begin
      iter_acc_clear_q <= iter_acc_clear;
    end
  end

  always_ff @(posedge clk) begin
    iter_done_q <= ldpc_ctrl_evt.cw_done;
  end

  assign iter_acc_base = !iter_acc_clear_q ? iter_acc_q : iter_done_q ? 32'(iter_last_q) : '0;
  assign iter_acc_sum  = {1'b0, iter_acc_base} +
                         33'(ldpc_ctrl_evt.cw_done ? ldpc_ctrl_evt.iters : '0);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_last_q <= '0;
    end else if (ldpc_ctrl_evt.cw_done) begin
      iter_last_q <= ldpc_ctrl_evt.iters;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      iter_acc_q <= '0;
    end else if (iter_acc_clear_q || ldpc_ctrl_evt.cw_done) begin
      iter_acc_q <= iter_acc_sum[32] ? '1 : iter_acc_sum[31:0];
    end
  end

  // ==========================================================================
  // Read decode
  // ==========================================================================
  always_comb begin
    stats_apb_hit   = 1'b1;
    stats_apb_rdata = '0;
    if (apb_reg_word == R_IRQ_STATUS) begin
      stats_apb_rdata = 32'(irq_status_q);
    end else if (apb_reg_word == R_IRQ_ENABLE) begin
      stats_apb_rdata = 32'(irq_enable_q);
    end else if (apb_reg_word == R_LDPC_ITER) begin
      stats_apb_rdata = 32'(iter_last_q);
    end else if (apb_reg_word == R_LDPC_ITER_ACC) begin
      stats_apb_rdata = iter_acc_q;
    end else if ((apb_reg_word >= R_CNT_FIRST) && (cnt_index < REG_WORD_W'(CNT_NUM))) begin
      stats_apb_rdata = cnt_value[cnt_index[4:0]];
    end else begin
      stats_apb_hit = 1'b0;
    end
  end

endmodule
