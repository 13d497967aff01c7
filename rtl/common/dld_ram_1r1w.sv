// ============================================================================
// dld_ram_1r1w.sv : one-read one-write RAM wrapper
// ============================================================================

module dld_ram_1r1w #(
    parameter  int unsigned WORDS     = 128,
    parameter  int unsigned WIDTH     = 64,
    parameter  int unsigned MAX_TILES = 16,
    localparam int unsigned ADDR_W    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input  logic              clk,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [ WIDTH-1:0] wr_data,
  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [ WIDTH-1:0] rd_data
);

  localparam int unsigned FLOP_BITS = 4096;

  // Flops up to 4,096 bits, register-file macros above. A read of the
  // address written in the same cycle returns the old word in both.
  if (WORDS * WIDTH > FLOP_BITS) begin : g_macros
    dld_ram_1r1w_tiles #(
        .WORDS    (WORDS),
        .WIDTH    (WIDTH),
        .MAX_TILES(MAX_TILES)
    ) u_tiles (
        .clk    (clk),
        .wr_en  (wr_en),
        .wr_addr(wr_addr),
        .wr_data(wr_data),
        .wr_mask('1),
        .rd_en  (rd_en),
        .rd_addr(rd_addr),
        .rd_data(rd_data)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[WORDS];

    always_ff @(posedge clk) begin
      if (wr_en) begin
        mem[wr_addr] <= wr_data;
      end
    end

    // An address past the last word reads as zero where WORDS is no power
    // of two, so that no netlist depends on an undefined value
    always_ff @(posedge clk) begin
      if (rd_en) begin
        rd_data <= (32'(rd_addr) < WORDS) ? mem[rd_addr] : '0;
      end
    end
  end

endmodule
