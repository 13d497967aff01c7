// ============================================================================
// dld_chest_track.sv : tap tracking, tap stream and CIR load
// ============================================================================

module dld_chest_track
  import dld_pkg::*;
  import dld_chest_pkg::*;
(
    input  logic                            clk,
    input  logic                            rst_n,
    input  logic                            track_start,
    input  logic                            cfr_start,
    input  logic                            flush,
    input  logic                            history_clear,
    output logic                            history_rd_en,
    output logic                            history_wr_en,
    output logic                            history_fresh,
    output lag_t                            history_lag,
    input  logic           [HISTORY_SLOTS-1:0] history_slots,
    input  logic                            provisional,
    input  dld_frame_num_t                  frame_num,
    input  dld_cfg_chest_t                  cfg_chest,
    input  logic           [CAND_CNT_W-1:0] cand_count,
    input  logic           [CAND_CNT_W-1:0] pick_count,
    input  logic           [  CAND_MAX-1:0] cand_picked,
    output logic                            cand_rd_en,
    output logic           [CAND_IDX_W-1:0] cand_rd_addr,
    input  lag_t                            cand_rd_lag,
    output logic                            norm_load,
    input  coef_t                           norm_coef,
    output logic                            tap_valid,
    input  logic                            tap_ready,
    output dld_tap_t                        tap_data,
    output logic                            load_valid,
    input  logic                            load_ready,
    output dld_xf_load_t                    load_data,
    output logic           [CAND_CNT_W-1:0] tap_count,
    output dld_cplx12_t                     phase,
    input  logic                            noise_rd_en,
    input  logic           [CAND_IDX_W-1:0] noise_rd_addr,
    output tap_entry_t                      noise_rd_data,
    output logic                            done,
    output logic                            busy
);

  typedef enum logic [3:0] {
    TR_IDLE,
    TR_FIND,
    TR_READ,
    TR_NORM,
    TR_SCALE,
    TR_PAIR,
    TR_TAP,
    TR_IIR,
    TR_UPDATE,
    TR_SEND,
    TR_NULL,
    TR_PHASE,
    TR_PHASE_WAIT,
    TR_CFR_PREFETCH,
    TR_CFR
  } track_state_e;

  localparam dld_body_addr_t BODY_LAST = dld_body_addr_t'(BODY_LEN - 1);
  localparam int unsigned PHASE_TAP_SHIFT = 4;
  localparam int unsigned PHASE_OP_W = TAP_W - PHASE_TAP_SHIFT;
  localparam int unsigned PHASE_SUM_W = 34;
  localparam int unsigned HISTORY_ROWS = (CIR_MAX_LEN + HISTORY_SLOTS - 1) / HISTORY_SLOTS;
  localparam int unsigned HISTORY_ROW_W = LAG_W - HISTORY_SLOT_W;
  localparam int unsigned HISTORY_GROUP_ROWS = 32;
  localparam int unsigned HISTORY_GROUP_SHIFT = 5;
  localparam int unsigned HISTORY_GROUP_W = HISTORY_ROW_W - HISTORY_GROUP_SHIFT;
  localparam int unsigned HISTORY_GROUPS =
      (HISTORY_ROWS + HISTORY_GROUP_ROWS - 1) / HISTORY_GROUP_ROWS;

  track_state_e                      state;
  logic           [  CAND_CNT_W-1:0] find_idx;
  logic           [  CAND_CNT_W-1:0] sent;
  lag_t                              tap_lag;
  logic signed    [       TAP_W-1:0] tap_re;
  logic signed    [       TAP_W-1:0] tap_im;
  logic signed    [       TAP_W-1:0] out_re;
  logic signed    [       TAP_W-1:0] out_im;
  logic signed    [       TAP_W-1:0] out_re_q;
  logic signed    [       TAP_W-1:0] out_im_q;
  logic                              continuous;
  logic signed    [       TAP_W-1:0] tap_new_re;
  logic signed    [       TAP_W-1:0] tap_new_im;
  logic signed    [         TAP_W:0] iir_step_re;
  logic signed    [         TAP_W:0] iir_step_im;
  logic           [HISTORY_GROUPS-1:0] history_group;
  logic           [  HISTORY_ROWS-1:0] history_row;
  logic           [HISTORY_ROW_W-1:0] history_row_idx;
  logic           [HISTORY_GROUP_W-1:0] history_group_idx;
  logic                              history_row_valid;
  dld_frame_num_t                    frame_prev;
  logic                              history_hit;

  // Common phase: sum of new x conj(old) over continued lags
  logic signed    [  PHASE_OP_W-1:0] mac_new_re;
  logic signed    [  PHASE_OP_W-1:0] mac_new_im;
  logic signed    [  PHASE_OP_W-1:0] mac_old_re;
  logic signed    [  PHASE_OP_W-1:0] mac_old_im;
  logic           [             2:0] mac_count;
  logic signed    [  PHASE_OP_W-1:0] mac_a;
  logic signed    [  PHASE_OP_W-1:0] mac_b;
  logic signed    [2*PHASE_OP_W-1:0] mac_product;
  logic           [             2:0] mac_term;
  logic signed    [ PHASE_SUM_W-1:0] phase_sum_re;
  logic signed    [ PHASE_SUM_W-1:0] phase_sum_im;
  logic                              phasor_done;
  logic                              mac_idle;

  // Tracked CIR RAM
  logic                              trk_en;
  logic                              trk_we;
  track_t                            trk_wdata;
  track_t                            trk_rdata;

  // Tap list RAM
  logic                              list_en;
  logic                              list_we;
  logic           [  CAND_IDX_W-1:0] list_addr;
  logic           [  CAND_CNT_W-1:0] list_rd_ptr;
  tap_entry_t                        list_wdata;
  tap_entry_t                        list_rdata;
  logic                              head_valid;
  dld_body_addr_t                    cfr_word;
  logic                              cfr_advance;
  logic                              load_dropped;
  logic                              cfr_hit;

  function automatic logic signed [TAP_W-1:0] sat_tap(input logic signed [COEF_W:0] value);
    if (value > (COEF_W + 1)'((1 << (TAP_W - 1)) - 1)) begin
      return TAP_W'((1 << (TAP_W - 1)) - 1);
    end else if (value < -(COEF_W + 1)'((1 << (TAP_W - 1)) - 1)) begin
      return -TAP_W'((1 << (TAP_W - 1)) - 1);
    end
    return value[TAP_W-1:0];
  endfunction

  // Loop filter in two cycles: the step, then the old value plus the step
  function automatic logic signed [TAP_W:0] iir_step(input logic signed [TAP_W-1:0] old_value,
                                                     input logic signed [TAP_W-1:0] new_value,
                                                     input logic [3:0] shift);
    return ((TAP_W + 1)'(new_value) - (TAP_W + 1)'(old_value)) >>> shift;
  endfunction

  function automatic logic signed [TAP_W-1:0] iir(input logic signed [TAP_W-1:0] old_value,
                                                  input logic signed [TAP_W:0] step);
    return TAP_W'((TAP_W + 1)'(old_value) + step);
  endfunction

  assign busy = (state != TR_IDLE) || tap_valid || load_valid;
  assign frame_prev = frame_num - 1'b1;
  assign history_hit = history_row_valid &&
                       history_slots[tap_lag[HISTORY_SLOT_W-1:0]] &&
                       (trk_rdata.frame == frame_prev);
  assign continuous = cfg_chest.track_enable && history_hit;

  // Tap from the residual: (1 - j) * coef / 2
  assign tap_re = sat_tap(((COEF_W + 1)'(norm_coef.re) + (COEF_W + 1)'(norm_coef.im)) >>> 1);
  assign tap_im = sat_tap(((COEF_W + 1)'(norm_coef.im) - (COEF_W + 1)'(norm_coef.re)) >>> 1);
  assign out_re = continuous ? iir(trk_rdata.re, iir_step_re) : tap_new_re;
  assign out_im = continuous ? iir(trk_rdata.im, iir_step_im) : tap_new_im;

  // ==========================================================================
  // Tracking and tap stream
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state          <= TR_IDLE;
      find_idx       <= '0;
      sent           <= '0;
      tap_valid      <= 1'b0;
      tap_data       <= '0;
      tap_count      <= '0;
      done           <= 1'b0;
    end else begin
      done <= load_valid && load_ready && load_data.last && !flush && !load_dropped;
      // A tap on offer stays until it is taken, also after the enable falls
      if (flush) begin
        state     <= TR_IDLE;
        tap_valid <= tap_valid && !tap_ready;
      end else begin
        case (state)
          TR_IDLE: begin
            if (tap_valid && tap_ready) begin
              tap_valid <= 1'b0;
            end
            if (track_start) begin
              find_idx <= '0;
              sent     <= '0;
              state    <= (pick_count == '0) ? TR_NULL : TR_FIND;
            end else if (cfr_start) begin
              state <= TR_CFR_PREFETCH;
            end
          end

          TR_FIND: begin
            if (find_idx == cand_count) begin
              state <= TR_PHASE;
            end else if (cand_picked[find_idx[CAND_IDX_W-1:0]]) begin
              state <= TR_READ;
            end else begin
              find_idx <= find_idx + 1'b1;
            end
          end

          TR_READ: begin
            state <= TR_NORM;
          end

          TR_NORM:  state <= TR_SCALE;
          TR_SCALE: state <= TR_PAIR;
          TR_PAIR:  state <= TR_TAP;
          TR_TAP:   state <= TR_IIR;
          TR_IIR:   state <= TR_UPDATE;

          TR_UPDATE: begin
            tap_valid     <= 1'b1;
            tap_data.pos  <= tap_lag;
            tap_data.re   <= out_re_q;
            tap_data.im   <= out_im_q;
            tap_data.last <= (sent == pick_count - 1'b1);
            state         <= TR_SEND;
          end

          TR_SEND: begin
            if (tap_ready) begin
              tap_valid <= 1'b0;
              sent      <= sent + 1'b1;
              find_idx  <= find_idx + 1'b1;
              if (tap_data.last) begin
                tap_count <= sent + 1'b1;
                state     <= TR_PHASE;
              end else begin
                state <= TR_FIND;
              end
            end
          end

          // No tap found: one zero tap at lag 0 closes the list
          TR_NULL: begin
            if (!tap_valid) begin
              tap_valid <= 1'b1;
              tap_data  <= '{pos: '0, re: '0, im: '0, last: 1'b1};
            end else if (tap_ready) begin
              tap_valid <= 1'b0;
              tap_count <= '0;
              state     <= TR_PHASE;
            end
          end

          // Only a provisional step measures the common phase
          TR_PHASE: begin
            if (!provisional) begin
              state <= TR_IDLE;
              done  <= 1'b1;
            end else if (mac_idle) begin
              state <= TR_PHASE_WAIT;
            end
          end

          TR_PHASE_WAIT: begin
            if (phasor_done) begin
              state <= TR_IDLE;
              done  <= 1'b1;
            end
          end

          TR_CFR_PREFETCH: begin
            state <= TR_CFR;
          end

          TR_CFR: begin
            if (cfr_advance && (cfr_word == BODY_LAST)) begin
              state <= TR_IDLE;
            end
          end

          default: state <= TR_IDLE;
        endcase
      end
    end
  end

  // Tap value pipeline, one register per state. The candidate's residual
  // is loaded for the coefficient of the cancellation in TR_READ, and its
  // coefficient is ready in TR_PAIR.
  assign norm_load = (state == TR_READ);

  always_ff @(posedge clk) begin
    case (state)
      TR_NORM: tap_lag <= cand_rd_lag;

      TR_PAIR: begin
        tap_new_re <= tap_re;
        tap_new_im <= tap_im;
      end

      TR_TAP: begin
        iir_step_re <= iir_step(trk_rdata.re, tap_new_re, cfg_chest.iir_shift);
        iir_step_im <= iir_step(trk_rdata.im, tap_new_im, cfg_chest.iir_shift);
      end

      TR_IIR: begin
        out_re_q <= out_re;
        out_im_q <= out_im;
      end

      default: ;
    endcase
  end

  // ==========================================================================
  // Tracked valid bits
  // ==========================================================================
  // The valid bit of each lag is kept beside the autocorrelation table, four
  // lags to a row, and only the valid bit of each row is a reset flop. The
  // first lag stored in a row after a clear writes all four bits of the
  // row, its own set and the others clear. The bits are read in TR_PAIR and
  // held by the RAM until TR_IIR.
  assign history_rd_en = (state == TR_PAIR);
  assign history_wr_en = (state == TR_UPDATE) && !provisional && !flush;
  assign history_fresh = !history_row_valid;
  assign history_lag   = tap_lag;

  // The row flops are reset in the same way, by groups of 32 rows: the
  // first row written in a group after a clear writes the whole group.
  assign history_row_idx   = tap_lag[LAG_W-1:HISTORY_SLOT_W];
  assign history_group_idx = history_row_idx[HISTORY_ROW_W-1:HISTORY_GROUP_SHIFT];
  assign history_row_valid = history_group[history_group_idx] && history_row[history_row_idx];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      history_group <= '0;
    end else if (history_clear) begin
      history_group <= '0;
    end else if (history_wr_en) begin
      history_group[history_group_idx] <= 1'b1;
    end
  end

  for (genvar group = 0; group < HISTORY_GROUPS; group++) begin : g_history
    localparam int unsigned FIRST = group * HISTORY_GROUP_ROWS;
    localparam int unsigned ROWS = (HISTORY_ROWS - FIRST < HISTORY_GROUP_ROWS) ?
        HISTORY_ROWS - FIRST : HISTORY_GROUP_ROWS;
    always_ff @(posedge clk) begin
      if (history_wr_en && (history_group_idx == HISTORY_GROUP_W'(group))) begin
        for (int row = 0; row < ROWS; row++) begin
          history_row[FIRST+row] <=
              (history_row_idx[HISTORY_GROUP_SHIFT-1:0] == HISTORY_GROUP_SHIFT'(row)) ||
              (history_group[group] && history_row[FIRST+row]);
        end
      end
    end
  end

  // ==========================================================================
  // Common phase: four products per continued tap on one multiplier
  // ==========================================================================
  assign mac_idle = (mac_count == '0) && (mac_term == '0);

  always_comb begin
    case (mac_count)
      3'd4:    begin mac_a = mac_new_re; mac_b = mac_old_re; end
      3'd3:    begin mac_a = mac_new_im; mac_b = mac_old_im; end
      3'd2:    begin mac_a = mac_new_im; mac_b = mac_old_re; end
      default: begin mac_a = mac_new_re; mac_b = mac_old_im; end
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mac_count <= '0;
      mac_term  <= '0;
    end else if (track_start || flush) begin
      mac_count <= '0;
      mac_term  <= '0;
    end else begin
      if ((state == TR_IIR) && provisional && history_hit) begin
        mac_count <= 3'd4;
      end else if (mac_count != '0) begin
        mac_count <= mac_count - 1'b1;
      end
      mac_term <= mac_count;
    end
  end

  // The sums are cleared with every tracking pass, ahead of the phasor that
  // reads them, so the operands and sums need no reset
  always_ff @(posedge clk) begin
    if ((state == TR_IIR) && provisional && history_hit) begin
      mac_new_re <= PHASE_OP_W'(tap_new_re >>> PHASE_TAP_SHIFT);
      mac_new_im <= PHASE_OP_W'(tap_new_im >>> PHASE_TAP_SHIFT);
      mac_old_re <= PHASE_OP_W'(trk_rdata.re >>> PHASE_TAP_SHIFT);
      mac_old_im <= PHASE_OP_W'(trk_rdata.im >>> PHASE_TAP_SHIFT);
    end
    mac_product <= mac_a * mac_b;
    if (track_start || flush) begin
      phase_sum_re <= '0;
      phase_sum_im <= '0;
    end else begin
      case (mac_term)
        3'd4, 3'd3: phase_sum_re <= phase_sum_re + PHASE_SUM_W'(mac_product);
        3'd2:       phase_sum_im <= phase_sum_im + PHASE_SUM_W'(mac_product);
        3'd1:       phase_sum_im <= phase_sum_im - PHASE_SUM_W'(mac_product);
        default:    ;
      endcase
    end
  end

  dld_phasor #(
      .SUM_W(PHASE_SUM_W)
  ) u_phasor (
      .clk     (clk),
      .rst_n   (rst_n),
      .start   ((state == TR_PHASE) && provisional && mac_idle && !flush),
      .sum_re  (phase_sum_re),
      .sum_im  (phase_sum_im),
      .phase_re(phase.re),
      .phase_im(phase.im),
      .done    (phasor_done)
  );

  assign cand_rd_en   = (state == TR_FIND) && (find_idx != cand_count) &&
                        cand_picked[find_idx[CAND_IDX_W-1:0]];
  assign cand_rd_addr = find_idx[CAND_IDX_W-1:0];

  // ==========================================================================
  // Tracked CIR and tap list RAMs
  // ==========================================================================
  // The tracked tap is read from TR_PAIR, so that its loop step can be
  // registered in TR_TAP.
  assign trk_en = (state == TR_PAIR) || (state == TR_TAP) || (state == TR_UPDATE);
  assign trk_we = (state == TR_UPDATE) && !provisional;
  assign trk_wdata = '{re: out_re_q, im: out_im_q, frame: frame_num};

  // Four lags per register-file row, and no read in a write cycle, as on a
  // one-port RAM
  dld_ram_1r1w_pack #(
      .WORDS(CIR_MAX_LEN),
      .WIDTH($bits(track_t)),
      .SLOTS(4)
  ) u_track_ram (
      .clk    (clk),
      .wr_en  (trk_we),
      .wr_addr(tap_lag),
      .wr_data(trk_wdata),
      .rd_en  (trk_en && !trk_we),
      .rd_addr(tap_lag),
      .rd_data(trk_rdata)
  );

  assign list_we = (state == TR_UPDATE);
  assign list_en = list_we || (state == TR_CFR_PREFETCH) || (cfr_advance && cfr_hit) ||
                   noise_rd_en;
  assign list_addr  = list_we ? sent[CAND_IDX_W-1:0] :
                      (state == TR_CFR_PREFETCH) ? '0 :
                      noise_rd_en ? noise_rd_addr : CAND_IDX_W'(list_rd_ptr + 1'b1);
  assign noise_rd_data = list_rdata;
  assign list_wdata = '{pos: tap_lag, re: out_re_q, im: out_im_q};

  dld_ram_sp #(
      .WORDS(CAND_MAX),
      .WIDTH($bits(tap_entry_t))
  ) u_list_ram (
      .clk  (clk),
      .en   (list_en),
      .we   (list_we),
      .addr (list_addr),
      .wdata(list_wdata),
      .rdata(list_rdata)
  );

  // ==========================================================================
  // CIR load: taps at their lags, zeros elsewhere
  // ==========================================================================
  assign head_valid  = (list_rd_ptr < tap_count);
  assign cfr_hit     = head_valid && (dld_body_addr_t'(list_rdata.pos) == cfr_word);
  assign cfr_advance = (state == TR_CFR) && (!load_valid || load_ready) && !flush;

  // A word left on offer by a cleared enable completes no step when taken
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cfr_word     <= '0;
      list_rd_ptr  <= '0;
      load_valid   <= 1'b0;
      load_data    <= '0;
      load_dropped <= 1'b0;
    end else if (flush) begin
      load_valid   <= load_valid && !load_ready;
      load_dropped <= 1'b1;
    end else if (state == TR_CFR_PREFETCH) begin
      cfr_word     <= '0;
      list_rd_ptr  <= '0;
      load_dropped <= 1'b0;
    end else if (state == TR_CFR || load_valid) begin
      if (cfr_advance) begin
        load_valid     <= 1'b1;
        load_data.data <= cfr_hit ? '{re: list_rdata.re, im: list_rdata.im} : '0;
        load_data.last <= (cfr_word == BODY_LAST);
        cfr_word       <= cfr_word + 1'b1;
        if (cfr_hit) begin
          list_rd_ptr <= list_rd_ptr + 1'b1;
        end
      end else if (load_valid && load_ready) begin
        load_valid <= 1'b0;
      end
    end
  end

  logic unused_cfg;
  assign unused_cfg = ^cfg_chest;

endmodule
