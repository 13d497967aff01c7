// ============================================================================
// dld_ldpc_write.sv : layer write phase, APP update and message store
// ============================================================================

module dld_ldpc_write
  import dld_pkg::*;
  import dld_ldpc_pkg::*;
#(
    parameter int unsigned LANES = 32,
    localparam int unsigned CHUNKS = (CIRC + LANES - 1) / LANES,
    localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1,
    localparam int unsigned CMP_WORDS = LAYERS_MAX * CHUNKS,
    localparam int unsigned CMP_ADDR_W = $clog2(CMP_WORDS),
    localparam int unsigned SGN_GROUP = ((LANES <= 16) && (CHUNKS % 4 == 0)) ? 4 : 2,
    localparam int unsigned SGN_GROUP_W = $clog2(SGN_GROUP),
    localparam int unsigned SGN_PER_EDGE = CHUNKS / SGN_GROUP,
    localparam int unsigned SGN_WORDS = RATE_CIRC_MAX * SGN_PER_EDGE,
    localparam int unsigned SGN_W = SGN_GROUP * LANES,
    localparam int unsigned SGN_ADDR_W = $clog2(SGN_WORDS),
    localparam int unsigned Q_WORDS = LAYER_CIRC_MAX * CHUNKS,
    localparam int unsigned Q_ADDR_W = $clog2(Q_WORDS)
) (
    input logic clk,
    input logic rst_n,

    // Control
    input logic       flush,
    input logic       iter_continue,
    input logic [1:0] offset,

    // Layers from the read phase
    input  logic                         layer_done,
    input  logic                         layer_bank,
    input  dld_ldpc_layer_t              layer_info,
    output logic            [       1:0] bank_held,
    output logic                         read_active,
    output logic                         read_bank,
    output logic            [EDGE_W-1:0] read_idx,

    // Circulant column and shift
    output logic               meta_bank,
    output logic [ EDGE_W-1:0] meta_idx,
    input  logic [  COL_W-1:0] meta_col,
    input  logic [SHIFT_W-1:0] meta_shift,

    // Q buffer read
    output logic                          q_rd_en,
    output logic           [Q_ADDR_W-1:0] q_rd_addr,
    input  dld_ldpc_qent_t [   LANES-1:0] q_rd_data,

    // Row state
    output logic                        rows_bank,
    output logic          [CHUNK_W-1:0] rows_chunk,
    input  dld_ldpc_cmp_t [  LANES-1:0] rows_cmp,
    input  logic          [  LANES-1:0] rows_sign,
    input  logic          [        1:0] rows_parity_fail,

    // Message stores
    output logic                           cmp_wr_en,
    output logic          [CMP_ADDR_W-1:0] cmp_wr_addr,
    output dld_ldpc_cmp_t [     LANES-1:0] cmp_wr_data,
    output logic                           sgn_wr_en,
    output logic          [SGN_ADDR_W-1:0] sgn_wr_addr,
    output logic          [     SGN_W-1:0] sgn_wr_data,

    // APP write
    output logic                  app_wr_en,
    output logic [     COL_W-1:0] app_wr_col,
    output logic [APP_WORD_W-1:0] app_wr_data,

    // End of an iteration
    output logic              iter_end,
    output logic              iter_fail,
    output logic [ITER_W-1:0] iter_num,
    output logic              busy
);

  typedef struct packed {
    logic                  valid;
    logic [CHUNK_W-1:0]    chunk;
    logic [EDGE_W-1:0]     edge_idx;
    logic                  first;
    logic                  last;
    logic                  bank;
    logic [COL_W-1:0]      col;
    logic [SHIFT_W-1:0]    shift;
    logic [CIRC_IDX_W-1:0] edge_num;
    logic [LAYER_W-1:0]    layer;
    logic                  last_rate;
    logic [ITER_W-1:0]     iter;
  } token_t;

  // ==========================================================================
  // Layer records
  // ==========================================================================
  logic                          bank;
  logic                          active;
  logic                          iter_wait;
  logic            [CHUNK_W-1:0] chunk;
  logic            [ EDGE_W-1:0] edge_idx;
  dld_ldpc_layer_t               cur;
  logic            [        1:0] rec_valid;
  dld_ldpc_layer_t [        1:0] rec;
  logic                          pipe_busy;
  logic                          layer_start;
  logic                          issue_last;
  logic                          circ_last;
  logic                          bank_release;

  token_t                        tok_s1;
  token_t                        tok_s2;
  token_t                        tok_s3;
  token_t                        tok_s4;

  assign bank_held    = rec_valid;
  assign read_active  = active;
  assign read_bank    = bank;
  assign read_idx     = edge_idx;
  assign layer_start  = !active && rec_valid[bank] && !pipe_busy && !iter_wait;
  assign circ_last    = (chunk == CHUNK_W'(CHUNKS - 1));
  assign issue_last   = active && circ_last && (edge_idx == cur.count - 1'b1);
  assign bank_release = tok_s1.valid && tok_s1.last;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_valid <= '0;
      rec       <= '0;
    end else if (flush) begin
      rec_valid <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (layer_done && (layer_bank == 1'(b))) begin
          rec_valid[b] <= 1'b1;
          rec[b]       <= layer_info;
        end else if (bank_release && (tok_s1.bank == 1'(b))) begin
          rec_valid[b] <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Issue
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank      <= 1'b0;
      active    <= 1'b0;
      iter_wait <= 1'b0;
      chunk     <= '0;
      edge_idx  <= '0;
      cur       <= '0;
    end else if (flush) begin
      bank      <= 1'b0;
      active    <= 1'b0;
      iter_wait <= 1'b0;
      chunk     <= '0;
      edge_idx  <= '0;
    end else begin
      if (layer_start) begin
        active   <= 1'b1;
        cur      <= rec[bank];
        chunk    <= '0;
        edge_idx <= '0;
      end else if (active) begin
        chunk <= circ_last ? '0 : chunk + 1'b1;
        if (circ_last) begin
          edge_idx <= edge_idx + 1'b1;
        end
        if (issue_last) begin
          active <= 1'b0;
          bank   <= !bank;
        end
      end
      if (iter_end) begin
        iter_wait <= 1'b1;
      end else if (iter_continue) begin
        iter_wait <= 1'b0;
      end
    end
  end

  assign meta_bank = bank;
  assign meta_idx  = edge_idx;
  assign q_rd_en   = active;
  assign q_rd_addr = Q_ADDR_W'(int'(edge_idx) * CHUNKS + int'(chunk));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_s1 <= '0;
    end else if (flush) begin
      tok_s1 <= '0;
    end else begin
      tok_s1.valid     <= active;
      tok_s1.chunk     <= chunk;
      tok_s1.edge_idx  <= edge_idx;
      tok_s1.first     <= (edge_idx == '0);
      tok_s1.last      <= issue_last;
      tok_s1.bank      <= bank;
      tok_s1.col       <= meta_col;
      tok_s1.shift     <= meta_shift;
      tok_s1.edge_num  <= cur.edge_base + CIRC_IDX_W'(edge_idx);
      tok_s1.layer     <= cur.layer;
      tok_s1.last_rate <= cur.last_rate;
      tok_s1.iter      <= cur.iter;
    end
  end

  // ==========================================================================
  // S1: new check message from the row state
  // ==========================================================================
  dld_ldpc_cmp_t [LANES-1:0]            cmp_s1;
  logic          [LANES-1:0]            row_sign_s1;
  logic signed   [LANES-1:0][APP_W-1:0] q_s2;
  logic signed   [LANES-1:0][APP_W-1:0] msg_s2;
  logic          [LANES-1:0]            sign_s2;
  logic          [LANES-1:0]            hd_s2;
  logic                                 fail_acc;

  // The row state is read in the issue cycle and registered with tok_s1. The
  // read phase leaves a bank alone until its record is released at the last
  // S1, so the early read sees the same rows.
  assign rows_bank  = bank;
  assign rows_chunk = chunk;

  always_ff @(posedge clk) begin
    if (active) begin
      cmp_s1      <= rows_cmp;
      row_sign_s1 <= rows_sign;
    end
  end

  always_ff @(posedge clk) begin
    if (tok_s1.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [MAG_W-1:0] mag;
        logic [MAG_W-1:0] mag_off;
        logic             sign;

        mag = (cmp_s1[lane].idx == tok_s1.edge_idx) ? cmp_s1[lane].min2 : cmp_s1[lane].min1;
        mag_off = (mag > MAG_W'(offset)) ? mag - MAG_W'(offset) : '0;
        sign = q_rd_data[lane].q[APP_W-1] ^ row_sign_s1[lane];
        q_s2[lane]    <= q_rd_data[lane].q;
        hd_s2[lane]   <= q_rd_data[lane].hd;
        sign_s2[lane] <= sign;
        msg_s2[lane]  <= sign ? -APP_W'(mag_off) : APP_W'(mag_off);
      end
    end
  end

  // The compressed messages of a layer are rewritten while its first
  // circulant passes, after the read phase has used the old ones.
  assign cmp_wr_en   = tok_s1.valid && tok_s1.first;
  assign cmp_wr_addr = CMP_ADDR_W'(int'(tok_s1.layer) * CHUNKS + int'(tok_s1.chunk));
  assign cmp_wr_data = cmp_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_s2 <= '0;
    end else if (flush) begin
      tok_s2 <= '0;
    end else begin
      tok_s2 <= tok_s1;
    end
  end

  // ==========================================================================
  // S2: APP = Q + R, saturated, and termination flags
  // ==========================================================================
  logic signed [LANES-1:0][APP_W-1:0] app_new;
  logic        [LANES-1:0]            lane_valid;
  logic        [ CIRC-1:0][APP_W-1:0] asm_word;
  logic        [ CIRC-1:0][APP_W-1:0] asm_next;
  logic                               changed;
  logic                               zero;

  always_comb begin
    changed = 1'b0;
    zero    = 1'b0;
    for (int lane = 0; lane < LANES; lane++) begin
      logic signed [APP_W:0] sum;

      lane_valid[lane] = (int'(tok_s2.chunk) * LANES + lane) < CIRC;
      sum = $signed({q_s2[lane][APP_W-1], q_s2[lane]}) +
          $signed({msg_s2[lane][APP_W-1], msg_s2[lane]});
      if (sum > $signed((APP_W + 1)'(APP_MAX))) begin
        app_new[lane] = APP_MAX;
      end else if (sum < -$signed((APP_W + 1)'(APP_MAX))) begin
        app_new[lane] = -APP_MAX;
      end else begin
        app_new[lane] = sum[APP_W-1:0];
      end
      changed = changed | (lane_valid[lane] && (app_new[lane][APP_W-1] != hd_s2[lane]));
      zero    = zero | (lane_valid[lane] && (app_new[lane] == '0));
    end
  end

  always_comb begin
    asm_next = asm_word;
    for (int lane = 0; lane < LANES; lane++) begin
      if (lane_valid[lane]) begin
        asm_next[int'(tok_s2.chunk)*LANES+lane] = app_new[lane];
      end
    end
  end

  always_ff @(posedge clk) begin
    if (tok_s2.valid) begin
      asm_word <= asm_next;
    end
  end

  // A sign word holds SGN_GROUP consecutive chunks, and the write phase
  // issues the chunks of a circulant back to back. The earlier chunks of a
  // word wait and all go in with its last one.
  logic [SGN_GROUP_W-1:0]            sgn_slot;
  logic [  SGN_GROUP-2:0][LANES-1:0] sgn_held;

  assign sgn_slot = tok_s2.chunk[SGN_GROUP_W-1:0];

  always_ff @(posedge clk) begin
    for (int slot = 0; slot < SGN_GROUP - 1; slot++) begin
      if (tok_s2.valid && (sgn_slot == SGN_GROUP_W'(slot))) begin
        sgn_held[slot] <= sign_s2 & lane_valid;
      end
    end
  end

  assign sgn_wr_en = tok_s2.valid && (sgn_slot == SGN_GROUP_W'(SGN_GROUP - 1));
  assign sgn_wr_addr = SGN_ADDR_W'(int'(tok_s2.edge_num) * SGN_PER_EDGE + (int'(tok_s2.chunk) >> SGN_GROUP_W));
  assign sgn_wr_data = {sign_s2 & lane_valid, sgn_held};

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_s3 <= '0;
    end else if (flush) begin
      tok_s3 <= '0;
    end else begin
      tok_s3       <= tok_s2;
      tok_s3.valid <= tok_s2.valid && (tok_s2.chunk == CHUNK_W'(CHUNKS - 1));
    end
  end

  // ==========================================================================
  // S3: hold the first chunk, S4: rotate back and write the whole word
  // ==========================================================================
  // The assembly register is written to the APP memory in S4 through the
  // back rotation, in place of a registered copy. The next circulant's first
  // chunk replaces its lanes at the end of S3, so those lanes are held from
  // S3. Its second chunk replaces the next lanes only at the end of S4.
  logic [  LANES-1:0][APP_W-1:0] head_s4;
  logic [   CIRC-1:0][APP_W-1:0] full_s4;
  logic [SHIFT_W-1:0]            back_shift;

  always_ff @(posedge clk) begin
    if (tok_s3.valid) begin
      head_s4 <= asm_word[LANES-1:0];
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_s4 <= '0;
    end else if (flush) begin
      tok_s4 <= '0;
    end else begin
      tok_s4 <= tok_s3;
    end
  end

  always_comb begin
    full_s4 = asm_word;
    full_s4[LANES-1:0] = head_s4;
  end

  assign back_shift = SHIFT_W'(CIRC) - tok_s4.shift;

  dld_ldpc_rotate #(
      .WIDTH(APP_W)
  ) u_rotate (
      .in_word (full_s4),
      .shift   (back_shift),
      .out_word(app_wr_data)
  );

  assign app_wr_en  = tok_s4.valid;
  assign app_wr_col = tok_s4.col;

  // ==========================================================================
  // Iteration flags
  // ==========================================================================
  assign iter_end   = tok_s4.valid && tok_s4.last && tok_s4.last_rate;
  assign iter_num   = tok_s4.iter;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fail_acc <= 1'b0;
    end else if (flush || iter_end) begin
      fail_acc <= 1'b0;
    end else begin
      if (tok_s1.valid && tok_s1.first && (tok_s1.chunk == '0)) begin
        fail_acc <= fail_acc | rows_parity_fail[tok_s1.bank] | (tok_s2.valid && (changed || zero));
      end else if (tok_s2.valid) begin
        fail_acc <= fail_acc | changed | zero;
      end
    end
  end

  assign iter_fail = fail_acc;
  assign pipe_busy = tok_s1.valid || tok_s2.valid || tok_s3.valid || tok_s4.valid;
  assign busy      = active || pipe_busy || (rec_valid != '0);

endmodule
