// ============================================================================
// dld_chest_corr.sv : 16-lane header correlator
// ============================================================================

module dld_chest_corr
  import dld_pkg::*;
  import dld_chest_pkg::*;
(
    input  logic        clk,
    input  logic        rst_n,
    input  logic        start,
    input  logic        flush,
    input  lag_t        hdr_length,
    input  logic        sample_valid,
    input  dld_cplx12_t sample,
    output lag_t        hdr_idx,
    input  logic        hdr_bit,
    output logic        res_valid,
    output lag_t        res_lag,
    output corr_t       res_data,
    output logic        busy
);

  typedef logic [STEP_W:0] step_t;

  logic signed [ CORR_W-1:0] acc_re        [LANES];
  logic signed [ CORR_W-1:0] acc_im        [LANES];
  logic        [  LANES-2:0] bit_history;
  logic        [  LANES-2:0] valid_history;
  logic        [  LANES-1:0] lane_bit;
  logic        [  LANES-1:0] lane_valid;
  step_t                     step;
  step_t                     step_last;
  logic        [GROUP_W-1:0] group;
  logic        [GROUP_W-1:0] group_last;
  logic                      step_in_hdr;
  logic                      group_end;
  logic        [ LANE_W-1:0] finish_lane;
  logic                      finish_hit;
  logic        [   STEP_W:0] finish_lag;
  logic                      finish_in_len;

  // Sequence position
  assign step_last     = step_t'(hdr_length) + step_t'(LANES - 2);
  assign group_last    = GROUP_W'((32'(hdr_length) + LANES - 1) / LANES - 1);
  assign step_in_hdr   = (step < step_t'(hdr_length));
  assign group_end     = (step == step_last);
  assign hdr_idx       = step_in_hdr ? step[LAG_W-1:0] : '0;

  // Header bit seen by each lane
  assign lane_bit      = {bit_history, hdr_bit};
  assign lane_valid    = {valid_history, step_in_hdr};

  // The lane whose last term arrives with this sample
  assign finish_lane   = LANE_W'(step - step_t'(hdr_length) + 1'b1);
  assign finish_hit    = (step + 1'b1 >= step_t'(hdr_length));
  assign finish_lag    = (STEP_W + 1)'({group, finish_lane});

  // Lags past the header length are computed but not reported
  assign finish_in_len = (finish_lag < (STEP_W + 1)'(hdr_length));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      busy          <= 1'b0;
      step          <= '0;
      group         <= '0;
      bit_history   <= '0;
      valid_history <= '0;
    end else if (flush) begin
      busy <= 1'b0;
    end else if (start) begin
      busy          <= 1'b1;
      step          <= '0;
      group         <= '0;
      bit_history   <= '0;
      valid_history <= '0;
    end else if (busy && sample_valid) begin
      if (group_end) begin
        step          <= '0;
        group         <= group + 1'b1;
        bit_history   <= '0;
        valid_history <= '0;
        if (group == group_last) begin
          busy <= 1'b0;
        end
      end else begin
        step          <= step + 1'b1;
        bit_history   <= lane_bit[LANES-2:0];
        valid_history <= lane_valid[LANES-2:0];
      end
    end
  end

  // Lane accumulators, loaded on the first term of each lag
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic signed [CORR_W-1:0] term_re;
    logic signed [CORR_W-1:0] term_im;
    logic                     first_term;

    assign term_re    = lane_bit[lane] ? -CORR_W'(sample.re) : CORR_W'(sample.re);
    assign term_im    = lane_bit[lane] ? -CORR_W'(sample.im) : CORR_W'(sample.im);
    assign first_term = (step == step_t'(lane));

    always_ff @(posedge clk) begin
      if (busy && sample_valid && lane_valid[lane]) begin
        acc_re[lane] <= first_term ? term_re : acc_re[lane] + term_re;
        acc_im[lane] <= first_term ? term_im : acc_im[lane] + term_im;
      end
    end
  end

  // Result of the finished lane, one cycle later
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      res_valid <= 1'b0;
      res_lag   <= '0;
    end else begin
      res_valid <= busy && !flush && sample_valid && finish_hit && finish_in_len;
      res_lag   <= finish_lag[LAG_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (busy && sample_valid && finish_hit) begin
      res_data.re <= acc_re[finish_lane] + (lane_bit[finish_lane] ?
                     -CORR_W'(sample.re) : CORR_W'(sample.re));
      res_data.im <= acc_im[finish_lane] + (lane_bit[finish_lane] ?
                     -CORR_W'(sample.im) : CORR_W'(sample.im));
    end
  end

endmodule
