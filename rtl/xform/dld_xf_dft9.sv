// ============================================================================
// dld_xf_dft9.sv : nine-point kernel (3 x 3 with internal twiddles)
// ============================================================================

module dld_xf_dft9
  import dld_xform_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  dld_xf_wide_t in_data  [9],
    output logic         out_valid,
    output dld_xf_wide_t out_data [9]
);

  // Twiddle products are cut into halves of data and constant and summed
  // over three more stages. This keeps every carry chain near 24 bits, which
  // the cheapest adders still fit into one cycle at the slow corner.
  localparam int unsigned TURN_STAGES = 4;
  localparam int unsigned DATA_LOW_W = 14;
  localparam int unsigned COEF_LOW_W = 8;
  localparam int unsigned PART_W = DATA_LOW_W + COEF_LOW_W + 2;
  localparam int unsigned SPAN_W = PART_W + COEF_LOW_W + 2;

  // One 3-point kernel takes the three columns in turn and another the three
  // rows. The pass gathers one point a cycle, so a new input comes 9 or more
  // cycles after the last one, and the folded kernel keeps up.
  localparam int unsigned SIDE = 3;

  dld_xf_wide_t                   held       [9];
  dld_xf_wide_t                   mid        [SIDE] [SIDE];
  logic                           turn_start;
  logic         [TURN_STAGES-1:0] turn_valid;
  dld_xf_wide_t                   outer_in   [SIDE] [SIDE];
  dld_xf_wide_t                   outer_rows [SIDE] [SIDE];

  // ==========================================================================
  // Columns: 3-point kernel over n1, input index 3 n1 + n2
  // ==========================================================================
  logic               col_run;
  logic         [1:0] col_feed;
  logic         [1:0] col_take;
  dld_xf_wide_t       col_in    [SIDE];
  logic               col_valid;
  dld_xf_wide_t       col_out   [SIDE];

  always_ff @(posedge clk) begin
    if (in_valid) begin
      held <= in_data;
    end
  end

  always_comb begin
    for (int n1 = 0; n1 < SIDE; n1++) begin
      col_in[n1] = held[3*n1];
      for (int n2 = 1; n2 < SIDE; n2++) begin
        if (col_feed == 2'(n2)) begin
          col_in[n1] = held[3*n1+n2];
        end
      end
    end
  end

  dld_xf_dft_odd #(
      .N(3)
  ) u_dft3_col (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (col_run),
      .in_data  (col_in),
      .out_valid(col_valid),
      .out_data (col_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_run    <= 1'b0;
      col_feed   <= '0;
      col_take   <= '0;
      turn_start <= 1'b0;
    end else begin
      if (in_valid) begin
        col_run  <= 1'b1;
        col_feed <= '0;
      end else if (col_run) begin
        col_run  <= (col_feed != 2'(SIDE - 1));
        col_feed <= col_feed + 2'd1;
      end
      turn_start <= col_valid && (col_take == 2'(SIDE - 1));
      if (col_valid) begin
        col_take <= (col_take == 2'(SIDE - 1)) ? '0 : col_take + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int n2 = 0; n2 < SIDE; n2++) begin
      if (col_valid && (col_take == 2'(n2))) begin
        mid[n2] <= col_out;
      end
    end
  end

  // Twiddles exp(-j 2 pi n2 k1 / 9), one rounding per component
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      turn_valid <= '0;
    end else begin
      turn_valid <= {turn_valid[TURN_STAGES-2:0], turn_start};
    end
  end

  for (genvar n2 = 0; n2 < 3; n2++) begin : g_turn
    for (genvar k1 = 0; k1 < 3; k1++) begin : g_bin
      if (n2 * k1 == 0) begin : g_plain
        dld_xf_wide_t delay[TURN_STAGES-1];

        always_ff @(posedge clk) begin
          if (turn_start) begin
            delay[0] <= mid[n2][k1];
          end
          for (int s = 1; s < TURN_STAGES - 1; s++) begin
            if (turn_valid[s-1]) begin
              delay[s] <= delay[s-1];
            end
          end
          if (turn_valid[TURN_STAGES-2]) begin
            outer_in[k1][n2] <= delay[TURN_STAGES-2];
          end
        end
      end else begin : g_rotate
        localparam logic signed [COEF_W-1:0] Cos = dld_xf_const_pkg::kernel_cos(9, n2 * k1);
        localparam logic signed [COEF_W-1:0] Sin = dld_xf_const_pkg::kernel_sin(9, n2 * k1);

        // Halves of the constants, low half unsigned
        localparam logic signed [COEF_LOW_W:0] CosHalf[2] = '{
            $signed({1'b0, Cos[COEF_LOW_W-1:0]}),
            (COEF_LOW_W + 1)'($signed(Cos[COEF_W-1:COEF_LOW_W]))
        };
        localparam logic signed [COEF_LOW_W:0] SinHalf[2] = '{
            $signed({1'b0, Sin[COEF_LOW_W-1:0]}),
            (COEF_LOW_W + 1)'($signed(Sin[COEF_W-1:COEF_LOW_W]))
        };

        logic signed [ DATA_LOW_W:0] re_half  [2];
        logic signed [ DATA_LOW_W:0] im_half  [2];
        logic signed [ PART_W-1:0] re_cos   [2] [2];
        logic signed [ PART_W-1:0] im_sin   [2] [2];
        logic signed [ PART_W-1:0] im_cos   [2] [2];
        logic signed [ PART_W-1:0] re_sin   [2] [2];
        logic signed [   PART_W:0] re_pair  [2] [2];
        logic signed [   PART_W:0] im_pair  [2] [2];
        logic signed [ SPAN_W-1:0] re_span  [2];
        logic signed [ SPAN_W-1:0] im_span  [2];
        logic signed [ PROD_W-1:0] re_part;
        logic signed [ PROD_W-1:0] im_part;

        // Halves of the data, low half unsigned
        assign re_half[0] = $signed({1'b0, mid[n2][k1].re[DATA_LOW_W-1:0]});
        assign re_half[1] = (DATA_LOW_W + 1)'($signed(mid[n2][k1].re[WIDE_W-1:DATA_LOW_W]));
        assign im_half[0] = $signed({1'b0, mid[n2][k1].im[DATA_LOW_W-1:0]});
        assign im_half[1] = (DATA_LOW_W + 1)'($signed(mid[n2][k1].im[WIDE_W-1:DATA_LOW_W]));

        // Stage 1: products of halves, data half d and constant half c
        // Stage 2: sums of the two products of equal weight
        always_ff @(posedge clk) begin
          for (int d = 0; d < 2; d++) begin
            for (int c = 0; c < 2; c++) begin
              if (turn_start) begin
                re_cos[d][c] <= PART_W'(re_half[d]) * PART_W'(CosHalf[c]);
                im_sin[d][c] <= PART_W'(im_half[d]) * PART_W'(SinHalf[c]);
                im_cos[d][c] <= PART_W'(im_half[d]) * PART_W'(CosHalf[c]);
                re_sin[d][c] <= PART_W'(re_half[d]) * PART_W'(SinHalf[c]);
              end
              if (turn_valid[0]) begin
                re_pair[d][c] <= (PART_W + 1)'(re_cos[d][c]) + (PART_W + 1)'(im_sin[d][c]);
                im_pair[d][c] <= (PART_W + 1)'(im_cos[d][c]) - (PART_W + 1)'(re_sin[d][c]);
              end
            end
          end
        end

        // Stage 3: low data half with the rounding constant, and high data
        // half at its own weight, so that no carry chain spans the product
        always_ff @(posedge clk) begin
          if (turn_valid[1]) begin
            re_span[0] <= SPAN_W'(re_pair[0][0]) + (SPAN_W'(re_pair[0][1]) <<< COEF_LOW_W) +
                SPAN_W'(1 << (COEF_FRAC - 1));
            im_span[0] <= SPAN_W'(im_pair[0][0]) + (SPAN_W'(im_pair[0][1]) <<< COEF_LOW_W) +
                SPAN_W'(1 << (COEF_FRAC - 1));
            re_span[1] <= SPAN_W'(re_pair[1][0]) + (SPAN_W'(re_pair[1][1]) <<< COEF_LOW_W);
            im_span[1] <= SPAN_W'(im_pair[1][0]) + (SPAN_W'(im_pair[1][1]) <<< COEF_LOW_W);
          end
        end

        // Stage 4: both halves together, then the coefficient point
        assign re_part = PROD_W'(re_span[0]) + (PROD_W'(re_span[1]) <<< DATA_LOW_W);
        assign im_part = PROD_W'(im_span[0]) + (PROD_W'(im_span[1]) <<< DATA_LOW_W);

        always_ff @(posedge clk) begin
          if (turn_valid[2]) begin
            outer_in[k1][n2].re <= WIDE_W'(re_part >>> COEF_FRAC);
            outer_in[k1][n2].im <= WIDE_W'(im_part >>> COEF_FRAC);
          end
        end
      end
    end
  end

  // ==========================================================================
  // Rows: 3-point kernel over n2, output index k1 + 3 k2
  // ==========================================================================
  logic               row_run;
  logic         [1:0] row_feed;
  logic         [1:0] row_take;
  dld_xf_wide_t       row_in    [SIDE];
  logic               row_valid;
  dld_xf_wide_t       row_out   [SIDE];
  logic               done;

  always_comb begin
    row_in = outer_in[0];
    for (int k1 = 1; k1 < SIDE; k1++) begin
      if (row_feed == 2'(k1)) begin
        row_in = outer_in[k1];
      end
    end
  end

  dld_xf_dft_odd #(
      .N(3)
  ) u_dft3_row (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_run),
      .in_data  (row_in),
      .out_valid(row_valid),
      .out_data (row_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_run  <= 1'b0;
      row_feed <= '0;
      row_take <= '0;
      done     <= 1'b0;
    end else begin
      if (turn_valid[TURN_STAGES-1]) begin
        row_run  <= 1'b1;
        row_feed <= '0;
      end else if (row_run) begin
        row_run  <= (row_feed != 2'(SIDE - 1));
        row_feed <= row_feed + 2'd1;
      end
      done <= row_valid && (row_take == 2'(SIDE - 1));
      if (row_valid) begin
        row_take <= (row_take == 2'(SIDE - 1)) ? '0 : row_take + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int k1 = 0; k1 < SIDE; k1++) begin
      if (row_valid && (row_take == 2'(k1))) begin
        outer_rows[k1] <= row_out;
      end
    end
  end

  for (genvar k1 = 0; k1 < SIDE; k1++) begin : g_out
    for (genvar k2 = 0; k2 < SIDE; k2++) begin : g_point
      assign out_data[k1+3*k2] = outer_rows[k1][k2];
    end
  end

  assign out_valid = done;

endmodule
