// ============================================================================
// dld_gate_reset_tb.sv : reset of the synthesized netlist from X
// ============================================================================

`timescale 1ns / 1ps

module dld_gate_reset_tb;

  // ==========================================================================
  // Timing
  // ==========================================================================
  localparam real         CoreHalf     = 0.8267;
  localparam real         AdcHalf      = 16.5344;
  localparam int unsigned ResetCycles  = 64;
  localparam int unsigned CheckCycles  = 2000;
  localparam int unsigned ApbTimeout   = 64;
  localparam logic [31:0] RegId        = 32'h000;
  localparam logic [31:0] RegCtrl      = 32'h008;

  // ==========================================================================
  // Ports of dld_top
  // ==========================================================================
  logic         clk = 1'b0;
  logic         rst_n = 1'b0;
  logic         adc_clk = 1'b0;
  logic         adc_rst_n = 1'b0;
  logic         adc_valid = 1'b0;
  logic [11:0]  adc_i = '0;
  logic [11:0]  adc_q = '0;
  logic         psel = 1'b0;
  logic         penable = 1'b0;
  logic         pwrite = 1'b0;
  logic [15:0]  paddr = '0;
  logic [31:0]  pwdata = '0;
  logic [3:0]   pstrb = '0;
  logic [2:0]   pprot = '0;
  logic         pready;
  logic [31:0]  prdata;
  logic         pslverr;
  logic [3:0]   m_axi_awid;
  logic [31:0]  m_axi_awaddr;
  logic [7:0]   m_axi_awlen;
  logic [2:0]   m_axi_awsize;
  logic [1:0]   m_axi_awburst;
  logic         m_axi_awlock;
  logic [3:0]   m_axi_awcache;
  logic [2:0]   m_axi_awprot;
  logic [3:0]   m_axi_awqos;
  logic         m_axi_awvalid;
  logic         m_axi_awready = 1'b1;
  logic [127:0] m_axi_wdata;
  logic [15:0]  m_axi_wstrb;
  logic         m_axi_wlast;
  logic         m_axi_wvalid;
  logic         m_axi_wready = 1'b1;
  logic [3:0]   m_axi_bid = '0;
  logic [1:0]   m_axi_bresp = '0;
  logic         m_axi_bvalid = 1'b0;
  logic         m_axi_bready;
  logic [3:0]   m_axi_arid;
  logic [31:0]  m_axi_araddr;
  logic [7:0]   m_axi_arlen;
  logic [2:0]   m_axi_arsize;
  logic [1:0]   m_axi_arburst;
  logic         m_axi_arlock;
  logic [3:0]   m_axi_arcache;
  logic [2:0]   m_axi_arprot;
  logic [3:0]   m_axi_arqos;
  logic         m_axi_arvalid;
  logic         m_axi_arready = 1'b1;
  logic [3:0]   m_axi_rid = '0;
  logic [127:0] m_axi_rdata = '0;
  logic [1:0]   m_axi_rresp = '0;
  logic         m_axi_rlast = 1'b0;
  logic         m_axi_rvalid = 1'b0;
  logic         m_axi_rready;
  logic [7:0]   ts_data;
  logic         ts_valid;
  logic         ts_start;
  logic         ts_error;
  logic         ts_ready = 1'b1;
  logic         irq;
  logic         lock;

  always #(CoreHalf) clk = ~clk;
  always #(AdcHalf) adc_clk = ~adc_clk;

  dld_top u_dut (
    .clk           (clk),
    .rst_n         (rst_n),
    .adc_clk       (adc_clk),
    .adc_rst_n     (adc_rst_n),
    .adc_valid     (adc_valid),
    .adc_i         (adc_i),
    .adc_q         (adc_q),
    .psel          (psel),
    .penable       (penable),
    .pwrite        (pwrite),
    .paddr         (paddr),
    .pwdata        (pwdata),
    .pstrb         (pstrb),
    .pprot         (pprot),
    .pready        (pready),
    .prdata        (prdata),
    .pslverr       (pslverr),
    .m_axi_awid    (m_axi_awid),
    .m_axi_awaddr  (m_axi_awaddr),
    .m_axi_awlen   (m_axi_awlen),
    .m_axi_awsize  (m_axi_awsize),
    .m_axi_awburst (m_axi_awburst),
    .m_axi_awlock  (m_axi_awlock),
    .m_axi_awcache (m_axi_awcache),
    .m_axi_awprot  (m_axi_awprot),
    .m_axi_awqos   (m_axi_awqos),
    .m_axi_awvalid (m_axi_awvalid),
    .m_axi_awready (m_axi_awready),
    .m_axi_wdata   (m_axi_wdata),
    .m_axi_wstrb   (m_axi_wstrb),
    .m_axi_wlast   (m_axi_wlast),
    .m_axi_wvalid  (m_axi_wvalid),
    .m_axi_wready  (m_axi_wready),
    .m_axi_bid     (m_axi_bid),
    .m_axi_bresp   (m_axi_bresp),
    .m_axi_bvalid  (m_axi_bvalid),
    .m_axi_bready  (m_axi_bready),
    .m_axi_arid    (m_axi_arid),
    .m_axi_araddr  (m_axi_araddr),
    .m_axi_arlen   (m_axi_arlen),
    .m_axi_arsize  (m_axi_arsize),
    .m_axi_arburst (m_axi_arburst),
    .m_axi_arlock  (m_axi_arlock),
    .m_axi_arcache (m_axi_arcache),
    .m_axi_arprot  (m_axi_arprot),
    .m_axi_arqos   (m_axi_arqos),
    .m_axi_arvalid (m_axi_arvalid),
    .m_axi_arready (m_axi_arready),
    .m_axi_rid     (m_axi_rid),
    .m_axi_rdata   (m_axi_rdata),
    .m_axi_rresp   (m_axi_rresp),
    .m_axi_rlast   (m_axi_rlast),
    .m_axi_rvalid  (m_axi_rvalid),
    .m_axi_rready  (m_axi_rready),
    .ts_data       (ts_data),
    .ts_valid      (ts_valid),
    .ts_start      (ts_start),
    .ts_error      (ts_error),
    .ts_ready      (ts_ready),
    .irq           (irq),
    .lock          (lock)
  );

  // ==========================================================================
  // Control outputs
  // ==========================================================================
  localparam int unsigned ControlCount = 13;

  logic [ControlCount-1:0] control;
  string                   control_names[ControlCount] = '{
    "lock", "irq", "ts_error", "ts_start", "ts_valid", "m_axi_rready",
    "m_axi_arvalid", "m_axi_bready", "m_axi_wlast", "m_axi_wvalid",
    "m_axi_awvalid", "pslverr", "pready"
  };

  assign control = {
    pready, pslverr, m_axi_awvalid, m_axi_wvalid, m_axi_wlast, m_axi_bready,
    m_axi_arvalid, m_axi_rready, ts_valid, ts_start, ts_error, irq, lock
  };

  int unsigned unknown_cycles = 0;
  int unsigned checked_cycles = 0;
  int unsigned unknown_count[ControlCount];
  bit          checking       = 1'b0;

  always @(negedge clk) begin
    if (checking) begin
      checked_cycles++;
      if ($isunknown(control)) begin
        unknown_cycles++;
      end
      for (int index = 0; index < ControlCount; index++) begin
        if ($isunknown(control[index])) begin
          if (unknown_count[index] == 0) begin
            $error("cycle %0d after reset: %s is %b", checked_cycles,
                   control_names[index], control[index]);
          end
          unknown_count[index]++;
        end
      end
    end
  end

  // ==========================================================================
  // Register read after reset
  // ==========================================================================
  task automatic apb_read(input logic [15:0] address, output logic [31:0] data);
    int unsigned waited = 0;

    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b0;
    paddr   <= address;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < ApbTimeout);
    data = prdata;
    if (pready !== 1'b1) begin
      $error("APB read of 0x%03h not answered in %0d cycles", address, ApbTimeout);
    end else if (pslverr !== 1'b0 || $isunknown(prdata)) begin
      $error("APB read of 0x%03h: pslverr %b prdata %h", address, pslverr, prdata);
    end
    psel    <= 1'b0;
    penable <= 1'b0;
  endtask

  task automatic apb_write(input logic [15:0] address, input logic [31:0] data);
    int unsigned waited = 0;

    @(posedge clk);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= 1'b1;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= 4'hf;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
      waited++;
    end while (pready !== 1'b1 && waited < ApbTimeout);
    if (pready !== 1'b1 || pslverr !== 1'b0) begin
      $error("APB write of 0x%03h: pready %b pslverr %b", address, pready, pslverr);
    end
    psel    <= 1'b0;
    penable <= 1'b0;
    pwrite  <= 1'b0;
  endtask

  // ==========================================================================
  // Tuner samples for the speed run
  // ==========================================================================
  // With +traffic_cycles=N the receiver is enabled after the reset check and
  // takes random samples for N core cycles, which gives the simulation rate
  // of the netlist with the front end and the header search running.
  int unsigned traffic_cycles = 0;
  bit          traffic        = 1'b0;

  always @(posedge adc_clk) begin
    if (traffic) begin
      adc_valid <= 1'b1;
      adc_i     <= 12'($urandom);
      adc_q     <= 12'($urandom);
    end else begin
      adc_valid <= 1'b0;
    end
  end

  // ==========================================================================
  // Sequence
  // ==========================================================================
  initial begin
    logic [31:0] id_value;

    // Both resets held, the tuner reset released first
    repeat (ResetCycles) @(posedge clk);
    @(posedge adc_clk);
    adc_rst_n <= 1'b1;
    repeat (4) @(posedge adc_clk);
    @(posedge clk);
    rst_n <= 1'b1;

    // The core reset passes two synchronizer stages before the units leave reset
    repeat (4) @(posedge clk);
    checking = 1'b1;
    repeat (CheckCycles) @(posedge clk);

    apb_read(RegId, id_value);
    repeat (16) @(posedge clk);

    if ($value$plusargs("traffic_cycles=%d", traffic_cycles) && traffic_cycles > 0) begin
      apb_write(RegCtrl, 32'h1);
      traffic = 1'b1;
      repeat (traffic_cycles) @(posedge clk);
      traffic = 1'b0;
    end
    checking = 1'b0;

    for (int index = 0; index < ControlCount; index++) begin
      $display("%-14s unknown in %0d of %0d cycles", control_names[index],
               unknown_count[index], checked_cycles);
    end
    if (unknown_cycles != 0) begin
      $error("%0d of %0d cycles after reset with an unknown control output",
             unknown_cycles, checked_cycles);
    end
    $display("gate reset: %0d cycles checked, %0d with an unknown control output, ID 0x%08h, %0d cycles of samples",
             checked_cycles, unknown_cycles, id_value, traffic_cycles);
    $finish;
  end

endmodule
