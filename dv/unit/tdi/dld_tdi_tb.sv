// ============================================================================
// dld_tdi_tb.sv : time deinterleaver harness with delayed DRAM port
// ============================================================================

module dld_tdi_tb
  import dld_pkg::*;
#(
    parameter bit          SMALL    = 1'b0,
    parameter int unsigned AXI_ID_W = 4
) (
    input logic clk,
    input logic rst_n,

    // Configuration
    input logic        rx_enable,
    input logic [19:0] dram_base,
    input logic [15:0] timeout,
    input logic [ 3:0] wr_retries,
    input logic [ 3:0] rd_retries,
    input logic [ 9:0] cfg_m,

    // Input stream, fields of dld_eq_tdi_t
    input  logic        in_valid,
    output logic        in_ready,
    input  logic [31:0] in_sym,
    input  logic        in_frame_start,
    input  logic [15:0] in_mode,
    input  logic        in_disc,

    // Output stream, fields of dld_tdi_demap_t
    output logic        out_valid,
    input  logic        out_ready,
    output logic [31:0] out_sym,
    output logic        out_frame_start,
    output logic [15:0] out_mode,
    output logic        out_disc,

    // Control outputs
    output logic [5:0] evt,
    output logic       idle,
    output logic       status_idle,
    output logic       status_filled,
    output logic       status_hung,

    // Stream generator and order check, for long runs without Python per cycle
    input  logic        gen_enable,
    input  logic [ 9:0] gen_m,
    input  logic [31:0] gen_total,
    output logic [31:0] gen_sent,
    output logic [31:0] chk_count,
    output logic [31:0] chk_errors,

    // DRAM model faults and delay
    input logic [15:0] latency,
    input logic        hold,
    input logic        b_hold,
    input logic        b_err_force,
    input logic        b_err_set,
    input logic        r_err_set,
    input logic [ 7:0] err_count,

    // Master side, for monitors
    output logic                  m_awvalid,
    output logic                  m_awready,
    output logic [AXI_ADDR_W-1:0] m_awaddr,
    output logic [           7:0] m_awlen,
    output logic                  m_arvalid,
    output logic                  m_arready,
    output logic [AXI_ADDR_W-1:0] m_araddr,
    output logic                  m_wvalid,
    output logic                  m_wready,
    output logic                  m_wlast,
    output logic                  m_bvalid,
    output logic                  m_bready,
    output logic                  m_rvalid,
    output logic                  m_rready,
    output logic                  m_rlast,

    // DRAM model port
    output logic [  AXI_ID_W-1:0] s_axi_awid,
    output logic [AXI_ADDR_W-1:0] s_axi_awaddr,
    output logic [           7:0] s_axi_awlen,
    output logic [           2:0] s_axi_awsize,
    output logic [           1:0] s_axi_awburst,
    output logic                  s_axi_awvalid,
    input  logic                  s_axi_awready,
    output logic [AXI_DATA_W-1:0] s_axi_wdata,
    output logic [AXI_STRB_W-1:0] s_axi_wstrb,
    output logic                  s_axi_wlast,
    output logic                  s_axi_wvalid,
    input  logic                  s_axi_wready,
    input  logic [  AXI_ID_W-1:0] s_axi_bid,
    input  logic [           1:0] s_axi_bresp,
    input  logic                  s_axi_bvalid,
    output logic                  s_axi_bready,
    output logic [  AXI_ID_W-1:0] s_axi_arid,
    output logic [AXI_ADDR_W-1:0] s_axi_araddr,
    output logic [           7:0] s_axi_arlen,
    output logic [           2:0] s_axi_arsize,
    output logic [           1:0] s_axi_arburst,
    output logic                  s_axi_arvalid,
    input  logic                  s_axi_arready,
    input  logic [  AXI_ID_W-1:0] s_axi_rid,
    input  logic [AXI_DATA_W-1:0] s_axi_rdata,
    input  logic [           1:0] s_axi_rresp,
    input  logic                  s_axi_rlast,
    input  logic                  s_axi_rvalid,
    output logic                  s_axi_rready
);

  localparam int unsigned ADDR_FIELDS_W = AXI_ID_W + AXI_ADDR_W + 8 + 3 + 2;

  dld_cfg_rx_t                      cfg_rx;
  dld_cfg_tdi_t                     cfg_tdi;
  dld_eq_tdi_t                      in_data;
  dld_tdi_demap_t                   out_data;
  dld_tdi_evt_t                     tdi_evt;
  dld_tdi_status_t                  tdi_status;

  logic            [  AXI_ID_W-1:0] awid;
  logic            [AXI_ADDR_W-1:0] awaddr;
  logic            [           7:0] awlen;
  logic            [           2:0] awsize;
  logic            [           1:0] awburst;
  logic                             awvalid;
  logic                             awready;
  logic            [AXI_DATA_W-1:0] wdata;
  logic            [AXI_STRB_W-1:0] wstrb;
  logic                             wlast;
  logic                             wvalid;
  logic                             wready;
  logic            [           1:0] bresp;
  logic                             bvalid;
  logic                             bready;
  logic            [  AXI_ID_W-1:0] arid;
  logic            [AXI_ADDR_W-1:0] araddr;
  logic            [           7:0] arlen;
  logic            [           2:0] arsize;
  logic            [           1:0] arburst;
  logic                             arvalid;
  logic                             arready;
  logic            [           1:0] rresp;
  logic                             rvalid;
  logic                             rready;
  logic                             rlast;

  // ==========================================================================
  // Flattened configuration and streams
  // ==========================================================================
  logic                             dut_in_valid;
  logic                             dut_out_ready;
  logic                             gen_valid;
  logic            [          31:0] gen_sym;
  logic                             gen_start;
  logic            [          15:0] gen_mode;
  logic                             gen_ready_bit;

  always_comb begin
    cfg_rx = '0;
    cfg_rx.rx_enable = rx_enable;
    // The unit takes M from each frame's mode word, so the register copy is
    // driven apart from it to show that it is ignored
    cfg_rx.mode.tdi_m = cfg_m;
    cfg_tdi = '{
        dram_base: dram_base,
        timeout: timeout,
        wr_retries: wr_retries,
        rd_retries: rd_retries
    };
    in_data = '0;
    if (gen_enable) begin
      in_data.sym         = gen_sym;
      in_data.frame_start = gen_start;
      in_data.mode        = gen_mode;
    end else begin
      in_data.sym         = in_sym;
      in_data.frame_start = in_frame_start;
      in_data.mode        = in_mode;
      in_data.disc        = in_disc;
    end
  end

  // A frame start from cocotb is held back for its first cycle, so that the
  // unit sees the frame's M in the mode register one cycle before it can
  // take the symbol, as the register leads the stream in the receiver.
  logic dut_ready;
  logic start_held;
  logic start_offered_q;

  assign start_held = !gen_enable && in_valid && in_frame_start && !start_offered_q;
  assign dut_in_valid = gen_enable ? gen_valid : (in_valid && !start_held);
  assign in_ready = dut_ready && !start_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_offered_q <= 1'b0;
    end else begin
      start_offered_q <= !gen_enable && in_valid && in_frame_start && !(dut_in_valid && dut_ready);
    end
  end
  assign dut_out_ready   = gen_enable ? gen_ready_bit : out_ready;

  assign out_sym         = out_data.sym;
  assign out_frame_start = out_data.frame_start;
  assign out_mode        = out_data.mode;
  assign out_disc        = out_data.disc;
  assign evt             = tdi_evt;
  assign status_idle     = tdi_status.idle;
  assign status_filled   = tdi_status.filled;
  assign status_hung     = tdi_status.hung;

  dld_tdi #(
      .SMALL   (SMALL),
      .AXI_ID_W(AXI_ID_W)
  ) u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .cfg_rx         (cfg_rx),
      .cfg_tdi        (cfg_tdi),
      .fdi_tdi_valid  (dut_in_valid),
      .tdi_fdi_ready  (dut_ready),
      .fdi_tdi_data   (in_data),
      .tdi_demap_valid(out_valid),
      .demap_tdi_ready(dut_out_ready),
      .tdi_demap_data (out_data),
      .m_axi_awid     (awid),
      .m_axi_awaddr   (awaddr),
      .m_axi_awlen    (awlen),
      .m_axi_awsize   (awsize),
      .m_axi_awburst  (awburst),
      .m_axi_awlock   (),
      .m_axi_awcache  (),
      .m_axi_awprot   (),
      .m_axi_awqos    (),
      .m_axi_awvalid  (awvalid),
      .m_axi_awready  (awready),
      .m_axi_wdata    (wdata),
      .m_axi_wstrb    (wstrb),
      .m_axi_wlast    (wlast),
      .m_axi_wvalid   (wvalid),
      .m_axi_wready   (wready),
      .m_axi_bid      (s_axi_bid),
      .m_axi_bresp    (bresp),
      .m_axi_bvalid   (bvalid),
      .m_axi_bready   (bready),
      .m_axi_arid     (arid),
      .m_axi_araddr   (araddr),
      .m_axi_arlen    (arlen),
      .m_axi_arsize   (arsize),
      .m_axi_arburst  (arburst),
      .m_axi_arlock   (),
      .m_axi_arcache  (),
      .m_axi_arprot   (),
      .m_axi_arqos    (),
      .m_axi_arvalid  (arvalid),
      .m_axi_arready  (arready),
      .m_axi_rid      (s_axi_rid),
      .m_axi_rdata    (s_axi_rdata),
      .m_axi_rresp    (rresp),
      .m_axi_rlast    (rlast),
      .m_axi_rvalid   (rvalid),
      .m_axi_rready   (rready),
      .tdi_ctrl_evt   (tdi_evt),
      .tdi_ctrl_status(tdi_status),
      .tdi_ctrl_idle  (idle)
  );

  // ==========================================================================
  // Address delay lines, stopped while hold is set
  // ==========================================================================
  logic aw_delayed;
  logic ar_delayed;

  assign s_axi_awvalid = aw_delayed && !hold;
  assign s_axi_arvalid = ar_delayed && !hold;

  // ==========================================================================
  // Address delays
  // ==========================================================================
  dld_tdi_tb_delay #(
      .WIDTH(ADDR_FIELDS_W)
  ) u_aw_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .latency  (latency),
      .in_valid (awvalid),
      .in_ready (awready),
      .in_data  ({awid, awaddr, awlen, awsize, awburst}),
      .out_valid(aw_delayed),
      .out_ready(s_axi_awready && !hold),
      .out_data ({s_axi_awid, s_axi_awaddr, s_axi_awlen, s_axi_awsize, s_axi_awburst})
  );

  dld_tdi_tb_delay #(
      .WIDTH(ADDR_FIELDS_W)
  ) u_ar_delay (
      .clk      (clk),
      .rst_n    (rst_n),
      .latency  (latency),
      .in_valid (arvalid),
      .in_ready (arready),
      .in_data  ({arid, araddr, arlen, arsize, arburst}),
      .out_valid(ar_delayed),
      .out_ready(s_axi_arready && !hold),
      .out_data ({s_axi_arid, s_axi_araddr, s_axi_arlen, s_axi_arsize, s_axi_arburst})
  );

  // ==========================================================================
  // Write data, responses and forced errors
  // ==========================================================================
  // b_hold keeps a write response from the master, and b_err_force turns the
  // response taken in the same cycle into SLVERR.
  logic [7:0] b_err_left;
  logic [7:0] r_err_left;

  assign s_axi_wdata  = wdata;
  assign s_axi_wstrb  = wstrb;
  assign s_axi_wlast  = wlast;
  assign s_axi_wvalid = wvalid;
  assign wready       = s_axi_wready;

  assign bvalid       = s_axi_bvalid && !b_hold;
  assign s_axi_bready = bready && !b_hold;
  assign bresp        = ((b_err_left != '0) || b_err_force) ? 2'b10 : s_axi_bresp;
  assign rvalid       = s_axi_rvalid;
  assign s_axi_rready = rready;
  assign rresp        = (r_err_left != '0) ? 2'b10 : s_axi_rresp;
  assign rlast        = s_axi_rlast;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      b_err_left <= '0;
      r_err_left <= '0;
    end else begin
      if (b_err_set) begin
        b_err_left <= err_count;
      end else if (bvalid && bready && (b_err_left != '0)) begin
        b_err_left <= b_err_left - 1'b1;
      end
      if (r_err_set) begin
        r_err_left <= err_count;
      end else if (rvalid && rready && rlast && (r_err_left != '0)) begin
        r_err_left <= r_err_left - 1'b1;
      end
    end
  end

  // ==========================================================================
  // Generator: symbol k + 1 of the source after a transmit interleaver, whose
  // branch i delays by 52 x i x M symbols, and a check that outputs come
  // back as 1, 2, 3 ... with their tags.
  // ==========================================================================
  localparam logic [31:0] FILL = 32'hFFFF_FFFF;

  logic [31:0] gen_offset;
  logic [ 5:0] gen_branch;
  logic [11:0] gen_pos;
  logic [11:0] chk_pos;
  logic [15:0] lfsr;
  logic        gen_fire;
  logic        gen_held;
  logic        chk_fire;

  assign gen_valid = gen_enable && (gen_sent < gen_total) && (|lfsr[2:0] || gen_held);
  assign gen_sym = (gen_sent >= gen_offset) ? gen_sent - gen_offset + 1 : FILL;
  assign gen_start = (gen_pos == '0);
  assign gen_mode = {1'b0, 3'd2, 2'd1, gen_m};
  assign gen_fire = gen_valid && in_ready;
  assign gen_ready_bit = |lfsr[5:3];
  assign chk_fire = gen_enable && out_valid && gen_ready_bit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      lfsr       <= 16'hACE1;
      gen_held   <= 1'b0;
      gen_sent   <= '0;
      gen_offset <= '0;
      gen_branch <= '0;
      gen_pos    <= '0;
      chk_count  <= '0;
      chk_errors <= '0;
      chk_pos    <= '0;
    end else begin
      lfsr <= {lfsr[14:0], lfsr[15] ^ lfsr[13] ^ lfsr[12] ^ lfsr[10]};
      gen_held <= gen_valid && !in_ready;
      if (gen_fire) begin
        gen_sent <= gen_sent + 1'b1;
        gen_pos <= (gen_pos == 12'(DATA_LEN - 1)) ? '0 : gen_pos + 1'b1;
        gen_branch <= (gen_branch == 6'(BRANCHES - 1)) ? '0 : gen_branch + 1'b1;
        gen_offset <= (gen_branch == 6'(BRANCHES - 1)) ? '0 :
                      gen_offset + 32'(BRANCHES) * 32'(gen_m);
      end
      if (chk_fire) begin
        chk_count <= chk_count + 1'b1;
        chk_pos   <= (chk_pos == 12'(DATA_LEN - 1)) ? '0 : chk_pos + 1'b1;
        if ((out_data.sym != chk_count + 1) || (out_data.frame_start != (chk_pos == '0)) ||
            (out_data.disc != (chk_count == '0)) || (out_data.mode != gen_mode)) begin
          chk_errors <= chk_errors + 1'b1;
        end
      end
    end
  end

  // Monitors
  assign m_awvalid = awvalid;
  assign m_awready = awready;
  assign m_awaddr  = awaddr;
  assign m_awlen   = awlen;
  assign m_arvalid = arvalid;
  assign m_arready = arready;
  assign m_araddr  = araddr;
  assign m_wvalid  = wvalid;
  assign m_wready  = wready;
  assign m_wlast   = wlast;
  assign m_bvalid  = bvalid;
  assign m_bready  = bready;
  assign m_rvalid  = rvalid;
  assign m_rready  = rready;
  assign m_rlast   = rlast;

endmodule
