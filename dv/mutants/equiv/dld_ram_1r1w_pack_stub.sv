// ============================================================================
// dld_ram_1r1w_pack_stub.sv : empty packed RAM for equivalence miters
// ============================================================================

(* blackbox *)
module dld_ram_1r1w_pack #(
    parameter  int unsigned WORDS     = 1024,
    parameter  int unsigned WIDTH     = 24,
    parameter  int unsigned SLOTS     = 8,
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
endmodule
