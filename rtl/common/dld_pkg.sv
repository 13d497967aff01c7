// ============================================================================
// dld_pkg.sv : shared types, widths and stream payloads
// ============================================================================

package dld_pkg;

  // ==========================================================================
  // Frame numerology
  // ==========================================================================
  localparam int unsigned BODY_LEN      = 3780;
  localparam int unsigned SI_LEN        = 36;
  localparam int unsigned DATA_LEN      = 3744;
  localparam int unsigned BRANCHES      = 52;
  localparam int unsigned DATA_GROUPS   = 72;
  localparam int unsigned HDR420_LEN    = 420;
  localparam int unsigned HDR595_LEN    = 595;
  localparam int unsigned HDR945_LEN    = 945;
  localparam int unsigned HDR_MAX_LEN   = 945;
  localparam int unsigned CIR_MAX_LEN   = 945;
  localparam int unsigned RING_WORDS    = 12288;
  localparam int unsigned CYCLES_PER_SYM = 80;

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam int unsigned ADC_W         = 12;
  localparam int unsigned SAMPLE_W      = 12;
  localparam int unsigned XF_W          = 16;
  localparam int unsigned EXP_W         = 6;
  localparam int unsigned BODY_ADDR_W   = 12;
  localparam int unsigned RING_ADDR_W   = 14;
  localparam int unsigned FRAME_NUM_W   = 16;
  localparam int unsigned TAP_POS_W     = 10;
  localparam int unsigned TAP_W         = 16;
  localparam int unsigned MAX_TAPS      = 128;
  localparam int unsigned SYM_IQ_W      = 14;
  localparam int unsigned CSI_W         = 4;
  localparam int unsigned TDI_M_W       = 10;
  localparam int unsigned TDI_M_MAX     = 720;
  localparam int unsigned TDI_M_SMALL   = 240;
  localparam int unsigned LLR_W         = 6;
  localparam int unsigned LLR_PER_BEAT  = 8;
  localparam int unsigned CW_BITS       = 7488;
  localparam int unsigned CW_BEATS      = CW_BITS / LLR_PER_BEAT;
  localparam int unsigned INFO_BEAT_W   = 32;
  localparam int unsigned ITER_W        = 6;
  localparam int unsigned RT_BUDGET_W   = 8;
  localparam int unsigned TS_FIFO_PKTS  = 24;

  // APB and table bus
  localparam int unsigned APB_ADDR_W    = 16;
  localparam int unsigned APB_DATA_W    = 32;
  localparam int unsigned TBL_ADDR_W    = 10;
  localparam int unsigned TBL_DATA_W    = 32;

  // AXI master
  localparam int unsigned AXI_ADDR_W    = 32;
  localparam int unsigned AXI_DATA_W    = 128;
  localparam int unsigned AXI_STRB_W    = AXI_DATA_W / 8;

  // ==========================================================================
  // Basic types
  // ==========================================================================
  typedef logic signed [EXP_W-1:0] dld_exp_t;
  typedef logic [FRAME_NUM_W-1:0]  dld_frame_num_t;
  typedef logic [BODY_ADDR_W-1:0]  dld_body_addr_t;
  typedef logic [RING_ADDR_W-1:0]  dld_ring_addr_t;
  typedef logic [TDI_M_W-1:0]      dld_tdi_m_t;

  typedef struct packed {
    logic signed [SAMPLE_W-1:0] re;
    logic signed [SAMPLE_W-1:0] im;
  } dld_cplx12_t;

  typedef struct packed {
    logic signed [XF_W-1:0] re;
    logic signed [XF_W-1:0] im;
  } dld_cplx16_t;

  // ==========================================================================
  // Modes
  // ==========================================================================
  typedef enum logic [1:0] {
    HDR_PN420 = 2'd0,
    HDR_PN595 = 2'd1,
    HDR_PN945 = 2'd2
  } dld_hdr_mode_e;

  typedef enum logic {
    CARRIER_MULTI  = 1'b0,
    CARRIER_SINGLE = 1'b1
  } dld_carrier_e;

  typedef enum logic [2:0] {
    QAM_4NR = 3'd0,
    QAM_4   = 3'd1,
    QAM_16  = 3'd2,
    QAM_32  = 3'd3,
    QAM_64  = 3'd4
  } dld_qam_e;

  typedef enum logic [1:0] {
    RATE_04 = 2'd0,
    RATE_06 = 2'd1,
    RATE_08 = 2'd2
  } dld_rate_e;

  // Mode of the data symbols mapped in one frame
  typedef struct packed {
    dld_carrier_e carrier;
    dld_qam_e     qam;
    dld_rate_e    rate;
    dld_tdi_m_t   tdi_m;
  } dld_data_mode_t;

  // ==========================================================================
  // Front end to acquisition (2 samples per symbol)
  // ==========================================================================
  typedef struct packed {
    dld_cplx12_t sample;
    logic        on_time;
  } dld_fe_acq_t;

  // Loop steering from acquisition back to the front end
  typedef struct packed {
    logic signed [23:0] nco_freq;     // cycles per output sample, 2^24 = one turn
    logic signed [23:0] nco_phase;    // phase correction, applied once per valid
    logic               nco_phase_valid;
    logic signed [23:0] timing_step;  // Farrow step is 2 + timing_step / 2^24 inputs
    logic               agc_freeze;
  } dld_acq_fe_ctl_t;

  // ==========================================================================
  // Acquisition to frame ring (1 sample per symbol)
  // ==========================================================================
  // The mode fields hold the committed mode and are valid with hdr_start.
  typedef struct packed {
    logic           two_iter;
    dld_data_mode_t mode;
    logic           hdr_start;   // first symbol of a frame header
    dld_hdr_mode_e  hdr_mode;
    dld_frame_num_t frame_num;
    logic           lost;        // frame in progress declared lost
  } dld_frame_tag_t;

  typedef struct packed {
    dld_cplx12_t    sample;
    dld_frame_tag_t tag;
  } dld_acq_ring_t;

  // Frame ring announcement: frame k ready once header k+1 holds a CIR span
  typedef struct packed {
    logic           two_iter;    // mode committed at header k
    dld_data_mode_t mode;
    dld_ring_addr_t hdr_base;    // ring address of header k's first symbol
    dld_ring_addr_t next_base;   // ring address of header k+1's first symbol
    dld_hdr_mode_e  hdr_mode;
    dld_frame_num_t frame_num;
    logic           lost;
  } dld_ring_frame_t;

  // ==========================================================================
  // Channel estimator to header removal
  // ==========================================================================
  typedef struct packed {
    logic [TAP_POS_W-1:0]    pos;
    logic signed [TAP_W-1:0] re;
    logic signed [TAP_W-1:0] im;
    logic                    last;
  } dld_tap_t;

  // ==========================================================================
  // Transform engine
  // ==========================================================================
  typedef enum logic [1:0] {
    XF_OP_FWD = 2'd0,   // load natural order, leave output order
    XF_OP_INV = 2'd1,   // from output order, leave natural order
    XF_OP_RMW = 2'd2,   // read-modify-write pass in place
    XF_OP_LOAD = 2'd3   // load only, no transform
  } dld_xf_op_e;

  typedef struct packed {
    dld_xf_op_e op;
    logic       load;      // take 3,780 words from the load stream first
    dld_exp_t   load_exp;  // block exponent of the loaded words
  } dld_xf_job_t;

  typedef struct packed {
    dld_cplx16_t data;
    logic        last;
  } dld_xf_load_t;

  // Toward eq, exp is the buffer's block exponent. Back to the engine, exp is
  // the pass's result exponent, and the value on the last word counts.
  typedef struct packed {
    dld_body_addr_t addr;
    dld_cplx16_t    data;
    dld_exp_t       exp;
    logic           last;
  } dld_xf_rmw_t;

  // Engine read port: data is valid exactly XF_RD_LAT cycles after rd_en
  localparam int unsigned XF_RD_LAT = 3;

  // Frame sequencer steps handed to the engine's clients
  typedef enum logic [2:0] {
    CH_STEP_CORR     = 3'd0,  // correlate header k, emit taps and noise
    CH_STEP_CFR_LOAD = 3'd1,  // stream the CIR into the engine
    CH_STEP_WIN_CORR = 3'd2   // correlate the cleaned window (iteration 2)
  } dld_ch_step_e;

  typedef enum logic [2:0] {
    HR_STEP_BODY_LOAD = 3'd0, // stream the reconstructed body into the engine
    HR_STEP_WIN_LOAD  = 3'd1, // stream the decision window (iteration 2)
    HR_STEP_DEC_READ  = 3'd2, // read time-domain decisions from the engine
    HR_STEP_ECHO_READ = 3'd3  // read the data echo of the window
  } dld_hr_step_e;

  typedef enum logic [2:0] {
    EQ_STEP_H_READ   = 3'd0,  // read CFR into the H store
    EQ_STEP_SLICE    = 3'd1,  // in-place slice of the body (RMW)
    EQ_STEP_MUL_H    = 3'd2,  // in-place multiply by H (RMW)
    EQ_STEP_MUL_W    = 3'd3,  // in-place multiply by W (RMW, single carrier)
    EQ_STEP_OUTPUT   = 3'd4   // equalize, deinterleave and deliver the frame
  } dld_eq_step_e;

  // ==========================================================================
  // Symbol stream
  // ==========================================================================
  typedef struct packed {
    logic signed [SYM_IQ_W-1:0] re;
    logic signed [SYM_IQ_W-1:0] im;
    logic [CSI_W-1:0]           csi;
  } dld_sym_t;

  typedef struct packed {
    dld_sym_t       sym;
    logic           frame_start;   // first data symbol of a frame
    dld_frame_num_t frame_num;
    dld_data_mode_t mode;          // mode signalled for this frame
    logic           disc;          // first symbol after a loss or restart
  } dld_eq_tdi_t;

  typedef struct packed {
    dld_sym_t       sym;
    logic           frame_start;   // first symbol mapped in a frame
    dld_data_mode_t mode;          // mode of the frame it was mapped in
    logic           disc;
  } dld_tdi_demap_t;

  // ==========================================================================
  // Codeword streams
  // ==========================================================================
  typedef struct packed {
    logic [LLR_PER_BEAT-1:0][LLR_W-1:0] llr;   // llr[0] first, signed
    logic                               cw_start;
    dld_rate_e                          rate;
    logic                               disc;
  } dld_demap_ldpc_t;

  typedef struct packed {
    logic [INFO_BEAT_W-1:0] bits;      // bits[0] first
    logic [5:0]             nbits;     // valid bits in this beat, 1 to 32
    logic                   cw_start;
    logic                   cw_last;
    dld_rate_e              rate;
    logic                   converged; // valid with cw_last
    logic [ITER_W-1:0]      iters;     // valid with cw_last
    logic                   disc;      // valid with cw_start
  } dld_ldpc_outer_t;

  typedef struct packed {
    logic [7:0] data;
    logic       start;
    logic       error;
  } dld_ts_byte_t;

  // ==========================================================================
  // Table bus from control (only while the receiver is stopped)
  // ==========================================================================
  typedef enum logic [3:0] {
    TBL_NONE    = 4'h0,
    TBL_HDR     = 4'h1,
    TBL_RRC     = 4'h2,
    TBL_SI      = 4'h3,
    TBL_PERM0   = 4'h4,
    TBL_PERM1   = 4'h5,
    TBL_PERM2   = 4'h6,
    TBL_PERM3   = 4'h7,
    TBL_NR      = 4'h8,
    TBL_LDPC0   = 4'h9,
    TBL_LDPC1   = 4'hA,
    TBL_OUTER   = 4'hB
  } dld_tbl_sel_e;

  typedef struct packed {
    logic                  valid;   // one-cycle request
    logic                  write;
    dld_tbl_sel_e          sel;     // APB region, paddr[15:12]
    logic [TBL_ADDR_W-1:0] addr;    // word within the region, paddr[11:2]
    logic [TBL_DATA_W-1:0] wdata;
  } dld_tbl_req_t;

  // Read data is returned by the owning unit exactly TBL_RD_LAT cycles after
  // the request and is zero otherwise, so control ORs the units' returns.
  localparam int unsigned TBL_RD_LAT = 2;

  // ==========================================================================
  // Configuration from control
  // ==========================================================================
  typedef struct packed {
    logic                    rx_enable;     // receiver runs
    logic                    auto_mode;     // data mode from SI
    logic                    hdr_auto;      // header mode searched
    dld_hdr_mode_e           hdr_forced;
    logic                    two_iter;      // reconstruction iterations 2
    dld_data_mode_t          mode;          // manual data mode, committed at frame start
  } dld_cfg_rx_t;

  typedef struct packed {
    logic [11:0] agc_target;
    logic [3:0]  agc_shift;
    logic [7:0]  rrc_taps;                  // odd, 1 to 129
  } dld_cfg_fe_t;

  typedef struct packed {
    logic [15:0] search_thresh;             // fraction of the ideal peak, 2^16 = 1
    logic [3:0]  confirm_frames;
    logic [3:0]  loss_frames;
    logic [3:0]  carrier_kp_shift;
    logic [3:0]  carrier_ki_shift;
    logic [3:0]  medium_avg_frames;
    logic [3:0]  timing_kp_shift;
    logic [3:0]  timing_ki_shift;
  } dld_cfg_acq_t;

  typedef struct packed {
    logic [7:0]  thresh_factor;
    logic [3:0]  iir_shift;
    logic        track_enable;
  } dld_cfg_chest_t;

  typedef struct packed {
    logic [1:0]  si_m_confirm;
    logic [15:0] si_thresh;
  } dld_cfg_eq_t;

  typedef struct packed {
    logic [19:0] dram_base;                 // address bits 31:12
    logic [15:0] timeout;                   // response timeout, units of 16 cycles
    logic [3:0]  wr_retries;
    logic [3:0]  rd_retries;
  } dld_cfg_tdi_t;

  typedef struct packed {
    logic [3:0]  phase_fail_count;
  } dld_cfg_demap_t;

  typedef struct packed {
    logic [RT_BUDGET_W-1:0] rt_budget;      // units of 1,024 cycles
    logic [ITER_W-1:0]      max_iters;
    logic [1:0]             offset;
    logic                   rt_abort;
  } dld_cfg_ldpc_t;

  typedef struct packed {
    logic [2:0]  ts_confirm;
    logic [1:0]  bch_t;                     // 1 or 2
    logic [2:0]  sync_flywheel;
  } dld_cfg_outer_t;

  typedef struct packed {
    dld_cfg_rx_t    rx;
    dld_cfg_fe_t    fe;
    dld_cfg_acq_t   acq;
    dld_cfg_chest_t chest;
    dld_cfg_eq_t    eq;
    dld_cfg_tdi_t   tdi;
    dld_cfg_demap_t demap;
    dld_cfg_ldpc_t  ldpc;
    dld_cfg_outer_t outer;
  } dld_cfg_t;

  // ==========================================================================
  // Events (one-cycle pulses) and status toward control
  // ==========================================================================
  typedef struct packed {
    logic fifo_overflow;
    logic sample_gap;
  } dld_fe_evt_t;

  typedef struct packed {
    logic frame_start;     // committed frame boundary, shadows take effect
    logic ring_overrun;
    logic frame_lost;
    logic sync_lost;
    logic sync_found;
  } dld_acq_evt_t;

  typedef struct packed {
    logic signal_lock;
    logic frame_sync;
    logic carrier_lock;
    logic timing_lock;
    dld_hdr_mode_e hdr_mode;
    logic signed [23:0] carrier_freq;
  } dld_acq_status_t;

  typedef struct packed {
    logic tap_overflow;
  } dld_chest_evt_t;

  typedef struct packed {
    logic [15:0] noise_var;
    logic [15:0] snr_db_q8;     // SNR in dB, unsigned 8.8
    logic [7:0]  taps;
  } dld_chest_status_t;

  typedef struct packed {
    logic mer_done;      // MER register of the frame just written
    logic si_fail;
    logic si_ok;
    logic frame_done;
  } dld_eq_evt_t;

  typedef struct packed {
    logic [15:0]    mer_db_q8;  // MER in dB, unsigned 8.8
    logic           si_lock;
    dld_data_mode_t active_mode;
  } dld_eq_status_t;

  typedef struct packed {
    logic axi_hung;
    logic axi_wr_err;
    logic axi_rd_err;
    logic axi_timeout;
    logic restart;
    logic modeq_overflow;
  } dld_tdi_evt_t;

  typedef struct packed {
    logic hung;             // drain abandoned, left only by reset
    logic idle;             // no AXI transaction open
    logic filled;           // every branch holds its full depth
  } dld_tdi_status_t;

  typedef struct packed {
    logic cw_dropped;       // partial codeword dropped at a realignment
    logic phase_switch;
  } dld_demap_evt_t;

  typedef struct packed {
    logic              tbl_error; // a rate's shift table broke a limit
    logic              cw_done;
    logic              cw_fail;
    logic              rt_abort;
    logic [ITER_W-1:0] iters;     // valid with cw_done
  } dld_ldpc_evt_t;

  typedef struct packed {
    logic [2:0] tbl_bad;          // per rate, decoding refused
  } dld_ldpc_status_t;

  typedef struct packed {
    logic bch_fail;
    logic bch_corrected;
    logic pkt_out;
    logic pkt_error;
    logic pkt_discard;
    logic ts_drop;
    logic ts_sync_lost;
  } dld_outer_evt_t;

  // Units report idle so that a cleared enable can complete
  typedef struct packed {
    logic frontend;
    logic acq;
    logic chest;
    logic hdrrm;
    logic xform;
    logic eq;
    logic tdi;
    logic demap;
    logic ldpc;
    logic outer;
  } dld_idle_t;

endpackage
