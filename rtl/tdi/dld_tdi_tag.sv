// ============================================================================
// dld_tdi_tag.sv : mode queue, output tags and output queue
// ============================================================================

module dld_tdi_tag
  import dld_pkg::*;
  import dld_tdi_pkg::*;
#(
    parameter int unsigned FRAME_LEN = DATA_LEN,
    localparam int unsigned POS_W = $clog2(FRAME_LEN),
    localparam int unsigned LANE_W = $clog2(BEAT_WORDS),
    localparam int unsigned OUT_CNT_W = $clog2(OUT_FIFO_DEPTH + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic arm,

    // Mode changes of accepted input frames
    input  logic           frame_accept,
    input  logic           modeq_push,
    input  dld_data_mode_t in_mode,
    input  dld_data_mode_t last_mode,
    output logic           modeq_in_ready,
    output logic           modeq_full,

    // Visit pipeline, last stage
    input logic                          s2_valid,
    input dld_tdi_src_e                  s2_src,
    input logic         [    LANE_W-1:0] s2_lane,
    input logic                          s2_erase,
    input dld_sym_t                      s2_sym,
    input logic         [AXI_DATA_W-1:0] wbuf_rd_data,
    input logic         [AXI_DATA_W-1:0] rbuf_rd_data,

    // Symbols to the demapper
    output logic                           out_in_ready,
    output logic           [OUT_CNT_W-1:0] out_count,
    output logic                           tdi_demap_valid,
    input  logic                           demap_tdi_ready,
    output dld_tdi_demap_t                 tdi_demap_data
);

  typedef struct packed {
    logic [MODEQ_FRAME_W-1:0] frame;
    dld_data_mode_t           mode;
  } modeq_entry_t;

  // ==========================================================================
  // Mode changes in flight
  // ==========================================================================
  logic         [        MODEQ_FRAME_W-1:0] in_frame;
  logic         [        MODEQ_FRAME_W-1:0] out_frame;
  logic                                     modeq_valid;
  modeq_entry_t                             modeq_head;
  logic                                     modeq_pop;
  logic         [$clog2(MODEQ_DEPTH+1)-1:0] modeq_count;

  assign modeq_full = (modeq_count == ($clog2(MODEQ_DEPTH + 1))'(MODEQ_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_frame <= '0;
    end else if (arm) begin
      in_frame <= '1;
    end else if (frame_accept) begin
      in_frame <= in_frame + 1'b1;
    end
  end

  dld_fifo #(
      .WIDTH($bits(modeq_entry_t)),
      .DEPTH(MODEQ_DEPTH)
  ) u_modeq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (clear),
      .in_valid (modeq_push),
      .in_ready (modeq_in_ready),
      .in_data  ({in_frame + 1'b1, in_mode}),
      .out_valid(modeq_valid),
      .out_ready(modeq_pop),
      .out_data (modeq_head),
      .count    (modeq_count)
  );

  // ==========================================================================
  // Output tagging
  // ==========================================================================
  logic           [POS_W-1:0] out_pos;
  dld_data_mode_t             out_mode;
  logic                       out_disc;
  logic                       out_start;
  logic                       out_switch;
  dld_tdi_demap_t             out_word;
  dld_sym_t                   s2_read;

  assign out_start  = (out_pos == '0);
  assign out_switch = out_start && modeq_valid && (modeq_head.frame == out_frame);
  assign modeq_pop  = s2_valid && out_switch;

  always_comb begin
    unique case (s2_src)
      SRC_BYPASS: s2_read = s2_sym;
      SRC_WBUF: s2_read = wbuf_rd_data[s2_lane*$bits(dld_sym_t)+:$bits(dld_sym_t)];
      default: s2_read = s2_erase ? '0 : rbuf_rd_data[s2_lane*$bits(dld_sym_t)+:$bits(dld_sym_t)];
    endcase
  end

  assign out_word = '{
          sym: s2_read,
          frame_start: out_start,
          mode: out_switch ? modeq_head.mode : out_mode,
          disc: out_disc
      };

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_pos   <= '0;
      out_frame <= '0;
      out_mode  <= '0;
      out_disc  <= 1'b1;
    end else if (arm) begin
      out_pos   <= '0;
      out_frame <= '0;
      out_mode  <= last_mode;
      out_disc  <= 1'b1;
    end else if (s2_valid) begin
      out_pos  <= (out_pos == POS_W'(FRAME_LEN - 1)) ? '0 : out_pos + 1'b1;
      out_mode <= out_word.mode;
      out_disc <= 1'b0;
      if (out_pos == POS_W'(FRAME_LEN - 1)) begin
        out_frame <= out_frame + 1'b1;
      end
    end
  end

  dld_fifo #(
      .WIDTH($bits(dld_tdi_demap_t)),
      .DEPTH(OUT_FIFO_DEPTH)
  ) u_out (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (s2_valid),
      .in_ready (out_in_ready),
      .in_data  (out_word),
      .out_valid(tdi_demap_valid),
      .out_ready(demap_tdi_ready),
      .out_data (tdi_demap_data),
      .count    (out_count)
  );

endmodule
