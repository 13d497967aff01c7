// ============================================================================
// dld_ldpc.sv : layered offset min-sum QC-LDPC decoder
// ============================================================================

module dld_ldpc
  import dld_pkg::*;
  import dld_ldpc_pkg::*;
#(
    parameter int unsigned LANES = 32,
    localparam int unsigned CHUNKS = (CIRC + LANES - 1) / LANES,
    localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1,
    localparam int unsigned CMP_WORDS = LAYERS_MAX * CHUNKS,
    localparam int unsigned CMP_ADDR_W = $clog2(CMP_WORDS),
    localparam int unsigned SGN_GROUP = ((LANES <= 16) && (CHUNKS % 4 == 0)) ? 4 : 2,
    localparam int unsigned SGN_PER_EDGE = CHUNKS / SGN_GROUP,
    localparam int unsigned SGN_WORDS = RATE_CIRC_MAX * SGN_PER_EDGE,
    localparam int unsigned SGN_W = SGN_GROUP * LANES,
    localparam int unsigned SGN_ADDR_W = $clog2(SGN_WORDS),
    localparam int unsigned Q_WORDS = LAYER_CIRC_MAX * CHUNKS,
    localparam int unsigned Q_ADDR_W = $clog2(Q_WORDS)
) (
    input  logic                              clk,
    input  logic                              rst_n,
    input  dld_cfg_rx_t                       cfg_rx,
    input  dld_cfg_ldpc_t                     cfg_ldpc,
    input  dld_tbl_req_t                      tbl_req,
    output logic             [TBL_DATA_W-1:0] ldpc_ctrl_tbl_rdata,
    input  logic                              demap_ldpc_valid,
    output logic                              ldpc_demap_ready,
    input  dld_demap_ldpc_t                   demap_ldpc_data,
    output logic                              ldpc_demap_cw_done,
    output logic                              ldpc_demap_cw_fail,
    output logic                              ldpc_outer_valid,
    input  logic                              outer_ldpc_ready,
    output dld_ldpc_outer_t                   ldpc_outer_data,
    output dld_ldpc_evt_t                     ldpc_ctrl_evt,
    output dld_ldpc_status_t                  ldpc_ctrl_status,
    output logic                              ldpc_ctrl_idle
);

  // ==========================================================================
  // Interconnect
  // ==========================================================================
  logic                                          cw_ready;
  dld_rate_e                                     cw_rate;
  logic                                          cw_disc;
  logic                                          cw_take;
  logic                                          chan_rd_en;
  logic             [      COL_W-1:0]            chan_rd_col;
  logic             [CHAN_WORD_W-1:0]            chan_rd_data;

  logic                                          fetch_req;
  logic             [  TBL_LIN_W-1:0]            fetch_addr;
  logic                                          fetch_grant;
  dld_ldpc_circ_t                                fetch_data;
  logic                                          tbl_check_busy;
  logic             [      RATES-1:0]            tbl_rate_bad;
  logic                                          tbl_check_error;

  logic                                          flush;
  logic                                          start;
  dld_rate_e                                     start_rate;
  logic             [     ITER_W-1:0]            iter_limit;
  logic             [            1:0]            offset;
  logic                                          iter_continue;
  logic                                          iter_end;
  logic                                          iter_fail;
  logic             [     ITER_W-1:0]            iter_num;

  logic                                          sched_rd_req;
  logic             [      COL_W-1:0]            sched_rd_col;
  logic                                          sched_rd_last;
  logic                                          sched_rd_grant;

  logic                                          read_app_rd_en;
  logic             [      COL_W-1:0]            read_app_rd_col;
  logic                                          dump_rd_en;
  logic             [      COL_W-1:0]            dump_rd_col;
  logic                                          dump_active;
  logic                                          load_wr_en;
  logic             [      COL_W-1:0]            load_wr_col;
  logic             [ APP_WORD_W-1:0]            load_wr_data;
  logic                                          write_app_wr_en;
  logic             [      COL_W-1:0]            write_app_wr_col;
  logic             [ APP_WORD_W-1:0]            write_app_wr_data;
  logic                                          app_rd_en;
  logic             [      COL_W-1:0]            app_rd_col;
  logic             [ APP_WORD_W-1:0]            app_rd_data;
  logic                                          app_wr_en;
  logic             [      COL_W-1:0]            app_wr_col;
  logic             [ APP_WORD_W-1:0]            app_wr_data;

  logic                                          cmp_rd_en;
  logic             [ CMP_ADDR_W-1:0]            cmp_rd_addr;
  dld_ldpc_cmp_t    [      LANES-1:0]            cmp_rd_data;
  logic                                          cmp_wr_en;
  logic             [ CMP_ADDR_W-1:0]            cmp_wr_addr;
  dld_ldpc_cmp_t    [      LANES-1:0]            cmp_wr_data;
  logic                                          sgn_rd_en;
  logic             [ SGN_ADDR_W-1:0]            sgn_rd_addr;
  logic             [      SGN_W-1:0]            sgn_rd_data;
  logic                                          sgn_wr_en;
  logic             [ SGN_ADDR_W-1:0]            sgn_wr_addr;
  logic             [      SGN_W-1:0]            sgn_wr_data;
  logic                                          q_wr_en;
  logic             [   Q_ADDR_W-1:0]            q_wr_addr;
  dld_ldpc_qent_t   [      LANES-1:0]            q_wr_data;
  logic                                          q_rd_en;
  logic             [   Q_ADDR_W-1:0]            q_rd_addr;
  dld_ldpc_qent_t   [      LANES-1:0]            q_rd_data;

  logic                                          upd_en;
  logic                                          upd_bank;
  logic             [    CHUNK_W-1:0]            upd_chunk;
  logic                                          upd_first;
  logic             [     EDGE_W-1:0]            upd_edge;
  logic             [      LANES-1:0]            upd_sign;
  logic             [      LANES-1:0]            upd_hd;
  logic             [      LANES-1:0][MAG_W-1:0] upd_mag;
  logic                                          rows_bank;
  logic             [    CHUNK_W-1:0]            rows_chunk;
  dld_ldpc_cmp_t    [      LANES-1:0]            rows_cmp;
  logic             [      LANES-1:0]            rows_sign;
  logic             [            1:0]            rows_parity_fail;

  logic                                          meta_bank;
  logic             [     EDGE_W-1:0]            meta_idx;
  logic             [      COL_W-1:0]            meta_col;
  logic             [    SHIFT_W-1:0]            meta_shift;
  logic                                          layer_done;
  logic                                          layer_bank;
  dld_ldpc_layer_t                               layer_info;
  logic             [            1:0]            bank_held;
  logic                                          write_active;
  logic                                          write_bank;
  logic             [     EDGE_W-1:0]            write_idx;
  logic                                          read_busy;
  logic                                          write_busy;

  logic                                          hd_wr_en;
  logic             [      COL_W-1:0]            hd_wr_col;
  logic             [       CIRC-1:0]            hd_wr_data;
  logic                                          out_start;
  logic             [      COL_W-1:0]            out_cols;
  dld_ldpc_result_t                              out_result;
  logic                                          out_busy;
  logic                                          ctrl_idle;

  // ==========================================================================
  // Channel buffer and shift tables
  // ==========================================================================
  dld_ldpc_input u_input (
      .clk             (clk),
      .rst_n           (rst_n),
      .rx_enable       (cfg_rx.rx_enable),
      .demap_ldpc_valid(demap_ldpc_valid),
      .ldpc_demap_ready(ldpc_demap_ready),
      .demap_ldpc_data (demap_ldpc_data),
      .cw_ready        (cw_ready),
      .cw_rate         (cw_rate),
      .cw_disc         (cw_disc),
      .cw_take         (cw_take),
      .chan_rd_en      (chan_rd_en),
      .chan_rd_col     (chan_rd_col),
      .chan_rd_data    (chan_rd_data)
  );

  dld_ldpc_table u_table (
      .clk        (clk),
      .rst_n      (rst_n),
      .tbl_req    (tbl_req),
      .tbl_rdata  (ldpc_ctrl_tbl_rdata),
      .fetch_req  (fetch_req),
      .fetch_addr (fetch_addr),
      .fetch_grant(fetch_grant),
      .fetch_data (fetch_data),
      .check_busy (tbl_check_busy),
      .rate_bad   (tbl_rate_bad),
      .check_error(tbl_check_error)
  );

  assign ldpc_ctrl_status = '{tbl_bad: tbl_rate_bad};

  // ==========================================================================
  // Codeword control
  // ==========================================================================
  dld_ldpc_ctrl u_ctrl (
      .clk               (clk),
      .rst_n             (rst_n),
      .rx_enable         (cfg_rx.rx_enable),
      .cfg_ldpc          (cfg_ldpc),
      .tbl_check_busy    (tbl_check_busy),
      .tbl_rate_bad      (tbl_rate_bad),
      .tbl_check_error   (tbl_check_error),
      .cw_ready          (cw_ready),
      .cw_rate           (cw_rate),
      .cw_disc           (cw_disc),
      .cw_take           (cw_take),
      .chan_rd_en        (chan_rd_en),
      .chan_rd_col       (chan_rd_col),
      .chan_rd_data      (chan_rd_data),
      .load_wr_en        (load_wr_en),
      .load_wr_col       (load_wr_col),
      .load_wr_data      (load_wr_data),
      .dump_rd_en        (dump_rd_en),
      .dump_rd_col       (dump_rd_col),
      .dump_rd_data      (app_rd_data),
      .dump_active       (dump_active),
      .flush             (flush),
      .start             (start),
      .start_rate        (start_rate),
      .iter_limit        (iter_limit),
      .offset            (offset),
      .iter_continue     (iter_continue),
      .iter_end          (iter_end),
      .iter_fail         (iter_fail),
      .iter_num          (iter_num),
      .hd_wr_en          (hd_wr_en),
      .hd_wr_col         (hd_wr_col),
      .hd_wr_data        (hd_wr_data),
      .out_start         (out_start),
      .out_cols          (out_cols),
      .out_result        (out_result),
      .out_busy          (out_busy),
      .ldpc_demap_cw_done(ldpc_demap_cw_done),
      .ldpc_demap_cw_fail(ldpc_demap_cw_fail),
      .ldpc_ctrl_evt     (ldpc_ctrl_evt),
      .idle              (ctrl_idle)
  );

  assign ldpc_ctrl_idle = ctrl_idle && !read_busy && !write_busy;

  // ==========================================================================
  // Layer read and write phases
  // ==========================================================================
  dld_ldpc_sched u_sched (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .rd_req  (sched_rd_req),
      .rd_col  (sched_rd_col),
      .rd_last (sched_rd_last),
      .rd_grant(sched_rd_grant),
      .wr_en   (write_app_wr_en),
      .wr_col  (write_app_wr_col)
  );

  dld_ldpc_read #(
      .LANES(LANES)
  ) u_read (
      .clk           (clk),
      .rst_n         (rst_n),
      .flush         (flush),
      .start         (start),
      .start_rate    (start_rate),
      .iter_limit    (iter_limit),
      .offset        (offset),
      .bank_held     (bank_held),
      .write_active  (write_active),
      .write_bank    (write_bank),
      .write_idx     (write_idx),
      .fetch_req     (fetch_req),
      .fetch_addr    (fetch_addr),
      .fetch_grant   (fetch_grant),
      .fetch_data    (fetch_data),
      .sched_rd_req  (sched_rd_req),
      .sched_rd_col  (sched_rd_col),
      .sched_rd_last (sched_rd_last),
      .sched_rd_grant(sched_rd_grant),
      .app_rd_en     (read_app_rd_en),
      .app_rd_col    (read_app_rd_col),
      .app_rd_data   (app_rd_data),
      .cmp_rd_en     (cmp_rd_en),
      .cmp_rd_addr   (cmp_rd_addr),
      .cmp_rd_data   (cmp_rd_data),
      .sgn_rd_en     (sgn_rd_en),
      .sgn_rd_addr   (sgn_rd_addr),
      .sgn_rd_data   (sgn_rd_data),
      .q_wr_en       (q_wr_en),
      .q_wr_addr     (q_wr_addr),
      .q_wr_data     (q_wr_data),
      .upd_en        (upd_en),
      .upd_bank      (upd_bank),
      .upd_chunk     (upd_chunk),
      .upd_first     (upd_first),
      .upd_edge      (upd_edge),
      .upd_sign      (upd_sign),
      .upd_hd        (upd_hd),
      .upd_mag       (upd_mag),
      .meta_bank     (meta_bank),
      .meta_idx      (meta_idx),
      .meta_col      (meta_col),
      .meta_shift    (meta_shift),
      .layer_done    (layer_done),
      .layer_bank    (layer_bank),
      .layer_info    (layer_info),
      .busy          (read_busy)
  );

  dld_ldpc_rows #(
      .LANES(LANES)
  ) u_rows (
      .clk        (clk),
      .rst_n      (rst_n),
      .upd_en     (upd_en),
      .upd_bank   (upd_bank),
      .upd_chunk  (upd_chunk),
      .upd_first  (upd_first),
      .upd_edge   (upd_edge),
      .upd_sign   (upd_sign),
      .upd_hd     (upd_hd),
      .upd_mag    (upd_mag),
      .rd_bank    (rows_bank),
      .rd_chunk   (rows_chunk),
      .rd_cmp     (rows_cmp),
      .rd_sign    (rows_sign),
      .parity_fail(rows_parity_fail)
  );

  dld_ldpc_write #(
      .LANES(LANES)
  ) u_write (
      .clk             (clk),
      .rst_n           (rst_n),
      .flush           (flush),
      .iter_continue   (iter_continue),
      .offset          (offset),
      .layer_done      (layer_done),
      .layer_bank      (layer_bank),
      .layer_info      (layer_info),
      .bank_held       (bank_held),
      .read_active     (write_active),
      .read_bank       (write_bank),
      .read_idx        (write_idx),
      .meta_bank       (meta_bank),
      .meta_idx        (meta_idx),
      .meta_col        (meta_col),
      .meta_shift      (meta_shift),
      .q_rd_en         (q_rd_en),
      .q_rd_addr       (q_rd_addr),
      .q_rd_data       (q_rd_data),
      .rows_bank       (rows_bank),
      .rows_chunk      (rows_chunk),
      .rows_cmp        (rows_cmp),
      .rows_sign       (rows_sign),
      .rows_parity_fail(rows_parity_fail),
      .cmp_wr_en       (cmp_wr_en),
      .cmp_wr_addr     (cmp_wr_addr),
      .cmp_wr_data     (cmp_wr_data),
      .sgn_wr_en       (sgn_wr_en),
      .sgn_wr_addr     (sgn_wr_addr),
      .sgn_wr_data     (sgn_wr_data),
      .app_wr_en       (write_app_wr_en),
      .app_wr_col      (write_app_wr_col),
      .app_wr_data     (write_app_wr_data),
      .iter_end        (iter_end),
      .iter_fail       (iter_fail),
      .iter_num        (iter_num),
      .busy            (write_busy)
  );

  // ==========================================================================
  // Memories
  // ==========================================================================
  // Load and dump own the APP ports outside the decoding state.
  assign app_rd_en   = read_app_rd_en || dump_rd_en;
  assign app_rd_col  = dump_active ? dump_rd_col : read_app_rd_col;
  assign app_wr_en   = write_app_wr_en || load_wr_en;
  assign app_wr_col  = load_wr_en ? load_wr_col : write_app_wr_col;
  assign app_wr_data = load_wr_en ? load_wr_data : write_app_wr_data;

  dld_ram_1r1w #(
      .WORDS(BLOCK_COLS),
      .WIDTH(APP_WORD_W)
  ) u_app (
      .clk    (clk),
      .wr_en  (app_wr_en),
      .wr_addr(app_wr_col),
      .wr_data(app_wr_data),
      .rd_en  (app_rd_en),
      .rd_addr(app_rd_col),
      .rd_data(app_rd_data)
  );

  // The compressed messages and the Q buffer are split at the power of two
  // below their depth (128 words at 32 lanes). The head fills whole register
  // files and only the short tail takes small ones, which halves the macro
  // bits of the compressed messages. The split bit then selects the tail and
  // the bits below it address it, because both depths lie between the split
  // and twice the split for every lane count of 8 to 32 with an even number
  // of chunks, which the sign words need anyway.
  localparam int unsigned SPLIT_WORDS = 1 << ($clog2(CMP_WORDS) - 1);
  localparam int unsigned SPLIT_W = $clog2(SPLIT_WORDS);
  localparam int unsigned CMP_TAIL_WORDS = CMP_WORDS - SPLIT_WORDS;
  localparam int unsigned CMP_TAIL_W = $clog2(CMP_TAIL_WORDS);
  localparam int unsigned Q_TAIL_WORDS = Q_WORDS - SPLIT_WORDS;
  localparam int unsigned Q_TAIL_W = $clog2(Q_TAIL_WORDS);

  // Compressed messages
  logic                      cmp_rd_tail;
  dld_ldpc_cmp_t [LANES-1:0] cmp_head_rd_data;
  dld_ldpc_cmp_t [LANES-1:0] cmp_tail_rd_data;

  always_ff @(posedge clk) begin
    if (cmp_rd_en) begin
      cmp_rd_tail <= cmp_rd_addr[SPLIT_W];
    end
  end

  assign cmp_rd_data = cmp_rd_tail ? cmp_tail_rd_data : cmp_head_rd_data;

  dld_ram_1r1w #(
      .WORDS(SPLIT_WORDS),
      .WIDTH($bits(dld_ldpc_cmp_t) * LANES)
  ) u_cmp_head (
      .clk    (clk),
      .wr_en  (cmp_wr_en && !cmp_wr_addr[SPLIT_W]),
      .wr_addr(cmp_wr_addr[SPLIT_W-1:0]),
      .wr_data(cmp_wr_data),
      .rd_en  (cmp_rd_en && !cmp_rd_addr[SPLIT_W]),
      .rd_addr(cmp_rd_addr[SPLIT_W-1:0]),
      .rd_data(cmp_head_rd_data)
  );

  dld_ram_1r1w #(
      .WORDS(CMP_TAIL_WORDS),
      .WIDTH($bits(dld_ldpc_cmp_t) * LANES)
  ) u_cmp_tail (
      .clk    (clk),
      .wr_en  (cmp_wr_en && cmp_wr_addr[SPLIT_W]),
      .wr_addr(cmp_wr_addr[CMP_TAIL_W-1:0]),
      .wr_data(cmp_wr_data),
      .rd_en  (cmp_rd_en && cmp_rd_addr[SPLIT_W]),
      .rd_addr(cmp_rd_addr[CMP_TAIL_W-1:0]),
      .rd_data(cmp_tail_rd_data)
  );

  // Check-message signs, two chunks a word
  dld_ram_1r1w #(
      .WORDS(SGN_WORDS),
      .WIDTH(SGN_W)
  ) u_sgn (
      .clk    (clk),
      .wr_en  (sgn_wr_en),
      .wr_addr(sgn_wr_addr),
      .wr_data(sgn_wr_data),
      .rd_en  (sgn_rd_en),
      .rd_addr(sgn_rd_addr),
      .rd_data(sgn_rd_data)
  );

  // Q buffer
  logic                       q_rd_tail;
  dld_ldpc_qent_t [LANES-1:0] q_head_rd_data;
  dld_ldpc_qent_t [LANES-1:0] q_tail_rd_data;

  always_ff @(posedge clk) begin
    if (q_rd_en) begin
      q_rd_tail <= q_rd_addr[SPLIT_W];
    end
  end

  assign q_rd_data = q_rd_tail ? q_tail_rd_data : q_head_rd_data;

  // Below 32 lanes a Q word is narrower than five register-file columns, so
  // Q_SLOTS words share one row under the write mask, which keeps the macro
  // bits of the 32-lane shape.
  localparam int unsigned Q_SLOTS = (LANES < 32) ? 32 / LANES : 1;

  if (Q_SLOTS > 1) begin : g_q_packed
    dld_ram_1r1w_pack #(
        .WORDS(SPLIT_WORDS),
        .WIDTH($bits(dld_ldpc_qent_t) * LANES),
        .SLOTS(Q_SLOTS)
    ) u_qbuf_head (
        .clk    (clk),
        .wr_en  (q_wr_en && !q_wr_addr[SPLIT_W]),
        .wr_addr(q_wr_addr[SPLIT_W-1:0]),
        .wr_data(q_wr_data),
        .rd_en  (q_rd_en && !q_rd_addr[SPLIT_W]),
        .rd_addr(q_rd_addr[SPLIT_W-1:0]),
        .rd_data(q_head_rd_data)
    );

    dld_ram_1r1w_pack #(
        .WORDS(Q_TAIL_WORDS),
        .WIDTH($bits(dld_ldpc_qent_t) * LANES),
        .SLOTS(Q_SLOTS)
    ) u_qbuf_tail (
        .clk    (clk),
        .wr_en  (q_wr_en && q_wr_addr[SPLIT_W]),
        .wr_addr(q_wr_addr[Q_TAIL_W-1:0]),
        .wr_data(q_wr_data),
        .rd_en  (q_rd_en && q_rd_addr[SPLIT_W]),
        .rd_addr(q_rd_addr[Q_TAIL_W-1:0]),
        .rd_data(q_tail_rd_data)
    );
  end else begin : g_q_plain
    dld_ram_1r1w #(
        .WORDS(SPLIT_WORDS),
        .WIDTH($bits(dld_ldpc_qent_t) * LANES)
    ) u_qbuf_head (
        .clk    (clk),
        .wr_en  (q_wr_en && !q_wr_addr[SPLIT_W]),
        .wr_addr(q_wr_addr[SPLIT_W-1:0]),
        .wr_data(q_wr_data),
        .rd_en  (q_rd_en && !q_rd_addr[SPLIT_W]),
        .rd_addr(q_rd_addr[SPLIT_W-1:0]),
        .rd_data(q_head_rd_data)
    );

    dld_ram_1r1w #(
        .WORDS(Q_TAIL_WORDS),
        .WIDTH($bits(dld_ldpc_qent_t) * LANES)
    ) u_qbuf_tail (
        .clk    (clk),
        .wr_en  (q_wr_en && q_wr_addr[SPLIT_W]),
        .wr_addr(q_wr_addr[Q_TAIL_W-1:0]),
        .wr_data(q_wr_data),
        .rd_en  (q_rd_en && q_rd_addr[SPLIT_W]),
        .rd_addr(q_rd_addr[Q_TAIL_W-1:0]),
        .rd_data(q_tail_rd_data)
    );
  end

  // ==========================================================================
  // Information bit output
  // ==========================================================================
  dld_ldpc_output u_output (
      .clk             (clk),
      .rst_n           (rst_n),
      .hd_wr_en        (hd_wr_en),
      .hd_wr_col       (hd_wr_col),
      .hd_wr_data      (hd_wr_data),
      .start           (out_start),
      .cols            (out_cols),
      .result          (out_result),
      .busy            (out_busy),
      .ldpc_outer_valid(ldpc_outer_valid),
      .outer_ldpc_ready(outer_ldpc_ready),
      .ldpc_outer_data (ldpc_outer_data)
  );

  // Only the enable is used
  logic unused_cfg;

  assign unused_cfg = ^{cfg_rx.auto_mode, cfg_rx.hdr_auto, cfg_rx.hdr_forced, cfg_rx.two_iter,
                        cfg_rx.mode};

endmodule
