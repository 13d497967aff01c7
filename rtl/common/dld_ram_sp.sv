// ============================================================================
// dld_ram_sp.sv : one-port RAM wrapper
// ============================================================================

module dld_ram_sp #(
  parameter int unsigned WORDS = 1024,
  parameter int unsigned WIDTH = 32,
  localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input  logic              clk,
  input  logic              en,
  input  logic              we,
  input  logic [ADDR_W-1:0] addr,
  input  logic [WIDTH-1:0]  wdata,
  output logic [WIDTH-1:0]  rdata
);

  // Behavioural array. Synthesis maps arrays over 4,096 bits to the
  // platform's one-port macros, which have no write mask and give read data
  // one cycle after the access, as here; a write leaves rdata unchanged.
  logic [WIDTH-1:0] mem [WORDS];

  always_ff @(posedge clk) begin
    if (en) begin
      if (we) begin
        mem[addr] <= wdata;
      end else begin
        rdata <= mem[addr];
      end
    end
  end

endmodule
