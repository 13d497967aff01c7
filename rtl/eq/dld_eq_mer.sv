// ============================================================================
// dld_eq_mer.sv : slicer error energy and MER per frame
// ============================================================================

module dld_eq_mer
  import dld_pkg::*;
#(
    localparam int unsigned ENERGY_W = 40,
    localparam int unsigned MER_W    = 16
) (
    input logic clk,
    input logic rst_n,

    // Data symbols as they leave the equalizer
    input logic     sym_valid,
    input dld_sym_t sym,
    input dld_qam_e qam,
    input logic     frame_end,

    output logic             busy,
    output logic             mer_update,
    output logic [MER_W-1:0] mer_db_q8
);

  localparam int unsigned MAG_W = SYM_IQ_W;
  localparam int unsigned ERR_W = MAG_W + 1;
  localparam int unsigned SQ_W = 2 * ERR_W;
  localparam int unsigned LEAD_W = $clog2(ENERGY_W);
  localparam int unsigned FRAC_W = 5;
  localparam int unsigned LOG_W = 16;

  // Constellation levels in the symbol format (1.0 = 4096)
  localparam int unsigned QAM4_LEVEL = 2896;
  localparam int unsigned QAM16_STEP = 1295;
  localparam int unsigned QAM64_STEP = 632;

  // 256 log2(3,744 x 2^24), the reference energy of one frame's data symbols
  localparam int unsigned REF_LOG_Q8 = 9183;
  // 10 log10(2) in units of 2^-12
  localparam int unsigned DB_PER_OCTAVE = 12330;

  // ==========================================================================
  // Fraction table of log2
  // ==========================================================================
  // Entry i is 256 log2(1 + i/32), rounded, found bit by bit by squaring.
  typedef logic [7:0] log_table_t[2**FRAC_W];

  function automatic log_table_t build_log_table();
    log_table_t table_value;
    for (int i = 0; i < 2 ** FRAC_W; i++) begin
      longint unsigned x;
      int unsigned bits;
      x    = (longint'(32) + longint'(i)) << 26;
      bits = 0;
      for (int b = 0; b < 10; b++) begin
        x    = (x * x) >> 31;
        bits = bits << 1;
        if (x >= (longint'(1) << 32)) begin
          bits = bits | 1;
          x    = x >> 1;
        end
      end
      table_value[i] = 8'((bits + 2) >> 2);
    end
    return table_value;
  endfunction

  localparam log_table_t LOG_FRAC = build_log_table();

  // ==========================================================================
  // Stages 0 to 2: register, pick the nearest level, take the error
  // ==========================================================================
  typedef struct packed {
    logic [MAG_W:0] magnitude;
    logic [MAG_W:0] level;
  } slice_t;

  function automatic slice_t slice_axis(input logic signed [SYM_IQ_W-1:0] value,
                                        input dld_qam_e constellation);
    slice_t result;
    result.magnitude = value[SYM_IQ_W-1] ? -(MAG_W + 1)'(value) : (MAG_W + 1)'(value);
    case (constellation)
      QAM_16: begin
        result.level = (result.magnitude >= (MAG_W + 1)'(2 * QAM16_STEP)) ?
            (MAG_W + 1)'(3 * QAM16_STEP) : (MAG_W + 1)'(QAM16_STEP);
      end
      QAM_64: begin
        if (result.magnitude >= (MAG_W + 1)'(6 * QAM64_STEP)) begin
          result.level = (MAG_W + 1)'(7 * QAM64_STEP);
        end else if (result.magnitude >= (MAG_W + 1)'(4 * QAM64_STEP)) begin
          result.level = (MAG_W + 1)'(5 * QAM64_STEP);
        end else if (result.magnitude >= (MAG_W + 1)'(2 * QAM64_STEP)) begin
          result.level = (MAG_W + 1)'(3 * QAM64_STEP);
        end else begin
          result.level = (MAG_W + 1)'(QAM64_STEP);
        end
      end
      default: result.level = (MAG_W + 1)'(QAM4_LEVEL);
    endcase
    return result;
  endfunction

  function automatic logic signed [ERR_W-1:0] axis_error(input slice_t sliced);
    axis_error = $signed(sliced.magnitude - sliced.level);
  endfunction

  logic                    valid_s0;
  dld_sym_t                sym_s0;
  dld_qam_e                qam_s0;
  logic                    valid_s1;
  slice_t                  slice_re_s1;
  slice_t                  slice_im_s1;
  logic                    valid_s2;
  logic signed [ERR_W-1:0] error_re_s2;
  logic signed [ERR_W-1:0] error_im_s2;
  logic                    supported;

  assign supported = (qam == QAM_4) || (qam == QAM_16) || (qam == QAM_64);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s0 <= 1'b0;
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
    end else begin
      valid_s0 <= sym_valid && supported;
      valid_s1 <= valid_s0;
      valid_s2 <= valid_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (sym_valid) begin
      sym_s0 <= sym;
      qam_s0 <= qam;
    end
    if (valid_s0) begin
      slice_re_s1 <= slice_axis(sym_s0.re, qam_s0);
      slice_im_s1 <= slice_axis(sym_s0.im, qam_s0);
    end
    if (valid_s1) begin
      error_re_s2 <= axis_error(slice_re_s1);
      error_im_s2 <= axis_error(slice_im_s1);
    end
  end

  // ==========================================================================
  // Stages 3 and 4: squares
  // ==========================================================================
  logic signed [SQ_W-1:0] square_re;
  logic signed [SQ_W-1:0] square_im;
  logic        [     2:0] valid_sq;

  dld_eq_mul #(
      .A_W(ERR_W),
      .B_W(ERR_W)
  ) u_square_re (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_s2),
      .a       (error_re_s2),
      .b       (error_re_s2),
      .product (square_re)
  );

  dld_eq_mul #(
      .A_W(ERR_W),
      .B_W(ERR_W)
  ) u_square_im (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(valid_s2),
      .a       (error_im_s2),
      .b       (error_im_s2),
      .product (square_im)
  );

  // ==========================================================================
  // Accumulation over the frame
  // ==========================================================================
  logic [ENERGY_W-1:0] energy;
  logic [ENERGY_W-1:0] energy_next;
  logic [         6:0] end_pipe;
  logic                frame_used;
  logic [      SQ_W:0] pair_energy;

  always_ff @(posedge clk) begin
    if (valid_sq[1]) begin
      pair_energy <= (SQ_W + 1)'(unsigned'(square_re)) + (SQ_W + 1)'(unsigned'(square_im));
    end
  end

  assign energy_next = energy + ENERGY_W'(pair_energy);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_sq   <= '0;
      end_pipe   <= '0;
      energy     <= '0;
      frame_used <= 1'b0;
    end else begin
      valid_sq <= {valid_sq[1:0], valid_s2};
      end_pipe <= {end_pipe[5:0], frame_end};
      if (end_pipe[6]) begin
        energy     <= '0;
        frame_used <= 1'b0;
      end else if (valid_sq[2]) begin
        energy     <= energy_next;
        frame_used <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Conversion to dB, once per frame
  // ==========================================================================
  function automatic logic [LEAD_W-1:0] lead_one(input logic [ENERGY_W-1:0] value);
    lead_one = '0;
    for (int i = 0; i < ENERGY_W; i++) begin
      if (value[i]) begin
        lead_one = LEAD_W'(i);
      end
    end
  endfunction

  logic                       conv_valid_c1;
  logic        [  LEAD_W-1:0] energy_lead_c1;
  logic        [ENERGY_W-1:0] energy_c1;
  logic                       conv_valid_c2;
  logic        [   LOG_W-1:0] energy_log_c2;
  logic                       conv_valid_c3;
  logic signed [     LOG_W:0] log_diff_c3;
  logic        [ENERGY_W-1:0] energy_norm;
  logic signed [  LOG_W+15:0] mer_product;
  logic        [         1:0] conv_valid_mul;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      conv_valid_c1  <= 1'b0;
      conv_valid_c2  <= 1'b0;
      conv_valid_c3  <= 1'b0;
      conv_valid_mul <= '0;
    end else begin
      conv_valid_c1  <= end_pipe[6] && frame_used;
      conv_valid_c2  <= conv_valid_c1;
      conv_valid_c3  <= conv_valid_c2;
      conv_valid_mul <= {conv_valid_mul[0], conv_valid_c3};
    end
  end

  always_ff @(posedge clk) begin
    if (end_pipe[6]) begin
      energy_c1      <= energy;
      energy_lead_c1 <= lead_one(energy);
    end
  end

  assign energy_norm = energy_c1 << (LEAD_W'(ENERGY_W - 1) - energy_lead_c1);

  always_ff @(posedge clk) begin
    if (conv_valid_c1) begin
      energy_log_c2 <= {2'b00, energy_lead_c1, LOG_FRAC[energy_norm[ENERGY_W-2-:FRAC_W]]};
    end
    if (conv_valid_c2) begin
      log_diff_c3 <= (LOG_W + 1)'(REF_LOG_Q8) - $signed({1'b0, energy_log_c2});
    end
  end

  dld_eq_mul #(
      .A_W(LOG_W + 1),
      .B_W(15)
  ) u_db_scale (
      .clk     (clk),
      .rst_n   (rst_n),
      .in_valid(conv_valid_c3),
      .a       (log_diff_c3),
      .b       (15'(DB_PER_OCTAVE)),
      .product (mer_product)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      mer_db_q8  <= '0;
      mer_update <= 1'b0;
    end else begin
      mer_update <= conv_valid_mul[1];
      if (conv_valid_mul[1]) begin
        if (mer_product < 0) begin
          mer_db_q8 <= '0;
        end else if ((mer_product >>> 12) > (LOG_W + 16)'(2 ** MER_W - 1)) begin
          mer_db_q8 <= '1;
        end else begin
          mer_db_q8 <= MER_W'(mer_product >>> 12);
        end
      end
    end
  end

  assign busy = valid_s0 || valid_s1 || valid_s2 || (valid_sq != '0) || (end_pipe != '0)
             || conv_valid_c1 || conv_valid_c2 || conv_valid_c3
             || (conv_valid_mul != '0);

  logic unused_ok;
  assign unused_ok = ^{sym_s0.csi, energy_norm[ENERGY_W-1], energy_norm[ENERGY_W-FRAC_W-2:0]};

endmodule
