// ============================================================================
// dld_demap.sv : soft demapper and codeword framing
// ============================================================================

module dld_demap
  import dld_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic           clk,
    input logic           rst_n,
    input dld_cfg_rx_t    cfg_rx,
    input dld_cfg_demap_t cfg_demap,

    // Table bus
    input  dld_tbl_req_t                  tbl_req,
    output logic         [TBL_DATA_W-1:0] demap_ctrl_tbl_rdata,

    // Symbols from tdi
    input  logic           tdi_demap_valid,
    output logic           demap_tdi_ready,
    input  dld_tdi_demap_t tdi_demap_data,

    // LLR beats to ldpc
    output logic            demap_ldpc_valid,
    input  logic            ldpc_demap_ready,
    output dld_demap_ldpc_t demap_ldpc_data,
    input  logic            ldpc_demap_cw_done,
    input  logic            ldpc_demap_cw_fail,

    // Control
    output dld_demap_evt_t demap_ctrl_evt,
    output logic           demap_ctrl_idle
);

  localparam int unsigned MAX_BITS = 6;
  // The small build has no NR, so six LLRs of 64QAM are the most in a beat
  localparam int unsigned APPEND_MAX = SMALL ? MAX_BITS : LLR_PER_BEAT;
  localparam int unsigned SLOTS = LLR_PER_BEAT + APPEND_MAX;
  localparam int unsigned SLOT_IDX_W = $clog2(SLOTS + 1);
  localparam int unsigned SLOT_SEL_W = $clog2(SLOTS);
  localparam int unsigned CW_CNT_W = $clog2(CW_BITS + 1);
  localparam int unsigned LLR_LAT = SMALL ? 6 : 10;

  typedef struct packed {
    logic       flush;
    logic       first;
    logic [2:0] first_idx;
    logic       disc;
    dld_rate_e  rate;
    logic [3:0] bits;
  } tag_t;

  // LLRs per symbol, zero for a constellation the build lacks
  function automatic logic [3:0] qam_bits(input dld_qam_e qam);
    case (qam)
      QAM_4:   return 4'd2;
      QAM_16:  return 4'd4;
      QAM_64:  return 4'd6;
      QAM_32:  return SMALL ? 4'd0 : 4'd5;
      QAM_4NR: return SMALL ? 4'd0 : 4'd1;
      default: return 4'd0;
    endcase
  endfunction

  // ==========================================================================
  // Input and pipeline advance
  // ==========================================================================
  logic                             out_of_reset;
  logic                             advance;
  logic                             accept;
  logic                             llr_valid;
  logic                             llr_busy;
  logic [  MAX_BITS-1:0][LLR_W-1:0] llr_value;
  logic [SLOT_IDX_W-1:0]            slot_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  logic stopped;

  assign stopped = !cfg_rx.rx_enable;

  // Symbols from tdi pass a two-entry queue, so that the codeword alignment
  // and phase search see the symbol from a register and not from the port.
  logic           in_valid;
  logic           in_take;
  dld_tdi_demap_t in_data;
  logic           queue_in_ready;
  logic [    1:0] queue_count;
  logic           unused_queue_count;

  assign demap_tdi_ready    = out_of_reset && (queue_in_ready || stopped);
  assign unused_queue_count = ^queue_count;

  dld_fifo #(
      .WIDTH($bits(dld_tdi_demap_t)),
      .DEPTH(2)
  ) u_in_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (stopped),
      .in_valid (tdi_demap_valid && out_of_reset && !stopped),
      .in_ready (queue_in_ready),
      .in_data  (tdi_demap_data),
      .out_valid(in_valid),
      .out_ready(in_take),
      .out_data (in_data),
      .count    (queue_count)
  );

  logic is_nr;
  logic is_straddling;
  logic nr_in_ready;
  logic nr_draining;
  logic nr_busy;
  logic nr_ready;
  logic llr_ready;
  logic accept_llr;
  logic accept_nr;

  // NR groups take many cycles, so a symbol of another constellation waits
  // until the NR decoder has drained, and an NR symbol waits for the LLR
  // pipeline, which keeps the LLRs in symbol order.
  assign advance = out_of_reset && (!llr_valid || (slot_count <= SLOT_IDX_W'(LLR_PER_BEAT)));
  assign is_nr = !SMALL && (in_data.mode.qam == QAM_4NR);
  assign is_straddling = !SMALL && ((in_data.mode.qam == QAM_4NR)
                                 || (in_data.mode.qam == QAM_32));
  assign llr_ready = advance && !nr_draining;
  assign nr_ready = out_of_reset && nr_in_ready && !llr_busy;

  // While the enable is clear the queue is emptied and every symbol dropped
  assign in_take = stopped || (is_nr ? nr_ready : llr_ready);
  assign accept_llr = in_valid && !stopped && !is_nr && llr_ready;
  assign accept_nr = in_valid && !stopped && is_nr && nr_ready;
  assign accept = accept_llr || accept_nr;

  // ==========================================================================
  // Codeword alignment
  // ==========================================================================
  logic                     in_codeword;
  logic      [CW_CNT_W-1:0] cw_count;
  dld_qam_e                 cw_qam;
  dld_rate_e                cw_rate;
  logic                     disc_pending;
  logic                     supported;
  logic      [         3:0] symbol_bits;
  logic                     midpoint_start;
  logic                     realign;
  logic                     start_codeword;
  logic      [CW_CNT_W-1:0] cw_count_sum;
  logic      [CW_CNT_W-1:0] cw_count_next;
  logic                     cw_complete;
  logic                     cw_split;
  tag_t                     in_tag;

  always_comb begin
    supported   = 1'b1;
    symbol_bits = qam_bits(in_data.mode.qam);
    case (in_data.mode.qam)
      QAM_4, QAM_16, QAM_64: supported = 1'b1;
      QAM_32, QAM_4NR:       supported = !SMALL;
      default:               supported = 1'b0;
    endcase
  end

  // NR and 32QAM codewords span frames, so a frame may start at a codeword
  // midpoint. Alignment counts one information bit per NR symbol.
  assign midpoint_start = !SMALL && ((cw_qam == QAM_4NR) || (cw_qam == QAM_32))
                       && (cw_count == CW_CNT_W'(CW_BITS / 2));

  // ==========================================================================
  // Codeword phase search
  // ==========================================================================
  // After phase_fail_count failed codewords in a row, the next NR or 32QAM
  // codeword starts at the next frame that starts at a codeword midpoint,
  // which moves the codeword boundaries by one frame. Results of codewords
  // that began before that realignment say nothing of the new phase and are
  // not counted.
  logic phase_realign;

  if (SMALL) begin : g_no_phase
    logic unused_phase;

    assign phase_realign = 1'b0;
    assign unused_phase  = ^{cfg_demap, ldpc_demap_cw_done, ldpc_demap_cw_fail, is_straddling};
  end else begin : g_phase
    localparam int unsigned DUE_W = 3;

    logic [      3:0] fail_run;
    logic             switch_pending;
    logic [DUE_W-1:0] due;
    logic [DUE_W-1:0] due_next;
    logic [DUE_W-1:0] stale;
    logic             cw_ends;
    logic             phase_switch;

    logic [DUE_W-1:0] due_kept;
    logic [DUE_W-1:0] due_added;

    // Results still due, one for every codeword whose last symbol was taken.
    // Both counts are formed ahead of the symbol's decode, which only selects
    // one, to keep the adder off the path from the input port.
    assign cw_ends   = accept && supported && cw_complete;
    assign due_kept  = due - DUE_W'(ldpc_demap_cw_done && (due != '0));
    assign due_added = due_kept + DUE_W'(1);
    assign due_next  = cw_ends ? due_added : due_kept;
    assign phase_switch = accept && phase_realign;

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        fail_run       <= '0;
        switch_pending <= 1'b0;
        due            <= '0;
        stale          <= '0;
      end else begin
        due <= due_next;
        if (stopped) begin
          fail_run       <= '0;
          switch_pending <= 1'b0;
          due            <= '0;
          stale          <= '0;
        end else if (phase_switch) begin
          fail_run <= '0;
          stale    <= due_next;
        end else if (ldpc_demap_cw_done) begin
          if (stale != '0) begin
            stale <= stale - DUE_W'(1);
          end else if (switch_pending) begin
            fail_run <= '0;
          end else if (!ldpc_demap_cw_fail) begin
            fail_run <= '0;
          end else if ((cfg_demap.phase_fail_count != '0)
                       && (fail_run + 1'b1 >= cfg_demap.phase_fail_count)) begin
            fail_run       <= '0;
            switch_pending <= 1'b1;
          end else if (fail_run != '1) begin
            fail_run <= fail_run + 1'b1;
          end
        end
        if (accept && (phase_realign || !is_straddling)) begin
          switch_pending <= 1'b0;
        end
      end
    end

    assign phase_realign = switch_pending && is_straddling && in_data.frame_start
                        && midpoint_start;
  end

  assign realign = in_codeword && (in_data.disc || phase_realign
                || (in_data.frame_start && !midpoint_start)
                || !supported || (in_data.mode.qam != cw_qam)
                || (in_data.mode.rate != cw_rate));
  assign start_codeword = supported && (!in_codeword || realign);
  // A 32QAM symbol can end one codeword and start the next, whose first LLR
  // is the symbol's bit CW_BITS - cw_count. The small build has no 32QAM,
  // and the other symbol sizes divide CW_BITS, so it has no split.
  assign cw_count_sum  = (start_codeword ? '0 : cw_count) + CW_CNT_W'(symbol_bits);
  assign cw_complete   = (cw_count_sum >= CW_CNT_W'(CW_BITS));
  assign cw_split      = !SMALL && cw_complete && (cw_count_sum != CW_CNT_W'(CW_BITS));
  assign cw_count_next = cw_complete ? cw_count_sum - CW_CNT_W'(CW_BITS) : cw_count_sum;

  always_comb begin
    in_tag.flush     = realign;
    in_tag.first     = start_codeword || cw_split;
    in_tag.first_idx = (SMALL || start_codeword) ? '0 : 3'(CW_BITS - cw_count);
    in_tag.disc      = start_codeword && (disc_pending || realign || in_data.disc);
    in_tag.rate      = in_data.mode.rate;
    in_tag.bits      = is_nr ? 4'(LLR_PER_BEAT) : symbol_bits;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_codeword    <= 1'b0;
      cw_count       <= '0;
      cw_qam         <= QAM_4;
      cw_rate        <= RATE_04;
      disc_pending   <= 1'b1;
      demap_ctrl_evt <= '0;
    end else begin
      demap_ctrl_evt <= '0;
      if (stopped) begin
        in_codeword  <= 1'b0;
        cw_count     <= '0;
        disc_pending <= 1'b1;
      end else if (accept) begin
        demap_ctrl_evt.cw_dropped   <= realign;
        demap_ctrl_evt.phase_switch <= in_codeword && phase_realign;
        if (start_codeword) begin
          cw_qam       <= in_data.mode.qam;
          cw_rate      <= in_data.mode.rate;
          disc_pending <= 1'b0;
        end else if (realign || (!supported && in_data.disc)) begin
          disc_pending <= 1'b1;
        end
        if (!supported) begin
          in_codeword <= 1'b0;
          cw_count    <= '0;
        end else if (cw_complete && !cw_split) begin
          in_codeword <= 1'b0;
          cw_count    <= '0;
        end else begin
          in_codeword <= 1'b1;
          cw_count    <= cw_count_next;
        end
      end
    end
  end

  // ==========================================================================
  // LLR pipeline and tag delay
  // ==========================================================================
  typedef struct packed {
    logic flush;
    logic first;
    logic disc;
  } tag_flags_t;

  tag_flags_t       flags_pipe    [LLR_LAT];
  logic       [2:0] first_idx_pipe[LLR_LAT];
  dld_rate_e        rate_pipe     [LLR_LAT];
  dld_qam_e         llr_qam;
  tag_t             llr_tag;

  dld_demap_llr #(
      .SMALL(SMALL)
  ) u_llr (
      .clk      (clk),
      .rst_n    (rst_n),
      .advance  (advance),
      .clear    (stopped),
      .busy     (llr_busy),
      .in_valid (accept_llr),
      .in_sym   (in_data.sym),
      .in_qam   (in_data.mode.qam),
      .out_valid(llr_valid),
      .out_llr  (llr_value),
      .out_qam  (llr_qam)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      for (int s = 0; s < LLR_LAT; s++) begin
        flags_pipe[s] <= '0;
      end
    end else if (advance) begin
      flags_pipe[0] <= accept_llr ? {in_tag.flush, in_tag.first, in_tag.disc} : '0;
      for (int s = 1; s < LLR_LAT; s++) begin
        flags_pipe[s] <= flags_pipe[s-1];
      end
    end
  end

  // The rest of a tag is read only with the LLRs of its own symbol, and
  // the LLR count follows from the constellation that leaves with them
  always_ff @(posedge clk) begin
    if (advance) begin
      first_idx_pipe[0] <= in_tag.first_idx;
      rate_pipe[0]      <= in_tag.rate;
      for (int s = 1; s < LLR_LAT; s++) begin
        first_idx_pipe[s] <= first_idx_pipe[s-1];
        rate_pipe[s]      <= rate_pipe[s-1];
      end
    end
  end

  always_comb begin
    llr_tag.flush     = flags_pipe[LLR_LAT-1].flush;
    llr_tag.first     = flags_pipe[LLR_LAT-1].first;
    llr_tag.first_idx = first_idx_pipe[LLR_LAT-1];
    llr_tag.disc      = flags_pipe[LLR_LAT-1].disc;
    llr_tag.rate      = rate_pipe[LLR_LAT-1];
    llr_tag.bits      = qam_bits(llr_qam);
  end

  // ==========================================================================
  // NR decoder
  // ==========================================================================
  localparam int unsigned NR_WORDS = 256;
  localparam int unsigned NR_W = 16;

  logic                               nr_out_valid;
  logic                               nr_append;
  logic [LLR_PER_BEAT-1:0][LLR_W-1:0] nr_llr;
  tag_t                               nr_tag;

  if (SMALL) begin : g_no_nr
    logic unused_nr;

    assign unused_nr            = ^{nr_llr, in_tag.bits};
    assign nr_in_ready          = 1'b0;
    assign nr_draining          = 1'b0;
    assign nr_busy              = 1'b0;
    assign nr_out_valid         = 1'b0;
    assign nr_llr               = '0;
    assign nr_tag               = '0;
    assign demap_ctrl_tbl_rdata = '0;
  end else begin : g_nr
    logic                        nr_hit;
    logic                        nr_read_r1;
    logic [            NR_W-1:0] nr_rdata;
    logic                        book_rd_en;
    logic [$clog2(NR_WORDS)-1:0] book_rd_addr;

    assign nr_hit = tbl_req.valid && (tbl_req.sel == TBL_NR)
                 && (tbl_req.addr < TBL_ADDR_W'(NR_WORDS));

    dld_ram_sp #(
        .WORDS(NR_WORDS),
        .WIDTH(NR_W)
    ) u_nr_ram (
        .clk  (clk),
        .en   (nr_hit || book_rd_en),
        .we   (nr_hit && tbl_req.write),
        .addr (nr_hit ? tbl_req.addr[$clog2(NR_WORDS)-1:0] : book_rd_addr),
        .wdata(tbl_req.wdata[NR_W-1:0]),
        .rdata(nr_rdata)
    );

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        nr_read_r1           <= 1'b0;
        demap_ctrl_tbl_rdata <= '0;
      end else begin
        nr_read_r1           <= nr_hit && !tbl_req.write;
        demap_ctrl_tbl_rdata <= nr_read_r1 ? TBL_DATA_W'(nr_rdata) : '0;
      end
    end

    dld_demap_nr #(
        .TAG_W($bits(tag_t))
    ) u_nr (
        .clk         (clk),
        .rst_n       (rst_n),
        .in_valid    (accept_nr),
        .in_ready    (nr_in_ready),
        .in_sym      (in_data.sym),
        .in_tag      (in_tag),
        .flush       (accept && realign),
        .clear       (stopped),
        .book_rd_en  (book_rd_en),
        .book_rd_addr(book_rd_addr),
        .book_rd_data(nr_rdata),
        .out_valid   (nr_out_valid),
        .out_ready   (nr_append),
        .out_llr     (nr_llr),
        .out_tag     (nr_tag),
        .draining    (nr_draining),
        .busy        (nr_busy)
    );
  end

  // ==========================================================================
  // Gearbox: 2, 4, 6 or 8 LLRs in, 8 out
  // ==========================================================================
  // A codeword holds a multiple of eight LLRs, so every codeword starts in
  // slot 0 or slot 8 and its first beat carries cw_start.
  logic      [     SLOTS-1:0][LLR_W-1:0] slot_llr;
  logic      [     SLOTS-1:0]            slot_first;
  logic      [     SLOTS-1:0]            slot_disc;
  dld_rate_e                             slot_rate   [SLOTS];
  logic                                  emit;
  logic                                  append;
  tag_t                                  out_tag;
  logic      [SLOT_IDX_W-1:0]            base_count;
  logic      [SLOT_IDX_W-1:0]            append_base;
  logic                                  beats_full;

  logic      [APPEND_MAX-1:0][LLR_W-1:0] append_llr;

  assign nr_append  = nr_out_valid && !llr_valid && out_of_reset
                   && (slot_count <= SLOT_IDX_W'(LLR_PER_BEAT));
  assign out_tag = llr_valid ? llr_tag : nr_tag;
  assign append_llr = llr_valid ? (APPEND_MAX * LLR_W)'(llr_value) : (APPEND_MAX * LLR_W)'(nr_llr);
  assign append = (llr_valid && advance) || nr_append;
  assign emit        = !stopped && (slot_count >= SLOT_IDX_W'(LLR_PER_BEAT))
                    && !beats_full && !(append && out_tag.flush);
  assign base_count = emit ? slot_count - SLOT_IDX_W'(LLR_PER_BEAT) : slot_count;
  assign append_base = out_tag.flush ? '0 : base_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      slot_count <= '0;
      slot_first <= '0;
      slot_disc  <= '0;
    end else begin
      // A stop empties the gearbox, since no later symbol completes its beat
      if (stopped) begin
        slot_count <= '0;
      end else if (append) begin
        slot_count <= append_base + SLOT_IDX_W'(out_tag.bits);
      end else begin
        slot_count <= base_count;
      end
      for (int s = 0; s < SLOTS; s++) begin
        logic [SLOT_IDX_W-1:0] shifted;
        shifted = SLOT_IDX_W'(s) + SLOT_IDX_W'(LLR_PER_BEAT);
        if (append && (SLOT_IDX_W'(s) == append_base)) begin
          slot_first[s] <= out_tag.first && (out_tag.first_idx == '0);
          slot_disc[s]  <= out_tag.disc;
        end else if (append && (SLOT_IDX_W'(s) > append_base)
                     && (SLOT_IDX_W'(s) == append_base + SLOT_IDX_W'(out_tag.first_idx))) begin
          slot_first[s] <= out_tag.first;
          slot_disc[s]  <= 1'b0;
        end else if (emit && (shifted < SLOT_IDX_W'(SLOTS))) begin
          slot_first[s] <= slot_first[shifted[SLOT_SEL_W-1:0]];
          slot_disc[s]  <= slot_disc[shifted[SLOT_SEL_W-1:0]];
        end else if (emit || (append && (SLOT_IDX_W'(s) > append_base))) begin
          slot_first[s] <= 1'b0;
          slot_disc[s]  <= 1'b0;
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int s = 0; s < SLOTS; s++) begin
      logic [SLOT_IDX_W-1:0] shifted;
      shifted = SLOT_IDX_W'(s) + SLOT_IDX_W'(LLR_PER_BEAT);
      if (emit && (shifted < SLOT_IDX_W'(SLOTS))) begin
        slot_llr[s]  <= slot_llr[shifted[SLOT_SEL_W-1:0]];
        slot_rate[s] <= slot_rate[shifted[SLOT_SEL_W-1:0]];
      end
      for (int b = 0; b < APPEND_MAX; b++) begin
        if (append && (b < int'(out_tag.bits)) && (SLOT_IDX_W'(s) == append_base + SLOT_IDX_W'(b)))
        begin
          slot_llr[s]  <= append_llr[b];
          slot_rate[s] <= out_tag.rate;
        end
      end
    end
  end

  // ==========================================================================
  // Beat registers
  // ==========================================================================
  // Two beats are held, so that the gearbox emits on a registered count and
  // the decoder's ready only moves the beats, off the slot path.
  dld_demap_ldpc_t       beat_new;
  dld_demap_ldpc_t       beat_q      [2];
  logic            [1:0] beat_count;
  logic                  beat_pop;
  logic                  beat_slot;

  assign beats_full = (beat_count == 2'd2);
  assign beat_pop   = demap_ldpc_valid && ldpc_demap_ready;
  assign beat_slot  = beat_count[0] && !beat_pop;

  always_comb begin
    beat_new          = '0;
    beat_new.llr      = slot_llr[LLR_PER_BEAT-1:0];
    beat_new.cw_start = slot_first[0];
    beat_new.disc     = slot_disc[0];
    beat_new.rate     = slot_rate[0];
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      beat_count <= '0;
    end else begin
      beat_count <= beat_count + 2'(emit) - 2'(beat_pop);
    end
  end

  always_ff @(posedge clk) begin
    if (beat_pop) begin
      beat_q[0] <= beat_q[1];
    end
    if (emit) begin
      beat_q[beat_slot] <= beat_new;
    end
  end

  assign demap_ldpc_valid = (beat_count != '0);
  assign demap_ldpc_data  = beat_q[0];

  // ==========================================================================
  // Status
  // ==========================================================================

  assign demap_ctrl_idle = !in_valid && !demap_ldpc_valid && (slot_count == '0) && !llr_busy &&
                           !nr_busy;

  logic unused_ok;
  assign unused_ok = ^{cfg_rx, tbl_req, in_data.mode.carrier, in_data.mode.tdi_m};

endmodule
