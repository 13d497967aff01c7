// ============================================================================
// dld_ldpc_sched_checker.sv : read-after-write order of block columns
// ============================================================================

module dld_ldpc_sched_checker
  import dld_ldpc_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             rd_grant,
    input logic [COL_W-1:0] rd_col,
    input logic             rd_last,
    input logic             wr_en,
    input logic [COL_W-1:0] wr_col
);

  // Failures are counted as well as reported, because the simulator's cocotb
  // results do not see a failed concurrent assertion. The tests read it.
  int unsigned fail_count;

  initial fail_count = 0;

  localparam int unsigned COLS = 1 << COL_W;
  localparam int unsigned CNT_W = 3;

  // Per column: reads made by the layer now reading, and reads of finished
  // layers whose write has not come yet. Counted, not flagged, so a second
  // outstanding layer shows up.
  logic [COLS-1:0][CNT_W-1:0] open_reads;
  logic [COLS-1:0][CNT_W-1:0] due_writes;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      open_reads <= '0;
      due_writes <= '0;
    end else if (flush) begin
      open_reads <= '0;
      due_writes <= '0;
    end else begin
      for (int c = 0; c < COLS; c++) begin
        logic [CNT_W-1:0] open_next;
        logic [CNT_W-1:0] due_next;

        open_next = open_reads[c] + CNT_W'(rd_grant && (rd_col == COL_W'(c)));
        due_next  = due_writes[c] - CNT_W'(wr_en && (wr_col == COL_W'(c)) && (due_writes[c] != '0));
        if (rd_grant && rd_last) begin
          due_next  = due_next + open_next;
          open_next = '0;
        end
        open_reads[c] <= open_next;
        due_writes[c] <= due_next;
      end
    end
  end

`ifdef DLD_IMMEDIATE_CHECKS
  // Clocked immediate form of the same properties, for the compiled
  // simulator's fast form
  always @(posedge clk) begin
    if (rst_n && !flush) begin
      a_no_stale_read :
      assert (!rd_grant || (due_writes[rd_col] == '0))
      else begin
        fail_count++;
        $error("a_no_stale_read");
      end

      a_write_was_due :
      assert (!wr_en || (due_writes[wr_col] != '0))
      else begin
        fail_count++;
        $error("a_write_was_due");
      end

      a_one_layer_due :
      assert (!wr_en || (due_writes[wr_col] == CNT_W'(1)))
      else begin
        fail_count++;
        $error("a_one_layer_due");
      end
    end
  end

`else
  a_no_stale_read :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    rd_grant |-> (due_writes[rd_col] == '0))
  else begin
    fail_count++;
    $error("a_no_stale_read");
  end


  a_write_was_due :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    wr_en |-> (due_writes[wr_col] != '0))
  else begin
    fail_count++;
    $error("a_write_was_due");
  end


  a_one_layer_due :
  assert property (@(posedge clk) disable iff (!rst_n || flush)
    wr_en |-> (due_writes[wr_col] == CNT_W'(1)))
  else begin
    fail_count++;
    $error("a_one_layer_due");
  end

`endif

endmodule
