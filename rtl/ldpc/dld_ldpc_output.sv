// ============================================================================
// dld_ldpc_output.sv : hard decision buffer and information bit stream
// ============================================================================

module dld_ldpc_output
  import dld_pkg::*;
  import dld_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Hard decisions of the information columns
    input  logic                         hd_wr_en,
    input  logic             [COL_W-1:0] hd_wr_col,
    input  logic             [ CIRC-1:0] hd_wr_data,
    input  logic                         start,
    input  logic             [COL_W-1:0] cols,
    input  dld_ldpc_result_t             result,
    output logic                         busy,

    // Outer decoder stream
    output logic            ldpc_outer_valid,
    input  logic            outer_ldpc_ready,
    output dld_ldpc_outer_t ldpc_outer_data
);

  localparam int unsigned HD_WORDS = 48;
  localparam int unsigned HD_ADDR_W = $clog2(HD_WORDS);
  localparam int unsigned BUF_W = CIRC + INFO_BEAT_W;
  localparam int unsigned CNT_W = $clog2(BUF_W + 1);

  logic                         active;
  logic                         first;
  logic             [COL_W-1:0] words;
  logic             [COL_W-1:0] rd_ptr;
  logic                         rd_wait;
  logic                         word_valid;
  logic             [ CIRC-1:0] word;
  logic             [ CIRC-1:0] hd_rd_data;
  dld_ldpc_result_t             res;
  logic             [BUF_W-1:0] bits;
  logic             [CNT_W-1:0] count;

  logic                         rd_en;
  logic                         all_loaded;
  logic                         can_emit;
  logic                         emit;
  logic                         last_beat;
  logic             [CNT_W-1:0] count_after;
  logic             [BUF_W-1:0] bits_after;
  logic                         load;
  logic                         beat_in_ready;
  dld_ldpc_outer_t              beat;
  logic             [      1:0] beat_count;
  logic                         unused_beat_count;

  // ==========================================================================
  // Hard decision buffer
  // ==========================================================================
  dld_ram_1r1w #(
      .WORDS(HD_WORDS),
      .WIDTH(CIRC)
  ) u_hd (
      .clk    (clk),
      .wr_en  (hd_wr_en),
      .wr_addr(HD_ADDR_W'(hd_wr_col)),
      .wr_data(hd_wr_data),
      .rd_en  (rd_en),
      .rd_addr(HD_ADDR_W'(rd_ptr)),
      .rd_data(hd_rd_data)
  );

  // ==========================================================================
  // Repack 127-bit words into 32-bit beats
  // ==========================================================================
  assign all_loaded = (rd_ptr == words) && !rd_wait && !word_valid;
  assign can_emit = beat_in_ready;
  assign emit        = active && can_emit
                       && ((count >= CNT_W'(INFO_BEAT_W)) || (all_loaded && (count != '0)));
  assign last_beat = all_loaded && (count <= CNT_W'(INFO_BEAT_W));
  assign count_after = !emit ? count
                     : (count >= CNT_W'(INFO_BEAT_W)) ? count - CNT_W'(INFO_BEAT_W) : '0;
  assign bits_after = emit ? (bits >> INFO_BEAT_W) : bits;
  assign load = word_valid && (count_after < CNT_W'(INFO_BEAT_W));
  assign rd_en = active && (rd_ptr != words) && !rd_wait && !(word_valid && !load);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active     <= 1'b0;
      first      <= 1'b0;
      words      <= '0;
      rd_ptr     <= '0;
      rd_wait    <= 1'b0;
      word_valid <= 1'b0;
      word       <= '0;
      res        <= '0;
      bits       <= '0;
      count      <= '0;
    end else if (start) begin
      active     <= 1'b1;
      first      <= 1'b1;
      words      <= cols;
      rd_ptr     <= '0;
      rd_wait    <= 1'b0;
      word_valid <= 1'b0;
      res        <= result;
      bits       <= '0;
      count      <= '0;
    end else begin
      rd_wait <= rd_en;
      if (rd_en) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      if (rd_wait) begin
        word_valid <= 1'b1;
        word       <= hd_rd_data;
      end else if (load) begin
        word_valid <= 1'b0;
      end
      bits  <= load ? (bits_after | (BUF_W'(word) << count_after)) : bits_after;
      count <= count_after + (load ? CNT_W'(CIRC) : '0);
      if (emit) begin
        first <= 1'b0;
        if (last_beat) begin
          active <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Output queue
  // ==========================================================================
  // Two beats are queued behind the repacker, so that the outer decoder's
  // ready reaches only the queue and not the shift of the repacker.
  assign unused_beat_count = ^beat_count;

  always_comb begin
    beat           = '0;
    beat.bits      = bits[INFO_BEAT_W-1:0];
    beat.nbits     = last_beat ? 6'(count) : 6'(INFO_BEAT_W);
    beat.cw_start  = first;
    beat.cw_last   = last_beat;
    beat.rate      = res.rate;
    beat.converged = last_beat && res.converged;
    beat.iters     = last_beat ? res.iters : '0;
    beat.disc      = first && res.disc;
  end

  dld_fifo #(
      .WIDTH($bits(dld_ldpc_outer_t)),
      .DEPTH(2)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (emit),
      .in_ready (beat_in_ready),
      .in_data  (beat),
      .out_valid(ldpc_outer_valid),
      .out_ready(outer_ldpc_ready),
      .out_data (ldpc_outer_data),
      .count    (beat_count)
  );

  assign busy = active || ldpc_outer_valid;

endmodule
