// ============================================================================
// dld_outer_checker.sv : outer decoder stream and FIFO assertions
// ============================================================================

module dld_outer_checker
  import dld_pkg::*;
  import dld_outer_pkg::*;
(
    input logic                             clk,
    input logic                             rst_n,
    input logic                             ldpc_outer_valid,
    input logic                             outer_ldpc_ready,
    input dld_ldpc_outer_t                  ldpc_outer_data,
    input logic            [           7:0] ts_data,
    input logic                             ts_valid,
    input logic                             ts_start,
    input logic                             ts_error,
    input logic                             ts_ready,
    input logic                             syn_step,
    input logic                             syn_cw_first_bit,
    input logic                             syn_cut,
    input logic                             syn_word_start,
    input logic                             syn_word_end,
    input logic            [    BANK_W-1:0] syn_bank_q,
    input logic                             buf_wr_en,
    input logic            [BUF_ADDR_W-1:0] buf_wr_addr,
    input logic                             buf_rd_en,
    input logic            [BUF_ADDR_W-1:0] buf_rd_addr,
    input logic            [  TS_CNT_W-1:0] alloc_q,
    input logic            [           2:0] held_q,
    input logic                             locked_q,
    input logic                             suspect_q,
    input logic            [           8:0] drop_due_q,
    input logic                             search_q,
    input logic            [          10:0] search_phase_q,
    input logic            [  TS_CNT_W-1:0] visible_q
);

  // The testbench reads this count, because the simulator reports a failed
  // assertion only in its log under cocotb
  int unsigned fail_count;

  initial fail_count = 0;

  // ==========================================================================
  // Input stream
  // ==========================================================================
  ldpc_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_outer_valid && !outer_ldpc_ready |=> ldpc_outer_valid && $stable(
      ldpc_outer_data
  ))
  else begin
    fail_count++;
    $error("%m failed");
  end

  ldpc_nbits_range :
  assert property (@(posedge clk) disable iff (!rst_n)
    ldpc_outer_valid |-> (ldpc_outer_data.nbits != '0) && (ldpc_outer_data.nbits <= 6'd32))
  else begin
    fail_count++;
    $error("%m failed");
  end

  no_ready_in_reset :
  assert property (@(posedge clk) !rst_n |-> !outer_ldpc_ready && !ts_valid)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // Every codeword starts a BCH word
  cw_start_on_word :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_step && syn_cw_first_bit |-> syn_word_start)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // A word is dropped only at a codeword start inside it
  word_cut_at_cw_start :
  assert property (@(posedge clk) disable iff (!rst_n)
    syn_cut |-> syn_cw_first_bit && !syn_word_start && !syn_step)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // The bank counter wraps at the last bank
  syn_bank_in_range :
  assert property (@(posedge clk) disable iff (!rst_n) syn_bank_q < BANK_W'(BANKS))
  else begin
    fail_count++;
    $error("%m failed");
  end

  // The buffer holds only the words of a BCH word in each bank
  buf_write_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_wr_en |-> (buf_wr_addr[BUF_ADDR_W-1:5] < BANK_W'(BANKS)) &&
                  (buf_wr_addr[4:0] < 5'(BANK_WORDS)))
  else begin
    fail_count++;
    $error("%m failed");
  end

  buf_read_in_bank :
  assert property (@(posedge clk) disable iff (!rst_n)
    buf_rd_en |-> (buf_rd_addr[BUF_ADDR_W-1:5] < BANK_W'(BANKS)) &&
                  (buf_rd_addr[4:0] < 5'(BANK_WORDS)))
  else begin
    fail_count++;
    $error("%m failed");
  end

  // ==========================================================================
  // TS port
  // ==========================================================================
  ts_payload_held :
  assert property (@(posedge clk) disable iff (!rst_n)
    ts_valid && !ts_ready |=> ts_valid && $stable(
      {ts_data, ts_start, ts_error}
  ))
  else begin
    fail_count++;
    $error("%m failed");
  end

  ts_flags_low_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !ts_valid |-> !ts_start && !ts_error)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // ==========================================================================
  // Packet FIFO
  // ==========================================================================
  fifo_alloc_bound :
  assert property (@(posedge clk) disable iff (!rst_n) alloc_q <= TS_CNT_W'(TS_SLOTS))
  else begin
    fail_count++;
    $error("%m failed");
  end

  // Held packets keep their slots, and a locked packetizer holds only its
  // open packet unless a bridged sync byte awaits its codeword's end
  fifo_held_allocated :
  assert property (@(posedge clk) disable iff (!rst_n)
    (TS_CNT_W'(held_q) <= alloc_q) && (!locked_q || suspect_q || (held_q <= 3'd1)))
  else begin
    fail_count++;
    $error("%m failed");
  end

  // Pending drop pulses keep headroom, so that no count wraps
  drop_due_headroom :
  assert property (@(posedge clk) disable iff (!rst_n) drop_due_q != '1)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // The search after a loss runs only while unlocked, on a phase of one packet
  search_unlocked :
  assert property (@(posedge clk) disable iff (!rst_n)
    search_q |-> !locked_q && (search_phase_q < 11'(8 * TS_PKT_BYTES)))
  else begin
    fail_count++;
    $error("%m failed");
  end

  fifo_visible_bound :
  assert property (@(posedge clk) disable iff (!rst_n) visible_q <= alloc_q)
  else begin
    fail_count++;
    $error("%m failed");
  end

endmodule
