// ============================================================================
// dld_outer_pkt.sv : descrambler, TS sync and packet slot writer
// ============================================================================

module dld_outer_pkt
  import dld_pkg::*;
  import dld_outer_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             rx_enable,
    input logic [      2:0] sync_flywheel,
    input logic [      2:0] ts_confirm,
    input logic [SCR_W-1:0] scr_poly,
    input logic [SCR_W-1:0] scr_seed,
    input logic             upstream_idle,

    // Corrected bits from the Chien stage
    input logic           chien_pkt_valid,
    input dld_outer_bit_t chien_pkt_bit,

    // Slot writes and bookkeeping toward the TS output
    output logic                 pkt_out_wr_en,
    output logic [TS_ADDR_W-1:0] pkt_out_wr_addr,
    output logic [         31:0] pkt_out_wr_data,
    output logic [ TS_CNT_W-1:0] pkt_out_visible_add,
    output logic [ TS_SLOTS-1:0] pkt_out_error,
    input  logic                 out_pkt_slot_free,

    // Events
    output logic pkt_bch_fail,
    output logic pkt_bch_corrected,
    output logic pkt_discard,
    output logic pkt_ts_drop,
    output logic pkt_ts_sync_lost,

    output logic pkt_idle
);

  typedef enum logic [1:0] {
    SYNC_HUNT,
    SYNC_PACKET,
    SYNC_BYTE
  } sync_state_e;

  dld_outer_bit_t b;
  logic           v;

  assign b = chien_pkt_bit;
  assign v = chien_pkt_valid;

  // ==========================================================================
  // Descrambler
  // ==========================================================================
  logic [SCR_W-2:0] scr_q;
  logic [SCR_W-2:0] scr_base;
  logic             scr_bit;
  logic [SCR_W-1:0] scr_next;
  logic             scr_z_q;
  logic             seed_z_q;
  logic             data_bit;
  logic             word_fail;

  // The Chien stage decides every failure, the generator check included
  assign word_fail = b.word_fail;

  assign scr_base = (b.cw_first && b.word_start) ? scr_seed[SCR_W-2:0] : scr_q;
  // The output bit of each state is formed one step ahead, off the sync path
  assign scr_bit = (b.cw_first && b.word_start) ? seed_z_q : scr_z_q;
  assign scr_next = {scr_base, scr_bit};
  assign data_bit = b.bit_value ^ scr_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      scr_q   <= '0;
      scr_z_q <= 1'b0;
    end else if (v && b.info) begin
      scr_q   <= scr_next[SCR_W-2:0];
      scr_z_q <= ^(scr_next & scr_poly);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      seed_z_q <= 1'b0;
    end else begin
      seed_z_q <= ^(scr_seed & scr_poly);
    end
  end

  // ==========================================================================
  // Sync and slot state
  // ==========================================================================
  sync_state_e                 state_q;
  sync_state_e                 state_d;
  logic                        locked_q;
  logic                        locked_d;
  logic                        stored_q;
  logic                        stored_d;
  logic        [          7:0] shift_q;
  logic        [          7:0] shift_d;
  logic        [          3:0] fill_q;
  logic        [          3:0] fill_d;
  logic        [          2:0] bit_cnt_q;
  logic        [          2:0] bit_cnt_d;
  logic        [          7:0] byte_idx_q;
  logic        [          7:0] byte_idx_d;
  logic        [         23:0] wbuf_q;
  logic        [         23:0] wbuf_d;
  logic        [          2:0] misses_q;
  logic        [          2:0] misses_d;
  logic        [          2:0] confirm_q;
  logic        [          2:0] confirm_d;
  logic                        sync_fail_q;
  logic                        sync_fail_d;
  logic                        suspect_q;
  logic                        suspect_d;
  logic        [TS_SLOT_W-1:0] commit_slot_q;
  logic        [TS_SLOT_W-1:0] commit_slot_d;
  logic        [TS_SLOT_W-1:0] next_slot_q;
  logic        [TS_SLOT_W-1:0] next_slot_d;
  logic        [TS_SLOT_W-1:0] open_slot_q;
  logic        [TS_SLOT_W-1:0] open_slot_d;
  logic        [          2:0] held_q;
  logic        [          2:0] held_d;
  logic        [          2:0] unstored_q;
  logic        [          2:0] unstored_d;
  logic        [          2:0] drop_due_q;
  logic        [          2:0] drop_due_d;
  logic        [ TS_CNT_W-1:0] alloc_q;
  logic        [ TS_CNT_W-1:0] alloc_d;
  logic        [ TS_CNT_W-1:0] alloc_base;
  logic                        alloc_up;
  logic                        alloc_release;
  logic        [ TS_CNT_W-1:0] pend_q;
  logic        [ TS_CNT_W-1:0] pend_d;
  logic        [ TS_SLOTS-1:0] err_q;
  logic        [ TS_SLOTS-1:0] err_d;
  logic        [ TS_CNT_W-1:0] visible_add_d;
  logic                        stop_q;
  logic                        mark_q;
  logic                        mark_d;
  logic                        mark_open_q;
  logic                        mark_open_d;
  logic                        mark_bad_q;
  logic                        mark_bad_d;
  logic        [TS_SLOT_W-1:0] mark_slot_q;
  logic        [TS_SLOT_W-1:0] mark_slot_d;
  logic        [ TS_SLOTS-1:0] mark_onehot;
  logic        [ TS_SLOTS-1:0] word_mask_q;
  logic        [ TS_SLOTS-1:0] word_mask_d;
  logic        [ TS_SLOTS-1:0] cw_mask_q;
  logic        [ TS_SLOTS-1:0] cw_mask_d;
  logic                        prev_word_bad_q;
  logic                        prev_word_bad_d;
  logic                        prev_cw_bad_q;
  logic                        prev_cw_bad_d;
  logic                        wr_en_d;
  logic        [TS_SLOT_W-1:0] wr_word_slot_d;
  logic        [TS_SLOT_W-1:0] wr_word_slot_q;
  logic        [          5:0] wr_word_d;
  logic        [          5:0] wr_word_q;
  logic        [         31:0] wr_data_d;
  logic        [          2:0] confirm_need;
  logic        [          2:0] flywheel;

  function automatic logic [TS_SLOT_W-1:0] slot_inc(input logic [TS_SLOT_W-1:0] slot);
    return (slot == TS_SLOT_W'(TS_SLOTS - 1)) ? '0 : slot + 1'b1;
  endfunction

  function automatic logic [TS_ADDR_W-1:0] slot_base(input logic [TS_SLOT_W-1:0] slot);
    return (TS_ADDR_W'(slot) << 5) + (TS_ADDR_W'(slot) << 4) - TS_ADDR_W'(slot);
  endfunction

  assign mark_onehot = TS_SLOTS'(1) << mark_slot_q;

  // Slot count. Held packets are released only where no packet starts, so
  // the late start decision is one increment after the release.
  assign alloc_base = alloc_q - (alloc_release ? TS_CNT_W'(held_q) : '0) -
                      TS_CNT_W'(out_pkt_slot_free);
  assign alloc_d    = alloc_base + TS_CNT_W'(alloc_up);

  // A lock takes at least two sync bytes, a loss at least one miss
  assign confirm_need = (ts_confirm < 3'd2) ? 3'd2 : ts_confirm;
  assign flywheel     = (sync_flywheel == '0) ? 3'd1 : sync_flywheel;

  // A stop is seen one cycle late. With the receiver stopped and the upstream
  // stages empty no codeword can start, so the stages are still empty then.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stop_q <= 1'b0;
    end else begin
      stop_q <= !rx_enable && upstream_idle && !v;
    end
  end

  always_comb begin
    logic open_packet;
    logic byte_done;
    logic start_packet;
    logic keep_byte;
    logic spans_bad;
    logic restart;
    logic open_held;
    logic open_unstored;
    logic [7:0] byte_value;
    logic [TS_SLOT_W-1:0] slot;

    state_d           = state_q;
    locked_d          = locked_q;
    stored_d          = stored_q;
    shift_d           = shift_q;
    fill_d            = fill_q;
    bit_cnt_d         = bit_cnt_q;
    byte_idx_d        = byte_idx_q;
    wbuf_d            = wbuf_q;
    misses_d          = misses_q;
    confirm_d         = confirm_q;
    sync_fail_d       = sync_fail_q;
    suspect_d         = suspect_q;
    commit_slot_d     = commit_slot_q;
    next_slot_d       = next_slot_q;
    open_slot_d       = open_slot_q;
    held_d            = held_q;
    unstored_d        = unstored_q;
    drop_due_d        = (drop_due_q != '0) ? drop_due_q - 3'd1 : '0;
    alloc_up          = 1'b0;
    alloc_release     = 1'b0;
    pend_d            = pend_q;
    err_d             = err_q;
    word_mask_d       = word_mask_q;
    cw_mask_d         = cw_mask_q;
    mark_d            = 1'b0;
    mark_open_d       = 1'b0;
    mark_slot_d       = mark_slot_q;
    mark_bad_d        = 1'b0;
    prev_word_bad_d   = prev_word_bad_q;
    prev_cw_bad_d     = prev_cw_bad_q;
    wr_en_d           = 1'b0;
    wr_word_slot_d    = '0;
    wr_word_d         = '0;
    wr_data_d         = '0;

    visible_add_d     = '0;
    pkt_bch_fail      = 1'b0;
    pkt_bch_corrected = 1'b0;
    pkt_discard       = 1'b0;
    pkt_ts_drop       = (drop_due_q != '0);
    pkt_ts_sync_lost  = 1'b0;

    open_packet       = (state_q == SYNC_PACKET) ||
                        ((state_q == SYNC_BYTE) && (!locked_q || suspect_q));
    byte_done         = 1'b0;
    start_packet      = 1'b0;
    keep_byte         = 1'b0;
    restart           = 1'b0;
    open_held         = (state_q == SYNC_PACKET) && stored_q;
    open_unstored     = (state_q == SYNC_PACKET) && !stored_q;
    byte_value        = '0;
    slot              = open_slot_q;
    spans_bad         = b.head && (prev_word_bad_q || (b.cw_first && prev_cw_bad_q));

    // A stored byte marks its slot one cycle later. A word or codeword end
    // always lies ten or more cycles after the last information bit, so no
    // mark is late for the status it must take.
    if (mark_q) begin
      if (mark_open_q) begin
        err_d = err_d & ~mark_onehot;
      end
      err_d       = err_d | (mark_bad_q ? mark_onehot : '0);
      word_mask_d = word_mask_d | mark_onehot;
      cw_mask_d   = cw_mask_d | mark_onehot;
    end

    // Discontinuity or stop: the open packet is discarded, sync restarts
    if ((v && b.disc) || (stop_q && (state_q != SYNC_HUNT))) begin
      if (open_packet) begin
        pkt_discard = 1'b1;
      end
      restart   = 1'b1;
      fill_d    = '0;
      shift_d   = '0;
      bit_cnt_d = '0;
    end

    // Information bits
    if (v && b.info) begin
      shift_d   = {shift_d[6:0], data_bit};
      fill_d    = (fill_d == 4'd8) ? 4'd8 : fill_d + 4'd1;
      bit_cnt_d = bit_cnt_d + 3'd1;
      byte_done = (bit_cnt_d == '0);

      case (restart ? SYNC_HUNT : state_q)
        SYNC_HUNT: begin
          if ((fill_d == 4'd8) && (shift_d == TS_SYNC)) begin
            start_packet = 1'b1;
            confirm_d    = 3'd1;
            bit_cnt_d    = '0;
          end
        end

        SYNC_PACKET: begin
          if (byte_done) begin
            keep_byte = stored_q;
            if (byte_idx_q == 8'(TS_PKT_BYTES - 1)) begin
              state_d     = SYNC_BYTE;
              sync_fail_d = 1'b0;
              if (locked_q && !suspect_q) begin
                commit_slot_d = next_slot_q;
                held_d        = '0;
                if (stored_q) begin
                  pend_d = pend_d + 1'b1;
                end else begin
                  pkt_ts_drop = 1'b1;
                end
              end
            end
          end
        end

        default: begin
          sync_fail_d = sync_fail_q || b.word_fail;
          if (byte_done && !locked_q) begin
            if (shift_d != TS_SYNC) begin
              restart = 1'b1;
            end else if ({1'b0, confirm_q} + 4'd1 >= {1'b0, confirm_need}) begin
              // Lock confirmed: every held packet is committed in order
              commit_slot_d = next_slot_q;
              pend_d        = pend_d + TS_CNT_W'(held_q);
              held_d        = '0;
              drop_due_d    = unstored_q;
              unstored_d    = '0;
              locked_d      = 1'b1;
              misses_d      = '0;
              start_packet  = 1'b1;
            end else begin
              confirm_d    = confirm_q + 3'd1;
              start_packet = 1'b1;
            end
          end else if (byte_done) begin
            if (shift_d == TS_SYNC) begin
              misses_d     = '0;
              start_packet = 1'b1;
            end else if (misses_q + 3'd1 >= flywheel) begin
              pkt_ts_sync_lost = 1'b1;
              drop_due_d       = drop_due_d + held_q + unstored_q;
              restart          = 1'b1;
            end else begin
              // A wrong sync byte from words that decoded is bridged only
              // until its LDPC codeword ends, whose convergence settles it
              misses_d     = misses_q + 3'd1;
              start_packet = 1'b1;
              if (!sync_fail_d) begin
                suspect_d = 1'b1;
              end
            end
          end
        end
      endcase

      // A new packet takes the next slot if one is free, or is dropped whole
      if (start_packet) begin
        state_d     = SYNC_PACKET;
        byte_idx_d  = '0;
        slot        = next_slot_q;
        open_slot_d = next_slot_q;
        stored_d    = (alloc_q < TS_CNT_W'(TS_SLOTS));
        keep_byte   = stored_d;
        if (stored_d) begin
          alloc_up    = 1'b1;
          mark_open_d = 1'b1;
          next_slot_d = slot_inc(next_slot_q);
          held_d      = held_d + 3'd1;
        end else if (!locked_d || suspect_d) begin
          unstored_d = unstored_d + 3'd1;
        end
      end

      // A packet bridged by the flywheel still leaves with its sync byte
      if (keep_byte) begin
        byte_value  = start_packet ? TS_SYNC : shift_d;
        mark_d      = 1'b1;
        mark_slot_d = slot;
        mark_bad_d  = spans_bad;
        case (byte_idx_d[1:0])
          2'd0: wbuf_d[7:0] = byte_value;
          2'd1: wbuf_d[15:8] = byte_value;
          2'd2: wbuf_d[23:16] = byte_value;
          default: begin
            wr_en_d        = 1'b1;
            wr_word_slot_d = slot;
            wr_word_d      = byte_idx_d[7:2];
            wr_data_d      = {byte_value, wbuf_q[23:0]};
          end
        endcase
      end

      if (start_packet || (byte_done && (state_q == SYNC_PACKET))) begin
        byte_idx_d = byte_idx_d + 8'd1;
      end
    end

    // A codeword end settles a bridged sync byte of decoded words. In a
    // codeword that converged the grid is wrong, so the held packets are
    // freed, each counted as dropped, and the hunt starts afresh. Otherwise
    // they are committed.
    if (v && b.word_end && b.cw_last) begin
      if ((state_q == SYNC_BYTE) && (bit_cnt_q != '0) && b.cw_bad) begin
        sync_fail_d = 1'b1;
      end
      if (suspect_q) begin
        suspect_d = 1'b0;
        if (b.cw_bad) begin
          commit_slot_d = open_held ? open_slot_q : next_slot_q;
          pend_d        = pend_d + TS_CNT_W'(held_q - 3'(open_held));
          held_d        = 3'(open_held);
          drop_due_d    = unstored_q - 3'(open_unstored);
          unstored_d    = '0;
        end else begin
          pkt_ts_sync_lost = 1'b1;
          drop_due_d       = drop_due_d + held_q + unstored_q;
          restart          = 1'b1;
          fill_d           = '0;
          shift_d          = '0;
          bit_cnt_d        = '0;
        end
      end
    end

    // Held packets are freed and the hunt starts from the present window
    if (restart) begin
      alloc_release = 1'b1;
      next_slot_d   = commit_slot_q;
      held_d        = '0;
      unstored_d    = '0;
      state_d       = SYNC_HUNT;
      locked_d      = 1'b0;
      misses_d      = '0;
      confirm_d     = '0;
      suspect_d     = 1'b0;
    end

    // Status of a finished BCH word and LDPC codeword
    if (v && b.word_end) begin
      pkt_bch_fail      = word_fail;
      pkt_bch_corrected = !word_fail && b.corrected;
      if (word_fail) begin
        err_d = err_d | word_mask_d;
      end
      word_mask_d     = '0;
      prev_word_bad_d = word_fail;
      if (b.cw_last) begin
        if (b.cw_bad) begin
          err_d = err_d | cw_mask_d;
        end
        cw_mask_d     = '0;
        prev_cw_bad_d = b.cw_bad;
        visible_add_d = pend_d;
        pend_d        = '0;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q             <= SYNC_HUNT;
      locked_q            <= 1'b0;
      stored_q            <= 1'b0;
      shift_q             <= '0;
      fill_q              <= '0;
      bit_cnt_q           <= '0;
      byte_idx_q          <= '0;
      wbuf_q              <= '0;
      misses_q            <= '0;
      confirm_q           <= '0;
      sync_fail_q         <= 1'b0;
      suspect_q           <= 1'b0;
      commit_slot_q       <= '0;
      next_slot_q         <= '0;
      open_slot_q         <= '0;
      held_q              <= '0;
      unstored_q          <= '0;
      drop_due_q          <= '0;
      alloc_q             <= '0;
      pend_q              <= '0;
      err_q               <= '0;
      pkt_out_visible_add <= '0;
      mark_q              <= 1'b0;
      mark_open_q         <= 1'b0;
      mark_bad_q          <= 1'b0;
      mark_slot_q         <= '0;
      word_mask_q         <= '0;
      cw_mask_q           <= '0;
      prev_word_bad_q     <= 1'b0;
      prev_cw_bad_q       <= 1'b0;
      pkt_out_wr_en       <= 1'b0;
      wr_word_slot_q      <= '0;
      wr_word_q           <= '0;
      pkt_out_wr_data     <= '0;
    end else begin
      state_q             <= state_d;
      locked_q            <= locked_d;
      stored_q            <= stored_d;
      shift_q             <= shift_d;
      fill_q              <= fill_d;
      bit_cnt_q           <= bit_cnt_d;
      byte_idx_q          <= byte_idx_d;
      wbuf_q              <= wbuf_d;
      misses_q            <= misses_d;
      confirm_q           <= confirm_d;
      sync_fail_q         <= sync_fail_d;
      suspect_q           <= suspect_d;
      commit_slot_q       <= commit_slot_d;
      next_slot_q         <= next_slot_d;
      open_slot_q         <= open_slot_d;
      held_q              <= held_d;
      unstored_q          <= unstored_d;
      drop_due_q          <= drop_due_d;
      alloc_q             <= alloc_d;
      pend_q              <= pend_d;
      err_q               <= err_d;
      pkt_out_visible_add <= visible_add_d;
      mark_q              <= mark_d;
      mark_open_q         <= mark_open_d;
      mark_bad_q          <= mark_bad_d;
      mark_slot_q         <= mark_slot_d;
      word_mask_q         <= word_mask_d;
      cw_mask_q           <= cw_mask_d;
      prev_word_bad_q     <= prev_word_bad_d;
      prev_cw_bad_q       <= prev_cw_bad_d;
      pkt_out_wr_en       <= wr_en_d;
      wr_word_slot_q      <= wr_word_slot_d;
      wr_word_q           <= wr_word_d;
      pkt_out_wr_data     <= wr_data_d;
    end
  end

  // The slot multiply is left to the write cycle to keep it off the sync path
  assign pkt_out_wr_addr = slot_base(wr_word_slot_q) + TS_ADDR_W'(wr_word_q);
  assign pkt_out_error   = err_q;
  assign pkt_idle        = (state_q == SYNC_HUNT) && !v && !pkt_out_wr_en && (drop_due_q == '0);

endmodule
