// ============================================================================
// dld_hdrrm_echo.sv : 8-lane header echo synthesis into the echo RAM
// ============================================================================

module dld_hdrrm_echo
  import dld_pkg::*;
  import dld_hdrrm_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input  logic                          clk,
    input  logic                          rst_n,
    input  logic                          start,
    input  logic                          flush,
    input  dld_hdr_mode_e                 hdr_mode,
    input  logic          [TAP_CNT_W-1:0] tap_total,
    output logic                          tap_rd_en,
    output logic          [TAP_IDX_W-1:0] tap_rd_addr,
    input  tap_entry_t                    tap_rd_data,
    input  dld_tbl_req_t                  tbl_req,
    output logic                          echo_wr_en,
    output logic          [  GROUP_W-1:0] echo_wr_addr,
    output echo_word_t                    echo_wr_data,
    output logic                          done,
    output logic                          busy
);

  localparam int unsigned LOW_W = 13;
  localparam int unsigned HIGH_W = ACC_W - LOW_W;

  pos_t                         length;
  logic        [   GROUP_W-1:0] group;
  logic        [   GROUP_W-1:0] group_last;
  logic        [ TAP_CNT_W-1:0] tap_idx;
  logic                         issue;

  // Pipeline: s1 tap read, s2 pair and index, s3 window index, s4 header
  // symbols, s5 signed terms and accumulate
  logic                         valid_s1;
  logic                         last_s1;
  logic        [   GROUP_W-1:0] group_s1;
  logic                         valid_s2;
  logic                         last_s2;
  logic        [   GROUP_W-1:0] group_s2;
  logic signed [    PAIR_W-1:0] pair_re_s2;
  logic signed [    PAIR_W-1:0] pair_im_s2;
  pos_t                         start_s2;
  logic                         valid_s3;
  logic                         last_s3;
  logic        [   GROUP_W-1:0] group_s3;
  logic signed [    PAIR_W-1:0] pair_re_s3;
  logic signed [    PAIR_W-1:0] pair_im_s3;
  logic        [ECHO_LANES-1:0] bits_s3;
  logic                         valid_s4;
  logic                         last_s4;
  logic        [   GROUP_W-1:0] group_s4;
  logic        [ECHO_LANES-1:0] bits_s4;
  logic signed [    PAIR_W-1:0] pair_s4    [2];
  logic                         group_first;
  logic                         write_s5;
  logic        [   GROUP_W-1:0] group_s5;
  logic signed [     POS_W+1:0] start_raw;

  function automatic logic signed [ECHO_W-1:0] sat_echo(input logic signed [ACC_W-1:0] value);
    if (value > ACC_W'((1 << (ECHO_W - 1)) - 1)) begin
      return ECHO_W'((1 << (ECHO_W - 1)) - 1);
    end else if (value < -ACC_W'((1 << (ECHO_W - 1)) - 1)) begin
      return -ECHO_W'((1 << (ECHO_W - 1)) - 1);
    end
    return value[ECHO_W-1:0];
  endfunction

  // Last group of each header mode, ceil(L / 8) - 1
  function automatic logic [GROUP_W-1:0] last_group(input dld_hdr_mode_e mode);
    case (mode)
      HDR_PN595: return GROUP_W'((HDR595_LEN + ECHO_LANES - 1) / ECHO_LANES - 1);
      HDR_PN945: return GROUP_W'((HDR945_LEN + ECHO_LANES - 1) / ECHO_LANES - 1);
      default:   return GROUP_W'((HDR420_LEN + ECHO_LANES - 1) / ECHO_LANES - 1);
    endcase
  endfunction

  assign issue       = busy && !flush && (tap_total != '0);
  assign tap_rd_en   = issue;
  assign tap_rd_addr = tap_idx[TAP_IDX_W-1:0];

  // ==========================================================================
  // Group and tap sequence
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy       <= 1'b0;
      length     <= '0;
      group_last <= '0;
      group      <= '0;
      tap_idx    <= '0;
    end else if (flush) begin
      busy <= 1'b0;
    end else if (start) begin
      busy       <= 1'b1;
      length     <= hdr_len(hdr_mode);
      group_last <= last_group(hdr_mode);
      group      <= '0;
      tap_idx    <= '0;
    end else if (issue) begin
      if (tap_idx == tap_total - 1'b1) begin
        tap_idx <= '0;
        group   <= group + 1'b1;
        if (group == group_last) begin
          busy <= 1'b0;
        end
      end else begin
        tap_idx <= tap_idx + 1'b1;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_s1 <= 1'b0;
      valid_s2 <= 1'b0;
      valid_s3 <= 1'b0;
      valid_s4 <= 1'b0;
      write_s5 <= 1'b0;
      done     <= 1'b0;
    end else begin
      valid_s1 <= issue;
      valid_s2 <= valid_s1 && !flush;
      valid_s3 <= valid_s2 && !flush;
      valid_s4 <= valid_s3 && !flush;
      write_s5 <= valid_s4 && last_s4 && !flush;
      done     <= write_s5 && (group_s5 == group_last) && !flush;
    end
  end

  always_ff @(posedge clk) begin
    last_s1  <= (tap_idx == tap_total - 1'b1);
    group_s1 <= group;
  end

  // ==========================================================================
  // Stage 2: symbol pair h (1 + j) and window start (8 g - pos) mod L
  // ==========================================================================
  assign start_raw = (POS_W + 2)'({group_s1, 3'b000}) - (POS_W + 2)'(tap_rd_data.pos);

  always_ff @(posedge clk) begin
    if (valid_s1) begin
      last_s2 <= last_s1;
      group_s2 <= group_s1;
      pair_re_s2 <= PAIR_W'(tap_rd_data.re) - PAIR_W'(tap_rd_data.im);
      pair_im_s2 <= PAIR_W'(tap_rd_data.re) + PAIR_W'(tap_rd_data.im);
      start_s2 <= start_raw[POS_W+1] ? pos_t'(start_raw + (POS_W + 2)'(length)) : pos_t'(start_raw);
    end
  end

  dld_hdrrm_hdr #(
      .SMALL(SMALL)
  ) u_hdr (
      .clk     (clk),
      .rst_n   (rst_n),
      .tbl_req (tbl_req),
      .mode    (hdr_mode),
      .start_en(valid_s2),
      .start   (start_s2),
      .bits    (bits_s3)
  );

  // ==========================================================================
  // Stage 3: window index of the eight lanes, inside the header table
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (valid_s2) begin
      last_s3    <= last_s2;
      group_s3   <= group_s2;
      pair_re_s3 <= pair_re_s2;
      pair_im_s3 <= pair_im_s2;
    end
  end

  // ==========================================================================
  // Stage 4: header symbols and the pair
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (valid_s3) begin
      last_s4    <= last_s3;
      group_s4   <= group_s3;
      bits_s4    <= bits_s3;
      pair_s4[0] <= pair_re_s3;
      pair_s4[1] <= pair_im_s3;
    end
  end

  // ==========================================================================
  // Stage 5: lane accumulators and group totals
  // ==========================================================================
  // Each accumulator is kept as a low part, its carry out and a high part
  // that takes that carry one tap later, so no carry chain spans the whole
  // width. The first tap of a group loads the accumulator, which then holds
  // the group's total for the write in the cycle after the last tap. The
  // total's carry is added back before saturation.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_first <= 1'b1;
    end else if (start) begin
      group_first <= 1'b1;
    end else if (valid_s4) begin
      group_first <= last_s4;
    end
  end

  for (genvar lane = 0; lane < ECHO_LANES; lane++) begin : g_lane
    logic signed [ACC_W-1:0] term [2];
    logic        [ACC_W-1:0] total[2];

    // A set header bit subtracts the pair as its complement plus one, the
    // one entering as the carry into the low part
    assign term[0] = ACC_W'(pair_s4[0]) ^ {ACC_W{bits_s4[lane]}};
    assign term[1] = ACC_W'(pair_s4[1]) ^ {ACC_W{bits_s4[lane]}};

    for (genvar part = 0; part < 2; part++) begin : g_part
      logic [ LOW_W-1:0] acc_low;
      logic              acc_carry;
      logic [HIGH_W-1:0] acc_high;
      logic [ LOW_W-1:0] base_low;
      logic              base_carry;
      logic [HIGH_W-1:0] base_high;
      logic [   LOW_W:0] low_sum;
      logic [HIGH_W-1:0] high_sum;

      assign base_low   = group_first ? '0 : acc_low;
      assign base_carry = !group_first && acc_carry;
      assign base_high  = group_first ? '0 : acc_high;
      assign low_sum    = {1'b0, base_low} + {1'b0, term[part][LOW_W-1:0]} +
                          (LOW_W + 1)'(bits_s4[lane]);
      assign high_sum   = base_high + term[part][ACC_W-1:LOW_W] + HIGH_W'(base_carry);

      always_ff @(posedge clk) begin
        if (valid_s4) begin
          acc_low   <= low_sum[LOW_W-1:0];
          acc_carry <= low_sum[LOW_W];
          acc_high  <= high_sum;
        end
      end

      assign total[part] = {acc_high + HIGH_W'(acc_carry), acc_low};
    end

    assign echo_wr_data[lane].re = sat_echo(total[0]);
    assign echo_wr_data[lane].im = sat_echo(total[1]);
  end

  always_ff @(posedge clk) begin
    if (valid_s4) begin
      group_s5 <= group_s4;
    end
  end

  assign echo_wr_en   = write_s5;
  assign echo_wr_addr = group_s5;

endmodule
