// ============================================================================
// dld_chest_win.sv : window copy of the cleaned window or the ring span
// ============================================================================

module dld_chest_win
  import dld_pkg::*;
  import dld_chest_pkg::*;
(
    input  logic                   clk,
    input  logic                   rst_n,
    input  logic                   rx_enable,
    input  lag_t                   length,
    input  logic                   open_window,
    input  logic                   drop,
    input  logic                   release_words,
    input  logic                   ring_fill,
    input  logic                   ring_valid,
    input  dld_cplx12_t            ring_data,
    input  logic                   win_valid,
    input  dld_cplx16_t            win_data,
    output logic                   win_ready,
    output logic                   full,
    output logic        [STEP_W:0] last,
    input  logic                   rd_en,
    input  logic        [STEP_W:0] rd_addr,
    output dld_cplx12_t            rd_data
);

  localparam int unsigned WORDS = 2 * HDR_MAX_LEN - 1;
  localparam int unsigned ADDR_W = 11;

  logic                     win_take;
  logic                     ring_take;
  logic                     wr_en;
  logic        [ADDR_W-1:0] count;
  dld_cplx12_t              win_word;

  function automatic logic signed [SAMPLE_W-1:0] sat_sample(input logic signed [XF_W-1:0] value);
    if (value > XF_W'((1 << (SAMPLE_W - 1)) - 1)) begin
      return SAMPLE_W'((1 << (SAMPLE_W - 1)) - 1);
    end else if (value < -XF_W'(1 << (SAMPLE_W - 1))) begin
      return -SAMPLE_W'(1 << (SAMPLE_W - 1));
    end
    return value[SAMPLE_W-1:0];
  endfunction

  // Words on offer while the enable is low are taken and dropped
  assign win_ready   = !rx_enable || (open_window && (count != ADDR_W'(WORDS)));
  assign win_take    = win_valid && win_ready;
  assign ring_take   = ring_fill && ring_valid;
  assign wr_en       = win_take || ring_take;
  assign last        = {length, 1'b0} - (STEP_W + 1)'(2);
  assign full        = (count > ADDR_W'(last));
  assign win_word.re = sat_sample(win_data.re);
  assign win_word.im = sat_sample(win_data.im);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      count <= '0;
    end else if (!rx_enable || drop || release_words) begin
      count <= '0;
    end else if (wr_en) begin
      count <= count + 1'b1;
    end
  end

  dld_ram_1r1w_pack #(
      .WORDS(WORDS),
      .WIDTH($bits(dld_cplx12_t)),
      .SLOTS(8)
  ) u_ram (
      .clk    (clk),
      .wr_en  (wr_en),
      .wr_addr(count),
      .wr_data(ring_take ? ring_data : win_word),
      .rd_en  (rd_en),
      .rd_addr(ADDR_W'(rd_addr)),
      .rd_data(rd_data)
  );

endmodule
