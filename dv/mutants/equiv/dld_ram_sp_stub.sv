// ============================================================================
// dld_ram_sp_stub.sv : empty one-port RAM for equivalence miters
// ============================================================================

(* blackbox *)
module dld_ram_sp #(
    parameter  int unsigned WORDS  = 1024,
    parameter  int unsigned WIDTH  = 32,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
) (
    input  logic              clk,
    input  logic              en,
    input  logic              we,
    input  logic [ADDR_W-1:0] addr,
    input  logic [ WIDTH-1:0] wdata,
    output logic [ WIDTH-1:0] rdata
);
endmodule
