// ============================================================================
// dld_ldpc_sched.sv : block column hazard tracking between layers
// ============================================================================

module dld_ldpc_sched
  import dld_ldpc_pkg::*;
#(
    localparam int unsigned MASK_W = 1 << COL_W
) (
    input logic clk,
    input logic rst_n,
    input logic flush,

    // Read phase asks for a column
    input  logic             rd_req,
    input  logic [COL_W-1:0] rd_col,
    input  logic             rd_last,
    output logic             rd_grant,

    // Write phase stores a column
    input logic             wr_en,
    input logic [COL_W-1:0] wr_col
);

  // Columns read by the layer now reading, and columns of earlier layers whose
  // write is still due. Only the second set stalls a read, so a table that
  // names a column twice in one layer decodes wrongly but never hangs.
  logic [MASK_W-1:0] layer_mask;
  logic [MASK_W-1:0] pending_mask;
  logic [MASK_W-1:0] rd_onehot;
  logic [MASK_W-1:0] wr_onehot;

  assign rd_onehot = MASK_W'(1) << rd_col;
  assign wr_onehot = wr_en ? (MASK_W'(1) << wr_col) : '0;
  assign rd_grant  = rd_req && !pending_mask[rd_col];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      layer_mask   <= '0;
      pending_mask <= '0;
    end else if (flush) begin
      layer_mask   <= '0;
      pending_mask <= '0;
    end else begin
      if (rd_grant && rd_last) begin
        layer_mask   <= '0;
        pending_mask <= (pending_mask & ~wr_onehot) | layer_mask | rd_onehot;
      end else begin
        if (rd_grant) begin
          layer_mask <= layer_mask | rd_onehot;
        end
        pending_mask <= pending_mask & ~wr_onehot;
      end
    end
  end

endmodule
