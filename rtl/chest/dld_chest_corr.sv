// ============================================================================
// dld_chest_corr.sv : 16-lane header correlator
// ============================================================================

module dld_chest_corr
  import dld_pkg::*;
  import dld_chest_pkg::*;
(
    input  logic                      clk,
    input  logic                      rst_n,
    input  logic                      start,
    input  logic                      flush,
    input  lag_t                      hdr_length,
    input  logic                      sample_valid,
    input  dld_cplx12_t               sample,
    input  logic        [        1:0] hdr_sample,
    output lag_t                      hdr_idx,
    input  logic                      hdr_bit,
    output logic                      res_valid,
    output lag_t                      res_lag,
    output corr_t                     res_data,
    output logic signed [ACORR_W-1:0] res_acorr,
    output logic                      busy
);

  localparam int unsigned LOW_W = CORR_W / 2;
  localparam int unsigned HIGH_W = CORR_W - LOW_W;

  typedef logic [STEP_W:0] step_t;

  typedef struct packed {
    logic [HIGH_W-1:0] high;
    logic              carry;
    logic [LOW_W-1:0]  low;
  } split_acc_t;

  split_acc_t                acc_re         [LANES];
  split_acc_t                acc_im         [LANES];
  lag_t                      acc_differ     [LANES];
  logic        [  LANES-2:0] bit_history;
  logic        [  LANES-1:0] lane_bit;
  step_t                     step;
  step_t                     step_next;
  logic                      hdr_bit_q;
  step_t                     step_last;
  logic        [GROUP_W-1:0] group;
  logic                      group_last;
  logic                      group_end;
  logic        [ LANE_W-1:0] finish_lane;
  logic                      finish_hit;
  logic        [   STEP_W:0] finish_lag;
  logic                      finish_in_len;
  logic                      running;
  logic                      finish_pending;
  logic        [ LANE_W-1:0] finish_lane_q;
  lag_t                      finish_lag_q;
  lag_t                      finish_terms_q;
  lag_t                      length;
  step_t                     step_after;
  lag_t                      look_idx;
  logic                      look_take;
  logic                      look_end;

  // The header length is taken from a register of its own, off the frame
  // register's fan-out. The frame changes only at a step request, and the
  // correlation starts after at least one fill cycle.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      length <= '0;
    end else begin
      length <= hdr_length;
    end
  end

  // Sequence position
  assign step_last   = step_t'(length) + step_t'(LANES - 2);
  assign group_last  = ({group, LANE_W'(LANES - 1)} >= (GROUP_W + LANE_W)'(length - 1'b1));
  assign group_end   = (step == step_last);
  // Header bit of the next step looked up a cycle ahead. The index of the
  // step after the present one is itself held in a register, so that the
  // table read follows no sequence logic, and the bit is held while no
  // sample arrives. The index returns to 0 when a run ends, because a start
  // comes only while the correlator is idle.
  always_comb begin
    step_next = step;
    if (start) begin
      step_next = '0;
    end else if (running && sample_valid) begin
      step_next = group_end ? '0 : step + 1'b1;
    end
  end

  assign step_after = (step_next == step_last) ? '0 : step_next + 1'b1;
  assign look_take  = start || (running && sample_valid);
  assign look_end   = !start && group_end && group_last;
  assign hdr_idx    = look_idx;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      look_idx <= '0;
    end else if (flush) begin
      look_idx <= '0;
    end else if (look_take) begin
      look_idx <= (look_end || (step_after >= step_t'(length))) ? '0 : step_after[LAG_W-1:0];
    end
  end

  always_ff @(posedge clk) begin
    if (look_take) begin
      hdr_bit_q <= hdr_bit;
    end
  end

  // Header bit seen by each lane
  assign lane_bit = {bit_history, hdr_bit_q};

  // The lane whose last term arrives with this sample
  assign finish_lane   = LANE_W'(step - step_t'(length) + 1'b1);
  assign finish_hit    = (step + 1'b1 >= step_t'(length));
  assign finish_lag    = (STEP_W + 1)'({group, finish_lane});

  // Lags past the header length are computed but not reported
  assign finish_in_len = (finish_lag < (STEP_W + 1)'(length));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      running <= 1'b0;
      step    <= '0;
      group   <= '0;
    end else if (flush) begin
      running <= 1'b0;
    end else if (start) begin
      running <= 1'b1;
      step    <= '0;
      group   <= '0;
    end else if (running && sample_valid) begin
      if (group_end) begin
        step  <= '0;
        group <= group + 1'b1;
        if (group_last) begin
          running <= 1'b0;
        end
      end else begin
        step <= step + 1'b1;
      end
    end
  end

  // The header bits shift along the lanes in every cycle. A lane reads them
  // only from its first term on, and its first term comes with the bit that
  // entered at step 0 of the group.
  always_ff @(posedge clk) begin
    bit_history <= lane_bit[LANES-2:0];
  end

  // Carry-save step: the low half's carry is held and added into the high
  // half with the next term, so that no cycle holds a full-width carry.
  function automatic split_acc_t accumulate(input split_acc_t base, input logic first,
                                            input logic [CORR_W-1:0] term, input logic carry_in);
    logic       [LOW_W:0] low_sum;
    split_acc_t           result;
    low_sum = (LOW_W + 1)'(first ? '0 : base.low) + (LOW_W + 1)'(term[LOW_W-1:0]) +
        (LOW_W + 1)'(carry_in);
    result.low = low_sum[LOW_W-1:0];
    result.carry = low_sum[LOW_W];
    result.high = (first ? '0 : base.high + HIGH_W'(base.carry)) + term[CORR_W-1:LOW_W];
    return result;
  endfunction

  function automatic logic signed [CORR_W-1:0] resolve(input split_acc_t value);
    return {value.high + HIGH_W'(value.carry), value.low};
  endfunction

  // Lane accumulators, loaded on the first term of each lag. A subtracted
  // sample enters inverted with a carry in, so each lane is one adder. The
  // third accumulator takes the header itself and gives the autocorrelation
  // table in the same pass. It counts the terms whose two header bits
  // differ, because a lag l has L - l terms and A[l] is L - l less twice
  // that count.
  for (genvar lane = 0; lane < LANES; lane++) begin : g_lane
    logic [CORR_W-1:0] term_re;
    logic [CORR_W-1:0] term_im;
    logic              differ;
    logic              first_term;

    assign first_term = (step == step_t'(lane));
    assign term_re    = lane_bit[lane] ? ~CORR_W'(sample.re) : CORR_W'(sample.re);
    assign term_im    = lane_bit[lane] ? ~CORR_W'(sample.im) : CORR_W'(sample.im);
    assign differ     = hdr_sample[0] && (hdr_sample[1] != lane_bit[lane]);

    // The accumulators take a term in every cycle, because a lane is loaded
    // with its first term and read out in the cycle after its last, and
    // the samples of a run arrive in consecutive cycles. Terms outside a
    // lag are never read.
    always_ff @(posedge clk) begin
      acc_re[lane]     <= accumulate(acc_re[lane], first_term, term_re, lane_bit[lane]);
      acc_im[lane]     <= accumulate(acc_im[lane], first_term, term_im, lane_bit[lane]);
      acc_differ[lane] <= (first_term ? '0 : acc_differ[lane]) + LAG_W'(differ);
    end
  end

  // The finished lane is read out of its accumulator a cycle later, before
  // the lane can start its next lag.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      finish_pending <= 1'b0;
      finish_lane_q  <= '0;
      finish_lag_q   <= '0;
      res_valid      <= 1'b0;
      res_lag        <= '0;
    end else begin
      finish_pending <= running && !flush && sample_valid && finish_hit && finish_in_len;
      finish_lane_q  <= finish_lane;
      finish_lag_q   <= finish_lag[LAG_W-1:0];
      res_valid      <= finish_pending && !flush;
      res_lag        <= finish_lag_q;
    end
  end

  always_ff @(posedge clk) begin
    finish_terms_q <= length - finish_lag[LAG_W-1:0];
    if (finish_pending) begin
      res_data.re <= resolve(acc_re[finish_lane_q]);
      res_data.im <= resolve(acc_im[finish_lane_q]);
      res_acorr   <= ACORR_W'(finish_terms_q) - ACORR_W'({acc_differ[finish_lane_q], 1'b0});
    end
  end

  assign busy = running || finish_pending;

endmodule
