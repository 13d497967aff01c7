// ============================================================================
// dld_ctrl_pkg.sv : register offsets and field positions
// ============================================================================

package dld_ctrl_pkg;

  localparam int unsigned REG_WORD_W = 10;

  // ==========================================================================
  // Word offsets in region 0 (byte offset / 4)
  // ==========================================================================
  localparam logic [REG_WORD_W-1:0] R_ID = 10'h000;
  localparam logic [REG_WORD_W-1:0] R_BUILD = 10'h001;
  localparam logic [REG_WORD_W-1:0] R_CTRL = 10'h002;
  localparam logic [REG_WORD_W-1:0] R_MODE = 10'h003;
  localparam logic [REG_WORD_W-1:0] R_MODE_ACTIVE = 10'h004;
  localparam logic [REG_WORD_W-1:0] R_STATUS = 10'h005;
  localparam logic [REG_WORD_W-1:0] R_IRQ_STATUS = 10'h006;
  localparam logic [REG_WORD_W-1:0] R_IRQ_ENABLE = 10'h007;
  localparam logic [REG_WORD_W-1:0] R_RX_MODE = 10'h008;
  localparam logic [REG_WORD_W-1:0] R_FE_AGC = 10'h009;
  localparam logic [REG_WORD_W-1:0] R_FE_RRC = 10'h00A;
  localparam logic [REG_WORD_W-1:0] R_ACQ_SEARCH = 10'h00B;
  localparam logic [REG_WORD_W-1:0] R_ACQ_CARRIER = 10'h00C;
  localparam logic [REG_WORD_W-1:0] R_ACQ_TIMING = 10'h00D;
  localparam logic [REG_WORD_W-1:0] R_CHEST = 10'h00E;
  localparam logic [REG_WORD_W-1:0] R_EQ = 10'h00F;
  localparam logic [REG_WORD_W-1:0] R_TDI_BASE = 10'h010;
  localparam logic [REG_WORD_W-1:0] R_TDI_ERR = 10'h011;
  localparam logic [REG_WORD_W-1:0] R_DEMAP = 10'h012;
  localparam logic [REG_WORD_W-1:0] R_LDPC = 10'h013;
  localparam logic [REG_WORD_W-1:0] R_OUTER = 10'h014;
  localparam logic [REG_WORD_W-1:0] R_SNR = 10'h015;
  localparam logic [REG_WORD_W-1:0] R_NOISE = 10'h016;
  localparam logic [REG_WORD_W-1:0] R_MER = 10'h017;
  localparam logic [REG_WORD_W-1:0] R_AGC_GAIN = 10'h018;
  localparam logic [REG_WORD_W-1:0] R_CARRIER_FREQ = 10'h019;
  localparam logic [REG_WORD_W-1:0] R_LDPC_ITER = 10'h01A;
  localparam logic [REG_WORD_W-1:0] R_LDPC_ITER_ACC = 10'h01B;
  localparam logic [REG_WORD_W-1:0] R_CNT_FIRST = 10'h020;

  // ==========================================================================
  // Counters, in address order from R_CNT_FIRST
  // ==========================================================================
  localparam int unsigned CNT_CW = 0;
  localparam int unsigned CNT_CW_FAIL = 1;
  localparam int unsigned CNT_PKT = 2;
  localparam int unsigned CNT_PKT_ERR = 3;
  localparam int unsigned CNT_FIFO_OVF = 4;
  localparam int unsigned CNT_RING_OVR = 5;
  localparam int unsigned CNT_FRAME_LOST = 6;
  localparam int unsigned CNT_SYNC_LOST = 7;
  localparam int unsigned CNT_SI_FAIL = 8;
  localparam int unsigned CNT_AXI_WR_ERR = 9;
  localparam int unsigned CNT_AXI_RD_ERR = 10;
  localparam int unsigned CNT_AXI_TIMEOUT = 11;
  localparam int unsigned CNT_TDI_RESTART = 12;
  localparam int unsigned CNT_CW_DROP = 13;
  localparam int unsigned CNT_RT_ABORT = 14;
  localparam int unsigned CNT_BCH_FAIL = 15;
  localparam int unsigned CNT_PKT_DISCARD = 16;
  localparam int unsigned CNT_TS_DROP = 17;
  localparam int unsigned CNT_APB_ERR = 18;
  localparam int unsigned CNT_RELOCK = 19;
  localparam int unsigned CNT_NUM = 20;

  // The first four count traffic and are 32 bits wide, the rest 16
  localparam int unsigned CNT_WIDE_NUM = 4;
  localparam int unsigned CNT_WIDE_W = 32;
  localparam int unsigned CNT_NARROW_W = 16;

  // ==========================================================================
  // Interrupt causes
  // ==========================================================================
  localparam int unsigned IRQ_FIFO_OVF = 0;
  localparam int unsigned IRQ_SAMPLE_GAP = 1;
  localparam int unsigned IRQ_RING_OVR = 2;
  localparam int unsigned IRQ_FRAME_LOST = 3;
  localparam int unsigned IRQ_SYNC_LOST = 4;
  localparam int unsigned IRQ_SYNC_FOUND = 5;
  localparam int unsigned IRQ_TAP_OVF = 6;
  localparam int unsigned IRQ_SI_FAIL = 7;
  localparam int unsigned IRQ_AXI_WR_ERR = 8;
  localparam int unsigned IRQ_AXI_RD_ERR = 9;
  localparam int unsigned IRQ_AXI_TIMEOUT = 10;
  localparam int unsigned IRQ_TDI_RESTART = 11;
  localparam int unsigned IRQ_MODEQ_OVF = 12;
  localparam int unsigned IRQ_CW_DROP = 13;
  localparam int unsigned IRQ_PHASE_SWITCH = 14;
  localparam int unsigned IRQ_CW_FAIL = 15;
  localparam int unsigned IRQ_RT_ABORT = 16;
  localparam int unsigned IRQ_BCH_FAIL = 17;
  localparam int unsigned IRQ_PKT_ERR = 18;
  localparam int unsigned IRQ_PKT_DISCARD = 19;
  localparam int unsigned IRQ_TS_DROP = 20;
  localparam int unsigned IRQ_TS_SYNC_LOST = 21;
  localparam int unsigned IRQ_LOCK_CHANGE = 22;
  localparam int unsigned IRQ_TDI_HUNG = 23;
  localparam int unsigned IRQ_LDPC_TBL = 24;
  localparam int unsigned IRQ_NUM = 25;

  // ==========================================================================
  // Fixed values
  // ==========================================================================
  localparam logic [31:0] ID_VALUE = 32'h444C_4430;
  localparam logic [15:0] VERSION = 16'h0100;

endpackage
