// ============================================================================
// dld_ldpc_table.sv : circulant shift tables for all three rates
// ============================================================================

module dld_ldpc_table
  import dld_pkg::*;
  import dld_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Table bus
    input  dld_tbl_req_t                  tbl_req,
    output logic         [TBL_DATA_W-1:0] tbl_rdata,

    // Decoder fetch, data one cycle after the grant
    input  logic                           fetch_req,
    input  logic           [TBL_LIN_W-1:0] fetch_addr,
    output logic                           fetch_grant,
    output dld_ldpc_circ_t                 fetch_data
);

  localparam int unsigned ENTRY_W = $bits(dld_ldpc_circ_t);

  logic                           bus_hit;
  logic           [TBL_LIN_W-1:0] bus_addr;
  logic                           bus_in_range;
  logic                           bus_access;
  logic                           ram_en;
  logic                           ram_we;
  logic           [TBL_LIN_W-1:0] ram_addr;
  dld_ldpc_circ_t                 ram_wdata;
  dld_ldpc_circ_t                 ram_rdata;
  logic                           rd_s1;
  logic                           rd_in_range_s1;

  // ==========================================================================
  // Bus decode
  // ==========================================================================
  // Region 9 holds linear words 0 to 1023 and region 10 words 1024 to 2047.
  // Words from 1536 up have no storage: writes are dropped, reads return 0.
  assign bus_hit = tbl_req.valid && ((tbl_req.sel == TBL_LDPC0) || (tbl_req.sel == TBL_LDPC1));
  assign bus_addr = {tbl_req.sel == TBL_LDPC1, tbl_req.addr};
  assign bus_in_range = (bus_addr < TBL_LIN_W'(TBL_WORDS));
  assign bus_access = bus_hit && bus_in_range;

  assign ram_wdata.last_rate = tbl_req.wdata[17];
  assign ram_wdata.last_layer = tbl_req.wdata[16];
  assign ram_wdata.col = tbl_req.wdata[13:8];
  assign ram_wdata.shift = tbl_req.wdata[6:0];

  // The bus wins a shared cycle and the fetch retries.
  assign fetch_grant = fetch_req && !bus_access;
  assign ram_en = bus_access || fetch_req;
  assign ram_we = bus_access && tbl_req.write;
  assign ram_addr = bus_access ? bus_addr : fetch_addr;

  dld_ram_sp #(
      .WORDS(TBL_WORDS),
      .WIDTH(ENTRY_W)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  assign fetch_data = ram_rdata;

  // ==========================================================================
  // Read return
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1          <= 1'b0;
      rd_in_range_s1 <= 1'b0;
      tbl_rdata      <= '0;
    end else begin
      rd_s1          <= bus_hit && !tbl_req.write;
      rd_in_range_s1 <= bus_in_range;
      if (rd_s1 && rd_in_range_s1) begin
        tbl_rdata <= {
          14'd0,
          ram_rdata.last_rate,
          ram_rdata.last_layer,
          2'd0,
          ram_rdata.col,
          1'b0,
          ram_rdata.shift
        };
      end else begin
        tbl_rdata <= '0;
      end
    end
  end

endmodule
