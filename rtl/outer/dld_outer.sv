// ============================================================================
// dld_outer.sv : outer decoder top, BCH, descrambler and TS port
// ============================================================================

module dld_outer
  import dld_pkg::*;
  import dld_outer_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input dld_cfg_rx_t    cfg_rx,
    input dld_cfg_outer_t cfg_outer,

    // Table bus
    input  dld_tbl_req_t        tbl_req,
    output logic         [31:0] outer_ctrl_tbl_rdata,

    // Information bits from the LDPC decoder
    input  logic            ldpc_outer_valid,
    output logic            outer_ldpc_ready,
    input  dld_ldpc_outer_t ldpc_outer_data,

    // Transport stream
    output logic [7:0] ts_data,
    output logic       ts_valid,
    output logic       ts_start,
    output logic       ts_error,
    input  logic       ts_ready,

    output dld_outer_evt_t outer_ctrl_evt,
    output logic           outer_ctrl_idle
);

  // ==========================================================================
  // Polynomial table
  // ==========================================================================
  logic [GEN_W-1:0] gen_poly_q;
  logic [   GF_M:0] field_poly_q;
  logic [SCR_W-1:0] scr_poly_q;
  logic [SCR_W-1:0] scr_seed_q;
  logic             tbl_hit;
  logic [     31:0] tbl_word;
  logic [     31:0] tbl_rd_q     [TBL_RD_LAT];

  assign tbl_hit = tbl_req.valid && (tbl_req.sel == TBL_OUTER);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      gen_poly_q   <= '0;
      field_poly_q <= '0;
      scr_poly_q   <= '0;
      scr_seed_q   <= '0;
    end else if (tbl_hit && tbl_req.write) begin
      case (tbl_req.addr)
        10'd0:   gen_poly_q <= tbl_req.wdata[GEN_W-1:0];
        10'd1:   field_poly_q <= tbl_req.wdata[GF_M:0];
        10'd2:   scr_poly_q <= tbl_req.wdata[SCR_W-1:0];
        10'd3:   scr_seed_q <= tbl_req.wdata[SCR_W-1:0];
        default: ;
      endcase
    end
  end

  always_comb begin
    case (tbl_req.addr)
      10'd0:   tbl_word = 32'(gen_poly_q);
      10'd1:   tbl_word = 32'(field_poly_q);
      10'd2:   tbl_word = 32'(scr_poly_q);
      10'd3:   tbl_word = 32'(scr_seed_q);
      default: tbl_word = '0;
    endcase
  end

  // Read data two cycles after the request, zero otherwise
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_rd_q[0] <= '0;
      tbl_rd_q[1] <= '0;
    end else begin
      tbl_rd_q[0] <= (tbl_hit && !tbl_req.write) ? tbl_word : '0;
      tbl_rd_q[1] <= tbl_rd_q[0];
    end
  end

  assign outer_ctrl_tbl_rdata = tbl_rd_q[TBL_RD_LAT-1];

  // ==========================================================================
  // Syndromes
  // ==========================================================================
  logic                             syn_buf_wr_en;
  logic            [BUF_ADDR_W-1:0] syn_buf_wr_addr;
  logic            [          31:0] syn_buf_wr_data;
  logic                             syn_chien_valid;
  logic                             chien_syn_ready;
  dld_outer_word_t                  syn_chien_word;
  logic            [     BANKS-1:0] chien_syn_bank_free;
  logic                             syn_idle;

  dld_outer_syn u_syn (
      .clk                (clk),
      .rst_n              (rst_n),
      .rx_enable          (cfg_rx.rx_enable),
      .bch_t              (cfg_outer.bch_t),
      .field_poly         (field_poly_q),
      .gen_poly           (gen_poly_q),
      .ldpc_outer_valid   (ldpc_outer_valid),
      .outer_ldpc_ready   (outer_ldpc_ready),
      .ldpc_outer_data    (ldpc_outer_data),
      .syn_buf_wr_en      (syn_buf_wr_en),
      .syn_buf_wr_addr    (syn_buf_wr_addr),
      .syn_buf_wr_data    (syn_buf_wr_data),
      .syn_chien_valid    (syn_chien_valid),
      .chien_syn_ready    (chien_syn_ready),
      .syn_chien_word     (syn_chien_word),
      .chien_syn_bank_free(chien_syn_bank_free),
      .syn_idle           (syn_idle)
  );

  // ==========================================================================
  // BCH buffer, one bank per BCH word
  // ==========================================================================
  // Three banks, because a word holds its bank through the syndromes and
  // both Chien passes, and two would halve the input rate.
  localparam int unsigned BUF_WORDS = BANKS * BANK_WORDS;
  localparam int unsigned BUF_LIN_W = $clog2(BUF_WORDS);

  logic                  chien_buf_rd_en;
  logic [BUF_ADDR_W-1:0] chien_buf_rd_addr;
  logic [          31:0] buf_chien_rd_data;
  logic [ BUF_LIN_W-1:0] buf_wr_addr;
  logic [ BUF_LIN_W-1:0] buf_rd_addr;

  // A bank holds the 24 words of one BCH word, packed without a gap
  function automatic logic [BUF_LIN_W-1:0] buf_addr(logic [BUF_ADDR_W-1:0] addr);
    return BUF_LIN_W'(addr[BUF_ADDR_W-1:5]) * BUF_LIN_W'(BANK_WORDS) + BUF_LIN_W'(addr[4:0]);
  endfunction

  assign buf_wr_addr = buf_addr(syn_buf_wr_addr);
  assign buf_rd_addr = buf_addr(chien_buf_rd_addr);

  dld_ram_1r1w #(
      .WORDS(BUF_WORDS),
      .WIDTH(32)
  ) u_buf (
      .clk    (clk),
      .wr_en  (syn_buf_wr_en),
      .wr_addr(buf_wr_addr),
      .wr_data(syn_buf_wr_data),
      .rd_en  (chien_buf_rd_en),
      .rd_addr(buf_rd_addr),
      .rd_data(buf_chien_rd_data)
  );

  // ==========================================================================
  // Locator and Chien search
  // ==========================================================================
  logic           chien_pkt_valid;
  dld_outer_bit_t chien_pkt_bit;
  logic           chien_idle;

  dld_outer_chien u_chien (
      .clk                (clk),
      .rst_n              (rst_n),
      .field_poly         (field_poly_q),
      .gen_poly           (gen_poly_q),
      .syn_chien_valid    (syn_chien_valid),
      .chien_syn_ready    (chien_syn_ready),
      .syn_chien_word     (syn_chien_word),
      .chien_syn_bank_free(chien_syn_bank_free),
      .chien_buf_rd_en    (chien_buf_rd_en),
      .chien_buf_rd_addr  (chien_buf_rd_addr),
      .buf_chien_rd_data  (buf_chien_rd_data),
      .chien_pkt_valid    (chien_pkt_valid),
      .chien_pkt_bit      (chien_pkt_bit),
      .chien_idle         (chien_idle)
  );

  // ==========================================================================
  // Descrambler and packetizer
  // ==========================================================================
  logic                 pkt_out_wr_en;
  logic [TS_ADDR_W-1:0] pkt_out_wr_addr;
  logic [         31:0] pkt_out_wr_data;
  logic [ TS_CNT_W-1:0] pkt_out_visible_add;
  logic [ TS_SLOTS-1:0] pkt_out_error;
  logic                 out_pkt_slot_free;
  logic                 pkt_idle;

  dld_outer_pkt u_pkt (
      .clk                (clk),
      .rst_n              (rst_n),
      .rx_enable          (cfg_rx.rx_enable),
      .sync_flywheel      (cfg_outer.sync_flywheel),
      .ts_confirm         (cfg_outer.ts_confirm),
      .scr_poly           (scr_poly_q),
      .scr_seed           (scr_seed_q),
      .upstream_idle      (syn_idle && chien_idle),
      .chien_pkt_valid    (chien_pkt_valid),
      .chien_pkt_bit      (chien_pkt_bit),
      .pkt_out_wr_en      (pkt_out_wr_en),
      .pkt_out_wr_addr    (pkt_out_wr_addr),
      .pkt_out_wr_data    (pkt_out_wr_data),
      .pkt_out_visible_add(pkt_out_visible_add),
      .pkt_out_error      (pkt_out_error),
      .out_pkt_slot_free  (out_pkt_slot_free),
      .pkt_bch_fail       (outer_ctrl_evt.bch_fail),
      .pkt_bch_corrected  (outer_ctrl_evt.bch_corrected),
      .pkt_discard        (outer_ctrl_evt.pkt_discard),
      .pkt_ts_drop        (outer_ctrl_evt.ts_drop),
      .pkt_ts_sync_lost   (outer_ctrl_evt.ts_sync_lost),
      .pkt_idle           (pkt_idle)
  );

  // ==========================================================================
  // TS FIFO and port
  // ==========================================================================
  dld_outer_tsout u_tsout (
      .clk                (clk),
      .rst_n              (rst_n),
      .pkt_out_wr_en      (pkt_out_wr_en),
      .pkt_out_wr_addr    (pkt_out_wr_addr),
      .pkt_out_wr_data    (pkt_out_wr_data),
      .pkt_out_visible_add(pkt_out_visible_add),
      .pkt_out_error      (pkt_out_error),
      .out_pkt_slot_free  (out_pkt_slot_free),
      .ts_data            (ts_data),
      .ts_valid           (ts_valid),
      .ts_start           (ts_start),
      .ts_error           (ts_error),
      .ts_ready           (ts_ready),
      .out_pkt_out        (outer_ctrl_evt.pkt_out),
      .out_pkt_error      (outer_ctrl_evt.pkt_error)
  );

  assign outer_ctrl_idle = syn_idle && chien_idle && pkt_idle;

  // Only the enable bit of the receiver configuration is used here
  logic unused_cfg_rx;

  assign unused_cfg_rx = ^{cfg_rx.auto_mode, cfg_rx.hdr_auto, cfg_rx.hdr_forced,
                           cfg_rx.two_iter, cfg_rx.mode};

endmodule
