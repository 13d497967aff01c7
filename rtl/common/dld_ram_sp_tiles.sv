// ============================================================================
// dld_ram_sp_tiles.sv : one-port RAM tiled over platform macros
// ============================================================================

module dld_ram_sp_tiles #(
    parameter  int unsigned WORDS     = 12288,
    parameter  int unsigned WIDTH     = 24,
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

  // ==========================================================================
  // Macro choice
  // ==========================================================================
  localparam dld_mem_pkg::dld_macro_e KIND =
      dld_mem_pkg::macro_choice(WORDS, WIDTH, 1'b0, MAX_TILES);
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
  logic [ LOW_W-1:0] macro_addr;
  logic [BANK_W-1:0] bank_sel;
  logic [BANK_W-1:0] read_bank;
  logic [FULL_W-1:0] full_wdata;
  logic [FULL_W-1:0] bank_rdata [2**BANK_W];

  if (BANKS > 1) begin : g_banked
    assign macro_addr = addr[LOW_W-1:0];
    assign bank_sel   = BANK_W'(addr >> LOW_W);
  end else begin : g_single
    assign macro_addr = LOW_W'(addr);
    assign bank_sel   = '0;
  end

  assign full_wdata = FULL_W'(wdata);

  always_ff @(posedge clk) begin
    if (en && !we) begin
      read_bank <= bank_sel;
    end
  end

  // ==========================================================================
  // Banks and slices
  // ==========================================================================
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic bank_en;

    assign bank_en = en && (bank_sel == BANK_W'(bank));

    for (genvar slice = 0; slice < SLICES; slice++) begin : g_slice
      logic [BITS-1:0] slice_wdata;
      logic [BITS-1:0] slice_rdata;

      assign slice_wdata                        = full_wdata[slice*BITS+:BITS];
      assign bank_rdata[bank][slice*BITS+:BITS] = slice_rdata;

      if (KIND == dld_mem_pkg::MACRO_RAM_2048X39) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == dld_mem_pkg::MACRO_RAM_256X256) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == dld_mem_pkg::MACRO_RAM_64X256) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == dld_mem_pkg::MACRO_RAM_256X32) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == dld_mem_pkg::MACRO_RAM_256X34) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == dld_mem_pkg::MACRO_RAM_128X64) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == dld_mem_pkg::MACRO_RAM_64X21) begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == dld_mem_pkg::MACRO_RAM_64X25) begin : g_64x25
        fakeram7_64x25 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else begin : g_64x28
        fakeram7_64x28 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end
    end
  end

  // Rows past the last bank read as zero, so the select never leaves the array
  for (genvar bank = BANKS; bank < 2 ** BANK_W; bank++) begin : g_unused_bank
    assign bank_rdata[bank] = '0;
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  // The pad bits above WIDTH are written as zero and never read.
  // verilator lint_off UNUSEDSIGNAL
  logic [FULL_W-1:0] selected_rdata;
  // verilator lint_on UNUSEDSIGNAL

  assign selected_rdata = bank_rdata[read_bank];
  assign rdata          = selected_rdata[WIDTH-1:0];

endmodule
