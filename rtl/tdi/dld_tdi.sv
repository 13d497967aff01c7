// ============================================================================
// dld_tdi.sv : convolutional time deinterleaver in DRAM
// ============================================================================

module dld_tdi
  import dld_pkg::*;
  import dld_tdi_pkg::*;
#(
    parameter bit          SMALL        = 1'b0,
    parameter int unsigned AXI_ID_W     = 4,
    parameter int unsigned BRANCH_COUNT = BRANCHES,
    parameter int unsigned FRAME_LEN    = DATA_LEN,
    parameter int unsigned BURST_BEATS  = 4,
    parameter int unsigned M_MAX        = SMALL ? TDI_M_SMALL : TDI_M_MAX
) (
    input logic         clk,
    input logic         rst_n,
    input dld_cfg_rx_t  cfg_rx,
    input dld_cfg_tdi_t cfg_tdi,

    // Symbols from the frequency deinterleaver
    input  logic        fdi_tdi_valid,
    output logic        tdi_fdi_ready,
    input  dld_eq_tdi_t fdi_tdi_data,

    // Symbols to the demapper
    output logic           tdi_demap_valid,
    input  logic           demap_tdi_ready,
    output dld_tdi_demap_t tdi_demap_data,

    // AXI4 master, write address
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,

    // AXI4 master, write data
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,

    // AXI4 master, write response
    input  logic [AXI_ID_W-1:0] m_axi_bid,
    input  logic [         1:0] m_axi_bresp,
    input  logic                m_axi_bvalid,
    output logic                m_axi_bready,

    // AXI4 master, read address
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,

    // AXI4 master, read data
    input  logic [  AXI_ID_W-1:0] m_axi_rid,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready,

    // Control
    output dld_tdi_evt_t    tdi_ctrl_evt,
    output dld_tdi_status_t tdi_ctrl_status,
    output logic            tdi_ctrl_idle
);

  localparam int unsigned BURST_WORDS = BURST_BEATS * BEAT_WORDS;
  localparam int unsigned WORD_PTR_W = $clog2(2 * BURST_WORDS);
  localparam int unsigned BRANCH_W = $clog2(BRANCH_COUNT);
  localparam int unsigned BEAT_W = $clog2(BURST_BEATS);
  localparam int unsigned ROW_W = BRANCH_W + 1 + BEAT_W;
  localparam int unsigned BUF_ROWS = BRANCH_COUNT * 2 * BURST_BEATS;
  localparam int unsigned DEPTH_W = $clog2((BRANCH_COUNT - 1) * M_MAX + 1);
  localparam int unsigned POS_W = $clog2(FRAME_LEN);
  localparam int unsigned LANE_W = $clog2(BEAT_WORDS);
  localparam int unsigned RING_W = $clog2(ring_bursts(0, BRANCH_COUNT, M_MAX, BURST_WORDS) + 1);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_FIFO_DEPTH + 1);
  localparam int unsigned DRAIN_TICK_W = TICK_W + 3;

  typedef logic signed [DEPTH_W:0] ahead_t;

  typedef struct packed {
    logic [MODEQ_FRAME_W-1:0] frame;
    dld_data_mode_t           mode;
  } modeq_entry_t;

  // ==========================================================================
  // Branch state
  // ==========================================================================
  logic                                              visit_valid;
  logic                                              clear;
  logic                                              wr_commit_valid;
  logic           [    BRANCH_W-1:0]                 wr_commit_branch;
  logic                                              wr_commit_slot;
  logic                                              wr_ok_valid;
  logic           [    BRANCH_W-1:0]                 wr_ok_branch;
  logic                                              wr_ok_slot;
  logic                                              rd_commit_valid;
  logic           [    BRANCH_W-1:0]                 rd_commit_branch;
  logic                                              rd_done_valid;
  logic           [    BRANCH_W-1:0]                 rd_done_branch;
  logic                                              rd_done_slot;
  logic                                              rd_done_erase;
  logic           [BRANCH_COUNT-1:0][WORD_PTR_W-1:0] branch_wr_word;
  logic           [BRANCH_COUNT-1:0][WORD_PTR_W-1:0] branch_rd_word;
  dld_tdi_wslot_e [BRANCH_COUNT-1:0][           1:0] branch_wslot;
  logic           [BRANCH_COUNT-1:0]                 branch_head;
  logic           [BRANCH_COUNT-1:0][    RING_W-1:0] branch_wr_ring;
  logic           [BRANCH_COUNT-1:0][    RING_W-1:0] branch_rd_ring;
  logic           [BRANCH_COUNT-1:0]                 branch_ok_any;
  logic           [BRANCH_COUNT-1:0][           1:0] branch_rb_used;
  logic           [BRANCH_COUNT-1:0]                 branch_rb_next;
  logic           [BRANCH_COUNT-1:0][           1:0] branch_rb_avail;
  logic           [BRANCH_COUNT-1:0][           1:0] branch_rb_erase;

  // Current visit, decided one cycle ahead
  logic           [    BRANCH_W-1:0]                 cur_branch;
  logic           [     DEPTH_W-1:0]                 cur_round;
  ahead_t                                            cur_ahead;
  logic           [     DEPTH_W-1:0]                 cur_depth;
  logic           [       POS_W-1:0]                 cur_pos;
  logic                                              cur_filled;
  logic                                              cur_first;
  logic                                              pre_ok;
  logic                                              pre_write;
  logic                                              pre_local;
  dld_tdi_src_e                                      pre_src;
  logic           [       ROW_W-1:0]                 pre_wr_row;
  logic           [      LANE_W-1:0]                 pre_wr_lane;
  logic           [       ROW_W-1:0]                 pre_rd_row;
  logic           [      LANE_W-1:0]                 pre_rd_lane;
  logic                                              pre_erase;

  dld_tdi_branches #(
      .BRANCH_COUNT(BRANCH_COUNT),
      .BURST_BEATS (BURST_BEATS),
      .M_MAX       (M_MAX)
  ) u_branches (
      .clk             (clk),
      .rst_n           (rst_n),
      .clear           (clear),
      .visit_valid     (visit_valid),
      .visit_branch    (cur_branch),
      .visit_write     (pre_write),
      .visit_local     (pre_local),
      .visit_read      (pre_src == SRC_RBUF),
      .wr_commit_valid (wr_commit_valid),
      .wr_commit_branch(wr_commit_branch),
      .wr_commit_slot  (wr_commit_slot),
      .wr_ok_valid     (wr_ok_valid),
      .wr_ok_branch    (wr_ok_branch),
      .wr_ok_slot      (wr_ok_slot),
      .rd_commit_valid (rd_commit_valid),
      .rd_commit_branch(rd_commit_branch),
      .rd_done_valid   (rd_done_valid),
      .rd_done_branch  (rd_done_branch),
      .rd_done_slot    (rd_done_slot),
      .rd_done_erase   (rd_done_erase),
      .branch_wr_word  (branch_wr_word),
      .branch_rd_word  (branch_rd_word),
      .branch_wslot    (branch_wslot),
      .branch_head     (branch_head),
      .branch_wr_ring  (branch_wr_ring),
      .branch_rd_ring  (branch_rd_ring),
      .branch_ok_any   (branch_ok_any),
      .branch_rb_used  (branch_rb_used),
      .branch_rb_next  (branch_rb_next),
      .branch_rb_avail (branch_rb_avail),
      .branch_rb_erase (branch_rb_erase)
  );

  // ==========================================================================
  // Control state
  // ==========================================================================
  dld_tdi_state_e              state;
  logic                        active;
  logic                        draining;
  logic                        drain_done;
  logic                        run_fail;
  logic                        restart;
  logic                        timeout_fire;
  logic                        wr_fatal;
  logic                        wr_error;
  logic                        hung;
  logic                        drain_expired;
  logic                        wr_issue;
  logic                        wr_response;
  logic                        wr_pending;
  logic                        wr_quiet;
  logic                        rd_error;
  logic                        rd_issue;
  logic                        rd_response;
  logic                        rd_pending;
  logic                        rd_quiet;
  logic                        modeq_overflow;
  logic                        sync_start;
  logic                        s1_valid;
  logic                        s2_valid;
  logic                        s1_write;
  logic           [ ROW_W-1:0] s1_wr_row;
  logic           [LANE_W-1:0] s1_wr_lane;
  dld_sym_t                    s1_sym;
  dld_tdi_src_e                s1_src;
  logic           [ ROW_W-1:0] s1_rd_row;
  logic           [LANE_W-1:0] s1_rd_lane;
  logic                        s1_erase;
  dld_tdi_src_e                s2_src;
  logic           [LANE_W-1:0] s2_lane;
  logic                        s2_erase;
  dld_sym_t                    s2_sym;


  assign active     = (state == ST_SYNC) || (state == ST_ARM) || (state == ST_RUN);
  assign draining   = (state == ST_DRAIN);
  assign restart    = active && (run_fail || wr_fatal || timeout_fire);

  assign drain_done = draining && wr_quiet && rd_quiet && !s1_valid && !s2_valid;
  assign clear      = drain_done;
  assign hung       = draining && !drain_done && drain_expired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (cfg_rx.rx_enable) begin
            state <= ST_SYNC;
          end
        end
        ST_SYNC, ST_ARM, ST_RUN: begin
          if (!cfg_rx.rx_enable || restart) begin
            state <= ST_DRAIN;
          end else if (state == ST_SYNC && sync_start) begin
            state <= ST_ARM;
          end else if (state == ST_ARM) begin
            state <= ST_RUN;
          end
        end
        ST_DRAIN: begin
          if (drain_done) begin
            state <= cfg_rx.rx_enable ? ST_SYNC : ST_IDLE;
          end else if (drain_expired) begin
            state <= ST_HUNG;
          end
        end
        // A DRAM that holds back responses past the drain limit leaves the
        // unit here until reset, because its open transactions cannot be
        // closed from this side of the port.
        ST_HUNG: begin
          state <= ST_HUNG;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Interleaver depth
  // ==========================================================================
  logic [TDI_M_W-1:0] m_value;
  logic [DEPTH_W-1:0] m51_value;
  logic               m_changed;

  if (SMALL) begin : g_fixed_m
    // The small build runs M = 240 only, whatever the mode register says
    assign m_value   = TDI_M_W'(M_MAX);
    assign m51_value = DEPTH_W'((BRANCH_COUNT - 1) * M_MAX);
    assign m_changed = 1'b0;
  end else begin : g_var_m
    logic [TDI_M_W-1:0] m_reg;
    logic [TDI_M_W-1:0] m_field;
    logic [TDI_M_W-1:0] in_m;

    assign m_field = cfg_rx.mode.tdi_m;
    assign in_m      = (m_field == '0) ? TDI_M_W'(1) :
                       (m_field > TDI_M_W'(M_MAX)) ? TDI_M_W'(M_MAX) : m_field;
    assign m_value = m_reg;
    assign m51_value = DEPTH_W'(m_reg) * DEPTH_W'(BRANCH_COUNT - 1);
    assign m_changed = (in_m != m_reg);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        m_reg <= TDI_M_W'(1);
      end else if (sync_start) begin
        m_reg <= in_m;
      end
    end
  end

  // ==========================================================================
  // Input checks
  // ==========================================================================
  dld_carrier_e                   carrier_reg;
  dld_data_mode_t                 last_mode;
  logic                           misaligned;
  logic                           mode_restart;
  logic                           disc_restart;
  logic                           mode_new;
  logic                           modeq_full;
  logic                           modeq_push;
  logic                           accept;
  logic           [OUT_CNT_W-1:0] out_count;
  logic                           out_credit;
  logic                           s1_out;
  logic                           s2_out;

  assign misaligned = fdi_tdi_data.frame_start != (cur_pos == '0);
  assign mode_restart   = fdi_tdi_data.frame_start &&
                          (m_changed || (fdi_tdi_data.mode.carrier != carrier_reg));
  assign disc_restart = fdi_tdi_data.disc && !cur_first;
  assign mode_new = fdi_tdi_data.frame_start && (fdi_tdi_data.mode != last_mode);
  assign modeq_overflow = (state == ST_RUN) && fdi_tdi_valid && !misaligned && !mode_restart &&
                          !disc_restart && mode_new && modeq_full;
  assign run_fail       = (state == ST_RUN) && fdi_tdi_valid &&
                          (misaligned || mode_restart || disc_restart || modeq_full && mode_new);

  assign sync_start = (state == ST_SYNC) && cfg_rx.rx_enable && fdi_tdi_valid &&
                      fdi_tdi_data.frame_start;

  assign s1_out = s1_valid && (s1_src != SRC_NONE);
  assign s2_out = s2_valid;
  assign out_credit = (out_count + OUT_CNT_W'(s1_out) + OUT_CNT_W'(s2_out)) <
                      OUT_CNT_W'(OUT_FIFO_DEPTH);

  // Symbols before the first frame start are taken and dropped. The frame
  // start itself waits one cycle in ST_ARM and is then the first visit.
  always_comb begin
    unique case (state)
      ST_SYNC: tdi_fdi_ready = cfg_rx.rx_enable && !fdi_tdi_data.frame_start;
      ST_RUN:  tdi_fdi_ready = cfg_rx.rx_enable && pre_ok && out_credit && !run_fail;
      default: tdi_fdi_ready = 1'b0;
    endcase
  end

  assign accept      = fdi_tdi_valid && tdi_fdi_ready && (state == ST_RUN);
  assign visit_valid = accept;
  assign modeq_push  = accept && mode_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_reg <= CARRIER_MULTI;
      last_mode   <= '0;
    end else if (sync_start) begin
      carrier_reg <= fdi_tdi_data.mode.carrier;
      last_mode   <= fdi_tdi_data.mode;
    end else if (modeq_push) begin
      last_mode <= fdi_tdi_data.mode;
    end
  end

  // ==========================================================================
  // Visit counters
  // ==========================================================================
  logic   [BRANCH_W-1:0] next_branch;
  logic   [ DEPTH_W-1:0] next_round;
  ahead_t                next_ahead;
  logic   [ DEPTH_W-1:0] next_depth;
  logic                  next_filled;
  logic                  last_branch;

  assign last_branch = (cur_branch == BRANCH_W'(BRANCH_COUNT - 1));

  always_comb begin
    next_branch = cur_branch;
    next_round  = cur_round;
    next_ahead  = cur_ahead;
    next_depth  = cur_depth;
    next_filled = cur_filled;
    if (accept) begin
      if (last_branch) begin
        next_branch = '0;
        next_round  = cur_filled ? cur_round : cur_round + 1'b1;
        next_ahead  = ahead_t'(next_round);
        next_depth  = m51_value;
        next_filled = cur_filled || (cur_round + 1'b1 == m51_value);
      end else begin
        next_branch = cur_branch + 1'b1;
        next_ahead  = cur_ahead - ahead_t'(m_value);
        next_depth  = cur_depth - DEPTH_W'(m_value);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      cur_branch <= '0;
      cur_round  <= '0;
      cur_ahead  <= '0;
      cur_depth  <= '0;
      cur_filled <= 1'b0;
      cur_first  <= 1'b0;
      cur_pos    <= '0;
    end else if (state == ST_ARM) begin
      cur_branch <= '0;
      cur_round  <= '0;
      cur_ahead  <= '0;
      cur_depth  <= m51_value;
      cur_filled <= 1'b0;
      cur_first  <= 1'b1;
      cur_pos    <= '0;
    end else if (accept) begin
      cur_branch <= next_branch;
      cur_round  <= next_round;
      cur_ahead  <= next_ahead;
      cur_depth  <= next_depth;
      cur_filled <= next_filled;
      cur_first  <= 1'b0;
      cur_pos    <= (cur_pos == POS_W'(FRAME_LEN - 1)) ? '0 : cur_pos + 1'b1;
    end
  end

  // ==========================================================================
  // Next visit: buffer positions and whether it can complete
  // ==========================================================================
  logic         [WORD_PTR_W-1:0] nx_wr_word;
  logic         [WORD_PTR_W-1:0] nx_rd_word;
  logic         [WORD_PTR_W-1:0] nx_local_word;
  logic                          nx_write;
  logic                          nx_local;
  logic                          nx_bypass;
  logic                          nx_wr_ok;
  logic                          nx_rd_ok;
  dld_tdi_src_e                  nx_src;

  assign nx_wr_word = branch_wr_word[next_branch];
  assign nx_rd_word = branch_rd_word[next_branch];
  assign nx_local_word = nx_wr_word - next_depth[WORD_PTR_W-1:0];
  assign nx_write = !next_ahead[DEPTH_W];
  assign nx_local = (next_depth <= DEPTH_W'(BURST_WORDS));
  assign nx_bypass = (next_depth == '0);

  assign nx_wr_ok = !nx_write || nx_local || (nx_wr_word[WORD_PTR_W-2:0] != '0) ||
                    (branch_wslot[next_branch][nx_wr_word[WORD_PTR_W-1]] == WSLOT_FREE);
  assign nx_rd_ok = !next_filled || nx_local ||
                    branch_rb_avail[next_branch][nx_rd_word[WORD_PTR_W-1]];

  always_comb begin
    if (!next_filled) begin
      nx_src = SRC_NONE;
    end else if (nx_bypass) begin
      nx_src = SRC_BYPASS;
    end else if (nx_local) begin
      nx_src = SRC_WBUF;
    end else begin
      nx_src = SRC_RBUF;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      pre_ok      <= 1'b0;
      pre_write   <= 1'b0;
      pre_local   <= 1'b0;
      pre_src     <= SRC_NONE;
      pre_wr_row  <= '0;
      pre_wr_lane <= '0;
      pre_rd_row  <= '0;
      pre_rd_lane <= '0;
      pre_erase   <= 1'b0;
    end else if (state == ST_ARM) begin
      // Branch 0 of a fresh fill always writes and never reads
      pre_ok      <= 1'b1;
      pre_write   <= 1'b1;
      pre_local   <= (m51_value <= DEPTH_W'(BURST_WORDS));
      pre_src     <= SRC_NONE;
      pre_wr_row  <= '0;
      pre_wr_lane <= '0;
      pre_rd_row  <= '0;
      pre_rd_lane <= '0;
      pre_erase   <= 1'b0;
    end else begin
      pre_ok      <= nx_wr_ok && nx_rd_ok;
      pre_write   <= nx_write;
      pre_local   <= nx_local;
      pre_src     <= nx_src;
      pre_wr_row  <= {next_branch, nx_wr_word[WORD_PTR_W-1:LANE_W]};
      pre_wr_lane <= nx_wr_word[LANE_W-1:0];
      if (nx_local) begin
        pre_rd_row  <= {next_branch, nx_local_word[WORD_PTR_W-1:LANE_W]};
        pre_rd_lane <= nx_local_word[LANE_W-1:0];
      end else begin
        pre_rd_row  <= {next_branch, nx_rd_word[WORD_PTR_W-1:LANE_W]};
        pre_rd_lane <= nx_rd_word[LANE_W-1:0];
      end
      pre_erase <= branch_rb_erase[next_branch][nx_rd_word[WORD_PTR_W-1]];
    end
  end

  // ==========================================================================
  // Visit pipeline
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s1_valid <= 1'b0;
      s2_valid <= 1'b0;
    end else begin
      s1_valid <= accept;
      s2_valid <= s1_out;
    end
  end

  always_ff @(posedge clk) begin
    if (accept) begin
      s1_write   <= pre_write;
      s1_wr_row  <= pre_wr_row;
      s1_wr_lane <= pre_wr_lane;
      s1_sym     <= fdi_tdi_data.sym;
      s1_src     <= pre_src;
      s1_rd_row  <= pre_rd_row;
      s1_rd_lane <= pre_rd_lane;
      s1_erase   <= pre_erase;
    end
    if (s1_out) begin
      s2_src   <= s1_src;
      s2_lane  <= s1_rd_lane;
      s2_erase <= s1_erase;
      s2_sym   <= s1_sym;
    end
  end

  // ==========================================================================
  // Write and read buffers
  // ==========================================================================
  logic                  visit_wbuf_busy;
  logic                  fetch_wbuf_en;
  logic [     ROW_W-1:0] fetch_wbuf_row;
  logic [AXI_DATA_W-1:0] wbuf_rd_data;
  logic                  rbuf_wr_en;
  logic [     ROW_W-1:0] rbuf_wr_row;
  logic [AXI_DATA_W-1:0] rbuf_wr_data;
  logic [AXI_DATA_W-1:0] rbuf_rd_data;

  assign visit_wbuf_busy = s1_valid && (s1_src == SRC_WBUF);

  // One RAM per word lane, because the wrappers have no write mask
  for (genvar lane = 0; lane < BEAT_WORDS; lane++) begin : g_wbuf
    dld_ram_1r1w #(
        .WORDS(BUF_ROWS),
        .WIDTH($bits(dld_sym_t))
    ) u_wbuf (
        .clk    (clk),
        .wr_en  (s1_valid && s1_write && (s1_wr_lane == LANE_W'(lane))),
        .wr_addr(s1_wr_row),
        .wr_data(s1_sym),
        .rd_en  (visit_wbuf_busy || fetch_wbuf_en),
        .rd_addr(visit_wbuf_busy ? s1_rd_row : fetch_wbuf_row),
        .rd_data(wbuf_rd_data[lane*$bits(dld_sym_t)+:$bits(dld_sym_t)])
    );
  end

  dld_ram_1r1w #(
      .WORDS(BUF_ROWS),
      .WIDTH(AXI_DATA_W)
  ) u_rbuf (
      .clk    (clk),
      .wr_en  (rbuf_wr_en),
      .wr_addr(rbuf_wr_row),
      .wr_data(rbuf_wr_data),
      .rd_en  (s1_valid && (s1_src == SRC_RBUF)),
      .rd_addr(s1_rd_row),
      .rd_data(rbuf_rd_data)
  );

  // ==========================================================================
  // DRAM traffic
  // ==========================================================================
  dld_tdi_wr #(
      .BRANCH_COUNT(BRANCH_COUNT),
      .BURST_BEATS (BURST_BEATS),
      .M_MAX       (M_MAX),
      .AXI_ID_W    (AXI_ID_W)
  ) u_wr (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_enable    (active),
      .drain           (draining || (state == ST_HUNG)),
      .cfg_dram_base   (cfg_tdi.dram_base),
      .cfg_wr_retries  (cfg_tdi.wr_retries),
      .branch_wslot    (branch_wslot),
      .branch_head     (branch_head),
      .branch_wr_ring  (branch_wr_ring),
      .wr_commit_valid (wr_commit_valid),
      .wr_commit_branch(wr_commit_branch),
      .wr_commit_slot  (wr_commit_slot),
      .wr_ok_valid     (wr_ok_valid),
      .wr_ok_branch    (wr_ok_branch),
      .wr_ok_slot      (wr_ok_slot),
      .visit_wbuf_busy (visit_wbuf_busy),
      .fetch_wbuf_en   (fetch_wbuf_en),
      .fetch_wbuf_row  (fetch_wbuf_row),
      .wbuf_fetch_data (wbuf_rd_data),
      .wr_error        (wr_error),
      .wr_fatal        (wr_fatal),
      .wr_issue        (wr_issue),
      .wr_response     (wr_response),
      .wr_pending      (wr_pending),
      .wr_quiet        (wr_quiet),
      .m_axi_awid      (m_axi_awid),
      .m_axi_awaddr    (m_axi_awaddr),
      .m_axi_awlen     (m_axi_awlen),
      .m_axi_awsize    (m_axi_awsize),
      .m_axi_awburst   (m_axi_awburst),
      .m_axi_awlock    (m_axi_awlock),
      .m_axi_awcache   (m_axi_awcache),
      .m_axi_awprot    (m_axi_awprot),
      .m_axi_awqos     (m_axi_awqos),
      .m_axi_awvalid   (m_axi_awvalid),
      .m_axi_awready   (m_axi_awready),
      .m_axi_wdata     (m_axi_wdata),
      .m_axi_wstrb     (m_axi_wstrb),
      .m_axi_wlast     (m_axi_wlast),
      .m_axi_wvalid    (m_axi_wvalid),
      .m_axi_wready    (m_axi_wready),
      .m_axi_bresp     (m_axi_bresp),
      .m_axi_bvalid    (m_axi_bvalid),
      .m_axi_bready    (m_axi_bready)
  );

  dld_tdi_rd #(
      .BRANCH_COUNT(BRANCH_COUNT),
      .BURST_BEATS (BURST_BEATS),
      .M_MAX       (M_MAX),
      .AXI_ID_W    (AXI_ID_W)
  ) u_rd (
      .clk             (clk),
      .rst_n           (rst_n),
      .issue_enable    (active),
      .drain           (draining || (state == ST_HUNG)),
      .cfg_dram_base   (cfg_tdi.dram_base),
      .cfg_rd_retries  (cfg_tdi.rd_retries),
      .branch_ok_any   (branch_ok_any),
      .branch_rb_used  (branch_rb_used),
      .branch_rb_next  (branch_rb_next),
      .branch_rd_ring  (branch_rd_ring),
      .rd_commit_valid (rd_commit_valid),
      .rd_commit_branch(rd_commit_branch),
      .rd_done_valid   (rd_done_valid),
      .rd_done_branch  (rd_done_branch),
      .rd_done_slot    (rd_done_slot),
      .rd_done_erase   (rd_done_erase),
      .rbuf_wr_en      (rbuf_wr_en),
      .rbuf_wr_row     (rbuf_wr_row),
      .rbuf_wr_data    (rbuf_wr_data),
      .rd_error        (rd_error),
      .rd_issue        (rd_issue),
      .rd_response     (rd_response),
      .rd_pending      (rd_pending),
      .rd_quiet        (rd_quiet),
      .m_axi_arid      (m_axi_arid),
      .m_axi_araddr    (m_axi_araddr),
      .m_axi_arlen     (m_axi_arlen),
      .m_axi_arsize    (m_axi_arsize),
      .m_axi_arburst   (m_axi_arburst),
      .m_axi_arlock    (m_axi_arlock),
      .m_axi_arcache   (m_axi_arcache),
      .m_axi_arprot    (m_axi_arprot),
      .m_axi_arqos     (m_axi_arqos),
      .m_axi_arvalid   (m_axi_arvalid),
      .m_axi_arready   (m_axi_arready),
      .m_axi_rdata     (m_axi_rdata),
      .m_axi_rresp     (m_axi_rresp),
      .m_axi_rlast     (m_axi_rlast),
      .m_axi_rvalid    (m_axi_rvalid),
      .m_axi_rready    (m_axi_rready)
  );

  // ==========================================================================
  // Response timeout and drain limit
  // ==========================================================================
  logic [$clog2(TICK_CYCLES)-1:0] tick_div;
  logic [         TICK_W-1:0] tick_count;
  logic                       tick;
  logic [   DRAIN_TICK_W-1:0] drain_limit;
  logic [   DRAIN_TICK_W-1:0] drain_ticks;
  logic                       wr_expired;
  logic                       rd_expired;

  assign tick = (tick_div == '1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_div   <= '0;
      tick_count <= '0;
    end else begin
      tick_div <= tick_div + 1'b1;
      if (tick) begin
        tick_count <= tick_count + 1'b1;
      end
    end
  end

  dld_tdi_age u_wr_age (
      .clk       (clk),
      .rst_n     (rst_n),
      .tick_count(tick_count),
      .limit     (cfg_tdi.timeout),
      .issue     (wr_issue),
      .response  (wr_response),
      .expired   (wr_expired)
  );

  dld_tdi_age u_rd_age (
      .clk       (clk),
      .rst_n     (rst_n),
      .tick_count(tick_count),
      .limit     (cfg_tdi.timeout),
      .issue     (rd_issue),
      .response  (rd_response),
      .expired   (rd_expired)
  );

  assign timeout_fire = active && (wr_expired || rd_expired);

  // The ages replace the outstanding flags of both directions
  logic unused_pending;

  assign unused_pending = ^{wr_pending, rd_pending};

  // A drain is given 16 timeouts, because a DRAM that stalled once often
  // answers its whole queue late, and the longest limit when the check is off.
  assign drain_limit   = (cfg_tdi.timeout == '0) ? '1 : {cfg_tdi.timeout, 4'd0};
  assign drain_expired = (drain_ticks >= drain_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_ticks <= '0;
    end else if (!draining) begin
      drain_ticks <= '0;
    end else if (tick && !drain_expired) begin
      drain_ticks <= drain_ticks + 1'b1;
    end
  end

  // ==========================================================================
  // Mode changes in flight
  // ==========================================================================
  logic         [        MODEQ_FRAME_W-1:0] in_frame;
  logic         [        MODEQ_FRAME_W-1:0] out_frame;
  logic                                     modeq_valid;
  modeq_entry_t                             modeq_head;
  logic                                     modeq_pop;
  logic                                     modeq_in_ready;
  logic         [$clog2(MODEQ_DEPTH+1)-1:0] modeq_count;

  assign modeq_full = (modeq_count == ($clog2(MODEQ_DEPTH + 1))'(MODEQ_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= '0;
    end else if (state == ST_ARM) begin
      in_frame <= '1;
    end else if (accept && fdi_tdi_data.frame_start) begin
      in_frame <= in_frame + 1'b1;
    end
  end

  dld_fifo #(
      .WIDTH($bits(modeq_entry_t)),
      .DEPTH(MODEQ_DEPTH)
  ) u_modeq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (modeq_push),
      .in_ready (modeq_in_ready),
      .in_data  ({in_frame + 1'b1, fdi_tdi_data.mode}),
      .out_valid(modeq_valid),
      .out_ready(modeq_pop),
      .out_data (modeq_head),
      .count    (modeq_count)
  );

  // ==========================================================================
  // Output tagging
  // ==========================================================================
  logic           [POS_W-1:0] out_pos;
  dld_data_mode_t             out_mode;
  logic                       out_disc;
  logic                       out_start;
  logic                       out_switch;
  dld_tdi_demap_t             out_word;
  dld_sym_t                   s2_read;
  logic                       out_in_ready;

  assign out_start  = (out_pos == '0);
  assign out_switch = out_start && modeq_valid && (modeq_head.frame == out_frame);
  assign modeq_pop  = s2_valid && out_switch;

  always_comb begin
    unique case (s2_src)
      SRC_BYPASS: s2_read = s2_sym;
      SRC_WBUF: s2_read = wbuf_rd_data[s2_lane*$bits(dld_sym_t)+:$bits(dld_sym_t)];
      default: s2_read = s2_erase ? '0 : rbuf_rd_data[s2_lane*$bits(dld_sym_t)+:$bits(dld_sym_t)];
    endcase
  end

  assign out_word = '{
          sym: s2_read,
          frame_start: out_start,
          mode: out_switch ? modeq_head.mode : out_mode,
          disc: out_disc
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pos   <= '0;
      out_frame <= '0;
      out_mode  <= '0;
      out_disc  <= 1'b1;
    end else if (state == ST_ARM) begin
      out_pos   <= '0;
      out_frame <= '0;
      out_mode  <= last_mode;
      out_disc  <= 1'b1;
    end else if (s2_valid) begin
      out_pos  <= (out_pos == POS_W'(FRAME_LEN - 1)) ? '0 : out_pos + 1'b1;
      out_mode <= out_word.mode;
      out_disc <= 1'b0;
      if (out_pos == POS_W'(FRAME_LEN - 1)) begin
        out_frame <= out_frame + 1'b1;
      end
    end
  end

  dld_fifo #(
      .WIDTH($bits(dld_tdi_demap_t)),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (s2_valid),
      .in_ready (out_in_ready),
      .in_data  (out_word),
      .out_valid(tdi_demap_valid),
      .out_ready(demap_tdi_ready),
      .out_data (tdi_demap_data),
      .count    (out_count)
  );

  // ==========================================================================
  // Events and status
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tdi_ctrl_evt <= '0;
    end else begin
      tdi_ctrl_evt <= '{
          axi_wr_err: wr_error,
          axi_rd_err: rd_error,
          axi_timeout: timeout_fire,
          axi_hung: hung,
          restart: restart,
          modeq_overflow: modeq_overflow
      };
    end
  end

  assign tdi_ctrl_idle   = (state == ST_IDLE);
  assign tdi_ctrl_status = '{
          hung: (state == ST_HUNG),
          idle: tdi_ctrl_idle,
          filled: (state == ST_RUN) && cur_filled
      };

endmodule
