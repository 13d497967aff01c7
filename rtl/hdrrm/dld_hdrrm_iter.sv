// ============================================================================
// dld_hdrrm_iter.sv : decision buffer, window load and data echo
// ============================================================================

module dld_hdrrm_iter
  import dld_pkg::*;
  import dld_hdrrm_pkg::*;
(
    input  logic                  clk,
    input  logic                  rst_n,
    input  logic                  rx_enable,
    input  logic                  start,
    input  dld_hr_step_e          step,
    input  dld_ring_frame_t       frame,
    input  logic                  flush,
    output logic                  xf_rd_en,
    output dld_body_addr_t        xf_rd_addr,
    input  dld_cplx16_t           xf_rd_data,
    input  dld_exp_t              xf_result_exp,
    output logic                  ring_rd_valid,
    input  logic                  ring_rd_ready,
    output dld_ring_addr_t        ring_rd_addr,
    input  logic                  ring_data_valid,
    input  dld_cplx12_t           ring_data,
    input  logic            [3:0] ring_outstanding,
    output logic                  load_valid,
    input  logic                  load_ready,
    output dld_xf_load_t          load_data,
    output logic                  win_valid,
    input  logic                  win_ready,
    output dld_cplx16_t           win_data,
    output logic                  done,
    output logic                  busy
);

  typedef enum logic [1:0] {
    IT_IDLE,
    IT_DEC,
    IT_WIN,
    IT_ECHO
  } iter_state_e;

  typedef struct packed {
    dld_cplx12_t data;
    logic        last;
  } win_word_t;

  localparam int unsigned FIFO_DEPTH = 8;
  localparam int unsigned FIFO_CNT_W = 4;
  localparam int unsigned RING_DEPTH = 7;
  localparam int unsigned RING_CNT_W = 3;
  localparam int unsigned LOAD_DEPTH = 4;
  localparam int unsigned LOAD_CNT_W = 3;
  localparam logic [RING_ADDR_W:0] RING_SIZE = (RING_ADDR_W + 1)'(RING_WORDS);
  localparam int unsigned PROD_W = XF_W + ECHO_SCALE_W + 1;

  iter_state_e                     state;
  dld_body_addr_t                  span;
  logic                            dropping;

  // Issue sequence shared by the three steps
  dld_body_addr_t                  issue_idx;
  dld_body_addr_t                  issue_last;
  logic                            issue_active;
  logic                            issue_go;
  logic           [ XF_RD_LAT-1:0] rd_pipe;

  // Tail banks: the bank of the latest decision read and its frame
  logic                            tail_bank;
  logic           [           1:0] bank_ok;
  dld_frame_num_t [           1:0] bank_frame;
  dld_hdr_mode_e  [           1:0] bank_mode;
  logic                            prev_ok;
  logic           [DEC_ADDR_W-1:0] bank_base;

  // Decision RAM
  logic                            dec_en;
  logic           [DEC_ADDR_W-1:0] dec_addr;
  dld_cplx12_t                     dec_rdata;
  dld_body_addr_t                  arrive_idx;
  logic                            dec_wr_valid;
  logic                            dec_wr_last;
  logic           [DEC_ADDR_W-1:0] dec_wr_addr;
  dld_cplx12_t                     dec_wr_data;

  // Window load
  logic                            win_rd_pending;
  logic                            win_rd_ram;
  logic                            win_rd_last;
  win_word_t                       load_in;
  win_word_t                       load_out;
  logic           [LOAD_CNT_W-1:0] load_count;

  // Data echo and cleaned window
  logic           [FIFO_CNT_W-1:0] echo_inflight;
  logic           [FIFO_CNT_W-1:0] echo_count;
  logic                            echo_push;
  dld_cplx16_t                     echo_in;
  dld_cplx16_t                     echo_out;
  logic                            echo_out_valid;
  logic                            prod_valid;
  logic signed    [    PROD_W-1:0] prod_re;
  logic signed    [    PROD_W-1:0] prod_im;
  logic                            sum_valid;
  logic signed    [    PROD_W-1:0] sum_re;
  logic signed    [    PROD_W-1:0] sum_im;
  logic signed    [           7:0] sum_amount;
  dld_body_addr_t                  ring_idx;
  logic                            ring_active;
  logic           [ RING_ADDR_W:0] ring_sum;
  logic           [RING_CNT_W-1:0] ring_count;
  logic                            ring_out_valid;
  dld_cplx12_t                     ring_out;
  logic                            win_form;
  logic                            win_last;
  dld_body_addr_t                  win_count;
  logic                            pair_clear;
  logic                            data_valid;
  dld_cplx16_t                     data_q;
  logic signed    [           7:0] dec_amount;
  logic signed    [           7:0] echo_amount;
  logic                            load_in_ready;
  logic                            echo_in_ready;
  logic                            ring_in_ready;

  function automatic logic signed [SAMPLE_W-1:0] decision(input logic signed [XF_W-1:0] value,
                                                          input logic signed [7:0] amount);
    logic signed [XF_W+DEC_SAT_SHIFT-1:0] wide;
    logic        [                   4:0] shift;
    wide = {{DEC_SAT_SHIFT{value[XF_W-1]}}, value};
    if (!amount[7]) begin
      shift = (amount > 8'(DEC_SAT_SHIFT)) ? 5'(DEC_SAT_SHIFT) : amount[4:0];
      wide  = wide <<< shift;
    end else begin
      shift = (-amount > 8'(DEC_RND_MAX)) ? 5'(DEC_RND_MAX) : 5'(-amount);
      wide  = (wide + ((XF_W + DEC_SAT_SHIFT)'(1) <<< (shift - 1'b1))) >>> shift;
    end
    if (wide > (XF_W + DEC_SAT_SHIFT)'(DEC_LIMIT)) begin
      return SAMPLE_W'(DEC_LIMIT);
    end else if (wide < -(XF_W + DEC_SAT_SHIFT)'(DEC_LIMIT)) begin
      return -SAMPLE_W'(DEC_LIMIT);
    end
    return wide[SAMPLE_W-1:0];
  endfunction

  // Echo rounding, a cycle ahead of its shift
  function automatic logic signed [PROD_W-1:0] echo_round(input logic signed [PROD_W-1:0] product,
                                                          input logic [4:0] shift);
    return product + (PROD_W'(1) <<< (shift - 1'b1));
  endfunction

  // The echo is limited so that the cleaned word needs no clamp
  function automatic logic signed [XF_W-1:0] echo_value(input logic signed [PROD_W-1:0] sum,
                                                        input logic signed [7:0] amount);
    logic signed [PROD_W-1:0] rounded;
    if (amount >= 8'(PROD_W - 1)) begin
      return '0;
    end
    rounded = sum >>> amount[4:0];
    if (rounded > PROD_W'(ECHO_WORD_LIMIT)) begin
      return XF_W'(ECHO_WORD_LIMIT);
    end else if (rounded < -PROD_W'(ECHO_WORD_LIMIT)) begin
      return -XF_W'(ECHO_WORD_LIMIT);
    end
    return rounded[XF_W-1:0];
  endfunction

  assign span = dld_body_addr_t'(hdr_len(frame.hdr_mode)) - 1'b1;

  // ==========================================================================
  // Step sequencing
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state    <= IT_IDLE;
      done     <= 1'b0;
      dropping <= 1'b0;
    end else begin
      done <= 1'b0;
      if (flush) begin
        if (state != IT_IDLE) begin
          state    <= IT_IDLE;
          dropping <= 1'b1;
        end
      end else begin
        if (dropping && !load_valid && !win_valid && (rd_pipe == '0) && !data_valid &&
            !prod_valid && !sum_valid && !echo_push) begin
          dropping <= 1'b0;
        end
        case (state)
          IT_IDLE: begin
            if (start) begin
              case (step)
                HR_STEP_DEC_READ:  state <= IT_DEC;
                HR_STEP_WIN_LOAD:  state <= IT_WIN;
                HR_STEP_ECHO_READ: state <= IT_ECHO;
                default:           state <= IT_IDLE;
              endcase
            end
          end

          IT_DEC: begin
            if (dec_wr_valid && dec_wr_last) begin
              state <= IT_IDLE;
              done  <= 1'b1;
            end
          end

          IT_WIN: begin
            if (load_valid && load_ready && load_out.last) begin
              state <= IT_IDLE;
              done  <= 1'b1;
            end
          end

          IT_ECHO: begin
            if (win_valid && win_ready && win_last) begin
              state <= IT_IDLE;
              done  <= 1'b1;
            end
          end

          default: state <= IT_IDLE;
        endcase
      end
    end
  end

  assign busy = (state != IT_IDLE) || dropping;

  // ==========================================================================
  // Issue sequence: engine reads, or decision RAM reads for the window
  // ==========================================================================
  always_comb begin
    case (state)
      IT_DEC:  issue_last = (span << 1) - 1'b1;
      IT_WIN:  issue_last = dld_body_addr_t'(BODY_LEN - 1);
      default: issue_last = span << 1;
    endcase
  end

  always_comb begin
    issue_go = 1'b0;
    if (issue_active && !flush) begin
      case (state)
        IT_DEC:  issue_go = 1'b1;
        IT_WIN:  issue_go = (32'(load_count) + 32'(win_rd_pending)) < LOAD_DEPTH;
        IT_ECHO: issue_go = (32'(echo_inflight) + 32'(xf_rd_en) + 32'(echo_count)) < FIFO_DEPTH;
        default: issue_go = 1'b0;
      endcase
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_active <= 1'b0;
      issue_idx    <= '0;
      xf_rd_en     <= 1'b0;
      xf_rd_addr   <= '0;
      rd_pipe      <= '0;
    end else begin
      rd_pipe  <= {rd_pipe[XF_RD_LAT-2:0], xf_rd_en};
      xf_rd_en <= issue_go && (state != IT_WIN);
      if (flush) begin
        issue_active <= 1'b0;
      end else if (start && (state == IT_IDLE)) begin
        issue_active <= 1'b1;
        issue_idx    <= '0;
      end else if (issue_go) begin
        issue_idx    <= issue_idx + 1'b1;
        issue_active <= (issue_idx != issue_last);
        if (state == IT_DEC) begin
          xf_rd_addr <= (issue_idx < span) ? issue_idx :
                        issue_idx + dld_body_addr_t'(BODY_LEN) - (span << 1);
        end else begin
          xf_rd_addr <= issue_idx + span;
        end
      end
    end
  end

  // Engine data and the shift amounts of the job's exponent are registered
  // ahead of the arithmetic, because both come from the engine unregistered
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      data_valid <= 1'b0;
    end else begin
      data_valid <= rd_pipe[XF_RD_LAT-1] && !flush;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_pipe[XF_RD_LAT-1]) begin
      data_q <= xf_rd_data;
    end
    dec_amount  <= 8'({{(8 - EXP_W) {xf_result_exp[EXP_W-1]}}, xf_result_exp}) - 8'(DEC_EXP);
    echo_amount <= 8'(ECHO_SHIFT) - 8'({{(8 - EXP_W) {xf_result_exp[EXP_W-1]}}, xf_result_exp});
  end

  // ==========================================================================
  // Decision buffer: head of this body, tails of the last two bodies
  // ==========================================================================
  assign bank_base = tail_bank ? DEC_ADDR_W'(DEC_SPAN) : DEC_ADDR_W'(2 * DEC_SPAN);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      arrive_idx   <= '0;
      dec_wr_valid <= 1'b0;
      dec_wr_last  <= 1'b0;
    end else begin
      dec_wr_valid <= (state == IT_DEC) && data_valid && !flush;
      if (start && (state == IT_IDLE)) begin
        arrive_idx <= '0;
      end else if (data_valid) begin
        arrive_idx <= arrive_idx + 1'b1;
      end
      if (data_valid) begin
        dec_wr_last <= (arrive_idx == (span << 1) - 1'b1);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      dec_wr_data.re <= decision(data_q.re, dec_amount);
      dec_wr_data.im <= decision(data_q.im, dec_amount);
      dec_wr_addr    <= (arrive_idx < span) ? DEC_ADDR_W'(arrive_idx) :
                        DEC_ADDR_W'(arrive_idx - span) + bank_base;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tail_bank  <= 1'b0;
      bank_ok    <= '0;
      bank_frame <= '0;
      bank_mode  <= {HDR_PN420, HDR_PN420};
    end else if (!rx_enable) begin
      bank_ok <= '0;
    end else if (start && (state == IT_IDLE) && (step == HR_STEP_DEC_READ)) begin
      bank_ok[!tail_bank] <= 1'b0;
    end else if ((state == IT_DEC) && dec_wr_valid && dec_wr_last && !flush) begin
      tail_bank              <= !tail_bank;
      bank_ok[!tail_bank]    <= 1'b1;
      bank_frame[!tail_bank] <= frame.frame_num;
      bank_mode[!tail_bank]  <= frame.hdr_mode;
    end
  end

  assign prev_ok = bank_ok[!tail_bank] && (bank_mode[!tail_bank] == frame.hdr_mode) &&
                   (bank_frame[!tail_bank] == frame.frame_num - 1'b1);

  // Window word i: previous tail, zeros for header k, this head, then zeros
  assign dec_en = dec_wr_valid || ((state == IT_WIN) && issue_go);
  assign dec_addr = dec_wr_valid ? dec_wr_addr :
                    (issue_idx < span) ? DEC_ADDR_W'(issue_idx) + bank_base :
                    DEC_ADDR_W'(issue_idx - (span << 1) - 1'b1);

  // Packed 8 words to a masked register-file row. A write leaves the
  // read data unchanged, as on a one-port RAM.
  dld_ram_1r1w_pack #(
      .WORDS(DEC_WORDS),
      .WIDTH($bits(dld_cplx12_t)),
      .SLOTS(8)
  ) u_dec_ram (
      .clk    (clk),
      .wr_en  (dec_en && dec_wr_valid),
      .wr_addr(dec_addr),
      .wr_data(dec_wr_data),
      .rd_en  (dec_en && !dec_wr_valid),
      .rd_addr(dec_addr),
      .rd_data(dec_rdata)
  );

  // ==========================================================================
  // Window load stream
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_rd_pending <= 1'b0;
      win_rd_ram     <= 1'b0;
      win_rd_last    <= 1'b0;
    end else begin
      win_rd_pending <= (state == IT_WIN) && issue_go;
      win_rd_last <= (issue_idx == dld_body_addr_t'(BODY_LEN - 1));
      win_rd_ram     <= ((issue_idx < span) && prev_ok) ||
                        ((issue_idx > (span << 1)) && (issue_idx <= span + (span << 1)));
    end
  end

  assign load_in.data = win_rd_ram ? dec_rdata : '0;
  assign load_in.last = win_rd_last;

  // A word on offer stays until it is taken, also after the enable falls
  dld_fifo #(
      .WIDTH($bits(win_word_t)),
      .DEPTH(LOAD_DEPTH)
  ) u_load_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (dropping && (!load_valid || load_ready)),
      .in_valid (win_rd_pending),
      .in_ready (load_in_ready),
      .in_data  (load_in),
      .out_valid(load_valid),
      .out_ready(load_ready),
      .out_data (load_out),
      .count    (load_count)
  );

  assign load_data.data.re = XF_W'(load_out.data.re);
  assign load_data.data.im = XF_W'(load_out.data.im);
  assign load_data.last    = load_out.last;

  // ==========================================================================
  // Data echo: engine word times 2^32 / N^1.5, then the result exponent
  // ==========================================================================
  // The rounding sum is registered with the shift amount it was formed with,
  // so that the shift and limit take a cycle of their own.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      prod_valid    <= 1'b0;
      sum_valid     <= 1'b0;
      echo_push     <= 1'b0;
      echo_inflight <= '0;
    end else begin
      prod_valid <= (state == IT_ECHO) && data_valid && !flush;
      sum_valid  <= prod_valid && (state == IT_ECHO) && !flush;
      echo_push  <= sum_valid && (state == IT_ECHO) && !flush;
      if (state != IT_ECHO) begin
        echo_inflight <= '0;
      end else begin
        echo_inflight <= echo_inflight + FIFO_CNT_W'(xf_rd_en) - FIFO_CNT_W'(echo_push);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (data_valid) begin
      prod_re <= PROD_W'(data_q.re) * PROD_W'(ECHO_SCALE);
      prod_im <= PROD_W'(data_q.im) * PROD_W'(ECHO_SCALE);
    end
    if (prod_valid) begin
      sum_re     <= echo_round(prod_re, echo_amount[4:0]);
      sum_im     <= echo_round(prod_im, echo_amount[4:0]);
      sum_amount <= echo_amount;
    end
    if (sum_valid) begin
      echo_in.re <= echo_value(sum_re, sum_amount);
      echo_in.im <= echo_value(sum_im, sum_amount);
    end
  end

  assign pair_clear = (state != IT_ECHO);

  dld_fifo #(
      .WIDTH($bits(dld_cplx16_t)),
      .DEPTH(FIFO_DEPTH)
  ) u_echo_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (pair_clear),
      .in_valid (echo_push),
      .in_ready (echo_in_ready),
      .in_data  (echo_in),
      .out_valid(echo_out_valid),
      .out_ready(win_form),
      .out_data (echo_out),
      .count    (echo_count)
  );

  // ==========================================================================
  // Ring samples of header k and the body head, offsets 0 to 2 L - 2
  // ==========================================================================
  assign ring_sum = (RING_ADDR_W + 1)'(frame.hdr_base) + (RING_ADDR_W + 1)'(ring_idx);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ring_rd_valid <= 1'b0;
      ring_rd_addr  <= '0;
      ring_idx      <= '0;
      ring_active   <= 1'b0;
    end else if (flush) begin
      ring_rd_valid <= ring_rd_valid && !ring_rd_ready;
      ring_active   <= 1'b0;
    end else begin
      if (start && (state == IT_IDLE) && (step == HR_STEP_ECHO_READ)) begin
        ring_active <= 1'b1;
        ring_idx    <= '0;
      end
      if (!ring_rd_valid || ring_rd_ready) begin
        if (ring_active && ((32'(ring_outstanding) + 32'(ring_count) + 32'(ring_rd_valid)) <
                            RING_DEPTH)) begin
          ring_rd_valid <= 1'b1;
          ring_rd_addr  <= (ring_sum >= RING_SIZE) ? RING_ADDR_W'(ring_sum - RING_SIZE) :
                                                     RING_ADDR_W'(ring_sum);
          ring_idx <= ring_idx + 1'b1;
          ring_active <= (ring_idx != (span << 1));
        end else begin
          ring_rd_valid <= 1'b0;
        end
      end
    end
  end

  dld_fifo #(
      .WIDTH($bits(dld_cplx12_t)),
      .DEPTH(RING_DEPTH)
  ) u_ring_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (pair_clear),
      .in_valid (ring_data_valid && (state == IT_ECHO)),
      .in_ready (ring_in_ready),
      .in_data  (ring_data),
      .out_valid(ring_out_valid),
      .out_ready(win_form),
      .out_data (ring_out),
      .count    (ring_count)
  );

  // ==========================================================================
  // Cleaned window toward chest
  // ==========================================================================
  assign win_form = (state == IT_ECHO) && !flush && ring_out_valid && echo_out_valid &&
                    (!win_valid || win_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      win_valid <= 1'b0;
      win_data  <= '0;
      win_last  <= 1'b0;
      win_count <= '0;
    end else begin
      if (start && (state == IT_IDLE)) begin
        win_count <= '0;
      end
      if (win_form) begin
        win_valid   <= 1'b1;
        win_data.re <= XF_W'(ring_out.re) - echo_out.re;
        win_data.im <= XF_W'(ring_out.im) - echo_out.im;
        win_last    <= (win_count == (span << 1));
        win_count   <= win_count + 1'b1;
      end else if (win_ready) begin
        win_valid <= 1'b0;
      end
    end
  end

  // Credits keep every FIFO from refusing a word
  logic unused_inputs;
  assign unused_inputs = ^{frame.two_iter, frame.mode, frame.next_base, frame.lost, load_in_ready,
                           echo_in_ready, ring_in_ready};

endmodule
