// ============================================================================
// dld_eq_si.sv : system information tables and pattern correlator
// ============================================================================

module dld_eq_si
  import dld_pkg::*;
#(
    parameter bit SMALL = 1'b0,
    localparam int unsigned PATTERNS  = 64,
    localparam int unsigned PAT_IDX_W = $clog2(PATTERNS),
    localparam int unsigned SYM_IDX_W = $clog2(SI_LEN),
    localparam int unsigned METRIC_W  = SYM_IQ_W + 8
) (
    input logic clk,
    input logic rst_n,

    // Table bus
    input  dld_tbl_req_t                  tbl_req,
    output logic         [TBL_DATA_W-1:0] tbl_rdata,

    // SI symbols from the equalizer output
    input logic                        sym_valid,
    input logic        [SYM_IDX_W-1:0] sym_index,
    input logic signed [ SYM_IQ_W-1:0] sym_re,
    input logic signed [ SYM_IQ_W-1:0] sym_im,

    // Decision
    input  logic           [         15:0] thresh,
    output logic                           busy,
    output logic                           done,
    output logic                           found,
    output logic           [PAT_IDX_W-1:0] best_pattern,
    output logic signed    [ METRIC_W-1:0] best_metric,
    output dld_data_mode_t                 best_mode
);

  localparam int unsigned CHUNKS = 4;
  localparam int unsigned SYMS_PER_CHUNK = SI_LEN / CHUNKS;
  localparam int unsigned TERMS_PER_GROUP = 6;
  localparam int unsigned GROUPS = 2 * SYMS_PER_CHUNK / TERMS_PER_GROUP;
  localparam int unsigned TERM_W = SYM_IQ_W + 1;
  localparam int unsigned GROUP_W = TERM_W + 3;
  localparam int unsigned PAT_W = 2 * SI_LEN;
  localparam int unsigned MAP_W = 16;
  localparam int unsigned MAP_BASE = 256;

  // ==========================================================================
  // Table storage
  // ==========================================================================
  typedef struct packed {
    logic       valid;
    dld_tdi_m_t tdi_m;
    dld_rate_e  rate;
    dld_qam_e   qam;
  } map_entry_t;

  function automatic logic [TBL_DATA_W-1:0] map_word(input map_entry_t entry);
    return {entry.valid, 5'd0, entry.tdi_m, 10'd0, entry.rate, 1'b0, entry.qam};
  endfunction

  logic                              tbl_hit;
  logic                              tbl_pat;
  logic                              tbl_map;
  logic       [                 1:0] tbl_word;
  logic       [       PAT_IDX_W-1:0] tbl_index;
  logic                              running;
  logic       [       PAT_IDX_W-1:0] run_pattern;
  logic       [                 1:0] run_chunk;
  logic                              a_valid;
  logic       [                 1:0] a_chunk;
  logic       [2*SYMS_PER_CHUNK-1:0] chunk_bits;
  map_entry_t                        a_map;
  logic       [      TBL_DATA_W-1:0] pat_word;
  logic       [      TBL_DATA_W-1:0] map_word_read;
  logic                              rd_pat_r1;
  logic                              rd_map_r1;
  logic       [                 1:0] rd_word_r1;

  assign tbl_hit = tbl_req.valid && (tbl_req.sel == TBL_SI);
  assign tbl_pat = tbl_hit && (tbl_req.addr < TBL_ADDR_W'(MAP_BASE));
  assign tbl_map   = tbl_hit && (tbl_req.addr >= TBL_ADDR_W'(MAP_BASE))
                  && (tbl_req.addr < TBL_ADDR_W'(MAP_BASE + PATTERNS));
  assign tbl_word = tbl_req.addr[1:0];
  assign tbl_index = tbl_pat ? tbl_req.addr[2+:PAT_IDX_W] : tbl_req.addr[PAT_IDX_W-1:0];

  if (SMALL) begin : g_table_macro
    // One 256 x 32 RAM, on a macro, holds pattern p's words 0 to 2 in rows
    // 4p to 4p + 2 and its map entry in row 4p + 3. The correlator reads one
    // row per cycle, so the bits of a chunk that lie in an earlier word are
    // kept from the cycle in which that word was read.
    localparam int unsigned ROWS = 4 * PATTERNS;

    logic [$clog2(ROWS)-1:0] ram_addr;
    logic                    ram_we;
    logic [  TBL_DATA_W-1:0] ram_rdata;
    logic [            13:0] word0_high;
    logic [            27:0] word1_high;
    logic [             7:0] word2_low;

    assign ram_addr = tbl_pat ? {tbl_index, tbl_word} :
                      tbl_map ? {tbl_index, 2'd3} : {run_pattern, run_chunk};
    assign ram_we = (tbl_pat && (tbl_word != 2'd3)) || tbl_map;

    dld_ram_sp #(
        .WORDS(ROWS),
        .WIDTH(TBL_DATA_W)
    ) u_table_ram (
        .clk  (clk),
        .en   (tbl_pat || tbl_map || running),
        .we   (tbl_req.write && ram_we),
        .addr (ram_addr),
        .wdata(tbl_req.wdata),
        .rdata(ram_rdata)
    );

    always_ff @(posedge clk) begin
      if (a_valid && (a_chunk == 2'd0)) begin
        word0_high <= ram_rdata[31:18];
      end
      if (a_valid && (a_chunk == 2'd1)) begin
        word1_high <= ram_rdata[31:4];
      end
      if (a_valid && (a_chunk == 2'd2)) begin
        word2_low <= ram_rdata[7:0];
      end
    end

    always_comb begin
      case (a_chunk)
        2'd0:    chunk_bits = ram_rdata[17:0];
        2'd1:    chunk_bits = {ram_rdata[3:0], word0_high};
        2'd2:    chunk_bits = word1_high[17:0];
        default: chunk_bits = {word2_low, word1_high[27:18]};
      endcase
    end

    assign a_map.valid   = ram_rdata[31];
    assign a_map.tdi_m   = ram_rdata[16+:TDI_M_W];
    assign a_map.rate    = dld_rate_e'(ram_rdata[5:4]);
    assign a_map.qam     = dld_qam_e'(ram_rdata[2:0]);
    assign pat_word      = ram_rdata;
    assign map_word_read = map_word(a_map);
  end else begin : g_table_flops
    // Pattern words 0, 1 and 2 sit in separate RAMs so that one access gives
    // the whole 72-bit pattern.
    logic                       corr_read;
    logic       [PAT_IDX_W-1:0] ram_addr;
    logic       [          2:0] pat_we;
    logic                       map_we;
    logic       [         31:0] pat_rdata0;
    logic       [         31:0] pat_rdata1;
    logic       [          7:0] pat_rdata2;
    logic       [    PAT_W-1:0] pattern_bits;
    map_entry_t                 map_wdata;
    map_entry_t                 map_rdata;

    assign corr_read = running && (run_chunk == 2'd0);
    assign ram_addr  = (tbl_pat || tbl_map) ? tbl_index : run_pattern;

    always_comb begin
      pat_we = '0;
      if (tbl_pat && tbl_req.write && (tbl_word != 2'd3)) begin
        pat_we[tbl_word] = 1'b1;
      end
    end

    assign map_we          = tbl_map && tbl_req.write;
    assign map_wdata.valid = tbl_req.wdata[31];
    assign map_wdata.tdi_m = tbl_req.wdata[16+:TDI_M_W];
    assign map_wdata.rate  = dld_rate_e'(tbl_req.wdata[5:4]);
    assign map_wdata.qam   = dld_qam_e'(tbl_req.wdata[2:0]);

    dld_ram_sp #(
        .WORDS(PATTERNS),
        .WIDTH(32)
    ) u_pattern0_ram (
        .clk  (clk),
        .en   (pat_we[0] || tbl_pat || corr_read),
        .we   (pat_we[0]),
        .addr (ram_addr),
        .wdata(tbl_req.wdata),
        .rdata(pat_rdata0)
    );

    dld_ram_sp #(
        .WORDS(PATTERNS),
        .WIDTH(32)
    ) u_pattern1_ram (
        .clk  (clk),
        .en   (pat_we[1] || tbl_pat || corr_read),
        .we   (pat_we[1]),
        .addr (ram_addr),
        .wdata(tbl_req.wdata),
        .rdata(pat_rdata1)
    );

    dld_ram_sp #(
        .WORDS(PATTERNS),
        .WIDTH(8)
    ) u_pattern2_ram (
        .clk  (clk),
        .en   (pat_we[2] || tbl_pat || corr_read),
        .we   (pat_we[2]),
        .addr (ram_addr),
        .wdata(tbl_req.wdata[7:0]),
        .rdata(pat_rdata2)
    );

    dld_ram_sp #(
        .WORDS(PATTERNS),
        .WIDTH(MAP_W)
    ) u_map_ram (
        .clk  (clk),
        .en   (tbl_map || corr_read),
        .we   (map_we),
        .addr (ram_addr),
        .wdata(map_wdata),
        .rdata(map_rdata)
    );

    assign pattern_bits = {pat_rdata2, pat_rdata1, pat_rdata0};
    assign chunk_bits   = pattern_bits[a_chunk*2*SYMS_PER_CHUNK+:2*SYMS_PER_CHUNK];
    assign a_map        = map_rdata;

    always_comb begin
      case (rd_word_r1)
        2'd0:    pat_word = pat_rdata0;
        2'd1:    pat_word = pat_rdata1;
        default: pat_word = {24'd0, pat_rdata2};
      endcase
    end

    assign map_word_read = map_word(map_rdata);
  end

  // ==========================================================================
  // Table readback
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_pat_r1  <= 1'b0;
      rd_map_r1  <= 1'b0;
      rd_word_r1 <= '0;
      tbl_rdata  <= '0;
    end else begin
      rd_pat_r1  <= tbl_pat && !tbl_req.write;
      rd_map_r1  <= tbl_map && !tbl_req.write;
      rd_word_r1 <= tbl_word;
      tbl_rdata  <= '0;
      if (rd_pat_r1) begin
        case (rd_word_r1)
          2'd0, 2'd1: tbl_rdata <= pat_word;
          2'd2:       tbl_rdata <= {24'd0, pat_word[7:0]};
          default:    tbl_rdata <= '0;
        endcase
      end else if (rd_map_r1) begin
        tbl_rdata <= map_word_read;
      end
    end
  end

  // ==========================================================================
  // SI symbol capture
  // ==========================================================================
  logic signed [SYM_IQ_W-1:0] si_re[SI_LEN];
  logic signed [SYM_IQ_W-1:0] si_im[SI_LEN];

  always_ff @(posedge clk) begin
    for (int s = 0; s < SI_LEN; s++) begin
      if (sym_valid && (sym_index == SYM_IDX_W'(s))) begin
        si_re[s] <= sym_re;
        si_im[s] <= sym_im;
      end
    end
  end

  // ==========================================================================
  // Correlation sequencer
  // ==========================================================================
  // One pattern every four cycles, nine symbols per cycle.
  logic start;

  assign start = sym_valid && (sym_index == SYM_IDX_W'(SI_LEN - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running     <= 1'b0;
      run_pattern <= '0;
      run_chunk   <= '0;
    end else if (start) begin
      running     <= 1'b1;
      run_pattern <= '0;
      run_chunk   <= '0;
    end else if (running) begin
      run_chunk <= run_chunk + 2'd1;
      if (run_chunk == 2'(CHUNKS - 1)) begin
        run_pattern <= run_pattern + 1'b1;
        if (run_pattern == PAT_IDX_W'(PATTERNS - 1)) begin
          running <= 1'b0;
        end
      end
    end
  end

  // Magnitude sum of the frame's SI symbols, taken with the last one
  logic signed [SYM_IQ_W:0] wide_re;
  logic signed [SYM_IQ_W:0] wide_im;
  logic        [SYM_IQ_W:0] abs_re;
  logic        [SYM_IQ_W:0] abs_im;
  logic                     abs_valid;
  logic                     abs_last;
  logic [METRIC_W-1:0]      mag_sum;
  logic [METRIC_W-1:0]      mag_total;
  logic [METRIC_W-1:0]      mag_next;

  assign wide_re  = (SYM_IQ_W + 1)'(sym_re);
  assign wide_im  = (SYM_IQ_W + 1)'(sym_im);
  assign mag_next = mag_sum + METRIC_W'(abs_re) + METRIC_W'(abs_im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      abs_valid <= 1'b0;
      abs_last  <= 1'b0;
      mag_sum   <= '0;
    end else begin
      abs_valid <= sym_valid;
      abs_last  <= start;
      if (abs_valid) begin
        mag_sum <= abs_last ? '0 : mag_next;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (sym_valid) begin
      abs_re <= wide_re[SYM_IQ_W] ? -wide_re : wide_re;
      abs_im <= wide_im[SYM_IQ_W] ? -wide_im : wide_im;
    end
    if (abs_valid && abs_last) begin
      mag_total <= mag_next;
    end
  end

  // Stage A: pattern signs applied to the nine symbols of a chunk
  logic        [       PAT_IDX_W-1:0] a_pattern;
  logic signed [          TERM_W-1:0] chunk_value   [2*SYMS_PER_CHUNK];
  logic signed [          TERM_W-1:0] term          [2*SYMS_PER_CHUNK];
  logic                               t_valid;
  logic                               b_valid;
  logic                               t_first_chunk;
  logic                               t_last_chunk;
  logic        [       PAT_IDX_W-1:0] t_pattern;
  map_entry_t                         t_map;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      a_valid <= 1'b0;
      t_valid <= 1'b0;
      b_valid <= 1'b0;
    end else begin
      a_valid <= running;
      t_valid <= a_valid;
      b_valid <= t_valid;
    end
  end

  always_ff @(posedge clk) begin
    if (running) begin
      a_chunk   <= run_chunk;
      a_pattern <= run_pattern;
    end
  end

  always_comb begin
    for (int s = 0; s < SYMS_PER_CHUNK; s++) begin
      chunk_value[2*s]   = TERM_W'(si_re[a_chunk*SYMS_PER_CHUNK+s]);
      chunk_value[2*s+1] = TERM_W'(si_im[a_chunk*SYMS_PER_CHUNK+s]);
    end
  end

  always_ff @(posedge clk) begin
    if (a_valid) begin
      for (int t = 0; t < 2 * SYMS_PER_CHUNK; t++) begin
        term[t] <= chunk_bits[t] ? -chunk_value[t] : chunk_value[t];
      end
      t_first_chunk <= (a_chunk == 2'd0);
      t_last_chunk  <= (a_chunk == 2'(CHUNKS - 1));
      t_pattern     <= a_pattern;
      t_map         <= a_map;
    end
  end

  // Stage T: sums of six terms
  logic                        b_first_chunk;
  logic                        b_last_chunk;
  logic        [PAT_IDX_W-1:0] b_pattern;
  map_entry_t                  b_map;
  logic signed [  GROUP_W-1:0] group_next    [GROUPS];
  logic signed [  GROUP_W-1:0] group_sum     [GROUPS];

  always_comb begin
    for (int g = 0; g < GROUPS; g++) begin
      group_next[g] = '0;
      for (int t = g * TERMS_PER_GROUP; t < (g + 1) * TERMS_PER_GROUP; t++) begin
        group_next[g] = group_next[g] + GROUP_W'(term[t]);
      end
    end
  end

  always_ff @(posedge clk) begin
    if (t_valid) begin
      group_sum     <= group_next;
      b_first_chunk <= t_first_chunk;
      b_last_chunk  <= t_last_chunk;
      b_pattern     <= t_pattern;
      b_map         <= t_map;
    end
  end

  // Stage B: accumulate over the four chunks
  logic signed [ METRIC_W-1:0] accum;
  logic signed [ METRIC_W-1:0] accum_next;
  logic                        c_valid;
  logic        [PAT_IDX_W-1:0] c_pattern;
  map_entry_t                  c_map;

  always_comb begin
    accum_next = b_first_chunk ? '0 : accum;
    for (int g = 0; g < GROUPS; g++) begin
      accum_next = accum_next + METRIC_W'(group_sum[g]);
    end
  end

  always_ff @(posedge clk) begin
    if (b_valid) begin
      accum     <= accum_next;
      c_pattern <= b_pattern;
      c_map     <= b_map;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      c_valid <= 1'b0;
    end else begin
      c_valid <= b_valid && b_last_chunk;
    end
  end

  // Stage C: keep the best valid pattern, the lowest index on a tie
  logic best_valid;
  logic c_last;
  logic decide;

  assign c_last = c_valid && (c_pattern == PAT_IDX_W'(PATTERNS - 1));

  logic better;

  assign better = c_valid && c_map.valid && (!best_valid || accum > best_metric);

  always_ff @(posedge clk) begin
    if (!start && better) begin
      best_metric  <= accum;
      best_pattern <= c_pattern;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      best_valid <= 1'b0;
      best_mode  <= '0;
      decide     <= 1'b0;
    end else begin
      decide <= c_last;
      if (start) begin
        best_valid <= 1'b0;
      end else if (better) begin
        best_valid        <= 1'b1;
        best_mode.qam     <= c_map.qam;
        best_mode.rate    <= c_map.rate;
        best_mode.tdi_m   <= c_map.tdi_m;
        best_mode.carrier <= CARRIER_MULTI;
      end
    end
  end

  assign done  = decide;
  // A noise burst passes any fixed threshold, so the metric must also reach
  // half the magnitude sum, which noise alone stays well below
  assign found = best_valid && (best_metric >= $signed({4'd0, thresh, 2'b00}))
               && ($signed({best_metric, 1'b0}) >= $signed({1'b0, mag_total}));
  assign busy  = running || a_valid || t_valid || b_valid || c_valid || decide;

endmodule
