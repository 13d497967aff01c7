// ============================================================================
// dld_ldpc_checker.sv : LDPC decoder stream and termination assertions
// ============================================================================

module dld_ldpc_checker
  import dld_pkg::*;
  import dld_ldpc_pkg::*;
#(
    parameter int unsigned CHUNKS = 8
) (
    input logic clk,
    input logic rst_n,
    input logic rx_enable,
    input logic ctrl_state_idle,

    input logic                             ldpc_demap_ready,
    input logic                             ldpc_outer_valid,
    input logic                             outer_ldpc_ready,
    input dld_ldpc_outer_t                  ldpc_outer_data,
    input logic                             ldpc_demap_cw_done,
    input logic                             ldpc_demap_cw_fail,
    input dld_ldpc_evt_t                    ldpc_ctrl_evt,
    input logic            [TBL_DATA_W-1:0] ldpc_ctrl_tbl_rdata,
    input dld_tbl_req_t                     tbl_req,

    input logic                  app_wr_en,
    input logic [     COL_W-1:0] app_wr_col,
    input logic [APP_WORD_W-1:0] app_wr_data,
    input logic                  load_wr_en,
    input logic                  iter_end,
    input logic                  iter_fail,
    input logic                  flush,
    input logic                  q_wr_en,
    input logic [           8:0] q_wr_addr,
    input logic                  q_rd_en,
    input logic [           8:0] q_rd_addr,

    input logic       upd_en,
    input logic       upd_bank,
    input logic [3:0] upd_chunk,
    input logic       upd_first,
    input logic       rows_rd_en,
    input logic       rows_rd_bank,
    input logic [3:0] rows_rd_chunk,
    input logic       write_s1_valid,
    input logic       write_s1_first,
    input logic [3:0] write_s1_chunk,
    input logic       write_s1_bank,
    input logic       rows_release,
    input logic       app_rd_en,
    input logic       read_s1_valid,
    input logic [3:0] read_s1_chunk,
    input logic       write_s2_valid,
    input logic [3:0] write_s2_chunk,
    input logic       write_s3_valid
);

  // Failures are counted as well as reported, because the simulator's cocotb
  // results do not see a failed concurrent assertion. The tests read it.
  int unsigned fail_count;

  initial fail_count = 0;

  // ==========================================================================
  // Table reads
  // ==========================================================================
  // The table bus returns zero unless a read was made two cycles earlier
  logic tbl_rd_d1;
  logic tbl_rd_d2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rd_d1 <= 1'b0;
      tbl_rd_d2 <= 1'b0;
    end else begin
      tbl_rd_d1 <= tbl_req.valid && !tbl_req.write
                   && ((tbl_req.sel == TBL_LDPC0) || (tbl_req.sel == TBL_LDPC1));
      tbl_rd_d2 <= tbl_rd_d1;
    end
  end

  // ==========================================================================
  // Shadow of the hard decisions
  // ==========================================================================
  // The shadow follows every APP write. An iteration that ends without the
  // fail flag must have written no zero and flipped no hard decision.
  logic [BLOCK_COLS-1:0][CIRC-1:0] shadow_hd;
  logic                            iter_flip;
  logic                            iter_zero;
  logic                            write_flip;
  logic                            write_zero;

  always_comb begin
    write_flip = 1'b0;
    write_zero = 1'b0;
    for (int p = 0; p < CIRC; p++) begin
      if (app_wr_data[p*APP_W+APP_W-1] != shadow_hd[app_wr_col][p]) begin
        write_flip = 1'b1;
      end
      if (app_wr_data[p*APP_W+:APP_W] == '0) begin
        write_zero = 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      shadow_hd <= '0;
      iter_flip <= 1'b0;
      iter_zero <= 1'b0;
    end else begin
      if (app_wr_en && (app_wr_col < COL_W'(BLOCK_COLS))) begin
        for (int p = 0; p < CIRC; p++) begin
          shadow_hd[app_wr_col][p] <= app_wr_data[p*APP_W+APP_W-1];
        end
      end
      if (load_wr_en || iter_end) begin
        iter_flip <= 1'b0;
        iter_zero <= 1'b0;
      end else if (app_wr_en) begin
        iter_flip <= iter_flip | write_flip;
        iter_zero <= iter_zero | write_zero;
      end
    end
  end

  // ==========================================================================
  // Q buffer reads outstanding
  // ==========================================================================
  localparam int unsigned Q_SLOTS = 512;

  logic [Q_SLOTS-1:0] q_unread;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      q_unread <= '0;
    end else if (flush) begin
      q_unread <= '0;
    end else begin
      logic [Q_SLOTS-1:0] next;

      next = q_unread;
      if (q_rd_en) begin
        next[q_rd_addr] = 1'b0;
      end
      if (q_wr_en) begin
        next[q_wr_addr] = 1'b1;
      end
      q_unread <= next;
    end
  end

  // ==========================================================================
  // Row state written before it is read
  // ==========================================================================
  // The row state has no reset. A chunk counts as written one cycle after its
  // first-flag update, when the row registers take it, and no longer once the
  // write phase releases its bank or the decoder is flushed.
  logic [1:0][15:0] rows_written;
  logic             upd_set_q;
  logic             upd_bank_q;
  logic [3:0]       upd_chunk_q;
  logic             rows_rd_ok;
  logic             parity_rd_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rows_written <= '0;
      upd_set_q    <= 1'b0;
      upd_bank_q   <= 1'b0;
      upd_chunk_q  <= '0;
    end else begin
      logic [1:0][15:0] next;

      upd_set_q   <= upd_en && upd_first && !flush;
      upd_bank_q  <= upd_bank;
      upd_chunk_q <= upd_chunk;

      next = rows_written;
      if (rows_release) begin
        next[write_s1_bank] = '0;
      end
      if (upd_set_q) begin
        next[upd_bank_q][upd_chunk_q] = 1'b1;
      end
      if (flush) begin
        next = '0;
      end
      rows_written <= next;
    end
  end

  assign rows_rd_ok = !rows_rd_en || rows_written[rows_rd_bank][rows_rd_chunk];
  // The parity of a bank is taken in S1 of its layer's first chunk
  assign parity_rd_ok = !(write_s1_valid && write_s1_first && (write_s1_chunk == '0)) ||
      ((rows_written[write_s1_bank] & 16'((1 << CHUNKS) - 1)) == 16'((1 << CHUNKS) - 1));

  // The read phase rotates the APP read data again for every chunk of a
  // circulant, so no APP read may come between its first and last chunk
  logic app_rd_en_q;
  logic app_word_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      app_rd_en_q <= 1'b0;
    end else begin
      app_rd_en_q <= app_rd_en;
    end
  end

  assign app_word_ok = !(app_rd_en_q && read_s1_valid && (read_s1_chunk != '0));

  // The write phase writes its assembly register in S4 with only the first
  // chunk's lanes held from S3, so nothing but a first chunk may enter it
  // during S3
  logic asm_word_ok;

  assign asm_word_ok = !(write_s3_valid && write_s2_valid && (write_s2_chunk != '0));

`ifdef DLD_IMMEDIATE_CHECKS
  // ==========================================================================
  // Clocked immediate form
  // ==========================================================================
  // The compiled simulator runs concurrent assertions only in its slower
  // form, so long runs build these checks of the same properties instead.
  // Registers stand in for $past and $stable.
  logic            rst_n_q;
  logic            rx_enable_q;
  dld_ldpc_outer_t out_data_q;
  logic            out_hold_q;
  logic            stop_q;

  always @(posedge clk) begin
    rst_n_q     <= rst_n;
    rx_enable_q <= rx_enable;
    out_data_q  <= ldpc_outer_data;

    if (!rst_n) begin
      a_no_ready_in_reset :
      assert (!ldpc_demap_ready)
      else begin
        fail_count++;
        $error("a_no_ready_in_reset");
      end

      a_no_valid_in_reset :
      assert (!ldpc_outer_valid)
      else begin
        fail_count++;
        $error("a_no_valid_in_reset");
      end
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_hold_q <= 1'b0;
      stop_q     <= 1'b0;
    end else begin
      out_hold_q <= ldpc_outer_valid && !outer_ldpc_ready;
      stop_q     <= !rx_enable;

      // Streams
      a_out_hold :
      assert (!out_hold_q || (ldpc_outer_valid && (ldpc_outer_data == out_data_q)))
      else begin
        fail_count++;
        $error("a_out_hold");
      end

      a_out_nbits :
      assert (!ldpc_outer_valid || ((ldpc_outer_data.nbits != '0)
              && (ldpc_outer_data.nbits <= 6'(INFO_BEAT_W))
              && (ldpc_outer_data.cw_last || (ldpc_outer_data.nbits == 6'(INFO_BEAT_W)))))
      else begin
        fail_count++;
        $error("a_out_nbits");
      end

      // Events
      a_fail_with_done :
      assert (!ldpc_demap_cw_fail || ldpc_demap_cw_done)
      else begin
        fail_count++;
        $error("a_fail_with_done");
      end

      a_evt_match :
      assert ((ldpc_ctrl_evt.cw_done == ldpc_demap_cw_done)
              && (ldpc_ctrl_evt.cw_fail == ldpc_demap_cw_fail))
      else begin
        fail_count++;
        $error("a_evt_match");
      end

      a_rt_abort_fails :
      assert (!ldpc_ctrl_evt.rt_abort || ldpc_ctrl_evt.cw_fail)
      else begin
        fail_count++;
        $error("a_rt_abort_fails");
      end

      a_iters_nonzero :
      assert (!(ldpc_ctrl_evt.cw_done && (ldpc_ctrl_evt.iters == '0)) || ldpc_ctrl_evt.cw_fail)
      else begin
        fail_count++;
        $error("a_iters_nonzero");
      end

      // Stop
      a_stop_takes_beats :
      assert (!(rst_n_q && !rx_enable) || ldpc_demap_ready)
      else begin
        fail_count++;
        $error("a_stop_takes_beats");
      end

      a_stop_abandons :
      assert (!stop_q || ctrl_state_idle)
      else begin
        fail_count++;
        $error("a_stop_abandons");
      end

      a_stop_no_result :
      assert (!ldpc_demap_cw_done || rx_enable_q)
      else begin
        fail_count++;
        $error("a_stop_no_result");
      end

      // Table bus and termination rule
      a_tbl_quiet :
      assert (tbl_rd_d2 || (ldpc_ctrl_tbl_rdata == '0))
      else begin
        fail_count++;
        $error("a_tbl_quiet");
      end

      a_converged_no_flip :
      assert (!(iter_end && !iter_fail) || (!iter_flip && !iter_zero))
      else begin
        fail_count++;
        $error("a_converged_no_flip");
      end

      // Row state
      a_rows_read_written :
      assert (rows_rd_ok)
      else begin
        fail_count++;
        $error("a_rows_read_written");
      end

      a_parity_read_written :
      assert (parity_rd_ok)
      else begin
        fail_count++;
        $error("a_parity_read_written");
      end

      a_app_word_held :
      assert (app_word_ok)
      else begin
        fail_count++;
        $error("a_app_word_held");
      end

      a_asm_word_held :
      assert (asm_word_ok)
      else begin
        fail_count++;
        $error("a_asm_word_held");
      end

      // Q buffer
      if (!flush) begin
        a_q_read_written :
        assert (!q_rd_en || q_unread[q_rd_addr])
        else begin
          fail_count++;
          $error("a_q_read_written");
        end

        a_q_no_overwrite :
        assert (!q_wr_en || !q_unread[q_wr_addr] || (q_rd_en && (q_rd_addr == q_wr_addr)))
        else begin
          fail_count++;
          $error("a_q_no_overwrite");
        end
      end
    end
  end

`else
  // ==========================================================================
  // Concurrent form
  // ==========================================================================
  a_no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ldpc_demap_ready)
  else begin
    fail_count++;
    $error("a_no_ready_in_reset");
  end

  a_no_valid_in_reset :
  assert property (@(posedge clk) !rst_n |-> !ldpc_outer_valid)
  else begin
    fail_count++;
    $error("a_no_valid_in_reset");
  end

  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_outer_valid && !outer_ldpc_ready |=> ldpc_outer_valid && $stable(
      ldpc_outer_data
  ))
  else begin
    fail_count++;
    $error("a_out_hold");
  end

  a_out_nbits :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_outer_valid |-> (ldpc_outer_data.nbits != '0)
                         && (ldpc_outer_data.nbits <= 6'(INFO_BEAT_W))
                         && (ldpc_outer_data.cw_last || (ldpc_outer_data.nbits == 6'(INFO_BEAT_W))))
  else begin
    fail_count++;
    $error("a_out_nbits");
  end

  a_fail_with_done :
  assert property (@(posedge clk) disable iff (!rst_n) ldpc_demap_cw_fail |-> ldpc_demap_cw_done)
  else begin
    fail_count++;
    $error("a_fail_with_done");
  end

  a_evt_match :
  assert property (@(posedge clk) disable iff (!rst_n)
    (ldpc_ctrl_evt.cw_done == ldpc_demap_cw_done) && (ldpc_ctrl_evt.cw_fail == ldpc_demap_cw_fail))
  else begin
    fail_count++;
    $error("a_evt_match");
  end

  a_rt_abort_fails :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_ctrl_evt.rt_abort |-> ldpc_ctrl_evt.cw_fail)
  else begin
    fail_count++;
    $error("a_rt_abort_fails");
  end

  // Only a codeword refused for its table leaves after no iteration
  a_iters_nonzero :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_ctrl_evt.cw_done && (ldpc_ctrl_evt.iters == '0) |-> ldpc_ctrl_evt.cw_fail)
  else begin
    fail_count++;
    $error("a_iters_nonzero");
  end

  a_stop_takes_beats :
  assert property (@(posedge clk) disable iff (!rst_n)
    $past(rst_n) && !rx_enable |-> ldpc_demap_ready)
  else begin
    fail_count++;
    $error("a_stop_takes_beats");
  end

  a_stop_abandons :
  assert property (@(posedge clk) disable iff (!rst_n)
    !rx_enable |=> ctrl_state_idle)
  else begin
    fail_count++;
    $error("a_stop_abandons");
  end

  a_stop_no_result :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_demap_cw_done |-> $past(rx_enable))
  else begin
    fail_count++;
    $error("a_stop_no_result");
  end

  // Table bus returns zero unless a read was made two cycles earlier
  a_tbl_quiet :
  assert property (@(posedge clk) disable iff (!rst_n) !tbl_rd_d2 |-> (ldpc_ctrl_tbl_rdata == '0))
  else begin
    fail_count++;
    $error("a_tbl_quiet");
  end

  // An iteration that ends without the fail flag wrote no zero and flipped
  // no hard decision
  a_converged_no_flip :
  assert property (@(posedge clk) disable iff (!rst_n)
    iter_end && !iter_fail |-> !iter_flip && !iter_zero)
  else begin
    fail_count++;
    $error("a_converged_no_flip");
  end

  // The write phase reads only rows that a first update has written, and
  // takes the parity of a bank only once every chunk of it has been written
  a_rows_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) rows_rd_ok)
  else begin
    fail_count++;
    $error("a_rows_read_written");
  end

  a_parity_read_written :
  assert property (@(posedge clk) disable iff (!rst_n) parity_rd_ok)
  else begin
    fail_count++;
    $error("a_parity_read_written");
  end

  a_app_word_held :
  assert property (@(posedge clk) disable iff (!rst_n) app_word_ok)
  else begin
    fail_count++;
    $error("a_app_word_held");
  end

  a_asm_word_held :
  assert property (@(posedge clk) disable iff (!rst_n) asm_word_ok)
  else begin
    fail_count++;
    $error("a_asm_word_held");
  end

  // Every Q entry is read once by the write phase before the read phase
  // writes it again
  a_q_read_written :
  assert property (@(posedge clk) disable iff (!rst_n || flush) q_rd_en |-> q_unread[q_rd_addr])
  else begin
    fail_count++;
    $error("a_q_read_written");
  end

  a_q_no_overwrite :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    q_wr_en |-> !q_unread[q_wr_addr] || (q_rd_en && (q_rd_addr == q_wr_addr)))
  else begin
    fail_count++;
    $error("a_q_no_overwrite");
  end

`endif

endmodule
