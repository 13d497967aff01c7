// ============================================================================
// dld_fe_rrc_coef.sv : matched filter coefficients and table access
// ============================================================================

module dld_fe_rrc_coef
  import dld_pkg::*;
#(
    parameter int unsigned COEFS = 65
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  dld_tbl_req_t                  tbl_req,
    output logic         [TBL_DATA_W-1:0] tbl_rdata,
    output logic signed  [          15:0] coef     [COEFS]
);

  localparam int unsigned COEF_ADDR_W = $clog2(COEFS);
  localparam logic [TBL_ADDR_W-1:0] LAST_WORD = TBL_ADDR_W'(COEFS - 1);

  logic                   hit;
  logic                   read_hit;
  logic [COEF_ADDR_W-1:0] word;
  logic [COEF_ADDR_W-1:0] read_addr;

  assign word = tbl_req.addr[COEF_ADDR_W-1:0];

  assign hit  = tbl_req.valid && (tbl_req.sel == TBL_RRC) && (tbl_req.addr <= LAST_WORD);

  // Writes are registered once before the coefficient decode, because the
  // request reaches every table of the block. An APB transfer takes at least
  // two cycles, so a read that follows a write still returns the new word.
  logic                   write_s1;
  logic [COEF_ADDR_W-1:0] write_word_s1;
  logic signed [15:0]     write_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      write_s1      <= 1'b0;
      write_word_s1 <= '0;
      write_data_s1 <= '0;
    end else begin
      write_s1 <= hit && tbl_req.write;
      if (hit && tbl_req.write) begin
        write_word_s1 <= word;
        write_data_s1 <= tbl_req.wdata[15:0];
      end
    end
  end

  // Write, and readback two cycles after the request
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      coef      <= '{default: '0};
      read_hit  <= 1'b0;
      read_addr <= '0;
      tbl_rdata <= '0;
    end else begin
      for (int k = 0; k < COEFS; k++) begin
        if (write_s1 && (write_word_s1 == COEF_ADDR_W'(k))) begin
          coef[k] <= write_data_s1;
        end
      end
      read_hit  <= hit && !tbl_req.write;
      read_addr <= word;
      tbl_rdata <= '0;
      for (int k = 0; k < COEFS; k++) begin
        if (read_hit && (read_addr == COEF_ADDR_W'(k))) begin
          tbl_rdata <= TBL_DATA_W'(unsigned'(coef[k]));
        end
      end
    end
  end

endmodule
