// ============================================================================
// dld_acq_path.sv : first path search with coherent PN check
// ============================================================================

module dld_acq_path
  import dld_pkg::*;
#(
    parameter int unsigned SUM_W    = 22,
    parameter int unsigned COUNT_W  = 24,
    parameter int unsigned HDR_BITS = 960,
    parameter int unsigned ROW_W    = 7,
    parameter int unsigned SLOTS    = 8
) (
    input logic                         clk,
    input logic                         rst_n,
    input dld_hdr_mode_e                mode,
    input logic          [HDR_BITS-1:0] hdr_bits,

    // Search peak, the gain it was taken at and the present gain
    input logic               peak_take,
    input logic [       11:0] gain,
    input logic               path_clear,
    input logic [COUNT_W-1:0] path_ref,

    // Correlation results
    input logic               corr_valid,
    input logic [  SUM_W-1:0] corr_mag,
    input logic               corr_above,
    input logic [COUNT_W-1:0] result_index,

    // Delay line rows, read when the port is free
    input  logic                    port_free,
    output logic                    row_read,
    output logic        [ROW_W-1:0] row_addr,
    input  dld_cplx12_t [SLOTS-1:0] row_data,

    output logic               path_found,
    output logic [COUNT_W-1:0] path_index
);

  localparam int unsigned PATH_REFINE = 2;
  localparam int unsigned CHECK_WAIT = 2;
  localparam int unsigned CORE_BITS = 511;
  localparam int unsigned LINE_BITS = CORE_BITS + SLOTS + 1;
  localparam int unsigned TERM_W = SAMPLE_W + 1;
  localparam int unsigned ROW_SUM_W = TERM_W + $clog2(SLOTS);
  localparam int unsigned BLOCK_W = ROW_SUM_W + 1;
  localparam int unsigned TOTAL_W = 26;

  typedef logic [COUNT_W-1:0] count_t;

  typedef enum logic [1:0] {
    PS_SCAN,
    PS_REFINE,
    PS_WAIT,
    PS_FOUND
  } path_state_e;

  function automatic count_t frame_length(dld_hdr_mode_e m);
    unique case (m)
      HDR_PN420: return count_t'(4200);
      HDR_PN595: return count_t'(4375);
      default:   return count_t'(4725);
    endcase
  endfunction

  // Largest channel impulse response span, the header length
  function automatic count_t response_span(dld_hdr_mode_e m);
    unique case (m)
      HDR_PN420: return count_t'(420);
      HDR_PN595: return count_t'(595);
      default:   return count_t'(945);
    endcase
  endfunction

  function automatic count_t core_length(dld_hdr_mode_e m);
    return (m == HDR_PN420) ? count_t'(255) : count_t'(CORE_BITS);
  endfunction

  // Magnitude estimate max + min/2, from rail magnitudes registered the
  // cycle before, of a symbol and of a block sum
  function automatic logic [SAMPLE_W-1:0] symbol_abs(logic signed [SAMPLE_W-1:0] value);
    return value[SAMPLE_W-1] ? SAMPLE_W'(-value) : SAMPLE_W'(value);
  endfunction

  function automatic logic [TERM_W-1:0] symbol_magnitude(logic [SAMPLE_W-1:0] abs_re,
                                                         logic [SAMPLE_W-1:0] abs_im);
    return (abs_re > abs_im) ? TERM_W'(abs_re) + TERM_W'(abs_im >> 1) :
        TERM_W'(abs_im) + TERM_W'(abs_re >> 1);
  endfunction

  function automatic logic [BLOCK_W-1:0] block_abs(logic signed [BLOCK_W-1:0] value);
    return value[BLOCK_W-1] ? BLOCK_W'(-value) : BLOCK_W'(value);
  endfunction

  function automatic logic [BLOCK_W:0] block_magnitude(logic [BLOCK_W-1:0] abs_re,
                                                       logic [BLOCK_W-1:0] abs_im);
    return (abs_re > abs_im) ? (BLOCK_W + 1)'(abs_re) + (BLOCK_W + 1)'(abs_im >> 1) :
        (BLOCK_W + 1)'(abs_im) + (BLOCK_W + 1)'(abs_re >> 1);
  endfunction

  // ==========================================================================
  // Candidate scan
  // ==========================================================================
  // The earliest result of 5/8 of the peak, taken to the present gain, within
  // one response span before the next header's peak is a candidate, and the largest of it and the next
  // two results is checked against the PN core. The verdict is taken at the
  // second result after that, so the outcome does not depend on how fast
  // results arrive.
  path_state_e             path_state;
  count_t                  path_rel;
  logic                    path_early;
  logic                    path_take;
  logic        [  SUM_W:0] path_floor;
  logic        [SUM_W-1:0] path_mag;
  logic        [SUM_W+3:0] path_margin;
  logic                    path_weak;
  logic        [      1:0] path_count;
  logic                    check_start;
  logic                    check_done;
  logic                    check_pass;

  assign path_rel = result_index - path_ref;
  assign path_early = (path_rel >= frame_length(
      mode
  ) - response_span(
      mode
  ) + count_t'(1)) && (path_rel <= frame_length(
      mode
  ) - count_t'(3));
  assign path_take = path_early && corr_above && ((SUM_W + 1)'(corr_mag) >= path_floor);

  // The AGC moves while the search runs, so the floor follows its gain
  dld_acq_floor #(
      .SUM_W (SUM_W),
      .GAIN_W(12)
  ) u_floor (
      .clk      (clk),
      .rst_n    (rst_n),
      .peak_take(peak_take),
      .peak_mag (corr_mag),
      .gain     (gain),
      .floor_mag(path_floor)
  );

  // A kept path is also dropped by any later result above 8/5 of it, which
  // covers a floor that lags the gain. The sign of 8 path - 5 result is one
  // three-input sum.
  assign path_margin = ((SUM_W + 4)'(path_mag) << 3) - ((SUM_W + 4)'(corr_mag) << 2) -
      (SUM_W + 4)'(corr_mag);
  assign path_weak = corr_valid && path_margin[SUM_W+3] &&
      ((path_state == PS_WAIT) || (path_state == PS_FOUND));
  assign path_found = (path_state == PS_FOUND) && !path_weak;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      path_state  <= PS_SCAN;
      path_index  <= '0;
      path_mag    <= '0;
      path_count  <= '0;
      check_start <= 1'b0;
    end else begin
      check_start <= 1'b0;

      if (path_clear) begin
        path_state <= PS_SCAN;
      end else if (corr_valid) begin
        unique case (path_state)
          PS_REFINE: begin
            path_count <= path_count - 2'd1;
            if (corr_mag > path_mag) begin
              path_index <= result_index;
              path_mag   <= corr_mag;
            end
            if (path_count == 2'd1) begin
              path_count  <= 2'(CHECK_WAIT);
              check_start <= 1'b1;
              path_state  <= PS_WAIT;
            end
          end
          PS_WAIT: begin
            path_count <= path_count - 2'd1;
            if (path_count == 2'd1) begin
              path_state <= (check_done && check_pass) ? PS_FOUND : PS_SCAN;
            end
          end
          default: ;
        endcase

        // Scan, also from the result that drops a weak path
        if (path_weak) begin
          path_state <= PS_SCAN;
        end
        if ((path_state == PS_SCAN || path_weak) && path_take) begin
          path_index <= result_index;
          path_mag   <= corr_mag;
          path_count <= 2'(PATH_REFINE);
          path_state <= PS_REFINE;
        end
      end
    end
  end

  // ==========================================================================
  // Coherent check
  // ==========================================================================
  // The core symbols of the candidate are read row by row from the delay
  // line, eight at a time. Each symbol is turned back by its PN symbol
  // +-(1+j), which takes adds only, and summed coherently over blocks of 16
  // symbols aligned to the symbol count. The candidate passes when the sum
  // of block magnitudes reaches 5/8 of the sum of symbol magnitudes. Short
  // blocks keep the check working before the carrier is corrected.
  logic                   checking;
  logic   [LINE_BITS-1:0] sign_line;
  logic   [          2:0] align_left;
  count_t                 check_first;
  logic   [    ROW_W-1:0] rows_left;
  logic                   row_first;
  logic                   row_issue;
  logic   [CORE_BITS-1:0] core_bits;
  logic   [          2:0] first_slot;
  logic   [          2:0] last_slot;
  logic                   unused_extensions;

  // The check reads the cores only
  assign unused_extensions = ^{hdr_bits[HDR_BITS-1:217+CORE_BITS], hdr_bits[41:0]};

  // Issue stage
  assign check_first = path_index - core_length(mode) + count_t'(1);
  assign row_issue = checking && (align_left == '0) && port_free;
  assign row_read = row_issue;

  always_comb begin
    unique case (mode)
      HDR_PN420: core_bits = CORE_BITS'(hdr_bits[82+:255]);
      HDR_PN595: core_bits = hdr_bits[42+:CORE_BITS];
      default:   core_bits = hdr_bits[217+:CORE_BITS];
    endcase
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      checking   <= 1'b0;
      sign_line  <= '0;
      align_left <= '0;
      rows_left  <= '0;
      row_first  <= 1'b0;
      row_addr   <= '0;
      first_slot <= '0;
      last_slot  <= '0;
    end else if (path_clear) begin
      checking <= 1'b0;
    end else if (check_start) begin
      // Bit p of the line belongs to slot p mod 8 of row p / 8 from the first
      checking   <= 1'b1;
      sign_line  <= LINE_BITS'(core_bits);
      align_left <= check_first[2:0];
      first_slot <= check_first[2:0];
      last_slot  <= path_index[2:0];
      rows_left  <= ROW_W'(path_index[COUNT_W-1:3] - check_first[COUNT_W-1:3]);
      row_addr   <= check_first[ROW_W+2:3];
      row_first  <= 1'b1;
    end else if (checking) begin
      if (align_left != '0) begin
        sign_line  <= sign_line << 1;
        align_left <= align_left - 3'd1;
      end else if (row_issue) begin
        sign_line <= sign_line >> SLOTS;
        row_addr  <= row_addr + ROW_W'(1);
        rows_left <= rows_left - ROW_W'(1);
        row_first <= 1'b0;
        if (rows_left == '0) begin
          checking <= 1'b0;
        end
      end
    end
  end

  // Row data arrives one cycle after the read
  logic                        row_valid_s1;
  logic                        row_first_s1;
  logic                        row_last_s1;
  logic                        row_end_s1;
  logic        [    SLOTS-1:0] row_sign_s1;
  logic                        row_valid_s2;
  logic                        row_first_s2;
  logic                        row_last_s2;
  logic                        row_end_s2;
  logic        [    SLOTS-1:0] row_sign_s2;
  dld_cplx12_t [    SLOTS-1:0] row_word_s2;
  logic                        row_valid_s3;
  logic                        row_last_s3;
  logic                        row_end_s3;
  logic signed [   TERM_W-1:0] lane_re_s3      [SLOTS];
  logic signed [   TERM_W-1:0] lane_im_s3      [SLOTS];
  logic        [ SAMPLE_W-1:0] lane_abs_re_s3  [SLOTS];
  logic        [ SAMPLE_W-1:0] lane_abs_im_s3  [SLOTS];
  logic        [   TERM_W-1:0] lane_mag_s4     [SLOTS];
  logic                        row_valid_s4;
  logic                        row_last_s4;
  logic                        row_end_s4;
  logic signed [ROW_SUM_W-1:0] row_re_s4;
  logic signed [ROW_SUM_W-1:0] row_im_s4;
  logic                        row_valid_s5;
  logic        [ROW_SUM_W-1:0] row_mag_s5;
  logic signed [  BLOCK_W-1:0] block_re;
  logic signed [  BLOCK_W-1:0] block_im;
  logic signed [  BLOCK_W-1:0] close_re_s5;
  logic signed [  BLOCK_W-1:0] close_im_s5;
  logic                        close_s5;
  logic                        last_s5;
  logic                        last_s6;
  logic                        close_s6;
  logic        [  BLOCK_W-1:0] close_abs_re_s6;
  logic        [  BLOCK_W-1:0] close_abs_im_s6;
  logic                        last_s7;
  logic                        close_s7;
  logic        [    BLOCK_W:0] close_mag_s7;
  logic                        last_s8;
  logic        [  TOTAL_W-1:0] coherent_total;
  logic        [  TOTAL_W-1:0] energy_total;
  logic signed [ROW_SUM_W-1:0] sum_re;
  logic signed [ROW_SUM_W-1:0] sum_im;
  logic        [ROW_SUM_W-1:0] sum_mag;
  logic        [  TOTAL_W+2:0] coherent_scaled;
  logic        [  TOTAL_W+2:0] energy_scaled;

  always_comb begin
    sum_re  = '0;
    sum_im  = '0;
    sum_mag = '0;
    for (int s = 0; s < SLOTS; s++) begin
      sum_re  = sum_re + ROW_SUM_W'(lane_re_s3[s]);
      sum_im  = sum_im + ROW_SUM_W'(lane_im_s3[s]);
      sum_mag = sum_mag + ROW_SUM_W'(lane_mag_s4[s]);
    end
  end

  assign coherent_scaled = (TOTAL_W + 3)'(coherent_total) << 3;
  assign energy_scaled   = ((TOTAL_W + 3)'(energy_total) << 2) + (TOTAL_W + 3)'(energy_total);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_valid_s1    <= 1'b0;
      row_first_s1    <= 1'b0;
      row_last_s1     <= 1'b0;
      row_end_s1      <= 1'b0;
      row_sign_s1     <= '0;
      row_valid_s2    <= 1'b0;
      row_first_s2    <= 1'b0;
      row_last_s2     <= 1'b0;
      row_end_s2      <= 1'b0;
      row_sign_s2     <= '0;
      row_word_s2     <= '0;
      row_valid_s3    <= 1'b0;
      row_last_s3     <= 1'b0;
      row_end_s3      <= 1'b0;
      lane_re_s3      <= '{default: '0};
      lane_im_s3      <= '{default: '0};
      lane_abs_re_s3  <= '{default: '0};
      lane_abs_im_s3  <= '{default: '0};
      lane_mag_s4     <= '{default: '0};
      row_valid_s4    <= 1'b0;
      row_last_s4     <= 1'b0;
      row_end_s4      <= 1'b0;
      row_re_s4       <= '0;
      row_im_s4       <= '0;
      row_valid_s5    <= 1'b0;
      row_mag_s5      <= '0;
      block_re        <= '0;
      block_im        <= '0;
      close_re_s5     <= '0;
      close_im_s5     <= '0;
      close_s5        <= 1'b0;
      last_s5         <= 1'b0;
      last_s6         <= 1'b0;
      close_s6        <= 1'b0;
      close_abs_re_s6 <= '0;
      close_abs_im_s6 <= '0;
      last_s7         <= 1'b0;
      close_s7        <= 1'b0;
      close_mag_s7    <= '0;
      last_s8         <= 1'b0;
      coherent_total  <= '0;
      energy_total    <= '0;
      check_done      <= 1'b0;
      check_pass      <= 1'b0;
    end else begin
      // Stage 1: row flags beside the RAM read. A block of 16 ends with an
      // odd row or with the last row.
      row_valid_s1 <= row_issue && !path_clear;
      if (row_issue) begin
        row_first_s1 <= row_first;
        row_last_s1  <= (rows_left == '0);
        row_end_s1   <= row_addr[0] || (rows_left == '0);
        row_sign_s1  <= sign_line[SLOTS-1:0];
      end

      // Stage 2: the row is registered as it leaves the register file,
      // whose read time leaves no room for the lane arithmetic
      row_valid_s2 <= row_valid_s1 && !path_clear;
      if (row_valid_s1) begin
        row_first_s2 <= row_first_s1;
        row_last_s2  <= row_last_s1;
        row_end_s2   <= row_end_s1;
        row_sign_s2  <= row_sign_s1;
        row_word_s2  <= row_data;
      end

      // Stage 3: each symbol turned back by its PN symbol, with its rail
      // magnitudes
      row_valid_s3 <= row_valid_s2 && !path_clear;
      if (row_valid_s2) begin
        row_last_s3 <= row_last_s2;
        row_end_s3  <= row_end_s2;
        for (int s = 0; s < SLOTS; s++) begin
          if ((row_first_s2 && 3'(s) < first_slot) || (row_last_s2 && 3'(s) > last_slot)) begin
            lane_re_s3[s] <= '0;
            lane_im_s3[s] <= '0;
            lane_abs_re_s3[s] <= '0;
            lane_abs_im_s3[s] <= '0;
          end else begin
            lane_re_s3[s] <= row_sign_s2[s] ?
                -(TERM_W'(row_word_s2[s].re) + TERM_W'(row_word_s2[s].im)) :
                TERM_W'(row_word_s2[s].re) + TERM_W'(row_word_s2[s].im);
            lane_im_s3[s] <= row_sign_s2[s] ?
                -(TERM_W'(row_word_s2[s].im) - TERM_W'(row_word_s2[s].re)) :
                TERM_W'(row_word_s2[s].im) - TERM_W'(row_word_s2[s].re);
            lane_abs_re_s3[s] <= symbol_abs(row_word_s2[s].re);
            lane_abs_im_s3[s] <= symbol_abs(row_word_s2[s].im);
          end
        end
      end

      // Stage 4: row sums of the turned symbols, and symbol magnitudes
      row_valid_s4 <= row_valid_s3 && !path_clear;
      if (row_valid_s3) begin
        row_last_s4 <= row_last_s3;
        row_end_s4  <= row_end_s3;
        row_re_s4   <= sum_re;
        row_im_s4   <= sum_im;
        for (int s = 0; s < SLOTS; s++) begin
          lane_mag_s4[s] <= symbol_magnitude(lane_abs_re_s3[s], lane_abs_im_s3[s]);
        end
      end

      // Stage 5: block sums, and the row sum of magnitudes
      close_s5     <= row_valid_s4 && row_end_s4 && !path_clear;
      last_s5      <= row_valid_s4 && row_last_s4 && !path_clear;
      row_valid_s5 <= row_valid_s4 && !path_clear;
      if (row_valid_s4) begin
        row_mag_s5 <= sum_mag;
      end
      if (check_start) begin
        block_re <= '0;
        block_im <= '0;
      end else if (row_valid_s4) begin
        if (row_end_s4) begin
          close_re_s5 <= block_re + BLOCK_W'(row_re_s4);
          close_im_s5 <= block_im + BLOCK_W'(row_im_s4);
          block_re    <= '0;
          block_im    <= '0;
        end else begin
          block_re <= block_re + BLOCK_W'(row_re_s4);
          block_im <= block_im + BLOCK_W'(row_im_s4);
        end
      end

      // Stage 6: rail magnitudes of each block, and energy
      last_s6  <= last_s5 && !path_clear;
      close_s6 <= close_s5 && !path_clear;
      if (close_s5) begin
        close_abs_re_s6 <= block_abs(close_re_s5);
        close_abs_im_s6 <= block_abs(close_im_s5);
      end
      if (check_start) begin
        energy_total <= '0;
      end else if (row_valid_s5) begin
        energy_total <= energy_total + TOTAL_W'(row_mag_s5);
      end

      // Stage 7: block magnitudes
      last_s7  <= last_s6 && !path_clear;
      close_s7 <= close_s6 && !path_clear;
      if (close_s6) begin
        close_mag_s7 <= block_magnitude(close_abs_re_s6, close_abs_im_s6);
      end

      // Stage 8: sum of block magnitudes
      last_s8 <= last_s7 && !path_clear;
      if (check_start) begin
        coherent_total <= '0;
      end else if (close_s7) begin
        coherent_total <= coherent_total + TOTAL_W'(close_mag_s7);
      end

      // Verdict: 8 coherent >= 5 energy
      if (check_start || path_clear) begin
        check_done <= 1'b0;
        check_pass <= 1'b0;
      end else if (last_s8) begin
        check_done <= 1'b1;
        check_pass <= coherent_scaled >= energy_scaled;
      end
    end
  end

endmodule
