// ============================================================================
// dld_acq.sv : acquisition and tracking, header table
// ============================================================================

module dld_acq
  import dld_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  dld_cfg_rx_t                   cfg_rx,
    input  dld_cfg_acq_t                  cfg_acq,
    input  dld_tbl_req_t                  tbl_req,
    output logic         [TBL_DATA_W-1:0] acq_ctrl_tbl_rdata,

    input  logic                   fe_acq_valid,
    input  dld_fe_acq_t            fe_acq_data,
    input  dld_fe_evt_t            fe_acq_evt,
    input  logic            [11:0] fe_acq_gain,
    input  logic                   ctrl_acq_relock,
    output dld_acq_fe_ctl_t        acq_fe_ctl,

    output logic          acq_ring_valid,
    output dld_acq_ring_t acq_ring_data,
    input  logic          fring_acq_overrun,

    output dld_acq_evt_t    acq_ctrl_evt,
    output dld_acq_status_t acq_ctrl_status,
    output logic            acq_ctrl_idle
);

  localparam int unsigned WINDOW = 512;
  localparam int unsigned SUM_W = 22;
  localparam int unsigned HDR_WORDS = 30;
  localparam int unsigned HDR_BITS = 32 * HDR_WORDS;
  localparam int unsigned TBL_WORDS = 192;
  localparam int unsigned TBL_AW = 8;

  // The large build has SRAM left for four lanes of the correlator's window,
  // so the other four stay in flops there
  localparam int unsigned WINDOW_MACRO_LANES = SMALL ? 8 : 4;

  logic enable;
  logic restart;

  assign enable  = cfg_rx.rx_enable;

  // Control's return to acquisition without lock acts as a sample gap
  assign restart = fe_acq_evt.sample_gap || ctrl_acq_relock;

  // ==========================================================================
  // Reference for one header mode
  // ==========================================================================
  // Sign of term k is header bit c+k xor bit c+k-1 of the core (offset c,
  // length L). Position j of the rotated reference holds term (j + L - 1)
  // mod 512, so that the newest symbol meets term L - 1. The correlator
  // finds which terms take part from L and its own turn count.
  function automatic logic [WINDOW-1:0] reference(logic [HDR_BITS-1:0] bits, int unsigned core,
                                                  int unsigned length);
    logic        [WINDOW-1:0] sign;
    int unsigned              k;
    for (int j = 0; j < WINDOW; j++) begin
      k       = (j + length - 1) % WINDOW;
      sign[j] = (k >= 1 && k < length) ? bits[core+k] ^ bits[core+k-1] : 1'b0;
    end
    return sign;
  endfunction

  // ==========================================================================
  // Header table and loader
  // ==========================================================================
  typedef enum logic [1:0] {
    LD_IDLE,
    LD_WAIT,
    LD_READ,
    LD_BUILD
  } load_state_e;

  load_state_e                  load_state;
  dld_hdr_mode_e                load_mode;
  logic                         load_start;
  logic                         load_done;
  logic          [         4:0] load_word;
  logic                         load_data_valid;
  logic          [HDR_BITS-1:0] hdr_bits;
  logic          [  WINDOW-1:0] ref_bits;
  logic                         ref_load;
  logic                         corr_busy;
  logic                         tbl_hit;
  logic                         tbl_read_s1;
  logic                         ram_en;
  logic                         ram_we;
  logic          [  TBL_AW-1:0] ram_addr;
  logic          [        31:0] ram_rdata;

  assign tbl_hit = tbl_req.valid && (tbl_req.sel == TBL_HDR) && (tbl_req.addr[7:6] != 2'b11) &&
      (tbl_req.addr[TBL_ADDR_W-1:8] == '0);

  // Control reaches the table only while stopped, the loader only while running
  always_comb begin
    if (!enable) begin
      ram_en   = tbl_hit;
      ram_we   = tbl_req.write;
      ram_addr = tbl_req.addr[TBL_AW-1:0];
    end else begin
      ram_en   = (load_state == LD_READ);
      ram_we   = 1'b0;
      ram_addr = {load_mode, 6'(load_word)};
    end
  end

  dld_ram_sp #(
      .WORDS(TBL_WORDS),
      .WIDTH(32)
  ) u_hdr_table (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(tbl_req.wdata),
      .rdata(ram_rdata)
  );

  always_comb begin
    unique case (load_mode)
      HDR_PN420: ref_bits = reference(hdr_bits, 82, 255);
      HDR_PN595: ref_bits = reference(hdr_bits, 42, 511);
      default:   ref_bits = reference(hdr_bits, 217, 511);
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_state         <= LD_IDLE;
      load_word          <= '0;
      load_data_valid    <= 1'b0;
      hdr_bits           <= '0;
      ref_load           <= 1'b0;
      load_done          <= 1'b0;
      tbl_read_s1        <= 1'b0;
      acq_ctrl_tbl_rdata <= '0;
    end else begin
      ref_load           <= 1'b0;
      load_done          <= 1'b0;

      // Table readback two cycles after the request
      tbl_read_s1        <= !enable && tbl_hit && !tbl_req.write;
      acq_ctrl_tbl_rdata <= tbl_read_s1 ? ram_rdata : '0;

      load_data_valid    <= (load_state == LD_READ) && enable;
      if (load_data_valid) begin
        hdr_bits <= {ram_rdata, hdr_bits[HDR_BITS-1:32]};
      end

      if (!enable) begin
        load_state <= LD_IDLE;
      end else begin
        unique case (load_state)
          LD_IDLE: begin
            if (load_start) begin
              load_state <= LD_WAIT;
            end
          end
          LD_WAIT: begin
            if (!corr_busy) begin
              load_word  <= '0;
              load_state <= LD_READ;
            end
          end
          LD_READ: begin
            load_word <= load_word + 5'd1;
            if (load_word == 5'(HDR_WORDS - 1)) begin
              load_state <= LD_BUILD;
            end
          end
          LD_BUILD: begin
            if (!load_data_valid) begin
              ref_load   <= 1'b1;
              load_done  <= 1'b1;
              load_state <= LD_IDLE;
            end
          end
          default: load_state <= LD_IDLE;
        endcase
      end
    end
  end

  // ==========================================================================
  // Symbols: on-time samples through a short queue
  // ==========================================================================
  logic              queue_valid;
  logic              queue_ready;
  dld_cplx12_t       queue_sym;
  logic              queue_in_ready;
  logic        [2:0] queue_count;
  logic              sym_accept;
  logic              sym_drop;
  logic              unused_queue_count;

  assign unused_queue_count = ^queue_count;

  dld_fifo #(
      .WIDTH(2 * SAMPLE_W),
      .DEPTH(4)
  ) u_sym_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (!enable),
      .in_valid (fe_acq_valid && fe_acq_data.on_time && enable),
      .in_ready (queue_in_ready),
      .in_data  (fe_acq_data.sample),
      .out_valid(queue_valid),
      .out_ready(queue_ready),
      .out_data (queue_sym),
      .count    (queue_count)
  );

  assign sym_accept = queue_valid && queue_ready;
  assign sym_drop   = fe_acq_valid && fe_acq_data.on_time && enable && !queue_in_ready;

  // ==========================================================================
  // Correlator and state machine
  // ==========================================================================
  logic                    corr_valid;
  logic signed [SUM_W-1:0] corr_re;
  logic signed [SUM_W-1:0] corr_im;
  logic        [SUM_W-1:0] corr_mag;
  logic        [SUM_W-1:0] corr_thresh;
  logic                    corr_above;
  logic                    unused_corr_thresh;
  logic signed [     23:0] nco_freq;
  logic                    coarse_start;
  logic signed [SUM_W-1:0] coarse_re;
  logic signed [SUM_W-1:0] coarse_im;
  logic                    carrier_clear;
  logic                    window_done;
  logic                    window_centered;
  logic        [     23:0] window_peak;
  logic                    lag_valid;
  logic        [     23:0] lag_index;
  dld_cplx12_t             lag_current;
  dld_cplx12_t             lag_old;
  logic                    carrier_lock;
  logic signed [     23:0] timing_step;
  logic                    search_span;
  logic                    timing_moved;
  logic                    window_tick;
  logic                    timing_lock;
  logic                    agc_freeze;
  logic                    burst_hold;
  logic                    hdr_near;
  logic                    burst_seen;

  dld_acq_corr #(
      .WINDOW     (WINDOW),
      .SUM_W      (SUM_W),
      .MACRO_LANES(WINDOW_MACRO_LANES)
  ) u_corr (
      .clk        (clk),
      .rst_n      (rst_n),
      .clear      (ref_load || !enable),
      .hold       (load_state != LD_IDLE),
      .ref_load   (ref_load),
      .ref_sign   (ref_bits),
      .thresh     (cfg_acq.search_thresh),
      .long_core  (load_mode != HDR_PN420),
      .sym_valid  (queue_valid),
      .sym_ready  (queue_ready),
      .sym        (queue_sym),
      .corr_valid (corr_valid),
      .corr_re    (corr_re),
      .corr_im    (corr_im),
      .corr_mag   (corr_mag),
      .corr_thresh(corr_thresh),
      .corr_above (corr_above),
      .busy       (corr_busy)
  );

  dld_acq_sync #(
      .SUM_W   (SUM_W),
      .HDR_BITS(HDR_BITS)
  ) u_sync (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .cfg_rx           (cfg_rx),
      .cfg_acq          (cfg_acq),
      .load_start       (load_start),
      .load_mode        (load_mode),
      .load_done        (load_done),
      .hdr_bits         (hdr_bits),
      .sym_accept       (sym_accept),
      .sym_drop         (sym_drop),
      .fe_loss          (enable && (fe_acq_evt.fifo_overflow || restart)),
      .sample_gap       (enable && restart),
      .sym              (queue_sym),
      .corr_valid       (corr_valid),
      .corr_re          (corr_re),
      .corr_im          (corr_im),
      .corr_mag         (corr_mag),
      .corr_above       (corr_above),
      .gain             (fe_acq_gain),
      .acq_ring_valid   (acq_ring_valid),
      .acq_ring_data    (acq_ring_data),
      .fring_acq_overrun(fring_acq_overrun),
      .coarse_start     (coarse_start),
      .coarse_re        (coarse_re),
      .coarse_im        (coarse_im),
      .carrier_clear    (carrier_clear),
      .window_done      (window_done),
      .window_centered  (window_centered),
      .window_peak      (window_peak),
      .lag_valid        (lag_valid),
      .lag_index        (lag_index),
      .lag_current      (lag_current),
      .lag_old          (lag_old),
      .carrier_lock     (carrier_lock),
      .nco_freq         (nco_freq),
      .window_tick      (window_tick),
      .search_span      (search_span),
      .timing_lock      (timing_lock),
      .timing_moved     (timing_moved),
      .evt              (acq_ctrl_evt),
      .status           (acq_ctrl_status)
  );

  // ==========================================================================
  // Carrier stages
  // ==========================================================================
  dld_acq_carrier #(
      .SUM_W   (SUM_W),
      .HDR_BITS(HDR_BITS)
  ) u_carrier (
      .clk              (clk),
      .rst_n            (rst_n),
      .enable           (enable),
      .kp_shift         (cfg_acq.carrier_kp_shift),
      .ki_shift         (cfg_acq.carrier_ki_shift),
      .medium_avg_frames(cfg_acq.medium_avg_frames),
      .mode             (load_mode),
      .hdr_bits         (hdr_bits),
      .coarse_start     (coarse_start),
      .coarse_re        (coarse_re),
      .coarse_im        (coarse_im),
      .carrier_clear    (carrier_clear),
      .window_done      (window_done),
      .window_centered  (window_centered && !burst_seen),
      .window_peak      (window_peak),
      .lag_valid        (lag_valid),
      .lag_index        (lag_index),
      .lag_current      (lag_current),
      .lag_old          (lag_old),
      .nco_freq         (nco_freq),
      .carrier_lock     (carrier_lock),
      .agc_freeze       (agc_freeze),
      .hdr_near         (hdr_near)
  );

  // ==========================================================================
  // Burst hold
  // ==========================================================================
  dld_acq_burst u_burst (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .frame_sync  (acq_ctrl_status.frame_sync),
      .hdr_near    (hdr_near),
      .fe_acq_valid(fe_acq_valid),
      .fe_acq_data (fe_acq_data),
      .burst_hold  (burst_hold)
  );

  // A header phase taken in a frame with a burst does not steer the fine loop
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      burst_seen <= 1'b0;
    end else if (!enable || window_done) begin
      burst_seen <= 1'b0;
    end else if (burst_hold) begin
      burst_seen <= 1'b1;
    end
  end

  // ==========================================================================
  // Timing loop
  // ==========================================================================
  dld_acq_timing u_timing (
      .clk         (clk),
      .rst_n       (rst_n),
      .enable      (enable),
      .kp_shift    (cfg_acq.timing_kp_shift),
      .ki_shift    (cfg_acq.timing_ki_shift),
      .fe_acq_valid(fe_acq_valid),
      .fe_acq_data (fe_acq_data),
      .frame_sync  (acq_ctrl_status.frame_sync),
      .frame_tick  (window_tick),
      .burst_hold  (burst_hold),
      .move_run    (search_span),
      .timing_step (timing_step),
      .timing_lock (timing_lock),
      .timing_moved(timing_moved)
  );

  // The phase correction is not used
  assign acq_fe_ctl.nco_freq        = nco_freq;
  assign acq_fe_ctl.nco_phase       = '0;
  assign acq_fe_ctl.nco_phase_valid = 1'b0;
  assign acq_fe_ctl.timing_step     = timing_step;
  assign acq_fe_ctl.agc_freeze      = agc_freeze || burst_hold;

  assign acq_ctrl_idle              = !enable && !corr_busy;
  assign unused_corr_thresh         = ^corr_thresh;

endmodule
