// ============================================================================
// dld_eq.sv : MMSE equalizer, SI decoder and frame mode
// ============================================================================

module dld_eq
  import dld_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input dld_cfg_rx_t cfg_rx,
    input dld_cfg_eq_t cfg_eq,

    // Table bus
    input  dld_tbl_req_t                  tbl_req,
    output logic         [TBL_DATA_W-1:0] eq_ctrl_tbl_rdata,

    // Frame sequencer
    input  logic            fseq_eq_step_valid,
    input  dld_eq_step_e    fseq_eq_step,
    input  dld_ring_frame_t fseq_eq_frame,
    output logic            eq_fseq_done,

    // Engine read port
    output logic           eq_xf_rd_en,
    output dld_body_addr_t eq_xf_rd_addr,
    input  dld_cplx16_t    xf_eq_rd_data,
    input  dld_exp_t       xf_eq_result_exp,

    // Engine read-modify-write port
    input  logic        xf_eq_rmw_valid,
    output logic        eq_xf_rmw_ready,
    input  dld_xf_rmw_t xf_eq_rmw_data,
    output logic        eq_xf_rmw_valid,
    input  logic        xf_eq_rmw_ready,
    output dld_xf_rmw_t eq_xf_rmw_data,

    // Channel estimator
    input logic [15:0] chest_eq_noise_var,

    // Frequency deinterleaver, and its inverse permutation for the slice pass
    output logic           eq_fdi_pos_rd_en,
    output dld_body_addr_t eq_fdi_pos_rd_carrier,
    input  dld_body_addr_t fdi_eq_pos,
    input  logic           fdi_eq_valid,
    input  dld_body_addr_t fdi_eq_carrier,
    input  logic           fdi_eq_last,
    output logic           eq_fdi_valid,
    input  logic           fdi_eq_ready,
    output dld_sym_t       eq_fdi_sym,
    output dld_data_mode_t eq_fdi_mode,
    output logic           eq_fdi_disc,

    // Control
    output dld_eq_evt_t    eq_ctrl_evt,
    output dld_eq_status_t eq_ctrl_status,
    output logic           eq_ctrl_idle
);

  localparam int unsigned H_W = 12;
  localparam int unsigned POW_W = 2 * H_W;
  localparam int unsigned PROD_W = XF_W + H_W + 1;
  localparam int unsigned LEAD_W = $clog2(POW_W + 1);
  localparam int unsigned HEXP_W = EXP_W + 1;
  localparam int unsigned SHIFT_W = 8;
  localparam int unsigned OUT_DEPTH = 32;
  localparam int unsigned MMSE_LAT = 14;
  localparam int unsigned SYM_IDX_W = $clog2(SI_LEN);
  localparam logic [2*H_W-1:0] SC_UNITY = {H_W'(1), H_W'(0)};

  typedef struct packed {
    logic     si;
    logic     first_data;
    logic     last;
    dld_sym_t sym;
  } out_entry_t;

  // ==========================================================================
  // Step control
  // ==========================================================================
  logic h_read_active;
  logic output_active;
  logic rmw_active;
  logic h_read_start;
  logic output_start;
  logic rmw_start;
  logic h_read_done;
  logic output_done;
  logic rmw_done;
  logic rmw_take;
  dld_body_addr_t rmw_carrier;

  assign h_read_start = fseq_eq_step_valid && (fseq_eq_step == EQ_STEP_H_READ);
  assign output_start = fseq_eq_step_valid && (fseq_eq_step == EQ_STEP_OUTPUT);
  assign rmw_start    = fseq_eq_step_valid && (fseq_eq_step inside {EQ_STEP_SLICE, EQ_STEP_MUL_H,
                                                                  EQ_STEP_MUL_W});

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      eq_fseq_done <= 1'b0;
    end else begin
      eq_fseq_done <= h_read_done || output_done || rmw_done;
    end
  end

  // ==========================================================================
  // H_READ and the H store
  // ==========================================================================
  logic signed [HEXP_W-1:0] h_exp;
  logic        [ 2*H_W-1:0] h_ram_rdata;
  logic                     h_read_busy;

  dld_eq_hstore u_hstore (
      .clk             (clk),
      .rst_n           (rst_n),
      .h_read_start    (h_read_start),
      .h_read_active   (h_read_active),
      .h_read_done     (h_read_done),
      .h_read_busy     (h_read_busy),
      .h_exp           (h_exp),
      .eq_xf_rd_en     (eq_xf_rd_en),
      .eq_xf_rd_addr   (eq_xf_rd_addr),
      .xf_eq_rd_data   (xf_eq_rd_data),
      .xf_eq_result_exp(xf_eq_result_exp),
      .fdi_eq_valid    (fdi_eq_valid),
      .fdi_eq_carrier  (fdi_eq_carrier),
      .rmw_active      (rmw_active),
      .rmw_take        (rmw_take),
      .rmw_carrier     (rmw_carrier),
      .h_ram_rdata     (h_ram_rdata)
  );

  // ==========================================================================
  // OUTPUT: frame constants
  // ==========================================================================
  logic           [  POW_W-1:0] noise_mant;
  logic           [ LEAD_W-1:0] noise_lead;
  logic                         noise_zero;
  logic signed    [SHIFT_W-1:0] exp_offset;
  logic                         single;
  logic           [  CSI_W-1:0] frame_csi;
  logic                         frame_lost;
  logic                         frame_disc;
  logic                         auto_mode;
  dld_data_mode_t               manual_mode;
  dld_frame_num_t               last_frame_num;

  dld_eq_frame #(
      .SMALL(SMALL)
  ) u_frame (
      .clk              (clk),
      .rst_n            (rst_n),
      .cfg_rx           (cfg_rx),
      .output_take      (output_start && !output_active),
      .pass_take        (rmw_start && !rmw_active),
      .pass_slice       (fseq_eq_step == EQ_STEP_SLICE),
      .frame            (fseq_eq_frame),
      .chest_eq_noise_var(chest_eq_noise_var),
      .xf_eq_result_exp (xf_eq_result_exp),
      .h_exp            (h_exp),
      .noise_mant       (noise_mant),
      .noise_lead       (noise_lead),
      .noise_zero       (noise_zero),
      .exp_offset       (exp_offset),
      .single           (single),
      .frame_lost       (frame_lost),
      .frame_disc       (frame_disc),
      .auto_mode        (auto_mode),
      .manual_mode      (manual_mode),
      .last_frame_num   (last_frame_num)
  );

  // ==========================================================================
  // OUTPUT: carrier pipeline
  // ==========================================================================
  logic                       carrier_valid_r1;
  logic                       carrier_valid_r2;
  dld_cplx16_t                body_r1;
  dld_cplx16_t                body_r2;
  logic        [   2*H_W-1:0] h_r2;
  logic                       mmse_valid;
  dld_sym_t                   mmse_sym;
  dld_cplx16_t                mmse_wide;
  logic signed [  PROD_W-1:0] mmse_cross_re;
  logic signed [  PROD_W-1:0] mmse_cross_im;
  logic                       mul_h_active;
  logic        [MMSE_LAT+1:0] last_pipe;
  logic        [  LEAD_W-1:0] mmse_denom_lead;
  logic                       mmse_recip_valid;
  logic        [        11:0] mmse_recip;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_valid_r1 <= 1'b0;
      carrier_valid_r2 <= 1'b0;
      last_pipe        <= '0;
    end else begin
      carrier_valid_r1 <= (fdi_eq_valid && output_active) || rmw_take;
      carrier_valid_r2 <= carrier_valid_r1;
      last_pipe        <= {last_pipe[MMSE_LAT:0], fdi_eq_valid && output_active && fdi_eq_last};
    end
  end

  // The H store output is registered before the multipliers because the
  // RAM macro's access time leaves no room for a multiply in that cycle.
  always_ff @(posedge clk) begin
    if (rmw_take) begin
      body_r1 <= xf_eq_rmw_data.data;
    end else if (fdi_eq_valid) begin
      body_r1 <= xf_eq_rd_data;
    end
    if (carrier_valid_r1) begin
      body_r2 <= body_r1;
      h_r2    <= single ? SC_UNITY : h_ram_rdata;
    end
  end

  dld_eq_mmse u_mmse (
      .clk       (clk),
      .rst_n     (rst_n),
      .noise_mant(noise_mant),
      .noise_lead(noise_lead),
      .noise_zero(noise_zero),
      .exp_offset(exp_offset),
      .mul_h     (mul_h_active),
      .in_valid  (carrier_valid_r2),
      .in_body   (body_r2),
      .in_h_re   (h_r2[2*H_W-1:H_W]),
      .in_h_im   (h_r2[H_W-1:0]),
      .out_valid (mmse_valid),
      .out_sym   (mmse_sym),
      .out_wide  (mmse_wide),
      .out_cross_re(mmse_cross_re),
      .out_cross_im(mmse_cross_im),
      .out_denom_lead (mmse_denom_lead),
      .out_recip_valid(mmse_recip_valid),
      .out_recip      (mmse_recip)
  );

  // Symbol index at the pipeline output, held at SI_LEN past the SI symbols
  logic     [SYM_IDX_W-1:0] out_index;
  logic                     push_si;
  logic                     push_last;
  dld_sym_t                 push_sym;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_index <= '0;
    end else if (output_start && !output_active) begin
      out_index <= '0;
    end else if (mmse_valid && output_active && push_si) begin
      out_index <= out_index + 1'b1;
    end
  end

  always_comb begin
    push_si   = (out_index < SYM_IDX_W'(SI_LEN));
    push_last = last_pipe[MMSE_LAT+1];
    push_sym  = frame_lost ? '0 : mmse_sym;
    if (single && !frame_lost) begin
      push_sym.csi = frame_csi;
    end
  end

  // ==========================================================================
  // SI decoder and frame mode
  // ==========================================================================
  logic                          si_busy;
  logic                          si_done;
  logic                          si_found;
  logic           [         5:0] si_pattern;
  logic signed    [SYM_IQ_W+7:0] si_metric;
  dld_data_mode_t                si_mode;
  dld_data_mode_t                frame_mode;
  dld_data_mode_t                active_mode;
  logic                          active_valid;
  dld_data_mode_t                lost_mode;
  dld_data_mode_t                out_mode;
  logic                          mode_ready;
  logic                          si_lock;
  logic                          mer_update;

  dld_eq_si #(
      .SMALL(SMALL)
  ) u_si (
      .clk         (clk),
      .rst_n       (rst_n),
      .tbl_req     (tbl_req),
      .tbl_rdata   (eq_ctrl_tbl_rdata),
      .sym_valid   (mmse_valid && output_active && push_si && !frame_lost),
      .sym_index   (out_index),
      .sym_re      (mmse_sym.re),
      .sym_im      (mmse_sym.im),
      .thresh      (cfg_eq.si_thresh),
      .busy        (si_busy),
      .done        (si_done),
      .found       (si_found),
      .best_pattern(si_pattern),
      .best_metric (si_metric),
      .best_mode   (si_mode)
  );

  // A new M restarts the deinterleaver, so one wrongly decided SI must not
  // change it. M follows the SI only once si_m_confirm decided frames in a
  // row have given the same new value. The first M since reset or enable is
  // taken at once.
  logic       m_known;
  dld_tdi_m_t m_candidate;
  logic [1:0] m_run;
  logic [1:0] m_run_next;
  logic       m_take;

  assign m_run_next = ((m_run != '0) && (si_mode.tdi_m == m_candidate))
                    ? ((m_run == '1) ? m_run : m_run + 2'd1) : 2'd1;
  assign m_take     = !m_known || (si_mode.tdi_m == active_mode.tdi_m)
                   || (m_run_next >= cfg_eq.si_m_confirm);

  always_comb begin
    frame_mode = manual_mode;
    if (auto_mode) begin
      if (si_found) begin
        frame_mode.qam   = si_mode.qam;
        frame_mode.rate  = si_mode.rate;
        frame_mode.tdi_m = m_take ? si_mode.tdi_m : active_mode.tdi_m;
      end else if (active_valid) begin
        frame_mode         = active_mode;
        frame_mode.carrier = manual_mode.carrier;
      end
    end
  end

  // A lost frame makes no SI decision. It keeps the last decided mode in
  // automatic mode, and takes its own tag in manual mode or when no frame has
  // been decided since reset.
  always_comb begin
    lost_mode = fseq_eq_frame.mode;
    if (cfg_rx.auto_mode && active_valid) begin
      lost_mode.qam   = active_mode.qam;
      lost_mode.rate  = active_mode.rate;
      lost_mode.tdi_m = active_mode.tdi_m;
    end
  end

  // The candidate is read only while a run is counted, and every decision
  // that starts or extends a run writes it
  always_ff @(posedge clk) begin
    if (si_done) begin
      m_candidate <= si_mode.tdi_m;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_known <= 1'b0;
      m_run   <= '0;
    end else if (!cfg_rx.rx_enable) begin
      m_known <= 1'b0;
      m_run   <= '0;
    end else if (output_start && !output_active && fseq_eq_frame.lost) begin
      m_run <= '0;
    end else if (si_done) begin
      if (!auto_mode || !si_found || m_take) begin
        m_run <= '0;
      end else begin
        m_run <= m_run_next;
      end
      if (!auto_mode) begin
        m_known <= 1'b0;
      end else if (si_found) begin
        m_known <= 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mode_ready   <= 1'b0;
      active_mode  <= '0;
      active_valid <= 1'b0;
      out_mode     <= '0;
      si_lock      <= 1'b0;
      eq_ctrl_evt  <= '0;
    end else begin
      eq_ctrl_evt <= '0;
      if (output_start && !output_active) begin
        mode_ready <= fseq_eq_frame.lost;
        if (fseq_eq_frame.lost) begin
          out_mode <= lost_mode;
        end
      end else if (si_done) begin
        mode_ready          <= 1'b1;
        active_mode         <= frame_mode;
        out_mode            <= frame_mode;
        active_valid        <= 1'b1;
        si_lock             <= si_found;
        eq_ctrl_evt.si_ok   <= si_found;
        eq_ctrl_evt.si_fail <= !si_found;
      end
      eq_ctrl_evt.frame_done <= output_done;
      eq_ctrl_evt.mer_done   <= mer_update;
    end
  end

  // ==========================================================================
  // Output buffer
  // ==========================================================================
  // The carrier pipeline never stalls. fdi keeps at most OUT_DEPTH carriers
  // between its read request and the transfer here, so the buffer cannot
  // overflow while data symbols wait for the SI decision.
  localparam int unsigned COUNT_W = $clog2(OUT_DEPTH + 1);
  localparam int unsigned POP_INDEX_W = $clog2(SI_LEN + 2);

  logic                         fifo_in_ready;
  logic                         fifo_out_valid;
  out_entry_t                   fifo_out;
  logic       [    COUNT_W-1:0] fifo_count;
  logic                         pop;
  logic       [POP_INDEX_W-1:0] pop_index;
  logic                         last_pushed;

  dld_fifo #(
      .WIDTH($bits(dld_sym_t)),
      .DEPTH(OUT_DEPTH)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (mmse_valid && output_active),
      .in_ready (fifo_in_ready),
      .in_data  (push_sym),
      .out_valid(fifo_out_valid),
      .out_ready(pop),
      .out_data (fifo_out.sym),
      .count    (fifo_count)
  );

  // The flags of a symbol follow from its place in the step, so the buffer
  // holds the symbol alone. The last symbol is the one left once it has
  // been pushed.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pop_index   <= '0;
      last_pushed <= 1'b0;
    end else if (output_start && !output_active) begin
      pop_index   <= '0;
      last_pushed <= 1'b0;
    end else begin
      if (pop && (pop_index <= POP_INDEX_W'(SI_LEN))) begin
        pop_index <= pop_index + 1'b1;
      end
      if (mmse_valid && output_active && push_last) begin
        last_pushed <= 1'b1;
      end
    end
  end

  assign fifo_out.si         = (pop_index < POP_INDEX_W'(SI_LEN));
  assign fifo_out.first_data = (pop_index == POP_INDEX_W'(SI_LEN));
  assign fifo_out.last       = last_pushed && (fifo_count == COUNT_W'(1));

  assign eq_fdi_valid = fifo_out_valid && (fifo_out.si || mode_ready);
  assign eq_fdi_sym   = fifo_out.sym;
  assign eq_fdi_mode  = out_mode;
  assign eq_fdi_disc  = fifo_out.first_data && frame_disc;
  assign pop          = eq_fdi_valid && fdi_eq_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      output_active <= 1'b0;
    end else if (output_start && !output_active) begin
      output_active <= 1'b1;
    end else if (pop && fifo_out.last) begin
      output_active <= 1'b0;
    end
  end

  assign output_done = pop && fifo_out.last;

  // ==========================================================================
  // MER of the data symbols
  // ==========================================================================
  logic        mer_busy;
  logic [15:0] mer_db_q8;

  dld_eq_mer u_mer (
      .clk       (clk),
      .rst_n     (rst_n),
      .sym_valid (pop && !fifo_out.si && !frame_lost),
      .sym       (fifo_out.sym),
      .qam       (active_mode.qam),
      .frame_end (output_done && !frame_lost),
      .busy      (mer_busy),
      .mer_update(mer_update),
      .mer_db_q8 (mer_db_q8)
  );

  // ==========================================================================
  // Read-modify-write passes
  // ==========================================================================
  dld_eq_rmw #(
      .SMALL(SMALL)
  ) u_rmw (
      .clk                  (clk),
      .rst_n                (rst_n),
      .pass_start           (rmw_start && !rmw_active),
      .pass_step            (fseq_eq_step),
      .pass_single          (!SMALL && (fseq_eq_frame.mode.carrier == CARRIER_SINGLE)),
      .pass_qam             (fseq_eq_frame.mode.qam),
      .pass_auto            (cfg_rx.auto_mode),
      .pass_frame           (fseq_eq_frame.frame_num),
      .pass_tdi_m           (active_mode.tdi_m),
      .buffer_exp           (xf_eq_result_exp),
      .h_exp                (h_exp),
      .pass_active          (rmw_active),
      .pass_done            (rmw_done),
      .decide_valid         (si_done),
      .decide_frame         (last_frame_num),
      .decide_qam           (frame_mode.qam),
      .history_clear        (!cfg_rx.rx_enable),
      .xf_eq_rmw_valid      (xf_eq_rmw_valid),
      .eq_xf_rmw_ready      (eq_xf_rmw_ready),
      .eq_xf_rmw_valid      (eq_xf_rmw_valid),
      .xf_eq_rmw_ready      (xf_eq_rmw_ready),
      .eq_xf_rmw_data       (eq_xf_rmw_data),
      .word_take            (rmw_take),
      .word_carrier         (rmw_carrier),
      .word_addr            (xf_eq_rmw_data.addr),
      .eq_fdi_pos_rd_en     (eq_fdi_pos_rd_en),
      .eq_fdi_pos_rd_carrier(eq_fdi_pos_rd_carrier),
      .fdi_eq_pos           (fdi_eq_pos),
      .carrier_valid_r1     (carrier_valid_r1),
      .carrier_valid_r2     (carrier_valid_r2),
      .mul_h_active         (mul_h_active),
      .cross_re             (mmse_cross_re),
      .cross_im             (mmse_cross_im),
      .mmse_valid           (mmse_valid),
      .mmse_sym             (mmse_sym),
      .mmse_wide            (mmse_wide)
  );

  // ==========================================================================
  // Single-carrier frame CSI
  // ==========================================================================
  if (SMALL) begin : g_no_single
    assign frame_csi = '0;
  end else begin : g_single
    dld_eq_sc u_sc (
        .clk        (clk),
        .rst_n      (rst_n),
        .pass_start (rmw_start && !rmw_active && (fseq_eq_step == EQ_STEP_MUL_W)),
        .pass_done  (rmw_done),
        .noise_mant (noise_mant),
        .noise_lead (noise_lead),
        .denom_lead (mmse_denom_lead),
        .recip_valid(mmse_recip_valid),
        .recip      (mmse_recip),
        .frame_csi  (frame_csi)
    );
  end

  // ==========================================================================
  // Status
  // ==========================================================================
  always_comb begin
    eq_ctrl_status.mer_db_q8   = mer_db_q8;
    eq_ctrl_status.si_lock     = si_lock;
    eq_ctrl_status.active_mode = active_mode;
  end

  assign eq_ctrl_idle = !h_read_active && !output_active && !rmw_active && !si_busy
                     && !h_read_busy && !fifo_out_valid && !mer_busy;

  logic unused_ok;
  assign unused_ok = ^{SMALL, fifo_in_ready, si_pattern, si_metric, si_mode.carrier,
                       mmse_denom_lead, mmse_recip_valid, mmse_recip,
                       cfg_rx.hdr_auto, cfg_rx.hdr_forced, cfg_rx.two_iter,
                       fseq_eq_frame.hdr_base, fseq_eq_frame.next_base, fseq_eq_frame.hdr_mode,
                       xf_eq_rmw_data.exp, xf_eq_rmw_data.last};

endmodule
