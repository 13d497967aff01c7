// ============================================================================
// dld_ram_1r1w_tiles.sv : two-port RAM tiled over register-file macros
// ============================================================================

module dld_ram_1r1w_tiles #(
    parameter  int unsigned WORDS     = 128,
    parameter  int unsigned WIDTH     = 64,
    parameter  int unsigned MAX_TILES = 16,
    localparam int unsigned ADDR_W    = (WORDS > 1) ? $clog2(WORDS) : 1
) (
  input  logic              clk,
  input  logic              wr_en,
  input  logic [ADDR_W-1:0] wr_addr,
  input  logic [ WIDTH-1:0] wr_data,
  input  logic [ WIDTH-1:0] wr_mask,
  input  logic              rd_en,
  input  logic [ADDR_W-1:0] rd_addr,
  output logic [ WIDTH-1:0] rd_data
);

  // ==========================================================================
  // Macro choice
  // ==========================================================================
  localparam dld_mem_pkg::dld_macro_e KIND =
      dld_mem_pkg::macro_choice(WORDS, WIDTH, 1'b1, MAX_TILES);
  localparam int unsigned DEPTH = dld_mem_pkg::macro_depth(KIND);
  localparam int unsigned BITS = dld_mem_pkg::macro_width(KIND);
  localparam int unsigned BANKS = (WORDS + DEPTH - 1) / DEPTH;
  localparam int unsigned SLICES = (WIDTH + BITS - 1) / BITS;
  localparam int unsigned LOW_W = $clog2(DEPTH);
  localparam int unsigned BANK_W = (BANKS > 1) ? $clog2(BANKS) : 1;
  localparam int unsigned FULL_W = SLICES * BITS;

  // ==========================================================================
  // Address split
  // ==========================================================================
  logic [ LOW_W-1:0] macro_wr_addr;
  logic [ LOW_W-1:0] macro_rd_addr;
  logic [BANK_W-1:0] wr_bank;
  logic [BANK_W-1:0] rd_bank;
  logic [BANK_W-1:0] read_bank;
  logic [FULL_W-1:0] full_wr_data;
  logic [FULL_W-1:0] full_wr_mask;
  logic [FULL_W-1:0] bank_rd_data  [2**BANK_W];

  if (BANKS > 1) begin : g_banked
    assign macro_wr_addr = wr_addr[LOW_W-1:0];
    assign macro_rd_addr = rd_addr[LOW_W-1:0];
    assign wr_bank       = BANK_W'(wr_addr >> LOW_W);
    assign rd_bank       = BANK_W'(rd_addr >> LOW_W);
  end else begin : g_single
    assign macro_wr_addr = LOW_W'(wr_addr);
    assign macro_rd_addr = LOW_W'(rd_addr);
    assign wr_bank       = '0;
    assign rd_bank       = '0;
  end

  assign full_wr_data = FULL_W'(wr_data);
  assign full_wr_mask = FULL_W'(wr_mask);

  always_ff @(posedge clk) begin
    if (rd_en) begin
      read_bank <= rd_bank;
    end
  end

  // ==========================================================================
  // Banks and slices
  // ==========================================================================
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_wr_en;
    logic bank_rd_en;

    assign bank_wr_en = wr_en && (wr_bank == BANK_W'(bank));
    assign bank_rd_en = rd_en && (rd_bank == BANK_W'(bank));

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      logic [BITS-1:0] slice_wr_data;
      logic [BITS-1:0] slice_wr_mask;
      logic [BITS-1:0] slice_rd_data;

      assign slice_wr_data                        = full_wr_data[slice*BITS+:BITS];
      assign slice_wr_mask                        = full_wr_mask[slice*BITS+:BITS];
      assign bank_rd_data[bank][slice*BITS+:BITS] = slice_rd_data;

      if (KIND == dld_mem_pkg::MACRO_RF_128X64) begin : g_128x64
        fakeregfile_128x64 u_macro (
            .wclk     (clk),
            .wen_in   (bank_wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (slice_wr_data),
            .wmask_in (slice_wr_mask),
            .rclk     (clk),
            .ren_in   (bank_rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(slice_rd_data)
        );
      end else if (KIND == dld_mem_pkg::MACRO_RF_64X64) begin : g_64x64
        fakeregfile_64x64 u_macro (
            .wclk     (clk),
            .wen_in   (bank_wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (slice_wr_data),
            .wmask_in (slice_wr_mask),
            .rclk     (clk),
            .ren_in   (bank_rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(slice_rd_data)
        );
      end else begin : g_32x46
        fakeregfile_32x46 u_macro (
            .wclk     (clk),
            .wen_in   (bank_wr_en),
            .waddr_in (macro_wr_addr),
            .wdata_in (slice_wr_data),
            .wmask_in (slice_wr_mask),
            .rclk     (clk),
            .ren_in   (bank_rd_en),
            .raddr_in (macro_rd_addr),
            .rdata_out(slice_rd_data)
        );
      end
    end
  end

  // Rows past the last bank read as zero, so the select never leaves the array
  for (genvar bank = BANKS; bank < 2 ** BANK_W; bank++) begin : g_unused_bank
    assign bank_rd_data[bank] = '0;
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  // The pad bits above WIDTH are written as zero and never read.
  // verilator lint_off UNUSEDSIGNAL
  logic [FULL_W-1:0] selected_rd_data;
  // verilator lint_on UNUSEDSIGNAL

  assign selected_rd_data = bank_rd_data[read_bank];
  assign rd_data          = selected_rd_data[WIDTH-1:0];

endmodule
