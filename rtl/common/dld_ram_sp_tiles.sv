// ============================================================================
// dld_ram_sp_tiles.sv : one-port RAM tiled over platform macros
// ============================================================================

module dld_ram_sp_tiles #(
    parameter  int unsigned WORDS  = 12288,
    parameter  int unsigned WIDTH  = 24,
    localparam int unsigned ADDR_W = (WORDS > 1) ? $clog2(WORDS) : 1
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
  localparam int unsigned MAX_TILES = 16;
  localparam int unsigned KINDS = 9;

  function automatic int unsigned kind_depth(int unsigned kind);
    case (kind)
      0:       return 2048;
      1:       return 256;
      2:       return 64;
      3:       return 256;
      4:       return 256;
      5:       return 128;
      6:       return 64;
      7:       return 64;
      default: return 64;
    endcase
  endfunction

  function automatic int unsigned kind_bits(int unsigned kind);
    case (kind)
      0:       return 39;
      1:       return 256;
      2:       return 256;
      3:       return 32;
      4:       return 34;
      5:       return 64;
      6:       return 21;
      7:       return 25;
      default: return 28;
    endcase
  endfunction

  // Least macro bits among the shapes of at most MAX_TILES macros, so that
  // a floorplan can still hold the memory. A memory that no shape fits in
  // MAX_TILES takes the fewest macros.
  function automatic int unsigned tile_count(int unsigned kind);
    return ((WORDS + kind_depth(kind) - 1) / kind_depth(kind)) *
        ((WIDTH + kind_bits(kind) - 1) / kind_bits(kind));
  endfunction

  function automatic int unsigned best_kind();
    int unsigned best_bits = '1;
    int unsigned best_count = '1;
    int unsigned best = 0;
    logic        best_fits = 1'b0;
    for (int unsigned kind = 0; kind < KINDS; kind++) begin
      int unsigned count;
      int unsigned bits;
      logic        fits;
      count = tile_count(kind);
      bits  = count * kind_depth(kind) * kind_bits(kind);
      fits  = (count <= MAX_TILES);
      if ((fits && !best_fits) ||
          (fits && bits < best_bits) ||
          (!fits && !best_fits && (count < best_count ||
                                   (count == best_count && bits < best_bits)))) begin
        best_bits  = bits;
        best_count = count;
        best       = kind;
        best_fits  = fits;
      end
    end
    return best;
  endfunction

  localparam int unsigned KIND = best_kind();
  localparam int unsigned DEPTH = kind_depth(KIND);
  localparam int unsigned BITS = kind_bits(KIND);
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

      if (KIND == 0) begin : g_2048x39
        fakeram7_2048x39 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == 1) begin : g_256x256
        fakeram7_256x256 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == 2) begin : g_64x256
        fakeram7_64x256 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == 3) begin : g_256x32
        fakeram7_256x32 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == 4) begin : g_256x34
        fakeram7_256x34 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == 5) begin : g_128x64
        fakeram7_128x64 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == 6) begin : g_64x21
        fakeram7_64x21 u_macro (
            .clk    (clk),
            .ce_in  (bank_en),
            .we_in  (we),
            .addr_in(macro_addr),
            .wd_in  (slice_wdata),
            .rd_out (slice_rdata)
        );
      end else if (KIND == 7) begin : g_64x25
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
