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
    parameter int unsigned M_MAX        = SMALL ? TDI_M_SMALL : TDI_M_MAX,
    parameter int unsigned LOCAL_MAX    = (SMALL ? 2 : 4) * BURST_BEATS * BEAT_WORDS - 1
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
  localparam int unsigned DEPTH_W = $clog2((BRANCH_COUNT - 1) * M_MAX + 1);
  localparam int unsigned POS_W = $clog2(FRAME_LEN);
  localparam int unsigned LANE_W = $clog2(BEAT_WORDS);
  localparam int unsigned RING_W = $clog2(ring_bursts(0, BRANCH_COUNT, M_MAX, BURST_WORDS) + 1);
  localparam int unsigned OUT_CNT_W = $clog2(OUT_FIFO_DEPTH + 1);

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
  logic           [BRANCH_COUNT-1:0]                 branch_wr_half;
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
  logic           [       POS_W-1:0]                 cur_pos;
  logic                                              cur_filled;
  logic                                              cur_first;
  logic                                              pre_ok;
  logic                                              pre_write;
  logic                                              pre_local;
  logic                                              pre_wr_rbuf;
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
      .visit_read      ((pre_src == SRC_RBUF) && !pre_local),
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
      .branch_wr_half  (branch_wr_half),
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
  // Control state and input checks
  // ==========================================================================
  dld_tdi_state_e                 state;
  logic                           active;
  logic                           draining;
  logic                           restart;
  logic                           leaving;
  logic                           timeout_fire;
  logic                           wr_fatal;
  logic                           wr_error;
  logic                           hung;
  logic                           drain_expired;
  logic                           wr_issue;
  logic                           wr_response;
  logic                           wr_pending;
  logic                           wr_quiet;
  logic                           rd_error;
  logic                           rd_issue;
  logic                           rd_response;
  logic                           rd_pending;
  logic                           rd_quiet;
  logic                           modeq_overflow;
  logic                           modeq_full;
  logic                           modeq_push;
  logic                           accept;
  dld_data_mode_t                 last_mode;
  logic           [TDI_M_W-1:0]   m_value;
  logic           [DEPTH_W-1:0]   m51_value;
  logic           [OUT_CNT_W-1:0] out_count;
  logic                           out_credit;
  logic                           s1_out;
  logic                           s2_out;
  logic                           s1_valid;
  logic                           s2_valid;

  logic                s1_write;
  logic                s1_wr_rbuf;
  logic [   ROW_W-1:0] s1_wr_row;
  logic [  LANE_W-1:0] s1_wr_lane;
  dld_sym_t            s1_sym;
  dld_tdi_src_e        s1_src;
  logic [   ROW_W-1:0] s1_rd_row;
  logic [  LANE_W-1:0] s1_rd_lane;
  logic                s1_erase;
  dld_tdi_src_e        s2_src;
  logic [  LANE_W-1:0] s2_lane;
  logic                s2_erase;
  dld_sym_t            s2_sym;

  assign s1_out = s1_valid && (s1_src != SRC_NONE);
  assign s2_out = s2_valid;
  assign out_credit = (out_count + OUT_CNT_W'(s1_out) + OUT_CNT_W'(s2_out)) <
                      OUT_CNT_W'(OUT_FIFO_DEPTH);

  dld_tdi_ctrl #(
      .SMALL       (SMALL),
      .BRANCH_COUNT(BRANCH_COUNT),
      .FRAME_LEN   (FRAME_LEN),
      .M_MAX       (M_MAX)
  ) u_ctrl (
      .clk           (clk),
      .rst_n         (rst_n),
      .rx_enable     (cfg_rx.rx_enable),
      .fdi_tdi_valid (fdi_tdi_valid),
      .tdi_fdi_ready (tdi_fdi_ready),
      .in_frame_start(fdi_tdi_data.frame_start),
      .in_disc       (fdi_tdi_data.disc),
      .in_mode       (fdi_tdi_data.mode),
      .cur_pos       (cur_pos),
      .cur_first     (cur_first),
      .pre_ok        (pre_ok),
      .out_credit    (out_credit),
      .pipe_busy     (s1_valid || s2_valid),
      .wr_fatal      (wr_fatal),
      .timeout_fire  (timeout_fire),
      .wr_quiet      (wr_quiet),
      .rd_quiet      (rd_quiet),
      .drain_expired (drain_expired),
      .modeq_full    (modeq_full),
      .state         (state),
      .active        (active),
      .draining      (draining),
      .restart       (restart),
      .leaving       (leaving),
      .clear         (clear),
      .hung          (hung),
      .accept        (accept),
      .modeq_push    (modeq_push),
      .modeq_overflow(modeq_overflow),
      .last_mode     (last_mode),
      .m_value       (m_value),
      .m51_value     (m51_value)
  );

  assign visit_valid = accept;

  // ==========================================================================
  // Visit counters and next visit
  // ==========================================================================
  dld_tdi_visit #(
      .BRANCH_COUNT(BRANCH_COUNT),
      .FRAME_LEN   (FRAME_LEN),
      .BURST_BEATS (BURST_BEATS),
      .M_MAX       (M_MAX),
      .LOCAL_MAX   (LOCAL_MAX)
  ) u_visit (
      .clk            (clk),
      .rst_n          (rst_n),
      .arm            (state == ST_ARM),
      .accept         (accept),
      .m_value        (m_value),
      .m51_value      (m51_value),
      .branch_wr_word (branch_wr_word),
      .branch_wr_half (branch_wr_half),
      .branch_rd_word (branch_rd_word),
      .branch_wslot   (branch_wslot),
      .branch_rb_avail(branch_rb_avail),
      .branch_rb_erase(branch_rb_erase),
      .cur_branch     (cur_branch),
      .cur_pos        (cur_pos),
      .cur_filled     (cur_filled),
      .cur_first      (cur_first),
      .pre_ok         (pre_ok),
      .pre_write      (pre_write),
      .pre_local      (pre_local),
      .pre_wr_rbuf    (pre_wr_rbuf),
      .pre_src        (pre_src),
      .pre_wr_row     (pre_wr_row),
      .pre_wr_lane    (pre_wr_lane),
      .pre_rd_row     (pre_rd_row),
      .pre_rd_lane    (pre_rd_lane),
      .pre_erase      (pre_erase)
  );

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
      s1_wr_rbuf <= pre_wr_rbuf;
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
  logic                  visit_rbuf_write;
  logic                  fetch_wbuf_en;
  logic [     ROW_W-1:0] fetch_wbuf_row;
  logic [AXI_DATA_W-1:0] wbuf_rd_data;
  logic                  rbuf_wr_en;
  logic [     ROW_W-1:0] rbuf_wr_row;
  logic [AXI_DATA_W-1:0] rbuf_wr_data;
  logic [AXI_DATA_W-1:0] rbuf_rd_data;

  dld_tdi_buf #(
      .BRANCH_COUNT(BRANCH_COUNT),
      .BURST_BEATS (BURST_BEATS)
  ) u_buf (
      .clk             (clk),
      .s1_valid        (s1_valid),
      .s1_write        (s1_write),
      .s1_wr_rbuf      (s1_wr_rbuf),
      .s1_wr_row       (s1_wr_row),
      .s1_wr_lane      (s1_wr_lane),
      .s1_sym          (s1_sym),
      .s1_src          (s1_src),
      .s1_rd_row       (s1_rd_row),
      .fetch_wbuf_en   (fetch_wbuf_en),
      .fetch_wbuf_row  (fetch_wbuf_row),
      .rbuf_wr_en      (rbuf_wr_en),
      .rbuf_wr_row     (rbuf_wr_row),
      .rbuf_wr_data    (rbuf_wr_data),
      .visit_wbuf_busy (visit_wbuf_busy),
      .visit_rbuf_write(visit_rbuf_write),
      .wbuf_rd_data    (wbuf_rd_data),
      .rbuf_rd_data    (rbuf_rd_data)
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
      .leaving         (leaving),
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
      .leaving         (leaving),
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
      .rbuf_busy       (visit_rbuf_write),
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
  logic wr_expired;
  logic rd_expired;

  dld_tdi_watch u_watch (
      .clk          (clk),
      .rst_n        (rst_n),
      .cfg_timeout  (cfg_tdi.timeout),
      .draining     (draining),
      .wr_issue     (wr_issue),
      .wr_response  (wr_response),
      .rd_issue     (rd_issue),
      .rd_response  (rd_response),
      .wr_expired   (wr_expired),
      .rd_expired   (rd_expired),
      .drain_expired(drain_expired)
  );

  assign timeout_fire = active && (wr_expired || rd_expired);

  // The ages replace the outstanding flags of both directions
  logic unused_pending;

  assign unused_pending = ^{wr_pending, rd_pending};

  // ==========================================================================
  // Mode queue and output tags
  // ==========================================================================
  logic modeq_in_ready;
  logic out_in_ready;

  dld_tdi_tag #(
      .FRAME_LEN(FRAME_LEN)
  ) u_tag (
      .clk            (clk),
      .rst_n          (rst_n),
      .clear          (clear),
      .arm            (state == ST_ARM),
      .frame_accept   (accept && fdi_tdi_data.frame_start),
      .modeq_push     (modeq_push),
      .in_mode        (fdi_tdi_data.mode),
      .last_mode      (last_mode),
      .modeq_in_ready (modeq_in_ready),
      .modeq_full     (modeq_full),
      .s2_valid       (s2_valid),
      .s2_src         (s2_src),
      .s2_lane        (s2_lane),
      .s2_erase       (s2_erase),
      .s2_sym         (s2_sym),
      .wbuf_rd_data   (wbuf_rd_data),
      .rbuf_rd_data   (rbuf_rd_data),
      .out_in_ready   (out_in_ready),
      .out_count      (out_count),
      .tdi_demap_valid(tdi_demap_valid),
      .demap_tdi_ready(demap_tdi_ready),
      .tdi_demap_data (tdi_demap_data)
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

  assign tdi_ctrl_idle = (state == ST_IDLE);
  assign tdi_ctrl_status = '{
          hung: (state == ST_HUNG),
          idle: tdi_ctrl_idle,
          filled: (state == ST_RUN) && cur_filled
      };

endmodule
