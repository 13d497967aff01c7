// ============================================================================
// dld_acq_corr.sv : lag-1 differential header correlator
// ============================================================================

module dld_acq_corr
  import dld_pkg::*;
#(
    parameter int unsigned WINDOW      = 512,
    parameter int unsigned LANES       = 8,
    parameter int unsigned SUM_W       = 22,
    parameter int unsigned MACRO_LANES = 0
) (
    input logic clk,
    input logic rst_n,
    input logic clear,
    input logic hold,

    // Reference, rotated by one position per symbol
    input logic              ref_load,
    input logic [WINDOW-1:0] ref_sign,

    // Threshold as a fraction of the ideal peak, 2^16 = 1
    input logic [15:0] thresh,
    input logic        long_core,

    input  logic        sym_valid,
    output logic        sym_ready,
    input  dld_cplx12_t sym,

    output logic                    corr_valid,
    output logic signed [SUM_W-1:0] corr_re,
    output logic signed [SUM_W-1:0] corr_im,
    output logic        [SUM_W-1:0] corr_mag,
    output logic        [SUM_W-1:0] corr_thresh,
    output logic                    corr_above,

    output logic busy
);

  localparam int unsigned ROWS = WINDOW / LANES;
  localparam int unsigned ROW_W = $clog2(ROWS);
  localparam int unsigned BANK_W = $clog2(LANES);
  localparam int unsigned PROD_W = 2 * SAMPLE_W;
  localparam int unsigned DIFF_W = PROD_W + 1;
  localparam int unsigned ENERGY_W = 20;
  localparam int unsigned THRESH_W = 16;
  localparam int unsigned SCALED_W = ENERGY_W + THRESH_W;
  localparam int unsigned WORD_W = 11;
  localparam int unsigned ACC_W = WORD_W + 9;
  localparam int unsigned TERM_W = ROW_W + BANK_W;
  localparam int unsigned SHORT_LENGTH = 255;
  localparam int unsigned LONG_LENGTH = WINDOW - 1;

  // Stored difference, narrower than a sample
  typedef struct packed {
    logic signed [WORD_W-1:0] re;
    logic signed [WORD_W-1:0] im;
  } diff_t;

  typedef enum logic [2:0] {
    CR_IDLE,
    CR_MUL_A,
    CR_MUL_B,
    CR_DIFF,
    CR_ROWS
  } corr_state_e;

  // Differences are kept in 11 bits of twice the sample scale, which keeps
  // the range of a 12-bit word. Clipping one rail turns the coarse carrier
  // angle, so the range is not cut instead.
  function automatic logic signed [WORD_W-1:0] round_sat(logic signed [DIFF_W-1:0] value);
    logic signed [DIFF_W-1:0] rounded;
    rounded = (value + DIFF_W'(2048)) >>> 12;
    if (rounded > DIFF_W'((1 << (WORD_W - 1)) - 1)) begin
      return WORD_W'((1 << (WORD_W - 1)) - 1);
    end else if (rounded < -DIFF_W'(1 << (WORD_W - 1))) begin
      return WORD_W'(-(1 << (WORD_W - 1)));
    end
    return rounded[WORD_W-1:0];
  endfunction

  function automatic logic [ACC_W-1:0] magnitude(logic signed [ACC_W-1:0] value);
    return value[ACC_W-1] ? ACC_W'(-value) : ACC_W'(value);
  endfunction

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  corr_state_e                    state;
  dld_cplx12_t                    current;
  dld_cplx12_t                    previous;
  logic signed [    SAMPLE_W-1:0] mul_a_x;
  logic signed [    SAMPLE_W-1:0] mul_a_y;
  logic signed [    SAMPLE_W-1:0] mul_b_x;
  logic signed [    SAMPLE_W-1:0] mul_b_y;
  logic signed [      PROD_W-1:0] prod_a;
  logic signed [      PROD_W-1:0] prod_b;
  logic signed [      DIFF_W-1:0] diff_re;
  logic        [ROW_W+BANK_W-1:0] write_addr;
  logic        [       ROW_W-1:0] row;
  logic        [      WINDOW-1:0] sign_rot;
  logic        [      TERM_W-1:0] ref_turns;
  logic                           ref_loaded;
  logic                           ref_long;
  logic                           ref_turn;

  diff_t                          diff_new;

  assign sym_ready   = (state == CR_IDLE) && !clear && !hold;
  assign ref_turn    = !clear && (state == CR_ROWS) && (row == ROW_W'(ROWS - 1));
  assign diff_new.re = round_sat(diff_re);
  assign diff_new.im = round_sat(DIFF_W'(prod_a) - DIFF_W'(prod_b));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= CR_IDLE;
      current    <= '0;
      previous   <= '0;
      mul_a_x    <= '0;
      mul_a_y    <= '0;
      mul_b_x    <= '0;
      mul_b_y    <= '0;
      prod_a     <= '0;
      prod_b     <= '0;
      diff_re    <= '0;
      write_addr <= '0;
      row        <= '0;
      ref_turns  <= '0;
      ref_loaded <= 1'b0;
      ref_long   <= 1'b0;
    end else if (clear) begin
      state      <= CR_IDLE;
      previous   <= '0;
      write_addr <= '0;
      if (ref_load) begin
        ref_turns  <= '0;
        ref_loaded <= 1'b1;
        ref_long   <= long_core;
      end
    end else begin
      unique case (state)
        CR_IDLE: begin
          if (sym_valid && sym_ready) begin
            current <= sym;
            mul_a_x <= sym.re;
            mul_a_y <= previous.re;
            mul_b_x <= sym.im;
            mul_b_y <= previous.im;
            state   <= CR_MUL_A;
          end
        end

        // d = r[n] conj(r[n-1]), every multiplier operand from a register
        CR_MUL_A: begin
          prod_a  <= mul_a_x * mul_a_y;
          prod_b  <= mul_b_x * mul_b_y;
          mul_a_x <= current.im;
          mul_b_x <= current.re;
          state   <= CR_MUL_B;
        end

        CR_MUL_B: begin
          diff_re <= DIFF_W'(prod_a) + DIFF_W'(prod_b);
          prod_a  <= mul_a_x * mul_a_y;
          prod_b  <= mul_b_x * mul_b_y;
          state   <= CR_DIFF;
        end

        // The difference is written to its bank in this cycle
        CR_DIFF: begin
          previous <= current;
          row      <= '0;
          state    <= CR_ROWS;
        end

        // Rows of the window; the reference turns by one after the last
        CR_ROWS: begin
          row <= row + ROW_W'(1);
          if (row == ROW_W'(ROWS - 1)) begin
            write_addr <= write_addr + 1'b1;
            ref_turns  <= ref_turns + 1'b1;
            state      <= CR_IDLE;
          end
        end

        default: state <= CR_IDLE;
      endcase
    end
  end

  // The signs carry no reset, because no term is valid before the first
  // reference load
  always_ff @(posedge clk) begin
    if (clear && ref_load) begin
      sign_rot <= ref_sign;
    end else if (ref_turn) begin
      sign_rot <= {sign_rot[WINDOW-2:0], sign_rot[WINDOW-1]};
    end
  end

  // ==========================================================================
  // Differential buffer
  // ==========================================================================
  // Lanes below MACRO_LANES share one row-wide RAM, written one lane at a
  // time under its mask, so that synthesis can place it on register-file
  // macros. Every lane is read at the same row in the same cycle, and each
  // remaining lane is a flop RAM of its own.
  localparam int unsigned DIFF_BITS = $bits(diff_t);

  logic             first_row;
  logic [LANES-1:0] lane_write;
  diff_t            bank_data [LANES];

  assign first_row = (state == CR_ROWS) && (row == '0);

  for (genvar b = 0; b < LANES; b++) begin : g_lane_write
    assign lane_write[b] = (state == CR_DIFF) && (write_addr[BANK_W-1:0] == BANK_W'(b));
  end

  if (MACRO_LANES > 0) begin : g_wide
    logic [MACRO_LANES*DIFF_BITS-1:0] wide_wr_mask;
    logic [MACRO_LANES*DIFF_BITS-1:0] wide_rd_data;

    for (genvar b = 0; b < MACRO_LANES; b++) begin : g_lane
      assign wide_wr_mask[b*DIFF_BITS+:DIFF_BITS] = {DIFF_BITS{lane_write[b]}};
      assign bank_data[b]                         = wide_rd_data[b*DIFF_BITS+:DIFF_BITS];
    end

    dld_ram_1r1w_mask #(
        .WORDS(ROWS),
        .WIDTH(MACRO_LANES * DIFF_BITS)
    ) u_window (
        .clk    (clk),
        .wr_en  (|lane_write[MACRO_LANES-1:0]),
        .wr_addr(write_addr[ROW_W+BANK_W-1:BANK_W]),
        .wr_data({MACRO_LANES{diff_new}}),
        .wr_mask(wide_wr_mask),
        .rd_en  (state == CR_ROWS),
        .rd_addr(row),
        .rd_data(wide_rd_data)
    );
  end

  for (genvar b = MACRO_LANES; b < LANES; b++) begin : g_bank
    dld_ram_1r1w #(
        .WORDS(ROWS),
        .WIDTH(DIFF_BITS)
    ) u_bank (
        .clk    (clk),
        .wr_en  (lane_write[b]),
        .wr_addr(write_addr[ROW_W+BANK_W-1:BANK_W]),
        .wr_data(diff_new),
        .rd_en  (state == CR_ROWS),
        .rd_addr(row),
        .rd_data(bank_data[b])
    );
  end

  // ==========================================================================
  // Input energy and threshold
  // ==========================================================================
  // The multiply by the threshold runs one bit per row, MSB first, in rows 2
  // to 17, so that no stage holds a wide multiplier.
  diff_t                diff_last;
  logic  [  WORD_W-1:0] diff_abs_re;
  logic  [  WORD_W-1:0] diff_abs_im;
  logic  [  WORD_W-1:0] diff_mag;
  logic  [ENERGY_W-1:0] energy;
  logic  [SCALED_W-1:0] scaled;
  logic  [         9:0] seen;
  logic  [   SUM_W-1:0] thresh_value;
  logic                 thresh_warm;
  logic                 result_warm;
  logic  [         3:0] thresh_bit;
  logic                 thresh_take;

  assign diff_abs_re = diff_last.re[WORD_W-1] ? WORD_W'(-diff_last.re) : WORD_W'(diff_last.re);
  assign diff_abs_im = diff_last.im[WORD_W-1] ? WORD_W'(-diff_last.im) : WORD_W'(diff_last.im);
  assign thresh_bit  = 4'(ROW_W'(16) - row);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      diff_last    <= '0;
      diff_mag     <= '0;
      energy       <= '0;
      scaled       <= '0;
      seen         <= '0;
      thresh_value <= '0;
      thresh_warm  <= 1'b0;
      thresh_take  <= 1'b0;
    end else if (clear) begin
      energy <= '0;
      seen   <= '0;
    end else begin
      if (state == CR_DIFF) begin
        diff_last <= diff_new;
        if (!seen[9]) begin
          seen <= seen + 10'd1;
        end
      end

      // Magnitude estimate max + min/2, then the average over 256 symbols
      if (state == CR_ROWS && row == ROW_W'(0)) begin
        if (diff_abs_re > diff_abs_im) begin
          diff_mag <= diff_abs_re + (diff_abs_im >> 1);
        end else begin
          diff_mag <= diff_abs_im + (diff_abs_re >> 1);
        end
      end
      if (state == CR_ROWS && row == ROW_W'(1)) begin
        energy <= energy - (energy >> 8) + ENERGY_W'(diff_mag);
      end

      // Energy times threshold. Each threshold bit is taken a row ahead, so
      // that the port does not reach the adder in the same cycle.
      if (state == CR_ROWS && row >= ROW_W'(1) && row <= ROW_W'(16)) begin
        thresh_take <= thresh[thresh_bit];
      end
      if (state == CR_ROWS && row >= ROW_W'(2) && row <= ROW_W'(17)) begin
        scaled <= ((row == ROW_W'(2)) ? '0 : (scaled << 1)) +
            (thresh_take ? SCALED_W'(energy) : '0);
      end
      if (state == CR_ROWS && row == ROW_W'(18)) begin
        thresh_value <= long_core ? SUM_W'(scaled >> 15) : SUM_W'(scaled >> 16);
        thresh_warm  <= seen[9];
      end
    end
  end

  // ==========================================================================
  // Lane terms, tree and accumulator
  // ==========================================================================
  logic        [LANES-1:0] row_sign;
  logic        [LANES-1:0] row_valid;
  logic        [LANES-1:0] term_sign;
  logic        [LANES-1:0] term_valid;
  logic                    read_s1;
  logic                    first_s1;
  logic                    last_s1;
  logic signed [ACC_W-1:0] term_re    [  LANES];
  logic signed [ACC_W-1:0] term_im    [  LANES];
  logic signed [ACC_W-1:0] quad_re    [LANES/2];
  logic signed [ACC_W-1:0] quad_im    [LANES/2];
  logic signed [ACC_W-1:0] pair_re    [LANES/4];
  logic signed [ACC_W-1:0] pair_im    [LANES/4];
  logic signed [ACC_W-1:0] row_re;
  logic signed [ACC_W-1:0] row_im;
  logic        [      3:0] first_pipe;
  logic        [      4:0] last_pipe;
  logic                    abs_valid;
  logic signed [ACC_W-1:0] result_re;
  logic signed [ACC_W-1:0] result_im;
  logic        [ACC_W-1:0] abs_re;
  logic        [ACC_W-1:0] abs_im;
  logic        [      4:0] read_pipe;
  logic signed [ACC_W-1:0] acc_re;
  logic signed [ACC_W-1:0] acc_im;

  always_comb begin
    row_sign = '0;
    for (int r = 0; r < ROWS; r++) begin
      if (row == ROW_W'(r)) begin
        row_sign = sign_rot[LANES*r+:LANES];
      end
    end
  end

  // Lane b of the row meets term (LANES row + b + L - 1 - turns) mod WINDOW,
  // which takes part from 1 to L - 1
  logic [TERM_W-1:0] row_term;
  logic [TERM_W-1:0] term_limit;

  assign term_limit = ref_long ? TERM_W'(LONG_LENGTH) : TERM_W'(SHORT_LENGTH);
  assign row_term   = {row, BANK_W'(0)} + term_limit - TERM_W'(1) - ref_turns;

  for (genvar b = 0; b < LANES; b++) begin : g_row_valid
    logic [TERM_W-1:0] lane_term;

    assign lane_term    = row_term + TERM_W'(b);
    assign row_valid[b] = ref_loaded && (lane_term != '0) && (lane_term < term_limit);
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      read_s1     <= 1'b0;
      first_s1    <= 1'b0;
      last_s1     <= 1'b0;
      term_sign   <= '0;
      term_valid  <= '0;
      term_re     <= '{default: '0};
      term_im     <= '{default: '0};
      quad_re     <= '{default: '0};
      quad_im     <= '{default: '0};
      pair_re     <= '{default: '0};
      pair_im     <= '{default: '0};
      row_re      <= '0;
      row_im      <= '0;
      first_pipe  <= '0;
      last_pipe   <= '0;
      abs_valid   <= 1'b0;
      result_re   <= '0;
      result_im   <= '0;
      abs_re      <= '0;
      abs_im      <= '0;
      read_pipe   <= '0;
      acc_re      <= '0;
      acc_im      <= '0;
      corr_valid  <= 1'b0;
      corr_re     <= '0;
      corr_im     <= '0;
      corr_mag    <= '0;
      corr_thresh <= '0;
      result_warm <= 1'b0;
    end else begin
      // Read issue
      read_s1    <= (state == CR_ROWS);
      first_s1   <= first_row;
      last_s1    <= (state == CR_ROWS) && (row == ROW_W'(ROWS - 1));
      term_sign  <= row_sign;
      term_valid <= row_valid;

      // Signed terms of one row
      for (int b = 0; b < LANES; b++) begin
        if (!term_valid[b]) begin
          term_re[b] <= '0;
          term_im[b] <= '0;
        end else if (term_sign[b]) begin
          term_re[b] <= -ACC_W'(bank_data[b].re);
          term_im[b] <= -ACC_W'(bank_data[b].im);
        end else begin
          term_re[b] <= ACC_W'(bank_data[b].re);
          term_im[b] <= ACC_W'(bank_data[b].im);
        end
      end

      // Tree
      for (int b = 0; b < LANES / 2; b++) begin
        quad_re[b] <= term_re[2*b] + term_re[2*b+1];
        quad_im[b] <= term_im[2*b] + term_im[2*b+1];
      end
      for (int b = 0; b < LANES / 4; b++) begin
        pair_re[b] <= quad_re[2*b] + quad_re[2*b+1];
        pair_im[b] <= quad_im[2*b] + quad_im[2*b+1];
      end
      row_re <= pair_re[0] + pair_re[1];
      row_im <= pair_im[0] + pair_im[1];

      first_pipe <= {first_pipe[2:0], first_s1};
      last_pipe <= {last_pipe[3:0], last_s1};
      read_pipe <= {read_pipe[3:0], read_s1};

      // Accumulate the rows of one symbol
      if (read_pipe[3]) begin
        acc_re <= first_pipe[3] ? row_re : acc_re + row_re;
        acc_im <= first_pipe[3] ? row_im : acc_im + row_im;
      end

      // Result, then the magnitude estimate max + min/2 a cycle later
      abs_valid <= last_pipe[4];
      if (last_pipe[4]) begin
        result_re <= acc_re;
        result_im <= acc_im;
        abs_re    <= magnitude(acc_re);
        abs_im    <= magnitude(acc_im);
      end
      corr_valid <= abs_valid;
      if (abs_valid) begin
        corr_re <= SUM_W'(result_re);
        corr_im <= SUM_W'(result_im);
        corr_thresh <= thresh_value;
        result_warm <= thresh_warm;
        if (abs_re > abs_im) begin
          corr_mag <= SUM_W'(abs_re) + SUM_W'(abs_im >> 1);
        end else begin
          corr_mag <= SUM_W'(abs_im) + SUM_W'(abs_re >> 1);
        end
      end
    end
  end

  assign corr_above = result_warm && (corr_mag >= corr_thresh);

  // Busy until the last result of an accepted symbol has left
  assign busy = (state != CR_IDLE) || read_s1 || (read_pipe != '0) || last_pipe[4] || abs_valid;

endmodule
