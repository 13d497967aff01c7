// ============================================================================
// dld_ram_1r1w_pack.sv : two-port RAM of narrow words packed per row
// ============================================================================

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

  localparam int unsigned SLOT_W = $clog2(SLOTS);
  localparam int unsigned ROWS = (WORDS + SLOTS - 1) / SLOTS;

  // SLOTS words, a power of two, share one row of the register file, and each
  // is written alone under the write mask. A read takes the row and selects
  // its word a cycle later, so latency and same-address behaviour are those
  // of dld_ram_1r1w.
  logic [SLOTS-1:0][WIDTH-1:0] row_wdata;
  logic [SLOTS-1:0][WIDTH-1:0] row_wmask;
  logic [SLOTS-1:0][WIDTH-1:0] row_rdata;
  logic [SLOT_W-1:0]           rd_slot;

  always_comb begin
    for (int slot = 0; slot < SLOTS; slot++) begin
      row_wdata[slot] = wr_data;
      row_wmask[slot] = {WIDTH{wr_addr[SLOT_W-1:0] == SLOT_W'(slot)}};
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      rd_slot <= rd_addr[SLOT_W-1:0];
    end
  end

  dld_ram_1r1w_mask #(
      .WORDS    (ROWS),
      .WIDTH    (SLOTS * WIDTH),
      .MAX_TILES(MAX_TILES)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(wr_addr[ADDR_W-1:SLOT_W]),
      .wr_data(row_wdata),
      .wr_mask(row_wmask),
      .rd_en  (rd_en),
      .rd_addr(rd_addr[ADDR_W-1:SLOT_W]),
      .rd_data(row_rdata)
  );

  assign rd_data = row_rdata[rd_slot];

endmodule
