// ============================================================================
// dld_ctrl_regs.sv : configuration and status registers
// ============================================================================

module dld_ctrl_regs
  import dld_pkg::*;
  import dld_ctrl_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // Register file port
    input  logic                  apb_reg_access,
    input  logic                  apb_reg_write,
    input  logic [REG_WORD_W-1:0] apb_reg_word,
    input  logic [APB_DATA_W-1:0] apb_reg_wdata,
    input  logic [           3:0] apb_reg_strb,
    output logic                  regs_apb_hit,
    output logic                  regs_apb_refuse,
    output logic [APB_DATA_W-1:0] regs_apb_rdata,

    // Status inputs
    input logic                     acq_frame_start,
    input dld_acq_status_t          acq_ctrl_status,
    input dld_chest_status_t        chest_ctrl_status,
    input dld_eq_status_t           eq_ctrl_status,
    input dld_tdi_status_t          tdi_ctrl_status,
    input dld_ldpc_status_t         ldpc_ctrl_status,
    input logic              [11:0] fe_ctrl_agc_gain,
    input dld_idle_t                all_ctrl_idle,
    input logic                     stats_regs_lock,
    input logic              [15:0] stats_regs_mer,

    // Outputs
    output dld_cfg_t ctrl_all_cfg,
    output logic           regs_tbl_open,
    output logic           regs_stats_cnt_clear,
    output logic     [3:0] regs_stats_relock_frames
);

  // ==========================================================================
  // Writable registers, stored through their field masks
  // ==========================================================================
  localparam int unsigned RW_CTRL = 0;
  localparam int unsigned RW_MODE = 1;
  localparam int unsigned RW_FE_AGC = 2;
  localparam int unsigned RW_FE_RRC = 3;
  localparam int unsigned RW_ACQ_SEARCH = 4;
  localparam int unsigned RW_ACQ_CARRIER = 5;
  localparam int unsigned RW_ACQ_TIMING = 6;
  localparam int unsigned RW_CHEST = 7;
  localparam int unsigned RW_EQ = 8;
  localparam int unsigned RW_TDI_BASE = 9;
  localparam int unsigned RW_TDI_ERR = 10;
  localparam int unsigned RW_DEMAP = 11;
  localparam int unsigned RW_LDPC = 12;
  localparam int unsigned RW_OUTER = 13;
  localparam int unsigned RW_NUM = 14;

  // Carrier mode and M are fixed in the small build
  localparam logic [31:0] MODE_MASK = SMALL ? 32'h0000_137E : 32'h03FF_137F;

  localparam logic [REG_WORD_W-1:0] RW_WORD[RW_NUM] = '{
      R_CTRL,
      R_MODE,
      R_FE_AGC,
      R_FE_RRC,
      R_ACQ_SEARCH,
      R_ACQ_CARRIER,
      R_ACQ_TIMING,
      R_CHEST,
      R_EQ,
      R_TDI_BASE,
      R_TDI_ERR,
      R_DEMAP,
      R_LDPC,
      R_OUTER
  };

  localparam logic [31:0] RW_MASK[RW_NUM] = '{
      32'h0000_0003,  // CTRL
      MODE_MASK,  // MODE
      32'h0000_FFFF,  // FE_AGC
      32'h0000_00FF,  // FE_RRC
      32'hFFFF_FFFF,  // ACQ_SEARCH
      32'h0000_00FF,  // ACQ_CARRIER
      32'h0000_00FF,  // ACQ_TIMING
      32'h0000_1FFF,  // CHEST
      32'h0003_FFFF,  // EQ
      32'hFFFF_F000,  // TDI_BASE
      32'h00FF_FFFF,  // TDI_ERR
      SMALL ? 32'h0 : 32'h0000_000F,  // DEMAP
      32'h00FF_133F,  // LDPC
      32'h0000_0773  // OUTER
  };

  localparam logic [31:0] RW_RESET[RW_NUM] = '{
      32'h0000_0002,
      32'h00F0_0122 & MODE_MASK,
      32'h0000_E200,
      32'h0000_0081,
      32'hC143_4000,
      32'h0000_0084,
      32'h0000_00A6,
      32'h0000_0338,
      32'h0002_0100,
      32'h0000_0000,
      32'h0033_0400,
      SMALL ? 32'h0 : 32'h0000_0004,
      32'h0068_110F,
      32'h0000_0331
  };

  logic [31:0] reg_q         [RW_NUM];
  logic [31:0] mode_active_q;
  logic [31:0] mode_committed;
  logic        unused_committed;
  logic [31:0] byte_mask;
  logic        rx_enable;
  logic        rx_stopped;
  logic        mode_refused;

  assign byte_mask = {
    {8{apb_reg_strb[3]}}, {8{apb_reg_strb[2]}}, {8{apb_reg_strb[1]}}, {8{apb_reg_strb[0]}}
  };

  // Constellations the small build lacks
  if (SMALL) begin : g_qam_check
    logic [2:0] qam_written;

    assign qam_written = apb_reg_wdata[6:4];
    assign mode_refused = apb_reg_access && apb_reg_write && (apb_reg_word == R_MODE) &&
                          apb_reg_strb[0] && ((qam_written == 3'd0) || (qam_written == 3'd3));
  end else begin : g_qam_any
    assign mode_refused = 1'b0;
  end

  assign regs_apb_refuse = mode_refused;

  for (genvar r = 0; r < RW_NUM; r++) begin : g_rw
    logic [31:0] write_mask;

    assign write_mask = byte_mask & RW_MASK[r];

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        reg_q[r] <= RW_RESET[r];
      end else if (apb_reg_access && apb_reg_write && (apb_reg_word == RW_WORD[r]) &&
                   !mode_refused) begin
        reg_q[r] <= (reg_q[r] & ~write_mask) | (apb_reg_wdata & write_mask);
      end
    end
  end

  // Counter clear strobe, CTRL bit 8, never stored
  assign regs_stats_cnt_clear = apb_reg_access && apb_reg_write && (apb_reg_word == R_CTRL) &&
                                apb_reg_strb[1] && apb_reg_wdata[8];

  // ==========================================================================
  // Mode shadow commit
  // ==========================================================================
  assign rx_enable = reg_q[RW_CTRL][0];
  assign rx_stopped = !rx_enable;

  // The commit copies the shadow as it stood before any write of the same
  // cycle, so such a write waits for the next frame start.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_active_q <= RW_RESET[RW_MODE];
    end else if (rx_stopped || acq_frame_start) begin
      mode_active_q <= reg_q[RW_MODE];
    end
  end

  // The bus shows a commit in its own cycle because acquisition tags the
  // header written in that cycle with the mode from the bus.
  assign mode_committed = acq_frame_start ? reg_q[RW_MODE] : mode_active_q;

  assign unused_committed = ^{mode_committed[31:26], mode_committed[15:13], mode_committed[11:10],
                              mode_committed[7], mode_committed[3:1]};

  // ==========================================================================
  // Configuration bus
  // ==========================================================================
  always_comb begin
    ctrl_all_cfg                        = '0;

    ctrl_all_cfg.rx.rx_enable           = rx_enable;
    ctrl_all_cfg.rx.auto_mode           = reg_q[RW_CTRL][1];
    ctrl_all_cfg.rx.hdr_auto            = mode_active_q[1];
    ctrl_all_cfg.rx.hdr_forced          = dld_hdr_mode_e'(mode_active_q[3:2]);
    ctrl_all_cfg.rx.two_iter            = mode_committed[12];
    ctrl_all_cfg.rx.mode.carrier        = dld_carrier_e'(mode_committed[0]);
    ctrl_all_cfg.rx.mode.qam            = dld_qam_e'(mode_committed[6:4]);
    ctrl_all_cfg.rx.mode.rate           = dld_rate_e'(mode_committed[9:8]);
    ctrl_all_cfg.rx.mode.tdi_m          = SMALL ? dld_tdi_m_t'(TDI_M_SMALL) : mode_committed[25:16];

    ctrl_all_cfg.fe.agc_target          = reg_q[RW_FE_AGC][11:0];
    ctrl_all_cfg.fe.agc_shift           = reg_q[RW_FE_AGC][15:12];
    ctrl_all_cfg.fe.rrc_taps            = reg_q[RW_FE_RRC][7:0];

    ctrl_all_cfg.acq.search_thresh      = reg_q[RW_ACQ_SEARCH][15:0];
    ctrl_all_cfg.acq.confirm_frames     = reg_q[RW_ACQ_SEARCH][19:16];
    ctrl_all_cfg.acq.loss_frames        = reg_q[RW_ACQ_SEARCH][23:20];
    ctrl_all_cfg.acq.medium_avg_frames  = reg_q[RW_ACQ_SEARCH][27:24];
    regs_stats_relock_frames            = reg_q[RW_ACQ_SEARCH][31:28];
    ctrl_all_cfg.acq.carrier_kp_shift   = reg_q[RW_ACQ_CARRIER][3:0];
    ctrl_all_cfg.acq.carrier_ki_shift   = reg_q[RW_ACQ_CARRIER][7:4];
    ctrl_all_cfg.acq.timing_kp_shift    = reg_q[RW_ACQ_TIMING][3:0];
    ctrl_all_cfg.acq.timing_ki_shift    = reg_q[RW_ACQ_TIMING][7:4];

    ctrl_all_cfg.chest.thresh_factor    = reg_q[RW_CHEST][7:0];
    ctrl_all_cfg.chest.iir_shift        = reg_q[RW_CHEST][11:8];
    ctrl_all_cfg.chest.track_enable     = reg_q[RW_CHEST][12];

    ctrl_all_cfg.eq.si_thresh           = reg_q[RW_EQ][15:0];
    ctrl_all_cfg.eq.si_m_confirm        = reg_q[RW_EQ][17:16];

    ctrl_all_cfg.tdi.dram_base          = reg_q[RW_TDI_BASE][31:12];
    ctrl_all_cfg.tdi.timeout            = reg_q[RW_TDI_ERR][15:0];
    ctrl_all_cfg.tdi.wr_retries         = reg_q[RW_TDI_ERR][19:16];
    ctrl_all_cfg.tdi.rd_retries         = reg_q[RW_TDI_ERR][23:20];

    ctrl_all_cfg.demap.phase_fail_count = reg_q[RW_DEMAP][3:0];

    ctrl_all_cfg.ldpc.max_iters         = reg_q[RW_LDPC][5:0];
    ctrl_all_cfg.ldpc.offset            = reg_q[RW_LDPC][9:8];
    ctrl_all_cfg.ldpc.rt_abort          = reg_q[RW_LDPC][12];
    ctrl_all_cfg.ldpc.rt_budget         = reg_q[RW_LDPC][23:16];

    ctrl_all_cfg.outer.bch_t            = reg_q[RW_OUTER][1:0];
    ctrl_all_cfg.outer.sync_flywheel    = reg_q[RW_OUTER][6:4];
    ctrl_all_cfg.outer.ts_confirm       = reg_q[RW_OUTER][10:8];
  end

  // ==========================================================================
  // Status words
  // ==========================================================================
  logic        all_idle;
  logic [31:0] status_word;
  logic [31:0] rx_mode_word;

  logic        unused_tdi_idle;
  logic        unused_eq_mer;

  // The MER register is kept by the counters, which see lock
  assign unused_tdi_idle = tdi_ctrl_status.idle;
  assign unused_eq_mer   = ^eq_ctrl_status.mer_db_q8;
  assign all_idle        = &all_ctrl_idle;
  assign regs_tbl_open   = rx_stopped && all_idle;

  always_comb begin
    status_word         = '0;
    status_word[0]      = all_idle;
    status_word[1]      = regs_tbl_open;
    status_word[2]      = stats_regs_lock;
    status_word[3]      = acq_ctrl_status.signal_lock;
    status_word[4]      = acq_ctrl_status.frame_sync;
    status_word[5]      = acq_ctrl_status.carrier_lock;
    status_word[6]      = acq_ctrl_status.timing_lock;
    status_word[7]      = eq_ctrl_status.si_lock;
    status_word[8]      = tdi_ctrl_status.filled;
    status_word[9]      = tdi_ctrl_status.hung;
    status_word[12:10]  = ldpc_ctrl_status.tbl_bad;
    status_word[25:16]  = all_ctrl_idle;

    rx_mode_word        = '0;
    rx_mode_word[0]     = eq_ctrl_status.active_mode.carrier;
    rx_mode_word[3:2]   = acq_ctrl_status.hdr_mode;
    rx_mode_word[6:4]   = eq_ctrl_status.active_mode.qam;
    rx_mode_word[9:8]   = eq_ctrl_status.active_mode.rate;
    rx_mode_word[25:16] = eq_ctrl_status.active_mode.tdi_m;
    rx_mode_word        = rx_mode_word & (MODE_MASK | 32'h0000_000C);
  end

  // ==========================================================================
  // Read decode
  // ==========================================================================
  always_comb begin
    regs_apb_hit   = 1'b1;
    regs_apb_rdata = '0;
    unique case (apb_reg_word)
      R_ID:           regs_apb_rdata = ID_VALUE;
      R_BUILD:        regs_apb_rdata = {VERSION, 15'd0, SMALL};
      R_CTRL:         regs_apb_rdata = reg_q[RW_CTRL];
      R_MODE:         regs_apb_rdata = reg_q[RW_MODE];
      R_MODE_ACTIVE:  regs_apb_rdata = mode_active_q;
      R_STATUS:       regs_apb_rdata = status_word;
      R_RX_MODE:      regs_apb_rdata = rx_mode_word;
      R_FE_AGC:       regs_apb_rdata = reg_q[RW_FE_AGC];
      R_FE_RRC:       regs_apb_rdata = reg_q[RW_FE_RRC];
      R_ACQ_SEARCH:   regs_apb_rdata = reg_q[RW_ACQ_SEARCH];
      R_ACQ_CARRIER:  regs_apb_rdata = reg_q[RW_ACQ_CARRIER];
      R_ACQ_TIMING:   regs_apb_rdata = reg_q[RW_ACQ_TIMING];
      R_CHEST:        regs_apb_rdata = reg_q[RW_CHEST];
      R_EQ:           regs_apb_rdata = reg_q[RW_EQ];
      R_TDI_BASE:     regs_apb_rdata = reg_q[RW_TDI_BASE];
      R_TDI_ERR:      regs_apb_rdata = reg_q[RW_TDI_ERR];
      R_DEMAP:        regs_apb_rdata = reg_q[RW_DEMAP];
      R_LDPC:         regs_apb_rdata = reg_q[RW_LDPC];
      R_OUTER:        regs_apb_rdata = reg_q[RW_OUTER];
      R_SNR:          regs_apb_rdata = {8'd0, chest_ctrl_status.taps, chest_ctrl_status.snr_db_q8};
      R_NOISE:        regs_apb_rdata = {16'd0, chest_ctrl_status.noise_var};
      R_MER:          regs_apb_rdata = {16'd0, stats_regs_mer};
      R_AGC_GAIN:     regs_apb_rdata = {20'd0, fe_ctrl_agc_gain};
      R_CARRIER_FREQ: regs_apb_rdata = 32'(acq_ctrl_status.carrier_freq);
      default:        regs_apb_hit = 1'b0;
    endcase
  end

endmodule
