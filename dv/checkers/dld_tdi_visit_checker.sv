// ============================================================================
// dld_tdi_visit_checker.sv : deinterleaver visit and pointer arithmetic
// ============================================================================

module dld_tdi_visit_checker
  import dld_pkg::*;
  import dld_tdi_pkg::*;
#(
    parameter  int unsigned BRANCH_COUNT = 52,
    parameter  int unsigned BURST_BEATS  = 4,
    parameter  int unsigned M_MAX        = 720,
    parameter  int unsigned LOCAL_MAX    = 63,
    localparam int unsigned BURST_WORDS  = BURST_BEATS * BEAT_WORDS,
    localparam int unsigned WORD_PTR_W   = $clog2(2 * BURST_WORDS),
    localparam int unsigned BRANCH_W     = $clog2(BRANCH_COUNT),
    localparam int unsigned BEAT_W       = $clog2(BURST_BEATS),
    localparam int unsigned ROW_W        = BRANCH_W + 1 + BEAT_W,
    localparam int unsigned LANE_W       = $clog2(BEAT_WORDS),
    localparam int unsigned DEPTH_W      = $clog2((BRANCH_COUNT - 1) * M_MAX + 1),
    localparam int unsigned LOCAL_W      = WORD_PTR_W + 1,
    localparam bit          TWO_HALVES   = (LOCAL_MAX >= 2 * BURST_WORDS)
) (
    input logic                                            clk,
    input logic                                            rst_n,
    input logic                                            arm,
    input logic                                            clear,
    input logic                                            accept,
    input logic         [     TDI_M_W-1:0]                 m_value,
    input logic         [     DEPTH_W-1:0]                 cur_round,
    input logic signed  [       DEPTH_W:0]                 cur_ahead,
    input logic         [     DEPTH_W-1:0]                 cur_depth,
    input logic         [    BRANCH_W-1:0]                 cur_branch,
    input logic                                            cur_filled,
    input logic                                            pre_write,
    input logic                                            pre_local,
    input logic                                            pre_wr_rbuf,
    input dld_tdi_src_e                                    pre_src,
    input logic         [       ROW_W-1:0]                 pre_wr_row,
    input logic         [      LANE_W-1:0]                 pre_wr_lane,
    input logic         [       ROW_W-1:0]                 pre_rd_row,
    input logic         [      LANE_W-1:0]                 pre_rd_lane,
    input logic         [BRANCH_COUNT-1:0][WORD_PTR_W-1:0] branch_wr_word,
    input logic         [BRANCH_COUNT-1:0]                 branch_wr_half,
    input logic         [BRANCH_COUNT-1:0][WORD_PTR_W-1:0] branch_rd_word
);

  // The testbench reads this count, because a failed assertion does not
  // change the simulator's exit code under cocotb.
  int unsigned fail_count;

  initial fail_count = 0;

  function automatic void note_failure(string name);
    fail_count++;
    $error("tdi visit checker: %s failed at %0t", name, $time);
  endfunction

  // ==========================================================================
  // Reference visit counters of the fill
  // ==========================================================================
  // Branch i = n mod B and round r = floor(n / B) of visit n, the round held
  // at (B - 1) x M once the fill is complete, because the rules no longer
  // change from there. The rules hold from the arm of a fill to the clear
  // of the branches that ends it.
  logic                armed;
  logic [BRANCH_W-1:0] ref_branch;
  logic [ DEPTH_W-1:0] ref_round;
  logic [ DEPTH_W-1:0] full_round;
  logic [ DEPTH_W-1:0] ref_start;
  logic                ref_filled;
  logic                ref_write;
  logic [ DEPTH_W-1:0] ref_depth;

  // A product of a branch and M is taken as a choice among constant
  // multiples of M, which the solvers handle far faster than a multiplier
  // of two variables.
  function automatic logic [DEPTH_W-1:0] times_m(logic [BRANCH_W-1:0] branch);
    times_m = '0;
    for (int k = 0; k < BRANCH_COUNT; k++) begin
      if (int'(branch) == k) begin
        times_m = DEPTH_W'(k) * DEPTH_W'(m_value);
      end
    end
  endfunction

  // ref_start is i x M, kept as a sum so that the rules below are linear.
  // a_start ties it to the product.
  assign full_round = DEPTH_W'(BRANCH_COUNT - 1) * DEPTH_W'(m_value);
  assign ref_filled = (ref_round == full_round);
  assign ref_write  = (ref_round >= ref_start);
  assign ref_depth  = full_round - ref_start;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      armed      <= 1'b0;
      ref_branch <= '0;
      ref_round  <= '0;
      ref_start  <= '0;
    end else if (arm) begin
      armed      <= 1'b1;
      ref_branch <= '0;
      ref_round  <= '0;
      ref_start  <= '0;
    end else if (clear) begin
      armed <= 1'b0;
    end else if (accept) begin
      if (int'(ref_branch) == BRANCH_COUNT - 1) begin
        ref_branch <= '0;
        ref_round  <= ref_filled ? ref_round : ref_round + 1'b1;
        ref_start  <= '0;
      end else begin
        ref_branch <= ref_branch + 1'b1;
        ref_start  <= ref_start + DEPTH_W'(m_value);
      end
    end
  end

  // ==========================================================================
  // Branches followed
  // ==========================================================================
  // Simulation follows every branch. The formal model follows one branch that
  // the solver chooses, which stands for all of them.
`ifdef FORMAL
  localparam int unsigned TRACKED = 1;

  // A register that only holds itself starts from any value and keeps it
  logic [BRANCH_W-1:0] watched;

  always_ff @(posedge clk) begin
    watched <= watched;
  end

  always_comb begin
    assume (int'(watched) < BRANCH_COUNT);
  end
`else
  localparam int unsigned TRACKED = BRANCH_COUNT;
`endif

  logic [TRACKED-1:0] ok_start_here;
  logic [TRACKED-1:0] ok_held;
  logic [TRACKED-1:0] ok_wr_word;
  logic [TRACKED-1:0] ok_wr_half;
  logic [TRACKED-1:0] ok_rd_word;
  logic [TRACKED-1:0] ok_wr_place;
  logic [TRACKED-1:0] ok_rd_place;

  for (genvar k = 0; k < TRACKED; k++) begin : g_tracked
    logic [BRANCH_W-1:0] branch;
`ifdef FORMAL
    assign branch = watched;
`else
    assign branch = BRANCH_W'(k);
`endif

    // Words written into the branch (mod 64) and words it holds
    logic [LOCAL_W-1:0] writes;
    logic [DEPTH_W-1:0] held;
    logic [DEPTH_W-1:0] depth;
    logic               local_branch;
    logic [DEPTH_W-1:0] start_round;
    logic [DEPTH_W-1:0] expected_held;
    logic [LOCAL_W-1:0] reads;
    logic [LOCAL_W-1:0] local_place;
    logic [LOCAL_W-1:0] wr_place;
    logic [LOCAL_W-1:0] rd_place;
    logic               visit_here;
    logic               rd_upper;

    assign start_round  = times_m(branch);
    assign depth        = full_round - start_round;
    assign local_branch = (depth <= DEPTH_W'(LOCAL_MAX));
    assign visit_here   = (ref_branch == branch);

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        writes <= '0;
        held   <= '0;
      end else if (arm) begin
        writes <= '0;
        held   <= '0;
      end else if (accept && visit_here) begin
        writes <= writes + LOCAL_W'(ref_write);
        held   <= held + DEPTH_W'(ref_write) - DEPTH_W'(ref_filled);
      end
    end

    // Branch i has taken a word in every round from i x M on, and holds
    // (B - 1 - i) x M words once the fill is complete
    always_comb begin
      if (ref_filled) begin
        expected_held = depth;
      end else if (ref_round < start_round) begin
        expected_held = '0;
      end else begin
        expected_held = ref_round - start_round + DEPTH_W'(ref_branch > branch);
      end
    end

    assign reads = writes - LOCAL_W'(held);
    assign local_place = writes - LOCAL_W'(depth);
    assign wr_place = TWO_HALVES && local_branch ? writes : {1'b0, writes[WORD_PTR_W-1:0]};
    assign rd_place = local_branch ? local_place : {1'b0, reads[WORD_PTR_W-1:0]};
    assign rd_upper = TWO_HALVES && local_branch && local_place[LOCAL_W-1];

    assign ok_start_here[k] = !visit_here || (ref_start == start_round);
    assign ok_held[k] = (held == expected_held);
    assign ok_wr_word[k] = (branch_wr_word[branch] == writes[WORD_PTR_W-1:0]);
    assign ok_wr_half[k]    = !TWO_HALVES ||
                              (branch_wr_half[branch] == (local_branch && writes[LOCAL_W-1]));
    assign ok_rd_word[k]    = local_branch ? (branch_rd_word[branch] == '0) :
                                             (branch_rd_word[branch] == reads[WORD_PTR_W-1:0]);

    // The visit about to happen writes the next word and reads the word
    // written depth words earlier
    assign ok_wr_place[k] = !visit_here ||
                            (pre_wr_row == {branch, wr_place[WORD_PTR_W-1:LANE_W]}) &&
                            (pre_wr_lane == wr_place[LANE_W-1:0]) &&
                            (pre_wr_rbuf == wr_place[LOCAL_W-1]);
    assign ok_rd_place[k] = !visit_here || !ref_filled || (depth == '0) ||
                            (pre_rd_row == {branch, rd_place[WORD_PTR_W-1:LANE_W]}) &&
                            (pre_rd_lane == rd_place[LANE_W-1:0]) &&
                            (pre_src == (local_branch && !rd_upper ? SRC_WBUF : SRC_RBUF));
  end

  // ==========================================================================
  // Rules
  // ==========================================================================
  logic checking;
  logic ok_reference;
  logic ok_start;
  logic ok_counters;
  logic ok_internal;
  logic ok_write;
  logic ok_local;
  logic ok_src;

  assign checking = armed;
  assign ok_reference = (int'(ref_branch) < BRANCH_COUNT) && (ref_round <= full_round);
  assign ok_start = (ref_start == times_m(ref_branch));
  assign ok_counters = (cur_branch == ref_branch) && (cur_filled == ref_filled);
  assign ok_internal  = (cur_round == ref_round) && (cur_depth == ref_depth) &&
                        (cur_ahead == (DEPTH_W + 1)'(ref_round) - (DEPTH_W + 1)'(ref_start));
  assign ok_write = (pre_write == ref_write);
  assign ok_local = (pre_local == (ref_depth <= DEPTH_W'(LOCAL_MAX)));
  assign ok_src       = ((pre_src == SRC_NONE) == !ref_filled) &&
                        ((pre_src == SRC_BYPASS) == (ref_filled && (ref_depth == '0)));

`ifdef FORMAL
  always_comb begin
    if (rst_n && checking) begin
      a_reference : assert (ok_reference);
      a_start : assert (ok_start);
      a_start_here : assert (&ok_start_here);
      a_counters : assert (ok_counters);
      a_internal : assert (ok_internal);
      a_write : assert (ok_write);
      a_local : assert (ok_local);
      a_src : assert (ok_src);
      a_held : assert (&ok_held);
      a_wr_word : assert (&ok_wr_word);
      a_wr_half : assert (&ok_wr_half);
      a_rd_word : assert (&ok_rd_word);
      a_wr_place : assert (&ok_wr_place);
      a_rd_place : assert (&ok_rd_place);
    end
  end

`elsif DLD_IMMEDIATE_CHECKS
  // Clocked immediate form of the same rules, for the compiled simulator's
  // fast form
  always @(posedge clk) begin
    if (rst_n && checking) begin
      a_reference :
      assert (ok_reference)
      else note_failure("a_reference");

      a_start :
      assert (ok_start)
      else note_failure("a_start");

      a_start_here :
      assert (&ok_start_here)
      else note_failure("a_start_here");

      a_counters :
      assert (ok_counters)
      else note_failure("a_counters");

      a_internal :
      assert (ok_internal)
      else note_failure("a_internal");

      a_write :
      assert (ok_write)
      else note_failure("a_write");

      a_local :
      assert (ok_local)
      else note_failure("a_local");

      a_src :
      assert (ok_src)
      else note_failure("a_src");

      a_held :
      assert (&ok_held)
      else note_failure("a_held");

      a_wr_word :
      assert (&ok_wr_word)
      else note_failure("a_wr_word");

      a_wr_half :
      assert (&ok_wr_half)
      else note_failure("a_wr_half");

      a_rd_word :
      assert (&ok_rd_word)
      else note_failure("a_rd_word");

      a_wr_place :
      assert (&ok_wr_place)
      else note_failure("a_wr_place");

      a_rd_place :
      assert (&ok_rd_place)
      else note_failure("a_rd_place");
    end
  end

`else
  // The reference counters stay in range
  a_reference :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> ok_reference)
  else note_failure("a_reference");

  // The running sum is the product i x M
  a_start :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> ok_start)
  else note_failure("a_start");

  a_start_here :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> &ok_start_here)
  else note_failure("a_start_here");

  // Visit n of a fill is at branch n mod B, and the fill is complete from
  // round (B - 1) x M
  a_counters :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> ok_counters)
  else note_failure("a_counters");

  // Round, look-ahead and depth registers agree with the visit
  a_internal :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> ok_internal)
  else note_failure("a_internal");

  // Branch i writes from round i x M on
  a_write :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> ok_write)
  else note_failure("a_write");

  // A branch of depth LOCAL_MAX or less stays on chip
  a_local :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> ok_local)
  else note_failure("a_local");

  // Reads start with the complete fill, and branch B - 1 passes its word on
  a_src :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> ok_src)
  else note_failure("a_src");

  // Branch i holds (B - 1 - i) x M words once the fill is complete
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> &ok_held)
  else note_failure("a_held");

  // Write and read pointers count the words written and read
  a_wr_word :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> &ok_wr_word)
  else note_failure("a_wr_word");

  a_wr_half :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> &ok_wr_half)
  else note_failure("a_wr_half");

  a_rd_word :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> &ok_rd_word)
  else note_failure("a_rd_word");

  // The next visit writes after the last word and reads the oldest one
  a_wr_place :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> &ok_wr_place)
  else note_failure("a_wr_place");

  a_rd_place :
  assert property (@(posedge clk) disable iff (!rst_n) checking |-> &ok_rd_place)
  else note_failure("a_rd_place");

`endif

endmodule
