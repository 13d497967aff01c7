// ============================================================================
// dld_xf_dft15.sv : fifteen-point prime-factor kernel (3 x 5)
// ============================================================================

module dld_xf_dft15
  import dld_xform_pkg::*;
(
    input  logic         clk,
    input  logic         rst_n,
    input  logic         in_valid,
    input  dld_xf_wide_t in_data  [15],
    output logic         out_valid,
    output dld_xf_wide_t out_data [15]
);

  // One 3-point and one 5-point kernel take the five columns and the three
  // rows in turn. The pass gathers one point a cycle, so a new input comes
  // 15 or more cycles after the last one, and the folded kernel keeps up.
  localparam int unsigned COLS = 5;
  localparam int unsigned ROWS = 3;

  dld_xf_wide_t held      [15];
  dld_xf_wide_t mid       [COLS] [ROWS];
  dld_xf_wide_t rows_out  [ROWS] [COLS];

  // ==========================================================================
  // Columns: three-point kernels, input index (5 c + 3 d) mod 15
  // ==========================================================================
  logic               col_run;
  logic         [2:0] col_feed;
  logic         [2:0] col_take;
  dld_xf_wide_t       col_in    [ROWS];
  logic               col_valid;
  dld_xf_wide_t       col_out   [ROWS];
  logic               row_start;

  always_ff @(posedge clk) begin
    if (in_valid) begin
      held <= in_data;
    end
  end

  always_comb begin
    for (int c = 0; c < ROWS; c++) begin
      col_in[c] = held[0];
      for (int d = 0; d < COLS; d++) begin
        if (col_feed == 3'(d)) begin
          col_in[c] = held[(5*c+3*d)%15];
        end
      end
    end
  end

  dld_xf_dft_odd #(
      .N(3)
  ) u_dft3 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (col_run),
      .in_data  (col_in),
      .out_valid(col_valid),
      .out_data (col_out)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      col_run   <= 1'b0;
      col_feed  <= '0;
      col_take  <= '0;
      row_start <= 1'b0;
    end else begin
      if (in_valid) begin
        col_run  <= 1'b1;
        col_feed <= '0;
      end else if (col_run) begin
        col_run  <= (col_feed != 3'(COLS - 1));
        col_feed <= col_feed + 3'd1;
      end
      row_start <= col_valid && (col_take == 3'(COLS - 1));
      if (col_valid) begin
        col_take <= (col_take == 3'(COLS - 1)) ? '0 : col_take + 3'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int d = 0; d < COLS; d++) begin
      if (col_valid && (col_take == 3'(d))) begin
        mid[d] <= col_out;
      end
    end
  end

  // ==========================================================================
  // Rows: five-point kernels, output index (10 kc + 6 kd) mod 15
  // ==========================================================================
  logic               row_run;
  logic         [1:0] row_feed;
  logic         [1:0] row_take;
  dld_xf_wide_t       row_in    [COLS];
  dld_xf_wide_t       row_in_q  [COLS];
  logic               row_run_q;
  logic               row_valid;
  dld_xf_wide_t       row_out   [COLS];
  logic               done;

  always_comb begin
    for (int d = 0; d < COLS; d++) begin
      row_in[d] = mid[d][0];
      for (int kc = 1; kc < ROWS; kc++) begin
        if (row_feed == 2'(kc)) begin
          row_in[d] = mid[d][kc];
        end
      end
    end
  end

  // The selected row is registered ahead of the kernel's pair sums, because
  // the feed select drives every operand bit
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      row_run_q <= 1'b0;
    end else begin
      row_run_q <= row_run;
    end
  end

  always_ff @(posedge clk) begin
    if (row_run) begin
      row_in_q <= row_in;
    end
  end

  dld_xf_dft5 u_dft5 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (row_run_q),
      .in_data  (row_in_q),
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
      if (row_start) begin
        row_run  <= 1'b1;
        row_feed <= '0;
      end else if (row_run) begin
        row_run  <= (row_feed != 2'(ROWS - 1));
        row_feed <= row_feed + 2'd1;
      end
      done <= row_valid && (row_take == 2'(ROWS - 1));
      if (row_valid) begin
        row_take <= (row_take == 2'(ROWS - 1)) ? '0 : row_take + 2'd1;
      end
    end
  end

  always_ff @(posedge clk) begin
    for (int kc = 0; kc < ROWS; kc++) begin
      if (row_valid && (row_take == 2'(kc))) begin
        rows_out[kc] <= row_out;
      end
    end
  end

  for (genvar kc = 0; kc < ROWS; kc++) begin : g_out
    for (genvar kd = 0; kd < COLS; kd++) begin : g_point
      assign out_data[(10*kc+6*kd)%15] = rows_out[kc][kd];
    end
  end

  assign out_valid = done;

endmodule
