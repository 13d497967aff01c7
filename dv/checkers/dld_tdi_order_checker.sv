// ============================================================================
// dld_tdi_order_checker.sv : deinterleaver ordering, the formal model's rules
// ============================================================================

module dld_tdi_order_checker
  import dld_pkg::*;
  import dld_tdi_pkg::*;
#(
    parameter int unsigned BRANCH_COUNT = 52,
    parameter int unsigned FRAME_LEN    = 3744
) (
    input logic                         clk,
    input logic                         rst_n,
    input dld_tdi_state_e               state,
    input logic                         accept,
    input logic           [TDI_M_W-1:0] m_value,
    input logic                         tdi_demap_valid,
    input logic                         demap_tdi_ready,
    input dld_tdi_demap_t               tdi_demap_data
);

  // The testbench reads this count, because a failed assertion does not
  // change the simulator's exit code under cocotb.
  int unsigned fail_count;

  initial fail_count = 0;

  function automatic void note_failure(string name);
    fail_count++;
    $error("tdi order checker: %s failed at %0t", name, $time);
  endfunction

  // ==========================================================================
  // Symbols taken and given since the run began
  // ==========================================================================
  // Counting starts in ST_SYNC, and outputs flushed after the run are not
  // counted, because the rules hold within one run of one M.
  logic        out_fire;
  longint      in_count;
  longint      out_count;
  int unsigned out_pos;
  longint      delay;

  assign out_fire = tdi_demap_valid && demap_tdi_ready && (state == ST_RUN);
  assign delay    = (longint'(BRANCH_COUNT) - 1) * longint'(BRANCH_COUNT) * longint'(m_value);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      in_count  <= 0;
      out_count <= 0;
      out_pos   <= 0;
    end else if (state != ST_RUN) begin
      if (state == ST_SYNC) begin
        in_count  <= 0;
        out_count <= 0;
        out_pos   <= 0;
      end
    end else begin
      if (accept) begin
        in_count <= in_count + 1;
      end
      if (out_fire) begin
        out_count <= out_count + 1;
        out_pos   <= (out_pos == FRAME_LEN - 1) ? 0 : out_pos + 1;
      end
    end
  end

  // ==========================================================================
  // Rules of the formal model
  // ==========================================================================
`ifdef DLD_IMMEDIATE_CHECKS
  // Clocked immediate form of the same rules, for the compiled simulator's
  // fast form
  always @(posedge clk) begin
    if (rst_n) begin
      a_out_after_delay :
      assert (!out_fire || (out_count + delay < in_count))
      else note_failure("a_out_after_delay");

      a_frame_start_place :
      assert (!out_fire || (tdi_demap_data.frame_start == (out_pos == 0)))
      else note_failure("a_frame_start_place");

      a_first_disc :
      assert (!(out_fire && (out_count == 0)) || tdi_demap_data.disc)
      else note_failure("a_first_disc");
    end
  end

`else
  // Output j leaves only after input j + (B - 1) x B x M was taken
  a_out_after_delay :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_fire |-> (out_count + delay < in_count))
  else note_failure("a_out_after_delay");

  // Frame starts every FRAME_LEN outputs, from the first output of the run
  a_frame_start_place :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_fire |-> (tdi_demap_data.frame_start == (out_pos == 0)))
  else note_failure("a_frame_start_place");

  // The first output of a run carries the discontinuity
  a_first_disc :
  assert property (@(posedge clk) disable iff (!rst_n)
                   out_fire && (out_count == 0) |-> tdi_demap_data.disc)
  else note_failure("a_first_disc");

`endif

endmodule
