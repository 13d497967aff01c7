// ============================================================================
// dld_xf_dft9_15.sv : nine- or fifteen-point second kernel
// ============================================================================

module dld_xf_dft9_15
  import dld_xform_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  logic         nine,
    input  dld_xf_wide_t in_data  [15],
    output logic         out_valid,
    output dld_xf_wide_t out_data [15]
);

  // One 3-point kernel takes the columns of both sizes in turn. The 9-point
  // kernel then turns its middle values and runs its rows through a second
  // 3-point kernel, and the 15-point kernel runs its rows through a 5-point
  // kernel. The pass gathers one point a cycle, so a new input comes 9 or
  // 15 or more cycles after the last one, and the folded kernels keep up.
  localparam int unsigned POINTS = 15;
  localparam int unsigned SIDE = 3;
  localparam int unsigned COLS = 5;

  // Twiddle products are cut into halves of data and constant and summed
  // over three more stages. This keeps every carry chain near 24 bits, which
  // the cheapest adders still fit into one cycle at the slow corner.
  localparam int unsigned TURN_STAGES = 4;
  localparam int unsigned DATA_LOW_W = 14;
  localparam int unsigned COEF_LOW_W = 8;
  localparam int unsigned PART_W = DATA_LOW_W + COEF_LOW_W + 2;
  localparam int unsigned SPAN_W = PART_W + COEF_LOW_W + 2;

  // Column d of the 15-point kernel (inputs (5 c + 3 d) mod 15) is fed in
  // the order 0, 2, 4, 1, 3, so each column is fed no later than the first
  // of its points of the next group arrives. The inputs are therefore read
  // from the pass's gather registers as they stand, without a copy. The
  // 9-point kernel takes the first three feeds, and the pass gathers its
  // input 3 n1 + n2 into the slot of feed n2, point n1.
  function automatic int unsigned column_of_feed(int unsigned feed);
    case (feed)
      0:       return 0;
      1:       return 2;
      2:       return 4;
      3:       return 1;
      default: return 3;
    endcase
  endfunction

  // Middle values, indexed by the column of the 15-point kernel, so that
  // the 9-point column n2 sits at column_of_feed(n2)
  dld_xf_wide_t mid[COLS][SIDE];

  // ==========================================================================
  // Columns: 3-point kernel, first feed in the input cycle
  // ==========================================================================
  logic               col_run;
  logic         [2:0] col_feed;
  logic         [2:0] col_now;
  logic         [2:0] col_last;
  logic               col_go;
  logic         [2:0] col_take;
  dld_xf_wide_t       col_in    [SIDE];
  logic               col_valid;
  dld_xf_wide_t       col_out   [SIDE];
  logic               col_end;
  logic               turn_start;
  logic               row_start;

  assign col_last = nine ? 3'(SIDE - 1) : 3'(COLS - 1);
  assign col_go   = in_valid || col_run;
  assign col_now  = in_valid ? '0 : col_feed;

  always_comb begin
    for (int c = 0; c < SIDE; c++) begin
      col_in[c] = in_data[(5*c)%POINTS];
      for (int f = 1; f < COLS; f++) begin
        if (col_now == 3'(f)) begin
          col_in[c] = in_data[(5*c+3*column_of_feed(f))%POINTS];
        end
      end
    end
  end

  dld_xf_dft_odd #(
      .N(3)
  ) u_dft3_col (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (col_go),
      .in_data  (col_in),
      .out_valid(col_valid),
      .out_data (col_out)
  );

  // The rows start two cycles after the last column, at the same cycle as
  // when the columns were fed from a copy of the input
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_run    <= 1'b0;
      col_feed   <= '0;
      col_take   <= '0;
      col_end    <= 1'b0;
      turn_start <= 1'b0;
      row_start  <= 1'b0;
    end else begin
      if (in_valid) begin
        col_run  <= 1'b1;
        col_feed <= 3'd1;
      end else if (col_run) begin
        col_run  <= (col_feed != col_last);
        col_feed <= col_feed + 3'd1;
      end
      col_end    <= col_valid && (col_take == col_last);
      turn_start <= col_end && nine;
      row_start  <= col_end && !nine;
      if (col_valid) begin
        col_take <= (col_take == col_last) ? '0 : col_take + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int f = 0; f < COLS; f++) begin
      if (col_valid && (col_take == 3'(f))) begin
        mid[column_of_feed(f)] <= col_out;
      end
    end
  end

  // ==========================================================================
  // Nine points: twiddles exp(-j 2 pi n2 k1 / 9), one rounding each
  // ==========================================================================
  // One rotator turns the four values with n2 k1 > 0 on consecutive cycles,
  // in the order (n2, k1) = (1, 1), (2, 1), (1, 2), (2, 2). Row k1 is fed
  // after its two turned values are written, and every value is read
  // before the next group's columns overwrite it.
  localparam int unsigned TURNS = 4;

  logic         [TURN_STAGES-1:0] turn_valid;
  logic                           turn_run;
  logic         [            1:0] turn_count;
  logic                           turn_issue;
  logic         [            1:0] turn_now;
  logic         [            2:0] rotate_valid;
  logic         [            1:0] rotate_index [3];
  dld_xf_wide_t                   outer_in     [1:SIDE-1] [SIDE];

  assign turn_issue = turn_start || turn_run;
  assign turn_now   = turn_start ? '0 : turn_count;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_valid   <= '0;
      turn_run     <= 1'b0;
      turn_count   <= '0;
      rotate_valid <= '0;
    end else begin
      turn_valid   <= {turn_valid[TURN_STAGES-2:0], turn_start};
      rotate_valid <= {rotate_valid[1:0], turn_issue};
      if (turn_start) begin
        turn_run   <= 1'b1;
        turn_count <= 2'd1;
      end else if (turn_run) begin
        turn_run   <= (turn_count != 2'(TURNS - 1));
        turn_count <= turn_count + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (turn_issue) begin
      rotate_index[0] <= turn_now;
    end
    for (int s = 1; s < 3; s++) begin
      if (rotate_valid[s-1]) begin
        rotate_index[s] <= rotate_index[s-1];
      end
    end
  end

  // Row 0 has no twiddle and is read from the middle values, which the next
  // group overwrites only after the row is fed. Rows 1 and 2 keep their
  // plain value of n2 = 0 in outer_in.
  for (genvar k1 = 1; k1 < SIDE; k1++) begin : g_plain
    always_ff @(posedge clk) begin
      if (turn_valid[TURN_STAGES-2]) begin
        outer_in[k1][0] <= mid[column_of_feed(0)][k1];
      end
    end
  end

  // Value turned in this cycle, and the twiddle exponent n2 k1 of each of
  // the three constant sets (1, 2 and 4)
  dld_xf_wide_t turn_value;
  logic   [1:0] turn_set;

  always_comb begin
    case (turn_now)
      2'd0: begin
        turn_value = mid[column_of_feed(1)][1];
        turn_set   = 2'd0;
      end
      2'd1: begin
        turn_value = mid[column_of_feed(2)][1];
        turn_set   = 2'd1;
      end
      2'd2: begin
        turn_value = mid[column_of_feed(1)][2];
        turn_set   = 2'd1;
      end
      default: begin
        turn_value = mid[column_of_feed(2)][2];
        turn_set   = 2'd2;
      end
    endcase
  end

  // Halves of the data, low half unsigned
  logic signed [DATA_LOW_W:0] re_half[2];
  logic signed [DATA_LOW_W:0] im_half[2];

  assign re_half[0] = $signed({1'b0, turn_value.re[DATA_LOW_W-1:0]});
  assign re_half[1] = (DATA_LOW_W + 1)'($signed(turn_value.re[WIDE_W-1:DATA_LOW_W]));
  assign im_half[0] = $signed({1'b0, turn_value.im[DATA_LOW_W-1:0]});
  assign im_half[1] = (DATA_LOW_W + 1)'($signed(turn_value.im[WIDE_W-1:DATA_LOW_W]));

  // Products of data half d and constant half c for each constant set
  logic signed [PART_W-1:0] set_re_cos[3][2][2];
  logic signed [PART_W-1:0] set_im_sin[3][2][2];
  logic signed [PART_W-1:0] set_im_cos[3][2][2];
  logic signed [PART_W-1:0] set_re_sin[3][2][2];

  for (genvar t = 0; t < 3; t++) begin : g_set
    localparam logic signed [COEF_W-1:0] Cos = dld_xf_const_pkg::kernel_cos(9, 1 << t);
    localparam logic signed [COEF_W-1:0] Sin = dld_xf_const_pkg::kernel_sin(9, 1 << t);

    // Halves of the constants, low half unsigned
    localparam logic signed [COEF_LOW_W:0] CosHalf[2] = '{
        $signed({1'b0, Cos[COEF_LOW_W-1:0]}),
        (COEF_LOW_W + 1)'($signed(Cos[COEF_W-1:COEF_LOW_W]))
    };
    localparam logic signed [COEF_LOW_W:0] SinHalf[2] = '{
        $signed({1'b0, Sin[COEF_LOW_W-1:0]}),
        (COEF_LOW_W + 1)'($signed(Sin[COEF_W-1:COEF_LOW_W]))
    };

    for (genvar d = 0; d < 2; d++) begin : g_data
      for (genvar c = 0; c < 2; c++) begin : g_coef
        assign set_re_cos[t][d][c] = PART_W'(re_half[d]) * PART_W'(CosHalf[c]);
        assign set_im_sin[t][d][c] = PART_W'(im_half[d]) * PART_W'(SinHalf[c]);
        assign set_im_cos[t][d][c] = PART_W'(im_half[d]) * PART_W'(CosHalf[c]);
        assign set_re_sin[t][d][c] = PART_W'(re_half[d]) * PART_W'(SinHalf[c]);
      end
    end
  end

  logic signed [PART_W-1:0] re_cos [2] [2];
  logic signed [PART_W-1:0] im_sin [2] [2];
  logic signed [PART_W-1:0] im_cos [2] [2];
  logic signed [PART_W-1:0] re_sin [2] [2];
  logic signed [  PART_W:0] re_pair[2] [2];
  logic signed [  PART_W:0] im_pair[2] [2];
  logic signed [SPAN_W-1:0] re_span[2];
  logic signed [SPAN_W-1:0] im_span[2];
  logic signed [PROD_W-1:0] re_part;
  logic signed [PROD_W-1:0] im_part;

  // Stage 1: products of the constant set of this value
  // Stage 2: sums of the two products of equal weight
  always_ff @(posedge clk) begin
    for (int d = 0; d < 2; d++) begin
      for (int c = 0; c < 2; c++) begin
        if (turn_issue) begin
          case (turn_set)
            2'd0: begin
              re_cos[d][c] <= set_re_cos[0][d][c];
              im_sin[d][c] <= set_im_sin[0][d][c];
              im_cos[d][c] <= set_im_cos[0][d][c];
              re_sin[d][c] <= set_re_sin[0][d][c];
            end
            2'd1: begin
              re_cos[d][c] <= set_re_cos[1][d][c];
              im_sin[d][c] <= set_im_sin[1][d][c];
              im_cos[d][c] <= set_im_cos[1][d][c];
              re_sin[d][c] <= set_re_sin[1][d][c];
            end
            default: begin
              re_cos[d][c] <= set_re_cos[2][d][c];
              im_sin[d][c] <= set_im_sin[2][d][c];
              im_cos[d][c] <= set_im_cos[2][d][c];
              re_sin[d][c] <= set_re_sin[2][d][c];
            end
          endcase
        end
        if (rotate_valid[0]) begin
          re_pair[d][c] <= (PART_W + 1)'(re_cos[d][c]) + (PART_W + 1)'(im_sin[d][c]);
          im_pair[d][c] <= (PART_W + 1)'(im_cos[d][c]) - (PART_W + 1)'(re_sin[d][c]);
        end
      end
    end
  end

  // Stage 3: low data half with the rounding constant, and high data half
  // at its own weight, so that no carry chain spans the product
  always_ff @(posedge clk) begin
    if (rotate_valid[1]) begin
      re_span[0] <= SPAN_W'(re_pair[0][0]) + (SPAN_W'(re_pair[0][1]) <<< COEF_LOW_W) +
          SPAN_W'(1 << (COEF_FRAC - 1));
      im_span[0] <= SPAN_W'(im_pair[0][0]) + (SPAN_W'(im_pair[0][1]) <<< COEF_LOW_W) +
          SPAN_W'(1 << (COEF_FRAC - 1));
      re_span[1] <= SPAN_W'(re_pair[1][0]) + (SPAN_W'(re_pair[1][1]) <<< COEF_LOW_W);
      im_span[1] <= SPAN_W'(im_pair[1][0]) + (SPAN_W'(im_pair[1][1]) <<< COEF_LOW_W);
    end
  end

  // Stage 4: both halves together, then the coefficient point, into the
  // row slot of this value
  assign re_part = PROD_W'(re_span[0]) + (PROD_W'(re_span[1]) <<< DATA_LOW_W);
  assign im_part = PROD_W'(im_span[0]) + (PROD_W'(im_span[1]) <<< DATA_LOW_W);

  for (genvar k1 = 1; k1 < SIDE; k1++) begin : g_row
    for (genvar n2 = 1; n2 < SIDE; n2++) begin : g_turned
      always_ff @(posedge clk) begin
        if (rotate_valid[2] && (rotate_index[2] == 2'(2 * (k1 - 1) + n2 - 1))) begin
          outer_in[k1][n2].re <= WIDE_W'(re_part >>> COEF_FRAC);
          outer_in[k1][n2].im <= WIDE_W'(im_part >>> COEF_FRAC);
        end
      end
    end
  end

  // ==========================================================================
  // Nine points: 3-point kernel over n2, output index k1 + 3 k2
  // ==========================================================================
  logic               row3_run;
  logic         [1:0] row3_feed;
  logic         [1:0] row3_take;
  dld_xf_wide_t       row3_in    [SIDE];
  logic               row3_valid;
  dld_xf_wide_t       row3_out   [SIDE];
  logic               done9;

  always_comb begin
    for (int n2 = 0; n2 < SIDE; n2++) begin
      row3_in[n2] = mid[column_of_feed(n2)][0];
    end
    for (int k1 = 1; k1 < SIDE; k1++) begin
      if (row3_feed == 2'(k1)) begin
        row3_in = outer_in[k1];
      end
    end
  end

  dld_xf_dft_odd #(
      .N(3)
  ) u_dft3_row (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row3_run),
      .in_data  (row3_in),
      .out_valid(row3_valid),
      .out_data (row3_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row3_run  <= 1'b0;
      row3_feed <= '0;
      row3_take <= '0;
      done9     <= 1'b0;
    end else begin
      if (turn_valid[TURN_STAGES-1]) begin
        row3_run  <= 1'b1;
        row3_feed <= '0;
      end else if (row3_run) begin
        row3_run  <= (row3_feed != 2'(SIDE - 1));
        row3_feed <= row3_feed + 2'd1;
      end
      done9 <= row3_valid && (row3_take == 2'(SIDE - 1));
      if (row3_valid) begin
        row3_take <= (row3_take == 2'(SIDE - 1)) ? '0 : row3_take + 2'd1;
      end
    end
  end

  // ==========================================================================
  // Fifteen points: 5-point kernel over d, output index (10 kc + 6 kd) mod 15
  // ==========================================================================
  logic               row5_run;
  logic         [1:0] row5_feed;
  logic         [1:0] row5_take;
  dld_xf_wide_t       row5_in    [COLS];
  dld_xf_wide_t       row5_in_q  [COLS];
  logic               row5_run_q;
  logic               row5_valid;
  dld_xf_wide_t       row5_out   [COLS];
  logic               done15;

  always_comb begin
    for (int d = 0; d < COLS; d++) begin
      row5_in[d] = mid[d][0];
      for (int kc = 1; kc < SIDE; kc++) begin
        if (row5_feed == 2'(kc)) begin
          row5_in[d] = mid[d][kc];
        end
      end
    end
  end

  // The selected row is registered ahead of the kernel's pair sums, because
  // the feed select drives every operand bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row5_run_q <= 1'b0;
    end else begin
      row5_run_q <= row5_run;
    end
  end

  always_ff @(posedge clk) begin
    if (row5_run) begin
      row5_in_q <= row5_in;
    end
  end

  dld_xf_dft5 u_dft5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row5_run_q),
      .in_data  (row5_in_q),
      .out_valid(row5_valid),
      .out_data (row5_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row5_run  <= 1'b0;
      row5_feed <= '0;
      row5_take <= '0;
      done15    <= 1'b0;
    end else begin
      if (row_start) begin
        row5_run  <= 1'b1;
        row5_feed <= '0;
      end else if (row5_run) begin
        row5_run  <= (row5_feed != 2'(SIDE - 1));
        row5_feed <= row5_feed + 2'd1;
      end
      done15 <= row5_valid && (row5_take == 2'(SIDE - 1));
      if (row5_valid) begin
        row5_take <= (row5_take == 2'(SIDE - 1)) ? '0 : row5_take + 2'd1;
      end
    end
  end

  // ==========================================================================
  // Results in output order
  // ==========================================================================
  // The pass sends them from here while the next group's rows come in, and
  // takes the last word of each row one cycle early for that reason.
  always_ff @(posedge clk) begin
    for (int k1 = 0; k1 < SIDE; k1++) begin
      if (row3_valid && (row3_take == 2'(k1))) begin
        for (int k2 = 0; k2 < SIDE; k2++) begin
          out_data[k1+3*k2] <= row3_out[k2];
        end
      end
    end
    for (int kc = 0; kc < SIDE; kc++) begin
      if (row5_valid && (row5_take == 2'(kc))) begin
        for (int kd = 0; kd < COLS; kd++) begin
          out_data[(10*kc+6*kd)%POINTS] <= row5_out[kd];
        end
      end
    end
  end

  assign out_valid = done9 || done15;

endmodule
