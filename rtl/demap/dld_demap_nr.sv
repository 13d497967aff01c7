// ============================================================================
// dld_demap_nr.sv : 4QAM-NR soft decoding over the loaded codebook
// ============================================================================

module dld_demap_nr
  import dld_pkg::*;
#(
    parameter  int unsigned TAG_W      = 1,
    localparam int unsigned GROUP_SYMS = 8,
    localparam int unsigned CODE_BITS  = 16,
    localparam int unsigned WORDS      = 256,
    localparam int unsigned WORD_IDX_W = $clog2(WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Symbols of one group, first symbol tagged
    input  logic                 in_valid,
    output logic                 in_ready,
    input  dld_sym_t             in_sym,
    input  logic     [TAG_W-1:0] in_tag,
    input  logic                 flush,
    input  logic                 clear,

    // Codebook read port
    output logic                  book_rd_en,
    output logic [WORD_IDX_W-1:0] book_rd_addr,
    input  logic [ CODE_BITS-1:0] book_rd_data,

    // One beat of eight LLRs per group
    output logic                             out_valid,
    input  logic                             out_ready,
    output logic [GROUP_SYMS-1:0][LLR_W-1:0] out_llr,
    output logic [     TAG_W-1:0]            out_tag,
    output logic                             draining,
    output logic                             busy
);

  localparam int unsigned SOFT_W = SYM_IQ_W + CSI_W + 1;
  localparam int unsigned PART_W = SOFT_W + 2;
  localparam int unsigned METRIC_W = SOFT_W + 4;
  localparam int unsigned LLR_SHIFT = 13;
  localparam int signed LLR_MAX = 2 ** (LLR_W - 1) - 1;
  localparam int unsigned COUNT_W = $clog2(GROUP_SYMS + 1);

  typedef logic signed [SOFT_W-1:0] soft_t;
  typedef logic signed [METRIC_W-1:0] metric_t;

  // ==========================================================================
  // Collection of one group, soft values x csi
  // ==========================================================================
  soft_t                  collect       [CODE_BITS];
  logic  [   COUNT_W-1:0] collect_count;
  soft_t                  decode_soft   [CODE_BITS];
  logic  [     TAG_W-1:0] collect_tag;
  logic                   busy_tail;
  logic                   decode_load;
  logic                   running;
  logic  [WORD_IDX_W-1:0] word_index;

  assign in_ready    = (collect_count != COUNT_W'(GROUP_SYMS));
  assign decode_load = (collect_count == COUNT_W'(GROUP_SYMS)) && !running && !busy_tail && !clear;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      collect_count <= '0;
    end else if (clear) begin
      collect_count <= '0;
    end else if (flush) begin
      collect_count <= (in_valid && in_ready) ? COUNT_W'(1) : '0;
    end else if (decode_load) begin
      collect_count <= '0;
    end else if (in_valid && in_ready) begin
      collect_count <= collect_count + 1'b1;
    end
  end

  always_ff @(posedge clk) begin
    if (in_valid && in_ready) begin
      for (int s = 0; s < GROUP_SYMS; s++) begin
        if ((flush && s == 0) || (!flush && collect_count == COUNT_W'(s))) begin
          collect[2*s]   <= in_sym.re * $signed({1'b0, in_sym.csi});
          collect[2*s+1] <= in_sym.im * $signed({1'b0, in_sym.csi});
        end
      end
    end
    if (in_valid && in_ready && (flush || collect_count == '0)) begin
      collect_tag <= in_tag;
    end
    if (decode_load) begin
      decode_soft <= collect;
      out_tag     <= collect_tag;
    end
  end

  // ==========================================================================
  // Codeword sweep, one codebook word per cycle
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running    <= 1'b0;
      word_index <= '0;
    end else if (clear) begin
      running <= 1'b0;
    end else if (decode_load) begin
      running    <= 1'b1;
      word_index <= '0;
    end else if (running) begin
      word_index <= word_index + 1'b1;
      if (word_index == WORD_IDX_W'(WORDS - 1)) begin
        running <= 1'b0;
      end
    end
  end

  assign book_rd_en   = running;
  assign book_rd_addr = word_index;

  // Stage 1: word back from the codebook, signed partial sums of four
  logic                         read_valid;
  logic        [WORD_IDX_W-1:0] read_index;
  logic                         part_valid;
  logic        [WORD_IDX_W-1:0] part_index;
  logic signed [    PART_W-1:0] part_sum     [4];
  logic                         metric_valid;
  logic        [WORD_IDX_W-1:0] metric_index;
  metric_t                      metric;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_valid   <= 1'b0;
      part_valid   <= 1'b0;
      metric_valid <= 1'b0;
    end else if (clear) begin
      read_valid   <= 1'b0;
      part_valid   <= 1'b0;
      metric_valid <= 1'b0;
    end else begin
      read_valid   <= running;
      part_valid   <= read_valid;
      metric_valid <= part_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (running) begin
      read_index <= word_index;
    end
    if (read_valid) begin
      part_index <= read_index;
      for (int g = 0; g < 4; g++) begin
        logic signed [PART_W-1:0] sum;
        sum = '0;
        for (int t = 4 * g; t < 4 * g + 4; t++) begin
          sum = book_rd_data[t] ? sum - PART_W'(decode_soft[t]) : sum + PART_W'(decode_soft[t]);
        end
        part_sum[g] <= sum;
      end
    end
    if (part_valid) begin
      metric_index <= part_index;
      metric <= METRIC_W'(part_sum[0]) + METRIC_W'(part_sum[1]) + METRIC_W'(part_sum[2])
              + METRIC_W'(part_sum[3]);
    end
  end

  // Stage 3: best metric per information bit value
  metric_t best_zero [GROUP_SYMS];
  metric_t best_one  [GROUP_SYMS];
  logic    sweep_end;

  assign sweep_end = metric_valid && (metric_index == WORD_IDX_W'(WORDS - 1));

  always_ff @(posedge clk) begin
    if (metric_valid) begin
      for (int b = 0; b < GROUP_SYMS; b++) begin
        if (metric_index[b]) begin
          if ((metric_index == WORD_IDX_W'(1 << b)) || (metric > best_one[b])) begin
            best_one[b] <= metric;
          end
        end else if ((metric_index == '0) || (metric > best_zero[b])) begin
          best_zero[b] <= metric;
        end
      end
    end
  end

  // ==========================================================================
  // LLRs: difference, round and saturate
  // ==========================================================================
  logic                     best_done;
  logic                     diff_valid;
  logic signed [METRIC_W:0] diff       [GROUP_SYMS];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_done  <= 1'b0;
      diff_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else if (clear) begin
      best_done  <= 1'b0;
      diff_valid <= 1'b0;
      out_valid  <= 1'b0;
    end else begin
      best_done  <= sweep_end;
      diff_valid <= best_done;
      if (diff_valid) begin
        out_valid <= 1'b1;
      end else if (out_ready) begin
        out_valid <= 1'b0;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (best_done) begin
      for (int b = 0; b < GROUP_SYMS; b++) begin
        diff[b] <= (METRIC_W + 1)'(best_zero[b]) - (METRIC_W + 1)'(best_one[b])
                 + (METRIC_W + 1)'(2 ** (LLR_SHIFT - 1));
      end
    end
    if (diff_valid) begin
      for (int b = 0; b < GROUP_SYMS; b++) begin
        logic signed [METRIC_W:0] shifted;
        shifted = diff[b] >>> LLR_SHIFT;
        if (shifted > (METRIC_W + 1)'(LLR_MAX)) begin
          out_llr[b] <= LLR_W'(LLR_MAX);
        end else if (shifted < -(METRIC_W + 1)'(LLR_MAX)) begin
          out_llr[b] <= LLR_W'(-LLR_MAX);
        end else begin
          out_llr[b] <= LLR_W'(shifted);
        end
      end
    end
  end

  // A finished beat must leave before the next sweep can overwrite it
  assign busy_tail = read_valid || part_valid || metric_valid || best_done || diff_valid
                  || out_valid;
  assign draining = running || busy_tail || (collect_count == COUNT_W'(GROUP_SYMS));
  assign busy = draining || (collect_count != '0);

endmodule
