// ============================================================================
// dld_hdrrm.sv : header removal and cyclic reconstruction unit top
// ============================================================================

module dld_hdrrm
  import dld_pkg::*;
  import dld_hdrrm_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic            clk,
    input  logic            rst_n,
    input  dld_cfg_rx_t     cfg_rx,
    input  dld_tbl_req_t    tbl_req,
    input  logic            fseq_hdrrm_step_valid,
    input  dld_hr_step_e    fseq_hdrrm_step,
    input  dld_ring_frame_t fseq_hdrrm_frame,
    output logic            hdrrm_fseq_done,
    output logic            hdrrm_fring_rd_valid,
    input  logic            fring_hdrrm_rd_ready,
    output dld_ring_addr_t  hdrrm_fring_rd_addr,
    input  logic            fring_hdrrm_rd_data_valid,
    input  dld_cplx12_t     fring_hdrrm_rd_data,
    input  logic            chest_hdrrm_tap_valid,
    output logic            hdrrm_chest_tap_ready,
    input  dld_tap_t        chest_hdrrm_tap,
    input  dld_cplx12_t     chest_hdrrm_phase,
    output logic            hdrrm_chest_win_valid,
    input  logic            chest_hdrrm_win_ready,
    output dld_cplx16_t     hdrrm_chest_win_data,
    output logic            hdrrm_xf_load_valid,
    input  logic            xf_hdrrm_load_ready,
    output dld_xf_load_t    hdrrm_xf_load_data,
    output dld_exp_t        hdrrm_xf_load_exp,
    output logic            hdrrm_xf_rd_en,
    output dld_body_addr_t  hdrrm_xf_rd_addr,
    input  dld_cplx16_t     xf_hdrrm_rd_data,
    input  dld_exp_t        xf_hdrrm_result_exp,
    output logic            hdrrm_ctrl_idle
);

  typedef enum logic [3:0] {
    HR_IDLE,
    HR_WAIT_TAPS,
    HR_ECHO,
    HR_NEXT,
    HR_NEXT_PHASE,
    HR_STREAM,
    HR_ITER,
    HR_DRAIN,
    HR_FLUSH
  } hdrrm_state_e;

  localparam int unsigned FIFO_DEPTH = 7;
  localparam int unsigned FIFO_CNT_W = 3;
  localparam int unsigned OUTSTANDING_W = 4;
  localparam dld_exp_t BODY_EXP = dld_exp_t'(-2);
  localparam dld_exp_t WIN_EXP = dld_exp_t'(DEC_EXP);
  localparam dld_body_addr_t BODY_LAST = dld_body_addr_t'(BODY_LEN - 1);
  localparam logic [RING_ADDR_W:0] RING_SIZE = (RING_ADDR_W + 1)'(RING_WORDS);
  localparam dld_cplx12_t TURN_NONE = '{re: 12'sd1024, im: '0};

  hdrrm_state_e                        state;
  dld_ring_frame_t                     frame;
  pos_t                                length;
  logic                                flush;
  logic                                step_accept;

  // Tap list mailbox
  logic                                list_full;
  logic            [    TAP_CNT_W-1:0] tap_wr_idx;
  logic            [    TAP_CNT_W-1:0] tap_total;
  logic                                tap_take;
  tap_entry_t                          tap_wr_data;
  logic                                tap_rd_en;
  logic            [    TAP_IDX_W-1:0] tap_rd_addr;
  tap_entry_t                          tap_rd_data;

  // Echo synthesis
  logic                                echo_start;
  logic                                echo_done;
  logic                                echo_busy;
  logic                                echo_wr_en;
  logic            [      GROUP_W-1:0] echo_wr_addr;
  echo_word_t                          echo_wr_data;
  logic                                echo_rd_en;
  logic            [      GROUP_W-1:0] echo_rd_addr;
  echo_word_t                          echo_rd_data;
  logic            [      GROUP_W-1:0] echo_loaded_group;
  logic                                echo_loaded;
  logic                                echo_rd_pending;

  // Common phases and the load turn
  dld_cplx12_t                         common_phase;
  dld_cplx12_t                         next_phase;
  dld_cplx12_t                         load_turn;
  logic                                second_pending;
  logic                                load_window;
  logic                                next_start;
  logic                                next_done;
  logic                                next_fire;
  logic                                next_last;

  // Load pipeline
  logic                                rot_in_valid;
  logic                                rot_in_ready;
  logic signed     [          Z_W-1:0] rot_a_re;
  logic signed     [          Z_W-1:0] rot_a_im;
  dld_cplx12_t                         rot_tail;
  dld_cplx12_t                         rot_turn;
  logic                                rot_acc;
  logic                                rot_last;
  logic signed     [  PHASE_ACC_W-1:0] rot_sum_re;
  logic signed     [  PHASE_ACC_W-1:0] rot_sum_im;
  logic                                rot_acc_busy;
  logic                                rot_out_valid;
  dld_xf_load_t                        rot_out_data;
  logic                                rot_busy;
  dld_cplx12_t                         echo_turn;

  // Ring requests: body word n, then header k+1 word n while n < L
  dld_body_addr_t                      req_word;
  logic                                req_next;
  logic                                req_second;
  logic                                req_active;
  logic                                req_load;
  logic            [    RING_ADDR_W:0] req_sum;
  logic            [OUTSTANDING_W-1:0] outstanding;
  logic            [   FIFO_CNT_W-1:0] fifo_count;
  logic                                fifo_in_ready;
  logic                                fifo_out_valid;
  logic                                fifo_pop;
  dld_cplx12_t                         fifo_out_data;

  // Body words
  dld_body_addr_t                      out_word;
  logic                                in_head;
  logic                                have_body;
  dld_cplx12_t                         body_sample;
  logic                                echo_ready;
  logic                                word_ready;
  logic                                word_fire;
  logic                                out_free;
  echo_t                               echo_lane;
  logic signed     [          Z_W-1:0] z_re;
  logic signed     [          Z_W-1:0] z_im;
  logic                                body_load_valid;
  logic                                body_rd_valid;
  dld_ring_addr_t                      body_rd_addr;

  // Iteration-2 steps
  logic                                iter_start;
  logic                                iter_done;
  logic                                iter_busy;
  logic                                iter_rd_valid;
  dld_ring_addr_t                      iter_rd_addr;
  logic                                iter_load_valid;
  dld_xf_load_t                        iter_load_data;

  assign flush = !cfg_rx.rx_enable && (state != HR_IDLE) && (state != HR_FLUSH);
  assign length = hdr_len(frame.hdr_mode);
  assign step_accept = fseq_hdrrm_step_valid && cfg_rx.rx_enable && (state == HR_IDLE);
  assign iter_start  = step_accept && ((fseq_hdrrm_step == HR_STEP_DEC_READ) ||
                                       (fseq_hdrrm_step == HR_STEP_WIN_LOAD) ||
                                       (fseq_hdrrm_step == HR_STEP_ECHO_READ));

  // ==========================================================================
  // Step sequencing
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state           <= HR_IDLE;
      frame           <= '0;
      hdrrm_fseq_done <= 1'b0;
    end else begin
      hdrrm_fseq_done <= 1'b0;
      if (flush) begin
        state <= HR_FLUSH;
      end else begin
        case (state)
          HR_IDLE: begin
            if (step_accept && (fseq_hdrrm_step == HR_STEP_BODY_LOAD)) begin
              frame <= fseq_hdrrm_frame;
              state <= HR_WAIT_TAPS;
            end else if (iter_start) begin
              frame <= fseq_hdrrm_frame;
              state <= HR_ITER;
            end
          end

          HR_WAIT_TAPS: begin
            if (list_full) begin
              state <= HR_ECHO;
            end
          end

          HR_ECHO: begin
            if (echo_done) begin
              state <= HR_NEXT;
            end
          end

          HR_NEXT: begin
            if (next_start) begin
              state <= HR_NEXT_PHASE;
            end
          end

          HR_NEXT_PHASE: begin
            if (next_done) begin
              state <= HR_STREAM;
            end
          end

          HR_STREAM: begin
            if (rot_out_valid && xf_hdrrm_load_ready && rot_out_data.last) begin
              state           <= HR_IDLE;
              hdrrm_fseq_done <= 1'b1;
            end
          end

          HR_ITER: begin
            if (iter_done) begin
              state <= HR_DRAIN;
            end
          end

          // The last window word may still be in the load pipeline
          HR_DRAIN: begin
            if (!rot_busy) begin
              state           <= HR_IDLE;
              hdrrm_fseq_done <= 1'b1;
            end
          end

          // Enable cleared: wait for ring reads already issued and for the
          // load or window word on offer to be taken
          HR_FLUSH: begin
            if ((outstanding == '0) && !hdrrm_fring_rd_valid && !rot_busy && !iter_busy) begin
              state <= HR_IDLE;
            end
          end

          default: state <= HR_IDLE;
        endcase
      end
    end
  end

  // ==========================================================================
  // Load turn: the first body load of a two-iteration frame is turned back
  // by the common phase of chest, and its decision window forward
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      common_phase   <= TURN_NONE;
      load_turn      <= TURN_NONE;
      second_pending <= 1'b0;
      load_window    <= 1'b0;
    end else if (!cfg_rx.rx_enable) begin
      second_pending <= 1'b0;
    end else if (step_accept) begin
      load_window <= (fseq_hdrrm_step == HR_STEP_WIN_LOAD);
      case (fseq_hdrrm_step)
        HR_STEP_BODY_LOAD: begin
          second_pending <= 1'b0;
          if (fseq_hdrrm_frame.two_iter && !second_pending) begin
            common_phase <= chest_hdrrm_phase;
            load_turn    <= '{re: chest_hdrrm_phase.re, im: -chest_hdrrm_phase.im};
          end else begin
            load_turn <= TURN_NONE;
          end
        end
        HR_STEP_DEC_READ: begin
          second_pending <= 1'b1;
          load_turn      <= TURN_NONE;
        end
        HR_STEP_WIN_LOAD: load_turn <= common_phase;
        default:          load_turn <= TURN_NONE;
      endcase
    end
  end

  // ==========================================================================
  // Tap list mailbox: one list, taken whole before the next
  // ==========================================================================
  // Taps on offer while the enable is low are taken and dropped
  assign hdrrm_chest_tap_ready = !list_full &&
                                 (!cfg_rx.rx_enable || ((state != HR_ECHO) && (state != HR_FLUSH)));
  assign tap_take = chest_hdrrm_tap_valid && hdrrm_chest_tap_ready;
  assign tap_wr_data.pos = chest_hdrrm_tap.pos;
  assign tap_wr_data.re = chest_hdrrm_tap.re;
  assign tap_wr_data.im = chest_hdrrm_tap.im;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      list_full  <= 1'b0;
      tap_wr_idx <= '0;
      tap_total  <= '0;
    end else if (!cfg_rx.rx_enable) begin
      list_full  <= 1'b0;
      tap_wr_idx <= '0;
    end else if (echo_done) begin
      list_full  <= 1'b0;
      tap_wr_idx <= '0;
    end else if (tap_take) begin
      if (chest_hdrrm_tap.last) begin
        list_full  <= 1'b1;
        tap_total  <= tap_wr_idx + 1'b1;
        tap_wr_idx <= '0;
      end else begin
        tap_wr_idx <= tap_wr_idx + 1'b1;
      end
    end
  end

  dld_ram_1r1w #(
      .WORDS(MAX_TAPS),
      .WIDTH($bits(tap_entry_t))
  ) u_tap_ram (
      .clk    (clk),
      .wr_en  (tap_take),
      .wr_addr(tap_wr_idx[TAP_IDX_W-1:0]),
      .wr_data(tap_wr_data),
      .rd_en  (tap_rd_en),
      .rd_addr(tap_rd_addr),
      .rd_data(tap_rd_data)
  );

  // ==========================================================================
  // Echo synthesis and echo RAM
  // ==========================================================================
  assign echo_start = (state == HR_WAIT_TAPS) && list_full && !flush;

  dld_hdrrm_echo #(
      .SMALL(SMALL)
  ) u_echo (
      .clk         (clk),
      .rst_n       (rst_n),
      .start       (echo_start),
      .flush       (flush),
      .hdr_mode    (frame.hdr_mode),
      .tap_total   (tap_total),
      .tap_rd_en   (tap_rd_en),
      .tap_rd_addr (tap_rd_addr),
      .tap_rd_data (tap_rd_data),
      .tbl_req     (tbl_req),
      .echo_wr_en  (echo_wr_en),
      .echo_wr_addr(echo_wr_addr),
      .echo_wr_data(echo_wr_data),
      .done        (echo_done),
      .busy        (echo_busy)
  );

  dld_ram_1r1w #(
      .WORDS(ECHO_GROUPS),
      .WIDTH($bits(echo_word_t))
  ) u_echo_ram (
      .clk    (clk),
      .wr_en  (echo_wr_en),
      .wr_addr(echo_wr_addr),
      .wr_data(echo_wr_data),
      .rd_en  (echo_rd_en),
      .rd_addr(echo_rd_addr),
      .rd_data(echo_rd_data)
  );

  // ==========================================================================
  // Ring requests with credit for the sample FIFO
  // ==========================================================================
  assign req_load = (!body_rd_valid || fring_hdrrm_rd_ready) && !flush;
  assign req_sum  = req_second ?
                    (RING_ADDR_W + 1)'(frame.next_base) + (RING_ADDR_W + 1)'(req_word) :
                    (RING_ADDR_W + 1)'(frame.hdr_base) + (RING_ADDR_W + 1)'(length) +
                    (RING_ADDR_W + 1)'(req_word);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      body_rd_valid <= 1'b0;
      body_rd_addr  <= '0;
      req_word      <= '0;
      req_second    <= 1'b0;
      req_active    <= 1'b0;
      req_next      <= 1'b0;
    end else if (flush) begin
      body_rd_valid <= body_rd_valid && !fring_hdrrm_rd_ready;
      req_active    <= 1'b0;
    end else begin
      // Header k+1 region alone for the common phase, then the body
      if (echo_done) begin
        req_active <= 1'b1;
        req_word   <= '0;
        req_second <= 1'b1;
        req_next   <= 1'b1;
      end else if (next_done) begin
        req_active <= 1'b1;
        req_word   <= '0;
        req_second <= 1'b0;
        req_next   <= 1'b0;
      end
      if (req_load) begin
        if (req_active && ((32'(outstanding) + 32'(fifo_count) +
                            32'(body_rd_valid)) < FIFO_DEPTH)) begin
          body_rd_valid <= 1'b1;
          body_rd_addr  <= (req_sum >= RING_SIZE) ? RING_ADDR_W'(req_sum - RING_SIZE) :
                                                    RING_ADDR_W'(req_sum);
          if (req_next) begin
            req_word <= req_word + 1'b1;
            if (req_word == dld_body_addr_t'(length) - 1'b1) begin
              req_active <= 1'b0;
            end
          end else if (!req_second && (req_word < dld_body_addr_t'(length))) begin
            req_second <= 1'b1;
          end else begin
            req_second <= 1'b0;
            req_word   <= req_word + 1'b1;
            if (req_word == BODY_LAST) begin
              req_active <= 1'b0;
            end
          end
        end else begin
          body_rd_valid <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + OUTSTANDING_W'(hdrrm_fring_rd_valid && fring_hdrrm_rd_ready) -
                     OUTSTANDING_W'(fring_hdrrm_rd_data_valid);
    end
  end

  dld_fifo #(
      .WIDTH($bits(dld_cplx12_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_sample_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (state == HR_FLUSH),
      .in_valid (fring_hdrrm_rd_data_valid && ((state == HR_STREAM) || (state == HR_NEXT))),
      .in_ready (fifo_in_ready),
      .in_data  (fring_hdrrm_rd_data),
      .out_valid(fifo_out_valid),
      .out_ready(fifo_pop),
      .out_data (fifo_out_data),
      .count    (fifo_count)
  );

  // ==========================================================================
  // Body words: received body plus header k+1 region less the echo
  // ==========================================================================
  assign in_head = (out_word < dld_body_addr_t'(length));
  assign echo_ready = echo_loaded && (echo_loaded_group == GROUP_W'(out_word >> 3));
  assign echo_rd_en = ((state == HR_STREAM) || (state == HR_NEXT)) && in_head && !echo_ready &&
                      !echo_rd_pending;
  assign echo_rd_addr = GROUP_W'(out_word >> 3);
  assign echo_lane = echo_rd_data[out_word[LANE_IDX_W-1:0]];
  assign out_free = rot_in_ready;
  assign word_ready = (state == HR_STREAM) && fifo_out_valid && out_free &&
                      (!in_head || (have_body && echo_ready));
  assign word_fire = word_ready;
  assign next_fire = (state == HR_NEXT) && in_head && fifo_out_valid && echo_ready && rot_in_ready;
  assign fifo_pop   = next_fire || ((state == HR_STREAM) && fifo_out_valid &&
                                    ((in_head && !have_body) || word_ready));

  // Common phase of the header k+1 region once its last product is summed
  assign next_last  = (state == HR_NEXT) && !in_head;
  assign next_start = next_last && !rot_acc_busy && !flush;
  assign echo_turn  = '{re: SAMPLE_W'(echo_lane.re >>> NEXT_ECHO_SHIFT),
                       im: SAMPLE_W'(echo_lane.im >>> NEXT_ECHO_SHIFT)};

  dld_phasor #(
      .SUM_W(PHASE_ACC_W)
  ) u_next_phasor (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   (next_start),
      .sum_re  (rot_sum_re),
      .sum_im  (rot_sum_im),
      .phase_re(next_phase.re),
      .phase_im(next_phase.im),
      .done    (next_done)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      echo_loaded       <= 1'b0;
      echo_loaded_group <= '0;
      echo_rd_pending   <= 1'b0;
    end else if ((state != HR_STREAM) && (state != HR_NEXT)) begin
      echo_loaded     <= 1'b0;
      echo_rd_pending <= 1'b0;
    end else begin
      echo_rd_pending <= echo_rd_en;
      if (echo_rd_pending) begin
        echo_loaded       <= 1'b1;
        echo_loaded_group <= GROUP_W'(out_word >> 3);
      end
    end
  end

  // The header k+1 sample joins in the pipeline, turned back by its phase
  always_comb begin
    if (in_head) begin
      z_re = (Z_W'(body_sample.re) <<< 3) - Z_W'(echo_lane.re);
      z_im = (Z_W'(body_sample.im) <<< 3) - Z_W'(echo_lane.im);
    end else begin
      z_re = Z_W'(fifo_out_data.re) <<< 3;
      z_im = Z_W'(fifo_out_data.im) <<< 3;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_word    <= '0;
      have_body   <= 1'b0;
      body_sample <= '0;
    end else if (flush || ((state != HR_STREAM) && (state != HR_NEXT))) begin
      out_word  <= '0;
      have_body <= 1'b0;
    end else if (state == HR_NEXT) begin
      if (next_fire) begin
        out_word <= out_word + 1'b1;
      end
    end else begin
      if (fifo_pop && in_head && !have_body) begin
        have_body   <= 1'b1;
        body_sample <= fifo_out_data;
      end
      if (word_fire) begin
        have_body <= 1'b0;
        out_word  <= out_word + 1'b1;
      end
    end
  end

  assign body_load_valid = word_fire;

  // ==========================================================================
  // Load pipeline: body words, header k+1 products and window words
  // ==========================================================================
  always_comb begin
    rot_in_valid = 1'b0;
    rot_a_re     = '0;
    rot_a_im     = '0;
    rot_tail     = '0;
    rot_turn     = next_phase;
    rot_acc      = 1'b0;
    rot_last     = 1'b0;
    if (next_fire) begin
      rot_in_valid = 1'b1;
      rot_tail     = fifo_out_data;
      rot_turn     = echo_turn;
      rot_acc      = 1'b1;
    end else if (word_fire) begin
      rot_in_valid = 1'b1;
      rot_a_re     = z_re;
      rot_a_im     = z_im;
      rot_tail     = in_head ? fifo_out_data : '0;
      rot_last     = (out_word == BODY_LAST);
    end else if (iter_load_valid) begin
      rot_in_valid = 1'b1;
      rot_a_re     = Z_W'(iter_load_data.data.re) <<< 1;
      rot_a_im     = Z_W'(iter_load_data.data.im) <<< 1;
      rot_last     = iter_load_data.last;
    end
  end

  dld_hdrrm_rot u_rot (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (flush || (state == HR_FLUSH)),
      .acc_clear(echo_done),
      .in_valid (rot_in_valid),
      .in_ready (rot_in_ready),
      .in_a_re  (rot_a_re),
      .in_a_im  (rot_a_im),
      .in_tail  (rot_tail),
      .in_turn  (rot_turn),
      .in_acc   (rot_acc),
      .in_last  (rot_last),
      .out_turn (load_turn),
      .sum_re   (rot_sum_re),
      .sum_im   (rot_sum_im),
      .acc_busy (rot_acc_busy),
      .out_valid(rot_out_valid),
      .out_ready(xf_hdrrm_load_ready),
      .out_data (rot_out_data),
      .busy     (rot_busy)
  );

  // ==========================================================================
  // Iteration 2: decision read, window load and data echo
  // ==========================================================================
  dld_hdrrm_iter u_iter (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_enable       (cfg_rx.rx_enable),
      .start           (iter_start),
      .step            (fseq_hdrrm_step),
      .frame           (frame),
      .flush           (flush),
      .xf_rd_en        (hdrrm_xf_rd_en),
      .xf_rd_addr      (hdrrm_xf_rd_addr),
      .xf_rd_data      (xf_hdrrm_rd_data),
      .xf_result_exp   (xf_hdrrm_result_exp),
      .ring_rd_valid   (iter_rd_valid),
      .ring_rd_ready   (fring_hdrrm_rd_ready),
      .ring_rd_addr    (iter_rd_addr),
      .ring_data_valid (fring_hdrrm_rd_data_valid),
      .ring_data       (fring_hdrrm_rd_data),
      .ring_outstanding(outstanding),
      .load_valid      (iter_load_valid),
      .load_ready      (rot_in_ready),
      .load_data       (iter_load_data),
      .win_valid       (hdrrm_chest_win_valid),
      .win_ready       (chest_hdrrm_win_ready),
      .win_data        (hdrrm_chest_win_data),
      .done            (iter_done),
      .busy            (iter_busy)
  );

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // Only one step runs at a time, so at most one source is active
  assign hdrrm_fring_rd_valid = body_rd_valid || iter_rd_valid;
  assign hdrrm_fring_rd_addr = iter_rd_valid ? iter_rd_addr : body_rd_addr;
  assign hdrrm_xf_load_valid = rot_out_valid;
  assign hdrrm_xf_load_data = rot_out_data;
  assign hdrrm_xf_load_exp = load_window ? WIN_EXP : BODY_EXP;
  assign hdrrm_ctrl_idle      = (state == HR_IDLE) && (outstanding == '0) &&
                                !hdrrm_fring_rd_valid && !rot_busy && !echo_busy && !iter_busy;

  logic unused_inputs;
  assign unused_inputs = ^{cfg_rx, fifo_in_ready, frame, body_load_valid};

endmodule
