// ============================================================================
// dld_ldpc_read.sv : layer read phase, Q messages and row minima
// ============================================================================

module dld_ldpc_read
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
    input logic                   flush,
    input logic                   start,
    input dld_rate_e              start_rate,
    input logic      [ITER_W-1:0] iter_limit,
    input logic      [       1:0] offset,
    input logic      [       1:0] bank_held,
    input logic                   write_active,
    input logic                   write_bank,
    input logic      [EDGE_W-1:0] write_idx,

    // Table fetch
    output logic                           fetch_req,
    output logic           [TBL_LIN_W-1:0] fetch_addr,
    input  logic                           fetch_grant,
    input  dld_ldpc_circ_t                 fetch_data,

    // Hazard check
    output logic             sched_rd_req,
    output logic [COL_W-1:0] sched_rd_col,
    output logic             sched_rd_last,
    input  logic             sched_rd_grant,

    // APP, compressed message and sign reads
    output logic                           app_rd_en,
    output logic          [     COL_W-1:0] app_rd_col,
    input  logic          [APP_WORD_W-1:0] app_rd_data,
    output logic                           cmp_rd_en,
    output logic          [CMP_ADDR_W-1:0] cmp_rd_addr,
    input  dld_ldpc_cmp_t [     LANES-1:0] cmp_rd_data,
    output logic                           sgn_rd_en,
    output logic          [SGN_ADDR_W-1:0] sgn_rd_addr,
    input  logic          [     SGN_W-1:0] sgn_rd_data,

    // Q buffer write
    output logic                          q_wr_en,
    output logic           [Q_ADDR_W-1:0] q_wr_addr,
    output dld_ldpc_qent_t [   LANES-1:0] q_wr_data,

    // Row state update
    output logic                          upd_en,
    output logic                          upd_bank,
    output logic [CHUNK_W-1:0]            upd_chunk,
    output logic                          upd_first,
    output logic [ EDGE_W-1:0]            upd_edge,
    output logic [  LANES-1:0]            upd_sign,
    output logic [  LANES-1:0]            upd_hd,
    output logic [  LANES-1:0][MAG_W-1:0] upd_mag,

    // Column and shift of a circulant in flight, for the write phase
    input  logic               meta_bank,
    input  logic [ EDGE_W-1:0] meta_idx,
    output logic [  COL_W-1:0] meta_col,
    output logic [SHIFT_W-1:0] meta_shift,

    // Layer complete
    output logic            layer_done,
    output logic            layer_bank,
    output dld_ldpc_layer_t layer_info,
    output logic            busy
);

  typedef struct packed {
    logic                valid;
    logic [CHUNK_W-1:0]  chunk;
    logic [EDGE_W-1:0]   edge_idx;
    logic                first;
    logic                layer_last;
    logic                bank;
    logic                iter0;
    logic [SHIFT_W-1:0]  shift;
    logic [Q_ADDR_W-1:0] qaddr;
    dld_ldpc_layer_t     info;
  } token_t;

  // ==========================================================================
  // Sequencing state
  // ==========================================================================
  logic                                                             run;
  logic           [ TBL_LIN_W-1:0]                                  rate_base;
  logic           [ TBL_LIN_W-1:0]                                  fetch_ptr;
  logic                                                             fetch_wait;
  logic                                                             fetch_slot_end;
  logic                                                             next_valid;
  dld_ldpc_circ_t                                                   next_circ;
  logic                                                             cur_layer_end;
  logic                                                             cur_last_rate;
  logic                                                             in_circ;
  logic           [   CHUNK_W-1:0]                                  chunk;
  logic           [    EDGE_W-1:0]                                  edge_idx;
  logic           [CIRC_IDX_W-1:0]                                  edge_num;
  logic           [CIRC_IDX_W-1:0]                                  edge_base;
  logic           [   LAYER_W-1:0]                                  layer;
  logic                                                             bank;
  logic           [    ITER_W-1:0]                                  iter;
  logic           [           1:0]                                  bank_open;

  logic                                                             bank_ok;
  logic                                                             q_ok;
  logic                                                             take;
  logic                                                             issue;
  logic           [   CHUNK_W-1:0]                                  issue_chunk;
  logic                                                             issue_last_rate;
  logic                                                             circ_end;
  logic                                                             layer_end;

  logic           [           1:0][LAYER_CIRC_MAX-1:0][  COL_W-1:0] meta_col_mem;
  logic           [           1:0][LAYER_CIRC_MAX-1:0][SHIFT_W-1:0] meta_shift_mem;

  token_t                                                           tok_s1;
  token_t                                                           tok_s2;
  token_t                                                           tok_s3;
  token_t                                                           tok_s4;

  // The Q buffer holds one layer. A circulant of this layer may overwrite
  // its entries only once the write phase has begun reading the same index
  // of the layer before.
  assign q_ok            = !(bank_open[!bank] || bank_held[!bank])
                           || (write_active && (write_bank == !bank) && (write_idx >= edge_idx));
  assign bank_ok = (edge_idx != '0) || !(bank_held[bank] || bank_open[bank]);
  assign sched_rd_req = run && !in_circ && next_valid && (iter < iter_limit) && bank_ok && q_ok;
  assign sched_rd_col = next_circ.col;
  assign sched_rd_last = next_circ.last_layer || next_circ.last_rate;
  assign take = sched_rd_req && sched_rd_grant;
  assign issue = take || in_circ;
  assign issue_chunk = take ? '0 : chunk;
  assign issue_last_rate = take ? next_circ.last_rate : cur_last_rate;
  assign circ_end = issue && (issue_chunk == CHUNK_W'(CHUNKS - 1));
  assign layer_end = take ? sched_rd_last : cur_layer_end;

  // ==========================================================================
  // Table prefetch
  // ==========================================================================
  assign fetch_req = run && !fetch_wait && (!next_valid || take);
  assign fetch_addr = fetch_ptr;
  assign fetch_slot_end = (fetch_ptr[CIRC_IDX_W-1:0] == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_ptr  <= '0;
      fetch_wait <= 1'b0;
      next_valid <= 1'b0;
      next_circ  <= '0;
      rate_base  <= '0;
    end else if (flush) begin
      fetch_wait <= 1'b0;
      next_valid <= 1'b0;
    end else if (start) begin
      rate_base  <= TBL_LIN_W'(start_rate) * TBL_LIN_W'(RATE_STRIDE);
      fetch_ptr  <= TBL_LIN_W'(start_rate) * TBL_LIN_W'(RATE_STRIDE);
      fetch_wait <= 1'b0;
      next_valid <= 1'b0;
    end else begin
      fetch_wait <= fetch_req && fetch_grant;
      if (fetch_wait) begin
        next_valid <= 1'b1;
        next_circ  <= fetch_data;
        // The rate's last slot ends an iteration even without its flag, so a
        // bad table cannot stall the decoder.
        if (fetch_slot_end) begin
          next_circ.last_rate <= 1'b1;
        end
        if (fetch_data.last_rate || fetch_slot_end) begin
          fetch_ptr <= rate_base;
        end else begin
          fetch_ptr <= {fetch_ptr[TBL_LIN_W-1:CIRC_IDX_W], fetch_ptr[CIRC_IDX_W-1:0] + 1'b1};
        end
      end else if (take) begin
        next_valid <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Circulant and layer counters
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      run           <= 1'b0;
      in_circ       <= 1'b0;
      chunk         <= '0;
      cur_layer_end <= 1'b0;
      cur_last_rate <= 1'b0;
      edge_idx      <= '0;
      edge_num      <= '0;
      edge_base     <= '0;
      layer         <= '0;
      bank          <= 1'b0;
      iter          <= '0;
    end else if (flush || start) begin
      run       <= start && !flush;
      in_circ   <= 1'b0;
      chunk     <= '0;
      edge_idx  <= '0;
      edge_num  <= '0;
      edge_base <= '0;
      layer     <= '0;
      bank      <= 1'b0;
      iter      <= '0;
    end else begin
      if (take) begin
        cur_layer_end <= sched_rd_last;
        cur_last_rate <= next_circ.last_rate;
      end
      if (issue) begin
        in_circ <= !circ_end;
        chunk   <= circ_end ? '0 : issue_chunk + 1'b1;
      end
      if (circ_end) begin
        if (layer_end) begin
          edge_idx <= '0;
          bank     <= !bank;
          if (issue_last_rate) begin
            edge_num  <= '0;
            edge_base <= '0;
            layer     <= '0;
            iter      <= iter + 1'b1;
          end else begin
            edge_num  <= edge_num + 1'b1;
            edge_base <= edge_num + 1'b1;
            layer     <= layer + 1'b1;
          end
        end else begin
          edge_idx <= edge_idx + 1'b1;
          edge_num <= edge_num + 1'b1;
        end
      end
    end
  end

  // Layer circulants for the write phase, stored a cycle after the take to
  // keep the memory's enables off the take's fan-out. The write phase reads
  // an entry only after the layer has left S4.
  logic               meta_we;
  logic               meta_wr_bank;
  logic [ EDGE_W-1:0] meta_wr_idx;
  logic [  COL_W-1:0] meta_wr_col;
  logic [SHIFT_W-1:0] meta_wr_shift;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      meta_we <= 1'b0;
    end else begin
      meta_we <= take && (edge_idx < EDGE_W'(LAYER_CIRC_MAX));
    end
  end

  always_ff @(posedge clk) begin
    meta_wr_bank  <= bank;
    meta_wr_idx   <= edge_idx;
    meta_wr_col   <= next_circ.col;
    meta_wr_shift <= next_circ.shift;
    if (meta_we) begin
      meta_col_mem[meta_wr_bank][meta_wr_idx]   <= meta_wr_col;
      meta_shift_mem[meta_wr_bank][meta_wr_idx] <= meta_wr_shift;
    end
  end

  assign meta_col = (meta_idx < EDGE_W'(LAYER_CIRC_MAX)) ? meta_col_mem[meta_bank][meta_idx] : '0;
  assign meta_shift = (meta_idx < EDGE_W'(LAYER_CIRC_MAX)) ? meta_shift_mem[meta_bank][meta_idx] : '0;

  // ==========================================================================
  // Issue
  // ==========================================================================
  assign app_rd_en = take;
  assign app_rd_col = next_circ.col;
  assign cmp_rd_en = issue;
  assign cmp_rd_addr = CMP_ADDR_W'(int'(layer) * CHUNKS + int'(issue_chunk));
  assign sgn_rd_en = issue;
  assign sgn_rd_addr = SGN_ADDR_W'(int'(edge_num) * SGN_PER_EDGE + (int'(issue_chunk) >> SGN_GROUP_W));

  // The rotation of a chunk is the circulant's shift plus its first row,
  // modulo 127. The chunks of a circulant issue back to back, so each one
  // steps the rotation of the chunk before it in tok_s1.
  logic [  SHIFT_W:0] chunk_shift_sum;
  logic [SHIFT_W-1:0] chunk_shift;

  assign chunk_shift_sum = (SHIFT_W + 1)'(tok_s1.shift) + (SHIFT_W + 1)'(LANES);
  assign chunk_shift = (chunk_shift_sum >= (SHIFT_W + 1)'(CIRC)) ?
      SHIFT_W'(chunk_shift_sum - (SHIFT_W + 1)'(CIRC)) : SHIFT_W'(chunk_shift_sum);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_s1 <= '0;
    end else if (flush) begin
      tok_s1 <= '0;
    end else begin
      tok_s1.valid          <= issue;
      tok_s1.chunk          <= issue_chunk;
      tok_s1.edge_idx       <= edge_idx;
      tok_s1.first          <= (edge_idx == '0);
      tok_s1.layer_last     <= circ_end && layer_end;
      tok_s1.bank           <= bank;
      tok_s1.iter0          <= (iter == '0);
      tok_s1.shift          <= take ? next_circ.shift : chunk_shift;
      tok_s1.qaddr          <= Q_ADDR_W'(int'(edge_idx) * CHUNKS + int'(issue_chunk));
      tok_s1.info.count     <= edge_idx + 1'b1;
      tok_s1.info.edge_base <= edge_base;
      tok_s1.info.layer     <= layer;
      tok_s1.info.last_rate <= issue_last_rate;
      tok_s1.info.iter      <= iter;
    end
  end

  // ==========================================================================
  // S1: rotate the APP word to the rows of the chunk
  // ==========================================================================
  // The APP word is read once per circulant and rotated again for every
  // chunk, so only the chunk's rows are registered. The read data hold until
  // the next APP read, which comes no earlier than the last chunk's S1.
  logic          [ CIRC-1:0][APP_W-1:0] app_word;
  logic          [ CIRC-1:0][APP_W-1:0] app_rot;
  logic signed   [LANES-1:0][APP_W-1:0] app_s2;
  dld_ldpc_cmp_t [LANES-1:0]            cmp_s2;
  logic          [LANES-1:0]            sgn_s2;

  assign app_word = app_rd_data;

  dld_ldpc_rotate #(
      .WIDTH(APP_W)
  ) u_rotate (
      .in_word (app_word),
      .shift   (tok_s1.shift),
      .out_word(app_rot)
  );

  always_ff @(posedge clk) begin
    if (tok_s1.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        app_s2[lane] <= ((int'(tok_s1.chunk) * LANES + lane) < CIRC) ? app_rot[lane] : '0;
      end
      cmp_s2 <= cmp_rd_data;
      sgn_s2 <= sgn_rd_data[int'(tok_s1.chunk[SGN_GROUP_W-1:0])*LANES+:LANES];
    end
  end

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
  // S2: old check message
  // ==========================================================================
  logic signed [LANES-1:0][APP_W-1:0] app_s3;
  logic signed [LANES-1:0][APP_W-1:0] msg_s3;

  always_ff @(posedge clk) begin
    if (tok_s2.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic [MAG_W-1:0] mag;
        logic [MAG_W-1:0] mag_off;

        app_s3[lane] <= app_s2[lane];

        mag     = (cmp_s2[lane].idx == tok_s2.edge_idx) ? cmp_s2[lane].min2 : cmp_s2[lane].min1;
        mag_off = (mag > MAG_W'(offset)) ? mag - MAG_W'(offset) : '0;
        if (tok_s2.iter0) begin
          msg_s3[lane] <= '0;
        end else if (sgn_s2[lane]) begin
          msg_s3[lane] <= -APP_W'(mag_off);
        end else begin
          msg_s3[lane] <= APP_W'(mag_off);
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tok_s3 <= '0;
    end else if (flush) begin
      tok_s3 <= '0;
    end else begin
      tok_s3 <= tok_s2;
    end
  end

  // Magnitude of a saturated Q, capped at MAG_MAX
  function automatic logic [MAG_W-1:0] magnitude(logic signed [APP_W:0] value);
    logic [APP_W:0] size;
    size = value[APP_W] ? -value : value;
    return (size > (APP_W + 1)'(MAG_MAX)) ? MAG_MAX : size[MAG_W-1:0];
  endfunction

  // ==========================================================================
  // S3: Q = APP - R, saturated to +-127
  // ==========================================================================
  // The magnitude for the row update is also formed here, from the same
  // difference, because the row update missed timing with it.
  dld_ldpc_qent_t [LANES-1:0]            q_s4;
  logic           [LANES-1:0][MAG_W-1:0] mag_s4;

  always_ff @(posedge clk) begin
    if (tok_s3.valid) begin
      for (int lane = 0; lane < LANES; lane++) begin
        logic signed [APP_W:0] diff;

        diff = $signed({app_s3[lane][APP_W-1], app_s3[lane]}) -
            $signed({msg_s3[lane][APP_W-1], msg_s3[lane]});
        if (diff > $signed((APP_W + 1)'(APP_MAX))) begin
          q_s4[lane].q <= APP_MAX;
        end else if (diff < -$signed((APP_W + 1)'(APP_MAX))) begin
          q_s4[lane].q <= -APP_MAX;
        end else begin
          q_s4[lane].q <= diff[APP_W-1:0];
        end
        q_s4[lane].hd <= app_s3[lane][APP_W-1];
        mag_s4[lane]  <= magnitude(diff);
      end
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

  // ==========================================================================
  // S4: Q buffer, row state and layer hand-off
  // ==========================================================================
  assign q_wr_en   = tok_s4.valid;
  assign q_wr_addr = tok_s4.qaddr;
  assign q_wr_data = q_s4;

  assign upd_en    = tok_s4.valid;
  assign upd_bank  = tok_s4.bank;
  assign upd_chunk = tok_s4.chunk;
  assign upd_first = tok_s4.first;
  assign upd_edge  = tok_s4.edge_idx;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      upd_sign[lane] = q_s4[lane].q[APP_W-1];
      upd_hd[lane] = q_s4[lane].hd;
      upd_mag[lane] = mag_s4[lane];
    end
  end

  assign layer_done = tok_s4.valid && tok_s4.layer_last;
  assign layer_bank = tok_s4.bank;
  assign layer_info = tok_s4.info;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      bank_open <= '0;
    end else if (flush || start) begin
      bank_open <= '0;
    end else begin
      for (int b = 0; b < 2; b++) begin
        if (take && (edge_idx == '0) && (bank == 1'(b))) begin
          bank_open[b] <= 1'b1;
        end else if (layer_done && (layer_bank == 1'(b))) begin
          bank_open[b] <= 1'b0;
        end
      end
    end
  end

  assign busy = run || tok_s1.valid || tok_s2.valid || tok_s3.valid || tok_s4.valid;

endmodule
