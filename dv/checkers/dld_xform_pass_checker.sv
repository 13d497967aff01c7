// ============================================================================
// dld_xform_pass_checker.sv : engine pass datapath assertions
// ============================================================================

module dld_xform_pass_checker
  import dld_pkg::*;
  import dld_xform_pkg::*;
(
    input logic                       clk,
    input logic                       rst_n,
    input logic                       rd_issue,
    input logic                       wr_fire,
    input logic                       first_block,
    input logic                       first_busy,
    input logic                       first_last,
    input logic                       second_block,
    input logic                       second_busy,
    input logic                       second_last,
    input logic                       first_write,
    input logic         [        5:0] first_index,
    input logic         [        5:0] first_size,
    input logic                       second_write,
    input logic         [        1:0] second_row,
    input logic         [        5:0] second_index,
    input logic         [        5:0] second_size,
    input logic                       first_start,
    input logic                       second_start,
    input logic                       gather_write,
    input logic         [        3:0] gather_slot,
    input logic                       column_busy,
    input logic         [        2:0] column_feed,
    input logic                       dry,
    input logic                       scale_valid,
    input dld_xf_wide_t               scale_in,
    input logic         [SHIFT_W-1:0] shift,
    input logic                       sum_valid,
    input logic signed  [       31:0] sum_re,
    input logic signed  [       31:0] sum_im
);

  int unsigned fail_count;

  initial fail_count = 0;

  function automatic logic fits16(logic signed [WIDE_W-1:0] value, logic [SHIFT_W-1:0] amount);
    logic signed [WIDE_W:0] scaled;
    scaled = {value[WIDE_W-1], value};
    if (amount != '0) begin
      scaled = scaled + ((WIDE_W + 1)'(1) << (amount - 1'b1));
    end
    scaled = scaled >>> amount;
    return (scaled >= -(WIDE_W + 1)'(32768)) && (scaled <= (WIDE_W + 1)'(32767));
  endfunction

  // Column feed that reads a gather slot: slot (5 c + 3 d) mod 15 belongs to
  // column d, and the columns are fed in the order 0, 2, 4, 1, 3
  function automatic logic [2:0] feed_of_slot(logic [3:0] slot);
    case ((2 * int'(slot)) % 5)
      0:       return 3'd0;
      1:       return 3'd3;
      2:       return 3'd1;
      3:       return 3'd4;
      default: return 3'd2;
    endcase
  endfunction

  // A kernel output may be overwritten while the pass sends it only where
  // the words still to come from it are the one taken early. For the first
  // kernel that leaves the last word, and for row r of the second kernel
  // its last word Q - 3 + r.
  logic first_kept;
  logic second_kept;
  logic gather_kept;

  assign first_kept = !first_write || (!first_block
      && (!first_busy || (first_index + 6'd2 >= first_size)));
  assign second_kept = !second_write || (!second_block
      && (!second_busy || (second_index + 6'd4 >= second_size + 6'(second_row))));
  // Cycles since the last input of each kernel, saturated at 15. The
  // kernels read stage registers and middle values while they hold, which
  // needs inputs at least one group size apart.
  logic [3:0] first_since;
  logic [3:0] second_since;
  logic       first_spaced;
  logic       second_spaced;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      first_since  <= 4'd15;
      second_since <= 4'd15;
    end else begin
      first_since  <= first_start ? 4'd1 : (first_since == 4'd15) ? 4'd15 : first_since + 4'd1;
      second_since <= second_start ? 4'd1 : (second_since == 4'd15) ? 4'd15 : second_since + 4'd1;
    end
  end

  assign first_spaced  = !first_start || (6'(first_since) >= first_size);
  assign second_spaced = !second_start || (6'(second_since) >= second_size);

  assign gather_kept = !(gather_write && column_busy) || (feed_of_slot(gather_slot) <= column_feed);

`ifdef DLD_IMMEDIATE_CHECKS
  // ==========================================================================
  // Clocked immediate form
  // ==========================================================================
  // The compiled simulator runs concurrent assertions only in its slower form,
  // so long runs build these checks of the same properties instead.
  always @(posedge clk or negedge rst_n) begin
    if (rst_n) begin
      // Port and kernel spacing
      one_port_access :
      assert (!(rd_issue && wr_fire))
      else begin
        fail_count++;
        $error("%m failed");
      end

      first_kernel_no_overrun :
      assert (!(first_block && first_busy) || first_last)
      else begin
        fail_count++;
        $error("%m failed");
      end

      second_kernel_no_overrun :
      assert (!(second_block && second_busy) || second_last)
      else begin
        fail_count++;
        $error("%m failed");
      end

      // Kernel inputs and outputs kept until read
      first_output_kept :
      assert (first_kept)
      else begin
        fail_count++;
        $error("%m failed");
      end

      second_output_kept :
      assert (second_kept)
      else begin
        fail_count++;
        $error("%m failed");
      end

      second_input_kept :
      assert (gather_kept)
      else begin
        fail_count++;
        $error("%m failed");
      end

      first_kernel_spacing :
      assert (first_spaced)
      else begin
        fail_count++;
        $error("%m failed");
      end

      second_kernel_spacing :
      assert (second_spaced)
      else begin
        fail_count++;
        $error("%m failed");
      end

      // Scaling bound
      scaled_fits :
      assert (!(scale_valid && !dry) || (fits16(scale_in.re, shift) && fits16(scale_in.im, shift)))
      else begin
        fail_count++;
        $error("%m failed");
      end

      twiddled_fits :
      assert (!(sum_valid && !dry)
              || ((sum_re[31:29] == {3{sum_re[29]}}) && (sum_im[31:29] == {3{sum_im[29]}})))
      else begin
        fail_count++;
        $error("%m failed");
      end
    end
  end

`else
  // ==========================================================================
  // Port and kernel spacing
  // ==========================================================================
  one_port_access :
  assert property (@(posedge clk) disable iff (!rst_n) !(rd_issue && wr_fire))
  else begin
    fail_count++;
    $error("%m failed");
  end

  first_kernel_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) first_block && first_busy |-> first_last)
  else begin
    fail_count++;
    $error("%m failed");
  end

  second_kernel_no_overrun :
  assert property (@(posedge clk) disable iff (!rst_n) second_block && second_busy |-> second_last)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // ==========================================================================
  // Kernel inputs and outputs kept until read
  // ==========================================================================
  first_output_kept :
  assert property (@(posedge clk) disable iff (!rst_n) first_kept)
  else begin
    fail_count++;
    $error("%m failed");
  end

  second_output_kept :
  assert property (@(posedge clk) disable iff (!rst_n) second_kept)
  else begin
    fail_count++;
    $error("%m failed");
  end

  second_input_kept :
  assert property (@(posedge clk) disable iff (!rst_n) gather_kept)
  else begin
    fail_count++;
    $error("%m failed");
  end

  first_kernel_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) first_spaced)
  else begin
    fail_count++;
    $error("%m failed");
  end

  second_kernel_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) second_spaced)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // ==========================================================================
  // Scaling bound: no word overflows 16 bits
  // ==========================================================================
  scaled_fits :
  assert property (@(posedge clk) disable iff (!rst_n) scale_valid && !dry |-> fits16(
      scale_in.re, shift
  ) && fits16(
      scale_in.im, shift
  ))
  else begin
    fail_count++;
    $error("%m failed");
  end

  twiddled_fits :
  assert property (@(posedge clk) disable iff (!rst_n)
      sum_valid && !dry |-> (sum_re[31:29] == {3{sum_re[29]}}) && (sum_im[31:29] == {3{sum_im[29]}}))
  else begin
    fail_count++;
    $error("%m failed");
  end

`endif

endmodule
