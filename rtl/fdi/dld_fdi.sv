// ============================================================================
// dld_fdi.sv : frequency deinterleaver and symbol packing
// ============================================================================

module dld_fdi
  import dld_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input dld_cfg_rx_t cfg_rx,

    // Table bus
    input  dld_tbl_req_t                  tbl_req,
    output logic         [TBL_DATA_W-1:0] fdi_ctrl_tbl_rdata,

    // Frame sequencer
    input logic            fseq_fdi_step_valid,
    input dld_eq_step_e    fseq_fdi_step,
    input dld_ring_frame_t fseq_fdi_frame,

    // Engine read port
    output logic           fdi_xf_rd_en,
    output dld_body_addr_t fdi_xf_rd_addr,

    // Equalizer, and its reads of the inverse permutation
    input  logic           eq_fdi_pos_rd_en,
    input  dld_body_addr_t eq_fdi_pos_rd_carrier,
    output dld_body_addr_t fdi_eq_pos,
    output logic           fdi_eq_valid,
    output dld_body_addr_t fdi_eq_carrier,
    output logic           fdi_eq_last,
    input  logic           eq_fdi_valid,
    output logic           fdi_eq_ready,
    input  dld_sym_t       eq_fdi_sym,
    input  dld_data_mode_t eq_fdi_mode,
    input  logic           eq_fdi_disc,

    // Time deinterleaver
    output logic        fdi_tdi_valid,
    input  logic        tdi_fdi_ready,
    output dld_eq_tdi_t fdi_tdi_data
);

  // Carriers between the permutation read and the transfer back from eq.
  // It must not exceed the depth of the equalizer's output buffer.
  localparam int unsigned CREDITS = 32;
  localparam int unsigned CREDIT_W = $clog2(CREDITS + 1);
  localparam int unsigned PERM_W = 12;
  localparam int unsigned REGION_W = 2;
  // floor(k / 63) equals (k * 4162) >> 18 for every k below 3,780
  localparam int unsigned DIV63_MUL = 4162;
  localparam int unsigned DIV63_SHIFT = 18;
  localparam int unsigned PROD_W = BODY_ADDR_W + 13;

  // ==========================================================================
  // Permutation table
  // ==========================================================================
  logic                        tbl_hit;
  dld_body_addr_t              tbl_entry;
  logic                        tbl_in_range;
  logic                        perm_en;
  logic                        perm_we;
  dld_body_addr_t              perm_addr;
  logic           [PERM_W-1:0] perm_rdata;
  logic                        issue;
  dld_body_addr_t              issue_index;

  assign tbl_hit      = tbl_req.valid && (tbl_req.sel inside {TBL_PERM0, TBL_PERM1, TBL_PERM2,
                                                               TBL_PERM3});
  assign tbl_entry = {tbl_req.sel[REGION_W-1:0], tbl_req.addr};
  assign tbl_in_range = tbl_hit && (tbl_entry < BODY_ADDR_W'(BODY_LEN));
  assign perm_we = tbl_in_range && tbl_req.write;
  assign perm_en = tbl_in_range || issue;
  assign perm_addr = tbl_in_range ? tbl_entry : issue_index;

  // Sixteen entries per register-file row, written alone under the mask. A
  // write cycle reads nothing, as on a one-port RAM.
  dld_ram_1r1w_pack #(
      .WORDS(BODY_LEN),
      .WIDTH(PERM_W),
      .SLOTS(16)
  ) u_perm_ram (
      .clk    (clk),
      .wr_en  (perm_we),
      .wr_addr(perm_addr),
      .wr_data(tbl_req.wdata[PERM_W-1:0]),
      .rd_en  (perm_en && !perm_we),
      .rd_addr(perm_addr),
      .rd_data(perm_rdata)
  );

  // Inverse permutation, written with every table entry. It holds position j
  // at carrier perm[j] and is correct only for a table that is a permutation.
  logic              pos_we;
  logic [PERM_W-1:0] pos_rdata;

  assign pos_we = perm_we && (tbl_req.wdata[PERM_W-1:0] < PERM_W'(BODY_LEN));

  // Packed 16 words to a masked register-file row. A write leaves the
  // read data unchanged, as on a one-port RAM.
  dld_ram_1r1w_pack #(
      .WORDS(BODY_LEN),
      .WIDTH(PERM_W),
      .SLOTS(16)
  ) u_pos_ram (
      .clk    (clk),
      .wr_en  (pos_we),
      .wr_addr(tbl_req.wdata[PERM_W-1:0]),
      .wr_data(tbl_entry),
      .rd_en  (eq_fdi_pos_rd_en && !pos_we),
      .rd_addr(eq_fdi_pos_rd_carrier),
      .rd_data(pos_rdata)
  );

  assign fdi_eq_pos = pos_rdata;

  // Readback
  logic tbl_read_r1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tbl_read_r1        <= 1'b0;
      fdi_ctrl_tbl_rdata <= '0;
    end else begin
      tbl_read_r1        <= tbl_in_range && !tbl_req.write;
      fdi_ctrl_tbl_rdata <= tbl_read_r1 ? TBL_DATA_W'(perm_rdata) : '0;
    end
  end

  // ==========================================================================
  // Read issue with credits
  // ==========================================================================
  logic                          active;
  logic                          single;
  logic                          step_start;
  logic           [CREDIT_W-1:0] outstanding;
  logic                          returned;
  dld_frame_num_t                frame_num;

  assign step_start = fseq_fdi_step_valid && (fseq_fdi_step == EQ_STEP_OUTPUT) && !active;
  assign issue      = active && (issue_index != BODY_ADDR_W'(BODY_LEN))
                   && (outstanding != CREDIT_W'(CREDITS)) && !tbl_hit;
  assign returned = eq_fdi_valid && fdi_eq_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      active      <= 1'b0;
      issue_index <= '0;
      frame_num   <= '0;
    end else if (step_start) begin
      active      <= 1'b1;
      issue_index <= '0;
      frame_num   <= fseq_fdi_frame.frame_num;
    end else if (issue) begin
      issue_index <= issue_index + 1'b1;
    end else if (issue_index == BODY_ADDR_W'(BODY_LEN)) begin
      active <= 1'b0;
    end
  end

  // Single-carrier bypass, large build only
  if (SMALL) begin : g_multi_only
    assign single = 1'b0;
  end else begin : g_single
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        single <= 1'b0;
      end else if (step_start) begin
        single <= (fseq_fdi_frame.mode.carrier == CARRIER_SINGLE);
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + CREDIT_W'(issue) - CREDIT_W'(returned);
    end
  end

  // ==========================================================================
  // Output map: carrier k sits at 60 (k mod 63) + k div 63
  // ==========================================================================
  logic           [       3:0] map_valid;
  logic           [       3:0] map_last;
  dld_body_addr_t              carrier_s2;
  dld_body_addr_t              carrier_s3;
  dld_body_addr_t              carrier_s4;
  logic           [PROD_W-1:0] quotient_prod;
  logic           [       5:0] k2_s2;
  logic           [       5:0] k2_s3;
  logic           [       5:0] k1_s3;
  logic           [       5:0] k1_wide;
  dld_body_addr_t              remainder_full;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      map_valid <= '0;
      map_last  <= '0;
    end else begin
      map_valid <= {map_valid[2:0], issue};
      map_last  <= {map_last[2:0], issue && (issue_index == BODY_ADDR_W'(BODY_LEN - 1))};
    end
  end

  // A single-carrier body has no frequency interleaver and leaves the
  // inverse in time order, so symbol j is read at location j.
  dld_body_addr_t index_s1;

  always_ff @(posedge clk) begin
    if (issue) begin
      index_s1 <= issue_index;
    end
  end

  assign quotient_prod = PROD_W'(perm_rdata) * PROD_W'(DIV63_MUL);

  always_ff @(posedge clk) begin
    if (map_valid[0]) begin
      carrier_s2 <= single ? index_s1 : perm_rdata;
      k2_s2      <= quotient_prod[DIV63_SHIFT+:6];
    end
  end

  assign remainder_full = carrier_s2 - ((BODY_ADDR_W'(k2_s2) << 6) - BODY_ADDR_W'(k2_s2));
  assign k1_wide        = remainder_full[5:0];

  always_ff @(posedge clk) begin
    if (map_valid[1]) begin
      carrier_s3 <= carrier_s2;
      k2_s3      <= k2_s2;
      k1_s3      <= k1_wide;
    end
  end

  always_ff @(posedge clk) begin
    if (map_valid[2]) begin
      carrier_s4 <= carrier_s3;
      if (single) begin
        fdi_xf_rd_addr <= carrier_s3;
      end else begin
        fdi_xf_rd_addr <= (BODY_ADDR_W'(k1_s3) << 6) - (BODY_ADDR_W'(k1_s3) << 2)
                        + BODY_ADDR_W'(k2_s3);
      end
    end
  end

  assign fdi_xf_rd_en = map_valid[3];

  // ==========================================================================
  // Carrier tag aligned with the engine read data
  // ==========================================================================
  logic           [XF_RD_LAT-1:0] tag_valid;
  logic           [XF_RD_LAT-1:0] tag_last;
  dld_body_addr_t                 tag_carrier[XF_RD_LAT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tag_valid <= '0;
      tag_last  <= '0;
    end else begin
      tag_valid <= {tag_valid[XF_RD_LAT-2:0], map_valid[3]};
      tag_last  <= {tag_last[XF_RD_LAT-2:0], map_valid[3] && map_last[3]};
    end
  end

  always_ff @(posedge clk) begin
    if (map_valid[3]) begin
      tag_carrier[0] <= carrier_s4;
    end
    for (int s = 1; s < XF_RD_LAT; s++) begin
      if (tag_valid[s-1]) begin
        tag_carrier[s] <= tag_carrier[s-1];
      end
    end
  end

  assign fdi_eq_valid   = tag_valid[XF_RD_LAT-1];
  assign fdi_eq_carrier = tag_carrier[XF_RD_LAT-1];
  assign fdi_eq_last    = tag_last[XF_RD_LAT-1];

  // ==========================================================================
  // Packing toward tdi: SI dropped, data symbols tagged
  // ==========================================================================
  dld_body_addr_t       symbol_index;
  logic                 symbol_is_si;
  logic                 out_in_ready;
  dld_eq_tdi_t          out_entry;
  logic           [1:0] out_count;

  logic                 out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign symbol_is_si = (symbol_index < BODY_ADDR_W'(SI_LEN));
  assign fdi_eq_ready = out_of_reset && (symbol_is_si || out_in_ready);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      symbol_index <= '0;
    end else if (step_start) begin
      symbol_index <= '0;
    end else if (returned) begin
      symbol_index <= symbol_index + 1'b1;
    end
  end

  always_comb begin
    out_entry.sym         = eq_fdi_sym;
    out_entry.frame_start = (symbol_index == BODY_ADDR_W'(SI_LEN));
    out_entry.frame_num   = frame_num;
    out_entry.mode        = eq_fdi_mode;
    out_entry.disc        = eq_fdi_disc;
  end

  dld_fifo #(
      .WIDTH($bits(dld_eq_tdi_t)),
      .DEPTH(2)
  ) u_out_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (eq_fdi_valid && !symbol_is_si),
      .in_ready (out_in_ready),
      .in_data  (out_entry),
      .out_valid(fdi_tdi_valid),
      .out_ready(tdi_fdi_ready),
      .out_data (fdi_tdi_data),
      .count    (out_count)
  );

  logic unused_ok;
  assign unused_ok = ^{cfg_rx.rx_enable, cfg_rx.auto_mode, cfg_rx.hdr_auto, cfg_rx.hdr_forced,
                       cfg_rx.two_iter, cfg_rx.mode, fseq_fdi_frame.two_iter,
                       fseq_fdi_frame.mode.qam, fseq_fdi_frame.mode.rate, fseq_fdi_frame.mode.tdi_m,
                       out_count, quotient_prod, remainder_full[BODY_ADDR_W-1:6],
                       fseq_fdi_frame.hdr_base, fseq_fdi_frame.next_base,
                       fseq_fdi_frame.hdr_mode, fseq_fdi_frame.lost};

endmodule
