// ============================================================================
// dld_tb.sv : top-level harness with sample player and TS capture
// ============================================================================
module dld_tb
  import dld_pkg::*;
#(
    parameter int unsigned AXI_ID_W = 4
) (
    // Clocks, driven by dld_tb_clocks.c
    input logic clk,
    input logic adc_clk,

    // Resets, driven by the test
    input logic rst_n,
    input logic adc_rst_n,

    // Sample player control
    input  logic        player_open,
    input  logic [15:0] player_file,
    input  logic        player_run,
    output logic [31:0] player_count,
    output logic        player_done,
    // player_done or watchdog_expired, so that a test waits on one signal
    output logic        player_stopped,

    // Tuner clock offset from nominal in units of 0.001 ppm, positive is fast
    input logic signed [31:0] adc_ppm_milli,

    // TS consumer control, stall probability in 1/256. An edge of
    // ts_stop_kick holds ts_ready low for ts_stop_cycles core cycles.
    input  logic [ 7:0] ts_stall_level,
    input  logic [31:0] ts_stop_cycles,
    input  logic        ts_stop_kick,
    output logic        ts_stopped,

    // DRAM model of the harness
    input  logic [ 8:0] dram_stall_level,
    input  logic        dram_hold,
    input  logic [31:0] dram_seed,
    input  logic [15:0] dram_write_error_every,
    input  logic [15:0] dram_read_error_every,
    output logic [31:0] dram_write_errors,
    output logic [31:0] dram_read_errors,
    input  logic        dram_erase_kick,
    input  logic [ 7:0] dram_erase_attempts,
    output logic [31:0] dram_erasures,
    output logic [63:0] dram_erased_cycle,

    // With dram_external high the AXI port goes to the ram_axi ports, where
    // a bus model in the test answers, and the DRAM model above sees no request
    input logic dram_external,

    output logic [  AXI_ID_W-1:0] ram_axi_awid,
    output logic [AXI_ADDR_W-1:0] ram_axi_awaddr,
    output logic [           7:0] ram_axi_awlen,
    output logic [           2:0] ram_axi_awsize,
    output logic [           1:0] ram_axi_awburst,
    output logic                  ram_axi_awlock,
    output logic [           3:0] ram_axi_awcache,
    output logic [           2:0] ram_axi_awprot,
    output logic [           3:0] ram_axi_awqos,
    output logic                  ram_axi_awvalid,
    input  logic                  ram_axi_awready,
    output logic [AXI_DATA_W-1:0] ram_axi_wdata,
    output logic [AXI_STRB_W-1:0] ram_axi_wstrb,
    output logic                  ram_axi_wlast,
    output logic                  ram_axi_wvalid,
    input  logic                  ram_axi_wready,
    input  logic [  AXI_ID_W-1:0] ram_axi_bid,
    input  logic [           1:0] ram_axi_bresp,
    input  logic                  ram_axi_bvalid,
    output logic                  ram_axi_bready,
    output logic [  AXI_ID_W-1:0] ram_axi_arid,
    output logic [AXI_ADDR_W-1:0] ram_axi_araddr,
    output logic [           7:0] ram_axi_arlen,
    output logic [           2:0] ram_axi_arsize,
    output logic [           1:0] ram_axi_arburst,
    output logic                  ram_axi_arlock,
    output logic [           3:0] ram_axi_arcache,
    output logic [           2:0] ram_axi_arprot,
    output logic [           3:0] ram_axi_arqos,
    output logic                  ram_axi_arvalid,
    input  logic                  ram_axi_arready,
    input  logic [  AXI_ID_W-1:0] ram_axi_rid,
    input  logic [AXI_DATA_W-1:0] ram_axi_rdata,
    input  logic [           1:0] ram_axi_rresp,
    input  logic                  ram_axi_rlast,
    input  logic                  ram_axi_rvalid,
    output logic                  ram_axi_rready,
    // High from any valid on the ram_axi ports until 64 cycles without one
    output logic                  ram_axi_busy,

    // Per-test cycle budget, restarted on every edge of watchdog_kick
    input logic [31:0] watchdog_limit,
    input logic        watchdog_kick,

    // alarm_hit is high in the core cycle that alarm_cycle names. An edge of
    // drain_kick restarts the count of quiet cycles that drain_done follows.
    input  logic [63:0] alarm_cycle,
    output logic        alarm_hit,
    input  logic [31:0] drain_quiet_cycles,
    input  logic        drain_kick,
    output logic        drain_done,

    // APB4, driven by the bus model
    input  logic                  apb_psel,
    input  logic                  apb_penable,
    input  logic                  apb_pwrite,
    input  logic [APB_ADDR_W-1:0] apb_paddr,
    input  logic [APB_DATA_W-1:0] apb_pwdata,
    input  logic [           3:0] apb_pstrb,
    input  logic [           2:0] apb_pprot,
    output logic                  apb_pready,
    output logic [APB_DATA_W-1:0] apb_prdata,
    output logic                  apb_pslverr,

    // Table loader, which plays apb_writes.hex of the sample folder onto APB
    // on an edge of loader_kick while the bus model is idle
    input  logic                  loader_kick,
    output logic                  loader_busy,
    output logic [          31:0] loader_words,
    output logic [          31:0] loader_errors,

    // Captured TS packets
    output logic             ts_pkt_done,
    output logic [188*8-1:0] ts_pkt_data,
    output logic             ts_pkt_error,
    output logic [     31:0] ts_pkt_count,
    output logic [     31:0] ts_byte_count,

    // Status and watchdog
    output logic        irq,
    output logic        lock,
    output logic [63:0] core_cycles,
    output logic        watchdog_expired
);

  // Run options
  longint max_cycles;
  string  sample_dir;

  initial begin
    if (!$value$plusargs("max_cycles=%d", max_cycles)) max_cycles = 0;
    if (!$value$plusargs("sample_dir=%s", sample_dir)) sample_dir = ".";
  end

  // ==========================================================================
  // Watchdog
  // ==========================================================================
  initial begin
    core_cycles      = '0;
    watchdog_expired = 1'b0;
  end

  logic [31:0] watchdog_count;
  logic        watchdog_kick_q;

  initial begin
    watchdog_count  = '0;
    watchdog_kick_q = 1'b0;
  end

  always @(posedge clk) begin
    core_cycles     <= core_cycles + 1;
    watchdog_kick_q <= watchdog_kick;

    if (watchdog_kick !== watchdog_kick_q) begin
      watchdog_count   <= '0;
      watchdog_expired <= 1'b0;
    end else if (watchdog_limit != 0 && !watchdog_expired) begin
      watchdog_count <= watchdog_count + 1;
      if (watchdog_count >= watchdog_limit) begin
        watchdog_expired <= 1'b1;
        $error("watchdog: test budget of %0d core cycles spent", watchdog_limit);
      end
    end

    // Backstop for a test that hangs without arming its own budget
    if (max_cycles > 0 && core_cycles == 64'(max_cycles))
      $fatal(1, "watchdog: %0d core cycles in one run", core_cycles);
  end

  // ==========================================================================
  // Sample player
  // ==========================================================================
  logic               adc_valid;
  logic   [ADC_W-1:0] adc_i;
  logic   [ADC_W-1:0] adc_q;
  logic               player_open_q;
  integer             sample_fd;
  logic   [     23:0] sample_word;
  integer             sample_got;

  initial begin
    sample_fd     = 0;
    player_open_q = 1'b0;
    player_count  = '0;
    player_done   = 1'b0;
    adc_valid     = 1'b0;
    adc_i         = '0;
    adc_q         = '0;
  end

  // A file opens on a rising player_open and plays while player_run is high
  always @(posedge adc_clk) begin
    player_open_q <= player_open;
    adc_valid     <= 1'b0;

    if (player_open && !player_open_q) begin
      if (sample_fd != 0) $fclose(sample_fd);
      sample_fd = $fopen($sformatf("%s/samples_%0d.hex", sample_dir, player_file), "r");
      if (sample_fd == 0) $fatal(1, "sample file %0d not found in %s", player_file, sample_dir);
      player_count <= '0;
      player_done  <= 1'b0;
    end else if (player_run && sample_fd != 0 && !player_done) begin
      sample_got = $fscanf(sample_fd, "%h\n", sample_word);
      if (sample_got == 1) begin
        adc_valid    <= 1'b1;
        adc_i        <= sample_word[23:12];
        adc_q        <= sample_word[11:0];
        player_count <= player_count + 1;
      end else begin
        player_done <= 1'b1;
      end
    end
  end

  assign player_stopped = player_done || watchdog_expired;

  // ==========================================================================
  // TS consumer with random stalls
  // ==========================================================================
  logic       ts_valid;
  logic       ts_ready;
  logic       ts_start;
  logic       ts_error;
  logic [7:0] ts_data;
  logic [7:0] stall_draw;
  logic [7:0] ts_index;
  logic       ts_in_packet;

  initial begin
    ts_pkt_done   = 1'b0;
    ts_pkt_data   = '0;
    ts_pkt_error  = 1'b0;
    ts_pkt_count  = '0;
    ts_byte_count = '0;
    ts_index      = '0;
    ts_in_packet  = 1'b0;
    stall_draw    = '0;
  end

  always @(posedge clk) stall_draw <= 8'($urandom);

  // Stopped consumer
  logic [31:0] ts_stop_count;
  logic        ts_stop_kick_q;

  initial begin
    ts_stop_count  = '0;
    ts_stop_kick_q = 1'b0;
  end

  always @(posedge clk) begin
    ts_stop_kick_q <= ts_stop_kick;
    if (ts_stop_kick !== ts_stop_kick_q) ts_stop_count <= ts_stop_cycles;
    else if (ts_stop_count != 0) ts_stop_count <= ts_stop_count - 1;
  end

  assign ts_stopped = ts_stop_count != 0;
  assign ts_ready   = rst_n && !ts_stopped && (stall_draw >= ts_stall_level);

  // Bytes are gathered per packet so that the test wakes once per packet
  always @(posedge clk) begin
    ts_pkt_done <= 1'b0;
    if (ts_valid && ts_ready) begin
      ts_byte_count <= ts_byte_count + 1;
      if (ts_start) begin
        ts_index                <= 8'd1;
        ts_in_packet            <= 1'b1;
        ts_pkt_data[188*8-1-:8] <= ts_data;
        ts_pkt_error            <= ts_error;
      end else if (ts_in_packet) begin
        ts_pkt_data[188*8-1-8*ts_index-:8] <= ts_data;
        ts_index                           <= ts_index + 1;
        if (ts_index == 8'd187) begin
          ts_in_packet <= 1'b0;
          ts_pkt_done  <= 1'b1;
          ts_pkt_count <= ts_pkt_count + 1;
        end
      end
    end
  end

  // ==========================================================================
  // DRAM model
  // ==========================================================================
  // AXI4 between the design and the DRAM model
  logic [  AXI_ID_W-1:0] m_axi_awid;
  logic [AXI_ADDR_W-1:0] m_axi_awaddr;
  logic [           7:0] m_axi_awlen;
  logic [           2:0] m_axi_awsize;
  logic [           1:0] m_axi_awburst;
  logic                  m_axi_awlock;
  logic [           3:0] m_axi_awcache;
  logic [           2:0] m_axi_awprot;
  logic [           3:0] m_axi_awqos;
  logic                  m_axi_awvalid;
  logic [AXI_DATA_W-1:0] m_axi_wdata;
  logic [AXI_STRB_W-1:0] m_axi_wstrb;
  logic                  m_axi_wlast;
  logic                  m_axi_wvalid;
  logic                  m_axi_bready;
  logic [  AXI_ID_W-1:0] m_axi_arid;
  logic [AXI_ADDR_W-1:0] m_axi_araddr;
  logic [           7:0] m_axi_arlen;
  logic [           2:0] m_axi_arsize;
  logic [           1:0] m_axi_arburst;
  logic                  m_axi_arlock;
  logic [           3:0] m_axi_arcache;
  logic [           2:0] m_axi_arprot;
  logic [           3:0] m_axi_arqos;
  logic                  m_axi_arvalid;
  logic                  m_axi_rready;

  logic                  m_axi_awready;
  logic                  m_axi_wready;
  logic [  AXI_ID_W-1:0] m_axi_bid;
  logic [           1:0] m_axi_bresp;
  logic                  m_axi_bvalid;
  logic                  m_axi_arready;
  logic [  AXI_ID_W-1:0] m_axi_rid;
  logic [AXI_DATA_W-1:0] m_axi_rdata;
  logic [           1:0] m_axi_rresp;
  logic                  m_axi_rlast;
  logic                  m_axi_rvalid;

  // Answers of the harness's DRAM model
  logic                  sv_axi_awready;
  logic                  sv_axi_wready;
  logic [  AXI_ID_W-1:0] sv_axi_bid;
  logic [           1:0] sv_axi_bresp;
  logic                  sv_axi_bvalid;
  logic                  sv_axi_arready;
  logic [  AXI_ID_W-1:0] sv_axi_rid;
  logic [AXI_DATA_W-1:0] sv_axi_rdata;
  logic [           1:0] sv_axi_rresp;
  logic                  sv_axi_rlast;
  logic                  sv_axi_rvalid;

  // Route to the bus model of the test
  assign ram_axi_awid    = m_axi_awid;
  assign ram_axi_awaddr  = m_axi_awaddr;
  assign ram_axi_awlen   = m_axi_awlen;
  assign ram_axi_awsize  = m_axi_awsize;
  assign ram_axi_awburst = m_axi_awburst;
  assign ram_axi_awlock  = m_axi_awlock;
  assign ram_axi_awcache = m_axi_awcache;
  assign ram_axi_awprot  = m_axi_awprot;
  assign ram_axi_awqos   = m_axi_awqos;
  assign ram_axi_awvalid = dram_external && m_axi_awvalid;
  assign ram_axi_wdata   = m_axi_wdata;
  assign ram_axi_wstrb   = m_axi_wstrb;
  assign ram_axi_wlast   = m_axi_wlast;
  assign ram_axi_wvalid  = dram_external && m_axi_wvalid;
  assign ram_axi_bready  = dram_external && m_axi_bready;
  assign ram_axi_arid    = m_axi_arid;
  assign ram_axi_araddr  = m_axi_araddr;
  assign ram_axi_arlen   = m_axi_arlen;
  assign ram_axi_arsize  = m_axi_arsize;
  assign ram_axi_arburst = m_axi_arburst;
  assign ram_axi_arlock  = m_axi_arlock;
  assign ram_axi_arcache = m_axi_arcache;
  assign ram_axi_arprot  = m_axi_arprot;
  assign ram_axi_arqos   = m_axi_arqos;
  assign ram_axi_arvalid = dram_external && m_axi_arvalid;
  assign ram_axi_rready  = dram_external && m_axi_rready;

  assign m_axi_awready   = dram_external ? ram_axi_awready : sv_axi_awready;
  assign m_axi_wready    = dram_external ? ram_axi_wready : sv_axi_wready;
  assign m_axi_bid       = dram_external ? ram_axi_bid : sv_axi_bid;
  assign m_axi_bresp     = dram_external ? ram_axi_bresp : sv_axi_bresp;
  assign m_axi_bvalid    = dram_external ? ram_axi_bvalid : sv_axi_bvalid;
  assign m_axi_arready   = dram_external ? ram_axi_arready : sv_axi_arready;
  assign m_axi_rid       = dram_external ? ram_axi_rid : sv_axi_rid;
  assign m_axi_rdata     = dram_external ? ram_axi_rdata : sv_axi_rdata;
  assign m_axi_rresp     = dram_external ? ram_axi_rresp : sv_axi_rresp;
  assign m_axi_rlast     = dram_external ? ram_axi_rlast : sv_axi_rlast;
  assign m_axi_rvalid    = dram_external ? ram_axi_rvalid : sv_axi_rvalid;

  dld_tb_dram #(
      .ID_W  (AXI_ID_W),
      .ADDR_W(AXI_ADDR_W),
      .DATA_W(AXI_DATA_W)
  ) u_dram (
      .clk              (clk),
      .rst_n            (rst_n),
      .stall_level      (dram_stall_level),
      .seed             (dram_seed),
      .hold             (dram_hold),
      .write_error_every(dram_write_error_every),
      .read_error_every (dram_read_error_every),
      .write_errors     (dram_write_errors),
      .read_errors      (dram_read_errors),
      .erase_kick       (dram_erase_kick),
      .erase_attempts   (dram_erase_attempts),
      .cycle            (core_cycles),
      .erasures         (dram_erasures),
      .erased_cycle     (dram_erased_cycle),
      .awid             (m_axi_awid),
      .awaddr           (m_axi_awaddr),
      .awlen            (m_axi_awlen),
      .awvalid          (!dram_external && m_axi_awvalid),
      .awready          (sv_axi_awready),
      .wdata            (m_axi_wdata),
      .wlast            (m_axi_wlast),
      .wvalid           (!dram_external && m_axi_wvalid),
      .wready           (sv_axi_wready),
      .bid              (sv_axi_bid),
      .bresp            (sv_axi_bresp),
      .bvalid           (sv_axi_bvalid),
      .bready           (!dram_external && m_axi_bready),
      .arid             (m_axi_arid),
      .araddr           (m_axi_araddr),
      .arlen            (m_axi_arlen),
      .arvalid          (!dram_external && m_axi_arvalid),
      .arready          (sv_axi_arready),
      .rid              (sv_axi_rid),
      .rdata            (sv_axi_rdata),
      .rresp            (sv_axi_rresp),
      .rlast            (sv_axi_rlast),
      .rvalid           (sv_axi_rvalid),
      .rready           (!dram_external && m_axi_rready)
  );

  // ==========================================================================
  // Table loader
  // ==========================================================================
  logic                  loader_psel;
  logic                  loader_penable;
  logic [APB_ADDR_W-1:0] loader_paddr;
  logic [APB_DATA_W-1:0] loader_pwdata;
  logic                  dut_psel;
  logic                  dut_penable;
  logic                  dut_pwrite;
  logic [APB_ADDR_W-1:0] dut_paddr;
  logic [APB_DATA_W-1:0] dut_pwdata;
  logic [           3:0] dut_pstrb;
  logic [           2:0] dut_pprot;

  dld_tb_apb_loader #(
      .ADDR_W(APB_ADDR_W),
      .DATA_W(APB_DATA_W)
  ) u_loader (
      .clk    (clk),
      .kick   (loader_kick),
      .busy   (loader_busy),
      .words  (loader_words),
      .errors (loader_errors),
      .psel   (loader_psel),
      .penable(loader_penable),
      .paddr  (loader_paddr),
      .pwdata (loader_pwdata),
      .pready (apb_pready),
      .pslverr(apb_pslverr)
  );

  assign dut_psel    = loader_busy ? loader_psel : apb_psel;
  assign dut_penable = loader_busy ? loader_penable : apb_penable;
  assign dut_pwrite  = loader_busy ? 1'b1 : apb_pwrite;
  assign dut_paddr   = loader_busy ? loader_paddr : apb_paddr;
  assign dut_pwdata  = loader_busy ? loader_pwdata : apb_pwdata;
  assign dut_pstrb   = loader_busy ? 4'hF : apb_pstrb;
  assign dut_pprot   = loader_busy ? 3'b010 : apb_pprot;

  // ==========================================================================
  // Device under test
  // ==========================================================================
  // A netlist has no parameters, so the ports-only harness sets none
  dld_top #(
`ifndef DLD_TB_PORTS_ONLY
      .AXI_ID_W(AXI_ID_W)
`endif
  ) u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .adc_clk      (adc_clk),
      .adc_rst_n    (adc_rst_n),
      .adc_valid    (adc_valid),
      .adc_i        (adc_i),
      .adc_q        (adc_q),
      .psel         (dut_psel),
      .penable      (dut_penable),
      .pwrite       (dut_pwrite),
      .paddr        (dut_paddr),
      .pwdata       (dut_pwdata),
      .pstrb        (dut_pstrb),
      .pprot        (dut_pprot),
      .pready       (apb_pready),
      .prdata       (apb_prdata),
      .pslverr      (apb_pslverr),
      .m_axi_awid   (m_axi_awid),
      .m_axi_awaddr (m_axi_awaddr),
      .m_axi_awlen  (m_axi_awlen),
      .m_axi_awsize (m_axi_awsize),
      .m_axi_awburst(m_axi_awburst),
      .m_axi_awlock (m_axi_awlock),
      .m_axi_awcache(m_axi_awcache),
      .m_axi_awprot (m_axi_awprot),
      .m_axi_awqos  (m_axi_awqos),
      .m_axi_awvalid(m_axi_awvalid),
      .m_axi_awready(m_axi_awready),
      .m_axi_wdata  (m_axi_wdata),
      .m_axi_wstrb  (m_axi_wstrb),
      .m_axi_wlast  (m_axi_wlast),
      .m_axi_wvalid (m_axi_wvalid),
      .m_axi_wready (m_axi_wready),
      .m_axi_bid    (m_axi_bid),
      .m_axi_bresp  (m_axi_bresp),
      .m_axi_bvalid (m_axi_bvalid),
      .m_axi_bready (m_axi_bready),
      .m_axi_arid   (m_axi_arid),
      .m_axi_araddr (m_axi_araddr),
      .m_axi_arlen  (m_axi_arlen),
      .m_axi_arsize (m_axi_arsize),
      .m_axi_arburst(m_axi_arburst),
      .m_axi_arlock (m_axi_arlock),
      .m_axi_arcache(m_axi_arcache),
      .m_axi_arprot (m_axi_arprot),
      .m_axi_arqos  (m_axi_arqos),
      .m_axi_arvalid(m_axi_arvalid),
      .m_axi_arready(m_axi_arready),
      .m_axi_rid    (m_axi_rid),
      .m_axi_rdata  (m_axi_rdata),
      .m_axi_rresp  (m_axi_rresp),
      .m_axi_rlast  (m_axi_rlast),
      .m_axi_rvalid (m_axi_rvalid),
      .m_axi_rready (m_axi_rready),
      .ts_data      (ts_data),
      .ts_valid     (ts_valid),
      .ts_start     (ts_start),
      .ts_error     (ts_error),
      .ts_ready     (ts_ready),
      .irq          (irq),
      .lock         (lock)
  );

  // ==========================================================================
  // Port checks
  // ==========================================================================
  // The checks are immediate assertions on the core clock, because the
  // simulator compiles concurrent ones only in its slower form. A check of
  // one cycle against the next compares with the values held below and is
  // off where rst_n was low in either cycle.
  logic                               checked_q;
  logic                               ts_stalled_q;
  logic [                        9:0] ts_held_q;
  logic                               aw_stalled_q;
  logic [  AXI_ADDR_W+8+AXI_ID_W-1:0] aw_held_q;
  logic                               ar_stalled_q;
  logic [  AXI_ADDR_W+8+AXI_ID_W-1:0] ar_held_q;
  logic                               w_stalled_q;
  logic [AXI_DATA_W+1+AXI_STRB_W-1:0] w_held_q;

  initial checked_q = 1'b0;

  always @(posedge clk) begin
    checked_q    <= rst_n;
    ts_stalled_q <= ts_valid && !ts_ready;
    ts_held_q    <= {ts_data, ts_start, ts_error};
    aw_stalled_q <= m_axi_awvalid && !m_axi_awready;
    aw_held_q    <= {m_axi_awaddr, m_axi_awlen, m_axi_awid};
    ar_stalled_q <= m_axi_arvalid && !m_axi_arready;
    ar_held_q    <= {m_axi_araddr, m_axi_arlen, m_axi_arid};
    w_stalled_q  <= m_axi_wvalid && !m_axi_wready;
    w_held_q     <= {m_axi_wdata, m_axi_wlast, m_axi_wstrb};

    // Outputs quiet in reset
    if (!rst_n)
      assert (!apb_pready && !ts_valid && !m_axi_awvalid && !m_axi_wvalid && !m_axi_arvalid
              && !m_axi_bready && !m_axi_rready && !irq && !lock)
      else $error("an output is active while rst_n is low");

    if (rst_n) begin
      // Stream rules of the TS port
      if (checked_q && ts_stalled_q)
        assert (ts_valid && {ts_data, ts_start, ts_error} == ts_held_q)
        else $error("TS byte changed or withdrawn while stalled");

      if (ts_valid && ts_start)
        assert (ts_data == 8'h47)
        else $error("TS packet does not start with 0x47");

      if (ts_valid && ts_start)
        assert (!ts_in_packet)
        else $error("TS packet started before the previous one had 188 bytes");

      if (ts_valid && ts_in_packet && !ts_start)
        assert (ts_error == ts_pkt_error)
        else $error("ts_error changed inside a packet");

      if (ts_valid && !ts_start)
        assert (ts_in_packet)
        else $error("TS byte offered outside a packet");

      // AXI write address, read address and write data held while stalled
      if (checked_q && aw_stalled_q)
        assert (m_axi_awvalid && {m_axi_awaddr, m_axi_awlen, m_axi_awid} == aw_held_q)
        else $error("AXI write address changed while stalled");

      if (checked_q && ar_stalled_q)
        assert (m_axi_arvalid && {m_axi_araddr, m_axi_arlen, m_axi_arid} == ar_held_q)
        else $error("AXI read address changed while stalled");

      if (checked_q && w_stalled_q)
        assert (m_axi_wvalid && {m_axi_wdata, m_axi_wlast, m_axi_wstrb} == w_held_q)
        else $error("AXI write data changed while stalled");

      // Bursts of four aligned 16-byte beats, every strobe set
      if (m_axi_awvalid)
        assert (m_axi_awlen == 8'd3 && m_axi_awsize == 3'd4 && m_axi_awburst == 2'b01
                && m_axi_awaddr[5:0] == '0)
        else $error("AXI write burst is not four aligned 16-byte beats");

      if (m_axi_arvalid)
        assert (m_axi_arlen == 8'd3 && m_axi_arsize == 3'd4 && m_axi_arburst == 2'b01
                && m_axi_araddr[5:0] == '0)
        else $error("AXI read burst is not four aligned 16-byte beats");

      if (m_axi_wvalid)
        assert (&m_axi_wstrb)
        else $error("AXI write strobes not all set");
    end
  end

  // ==========================================================================
  // Cycle alarm and drain detector
  // ==========================================================================
  // Long waits of the tests end on alarm_hit instead of counting clock edges
  // in Python.
  assign alarm_hit = core_cycles == alarm_cycle;

  // The chain is busy while any boundary from the front end to the TS port,
  // or the AXI port, offers a transfer, or while a unit reports work in
  // hand. The idle flags cover a transform or a decode that offers nothing
  // at its boundaries for a long time, so that a short quiet count is
  // enough. The deinterleaver and the outer decoder's packet stage never
  // report idle while enabled, and their work shows on the AXI port and at
  // the TS port, so the outer decoder counts by its syndrome and Chien
  // stages alone.
  logic        units_busy;
  logic        chain_busy;
  logic [31:0] drain_count;
  logic        drain_kick_q;

  initial begin
    drain_count  = '0;
    drain_kick_q = 1'b0;
  end

  // The ports-only harness, which also runs a netlist, sees no unit and
  // counts quiet cycles at the TS and AXI ports alone
`ifdef DLD_TB_PORTS_ONLY
  assign units_busy = 1'b0;
  assign chain_busy = ts_valid || m_axi_awvalid || m_axi_wvalid || m_axi_bvalid
      || m_axi_arvalid || m_axi_rvalid;
`else
  assign units_busy = !(u_dut.all_ctrl_idle.chest && u_dut.all_ctrl_idle.hdrrm
      && u_dut.all_ctrl_idle.xform && u_dut.all_ctrl_idle.eq && u_dut.all_ctrl_idle.demap
      && u_dut.all_ctrl_idle.ldpc && u_dut.u_outer.syn_idle && u_dut.u_outer.chien_idle);

  assign chain_busy = units_busy || u_dut.fe_acq_valid || u_dut.acq_ring_valid
      || u_dut.fring_fseq_frame_valid || u_dut.fseq_fring_release
      || u_dut.chest_xf_load_valid || u_dut.hdrrm_xf_load_valid
      || u_dut.chest_hdrrm_tap_valid || u_dut.fdi_tdi_valid || u_dut.tdi_demap_valid
      || u_dut.demap_ldpc_valid || u_dut.ldpc_outer_valid || ts_valid
      || m_axi_awvalid || m_axi_wvalid || m_axi_bvalid || m_axi_arvalid || m_axi_rvalid;
`endif

  always @(posedge clk) begin
    drain_kick_q <= drain_kick;
    if (drain_kick !== drain_kick_q || chain_busy) drain_count <= '0;
    else if (drain_count != '1) drain_count <= drain_count + 1;
  end

  assign drain_done = drain_count >= drain_quiet_cycles;

  // The bus model draws its random stalls only while ram_axi_busy is high
  localparam int unsigned RamAxiLinger = 64;

  logic [6:0] ram_axi_quiet;

  initial ram_axi_quiet = 7'(RamAxiLinger);

  always @(posedge clk) begin
    if (ram_axi_awvalid || ram_axi_wvalid || ram_axi_bvalid || ram_axi_arvalid || ram_axi_rvalid)
      ram_axi_quiet <= '0;
    else if (ram_axi_quiet != 7'(RamAxiLinger)) ram_axi_quiet <= ram_axi_quiet + 1;
  end

  assign ram_axi_busy = ram_axi_quiet != 7'(RamAxiLinger);

endmodule
