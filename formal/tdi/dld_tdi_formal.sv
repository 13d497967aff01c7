// ============================================================================
// dld_tdi_formal.sv : deinterleaver ordering proof at reduced size
// ============================================================================

module dld_tdi_formal
  import dld_pkg::*;
#(
    parameter int unsigned BRANCH_COUNT = 4,
    parameter int unsigned FRAME_LEN    = 8,
    parameter int unsigned BURST_BEATS  = 2,
    parameter int unsigned M_MAX        = 3,
    parameter int unsigned COUNT_W      = 8,
    parameter bit          DRAM_DELAYS  = 1'b1,
    parameter bit          FLOW_STALLS  = 1'b1
) (
    input logic               clk,
    input logic [        3:0] m_choice_in,
    input logic [COUNT_W-1:0] watched_in,
    input logic               in_offer,
    input logic               out_take,
    input logic               aw_take,
    input logic               w_take,
    input logic               b_offer,
    input logic               ar_take,
    input logic               r_offer
);

  localparam int unsigned MEM_BEATS = 64;
  localparam int unsigned LANES = AXI_DATA_W / $bits(dld_sym_t);

  // ==========================================================================
  // Free choices: the ports are free in every cycle, the choices held from
  // the end of reset
  // ==========================================================================
  logic [        3:0] m_choice;
  logic [COUNT_W-1:0] watched;

  logic [TDI_M_W-1:0] m_value;

  assign m_value = TDI_M_W'(m_choice % 4'(M_MAX)) + 1'b1;

  // Reset for the first three cycles
  logic [1:0] reset_count = '0;
  logic       rst_n;

  assign rst_n = (reset_count == 2'd3);

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      reset_count <= reset_count + 1'b1;
      m_choice    <= m_choice_in;
      watched     <= watched_in;
    end
  end

  // ==========================================================================
  // Input: the transmit interleaver's output, in which visit n of branch i
  // carries source symbol n - B x i x M. One source symbol is marked.
  // ==========================================================================
  dld_cfg_rx_t                  cfg_rx;
  dld_cfg_tdi_t                 cfg_tdi;
  logic                         in_valid;
  logic                         in_ready;
  logic                         in_held;
  dld_eq_tdi_t                  in_data;
  logic           [COUNT_W-1:0] in_count;
  logic                         out_valid;
  logic                         out_fire;
  dld_tdi_demap_t               out_data;
  logic           [COUNT_W-1:0] out_count;
  logic           [COUNT_W+1:0] in_branch;
  logic           [COUNT_W+1:0] in_source;

  assign in_branch = (COUNT_W + 2)'(in_count % COUNT_W'(BRANCH_COUNT));
  assign in_source = (COUNT_W + 2)'(in_count) -
                     in_branch * (COUNT_W + 2)'(BRANCH_COUNT) * (COUNT_W + 2)'(m_value);

  always_comb begin
    cfg_rx              = '0;
    cfg_rx.rx_enable    = 1'b1;
    cfg_rx.mode.tdi_m   = m_value;
    cfg_tdi             = '0;
    in_data             = '0;
    in_data.sym         = dld_sym_t'(in_source == (COUNT_W + 2)'(watched));
    in_data.frame_start = (in_count % COUNT_W'(FRAME_LEN)) == '0;
    in_data.mode.tdi_m  = m_value;
    in_data.mode.qam    = QAM_16;
    in_data.mode.rate   = RATE_06;
  end

  // Without FLOW_STALLS the input always offers and the output always takes
  logic out_ready;

  assign in_valid  = rst_n && (in_held || in_offer || !FLOW_STALLS);
  assign out_ready = out_take || !FLOW_STALLS;
  assign out_fire  = out_valid && out_ready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      in_held   <= 1'b0;
      in_count  <= '0;
      out_count <= '0;
    end else begin
      in_held <= in_valid && !in_ready;
      if (in_valid && in_ready) begin
        in_count <= in_count + 1'b1;
      end
      if (out_fire) begin
        out_count <= out_count + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Design
  // ==========================================================================
  logic            [           3:0] awid;
  logic            [AXI_ADDR_W-1:0] awaddr;
  logic                             awvalid;
  logic                             awready;
  logic            [AXI_DATA_W-1:0] wdata;
  logic                             wlast;
  logic                             wvalid;
  logic                             wready;
  logic                             bvalid;
  logic                             bready;
  logic            [           3:0] arid;
  logic            [AXI_ADDR_W-1:0] araddr;
  logic                             arvalid;
  logic                             arready;
  logic            [AXI_DATA_W-1:0] rdata;
  logic                             rlast;
  logic                             rvalid;
  logic                             rready;
  dld_tdi_evt_t                     evt;
  dld_tdi_status_t                  status;
  logic                             idle;

  // Local branches are limited to one burst, so that branch 0 still spills
  // to DRAM at the reduced sizes. Their circle then stays in the write buffer.
  dld_tdi #(
      .SMALL       (1'b0),
      .AXI_ID_W    (4),
      .BRANCH_COUNT(BRANCH_COUNT),
      .FRAME_LEN   (FRAME_LEN),
      .BURST_BEATS (BURST_BEATS),
      .M_MAX       (M_MAX),
      .LOCAL_MAX   (BURST_BEATS * 4)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_rx         (cfg_rx),
      .cfg_tdi        (cfg_tdi),
      .fdi_tdi_valid  (in_valid),
      .tdi_fdi_ready  (in_ready),
      .fdi_tdi_data   (in_data),
      .tdi_demap_valid(out_valid),
      .demap_tdi_ready(out_ready),
      .tdi_demap_data (out_data),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (),
      .m_axi_awsize   (),
      .m_axi_awburst  (),
      .m_axi_awlock   (),
      .m_axi_awcache  (),
      .m_axi_awprot   (),
      .m_axi_awqos    (),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_bid      (4'd0),
      .m_axi_bresp    (2'b00),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (),
      .m_axi_arsize   (),
      .m_axi_arburst  (),
      .m_axi_arlock   (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_arqos    (),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (4'd0),
      .m_axi_rdata    (rdata),
      .m_axi_rresp    (2'b00),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready),
      .tdi_ctrl_evt   (evt),
      .tdi_ctrl_status(status),
      .tdi_ctrl_idle  (idle)
  );

  // ==========================================================================
  // DRAM: one write and one read at a time, any delay, bit 0 of each lane kept
  // ==========================================================================
  logic [LANES-1:0] mem    [MEM_BEATS];
  logic             w_open;
  logic             b_open;
  logic [      5:0] w_beat;
  logic             r_open;
  logic [      5:0] r_beat;
  logic             b_held;
  logic             r_held;

  // Without DRAM_DELAYS the model answers at once, which shortens the
  // traces that reach the DRAM path of a branch.
  assign awready = rst_n && !w_open && !b_open && (aw_take || !DRAM_DELAYS);
  assign wready  = w_open && (w_take || !DRAM_DELAYS);
  assign bvalid  = b_open && (b_held || b_offer || !DRAM_DELAYS);
  assign arready = rst_n && !r_open && (ar_take || !DRAM_DELAYS);
  assign rvalid  = r_open && (r_held || r_offer || !DRAM_DELAYS);
  assign rlast   = (r_beat[0] == 1'(BURST_BEATS - 1)) || (BURST_BEATS == 1);

  always_comb begin
    rdata = '0;
    for (int lane = 0; lane < LANES; lane++) begin
      rdata[lane*$bits(dld_sym_t)] = mem[r_beat][lane];
    end
  end

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      w_open <= 1'b0;
      b_open <= 1'b0;
      r_open <= 1'b0;
      b_held <= 1'b0;
      r_held <= 1'b0;
    end else begin
      b_held <= bvalid && !bready;
      r_held <= rvalid && !rready;
      if (awvalid && awready) begin
        w_open <= 1'b1;
        w_beat <= awaddr[9:4];
      end
      if (wvalid && wready) begin
        for (int lane = 0; lane < LANES; lane++) begin
          mem[w_beat][lane] <= wdata[lane*$bits(dld_sym_t)];
        end
        w_beat <= w_beat + 1'b1;
        if (wlast) begin
          w_open <= 1'b0;
          b_open <= 1'b1;
        end
      end
      if (bvalid && bready) begin
        b_open <= 1'b0;
      end
      if (arvalid && arready) begin
        r_open <= 1'b1;
        r_beat <= araddr[9:4];
      end
      if (rvalid && rready) begin
        r_beat <= r_beat + 1'b1;
        if (rlast) begin
          r_open <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // Ownership of DRAM beats: set by a write, cleared by a read
  // ==========================================================================
  logic [MEM_BEATS-1:0] unread;
  logic                 w_fire;
  logic                 r_fire;

  assign w_fire = wvalid && wready;
  assign r_fire = rvalid && rready;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      unread <= '0;
    end else begin
      if (r_fire) begin
        unread[r_beat] <= 1'b0;
      end
      if (w_fire) begin
        unread[w_beat] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Input wait count
  // ==========================================================================
  logic [5:0] in_wait;

  always_ff @(posedge clk) begin
    if (!rst_n || !in_valid || in_ready) begin
      in_wait <= '0;
    end else if (in_wait != '1) begin
      in_wait <= in_wait + 1'b1;
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  logic [COUNT_W+1:0] delay;

  assign delay = (COUNT_W + 2)'((BRANCH_COUNT - 1) * BRANCH_COUNT) * (COUNT_W + 2)'(m_value);

  always_ff @(posedge clk) begin
    if (rst_n) begin
      // Output j is source symbol j: the mark leaves exactly at its place.
      // Only bit 0 carries the mark, so the other bits are left out of the
      // proof to keep unwritten buffer words out of it.
      if (out_fire) begin
        assert (out_data.sym[0] == (out_count == watched));
      end

      // Output j leaves only after input j + delay was taken
      if (out_fire) begin
        assert ((COUNT_W + 2)'(out_count) + delay < (COUNT_W + 2)'(in_count));
      end

      // Frame starts and the fill's discontinuity flag
      if (out_fire) begin
        assert (out_data.frame_start == ((out_count % COUNT_W'(FRAME_LEN)) == '0));
      end
      if (out_fire) begin
        assert (out_data.disc == (out_count == '0));
      end

      // Progress: with a prompt DRAM and no output stall, the input never
      // waits longer than a DRAM round trip and the visit pipeline
      if (!DRAM_DELAYS && !FLOW_STALLS) begin
        assert (in_wait < 6'd24);
      end

      // The writer never overwrites a beat that the reader has not taken
      if (w_fire) begin
        assert (!unread[w_beat] || (r_fire && (r_beat == w_beat)));
      end

      // Responses are never lost: no restart without a fault
      assert (!evt.restart);

      // Progress witnesses
      cover (out_fire && (m_value == TDI_M_W'(M_MAX)) && (out_count == COUNT_W'(BRANCH_COUNT)));
    end
  end

endmodule
