// ============================================================================
// dld_ram_sp.sv : one-port RAM wrapper
// ============================================================================

module dld_ram_sp #(
    parameter  int unsigned WORDS     = 1024,
    parameter  int unsigned WIDTH     = 32,
    parameter  int unsigned MAX_TILES = 16,
    localparam int unsigned ADDR_W    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [ WIDTH-1:0] wdata,
  output logic [ WIDTH-1:0] rdata
);

  localparam int unsigned FLOP_BITS = 4096;

  // Flops up to 4,096 bits, platform macros above
  if (WORDS * WIDTH > FLOP_BITS) begin : g_macros
    dld_ram_sp_tiles #(
        .WORDS    (WORDS),
        .WIDTH    (WIDTH),
        .MAX_TILES(MAX_TILES)
    ) u_tiles (
        .clk  (clk),
        .en   (en),
        .we   (we),
        .addr (addr),
        .wdata(wdata),
        .rdata(rdata)
    );
  end else begin : g_flops
    logic [WIDTH-1:0] mem[WORDS];

    // A write leaves rdata unchanged, as on the macros. An address past the
    // last word reads as zero.
    always_ff @(posedge clk) begin
      if (en) begin
        if (we) begin
          mem[addr] <= wdata;
        end else begin
          rdata <= (32'(addr) < WORDS) ? mem[addr] : '0;
        end
      end
    end
  end

endmodule
