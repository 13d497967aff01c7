// ============================================================================
// dld_tdi_cover.sv : cover points of AXI pauses
// ============================================================================

module dld_tdi_cover (
    input logic clk,
    input logic rst_n,
    input logic m_axi_awvalid,
    input logic m_axi_awready,
    input logic m_axi_wvalid,
    input logic m_axi_wready,
    input logic m_axi_bvalid,
    input logic m_axi_bready,
    input logic m_axi_arvalid,
    input logic m_axi_arready,
    input logic m_axi_rvalid,
    input logic m_axi_rready,
    input logic wr_open,
    input logic rd_open
);

  logic aw_pause;
  logic w_pause;
  logic b_pause;
  logic ar_pause;
  logic r_pause;

  // The B and R pauses are the DRAM holding back a response with a burst open
  assign aw_pause = m_axi_awvalid && !m_axi_awready;
  assign w_pause  = m_axi_wvalid && !m_axi_wready;
  assign b_pause  = wr_open && m_axi_bready && !m_axi_bvalid;
  assign ar_pause = m_axi_arvalid && !m_axi_arready;
  assign r_pause  = rd_open && m_axi_rready && !m_axi_rvalid;

  covergroup tdi_cover_cg @(posedge clk iff rst_n);
    c_aw_pause : coverpoint aw_pause {bins hit = {1'b1};}
    c_w_pause  : coverpoint w_pause {bins hit = {1'b1};}
    c_b_pause  : coverpoint b_pause {bins hit = {1'b1};}
    c_ar_pause : coverpoint ar_pause {bins hit = {1'b1};}
    c_r_pause  : coverpoint r_pause {bins hit = {1'b1};}
  endgroup

  tdi_cover_cg points = new();

endmodule
