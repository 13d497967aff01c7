// ============================================================================
// dld_ldpc_sched_formal.sv : hazard freedom harness for the layer scheduler
// ============================================================================

module dld_ldpc_sched_formal
  import dld_ldpc_pkg::*;
(
    input logic             clk,
    input logic             rst_n,
    input logic             flush,
    input logic             rd_req,
    input logic [COL_W-1:0] rd_col,
    input logic             rd_last,
    input logic             wr_en,
    input logic [COL_W-1:0] wr_col
);

  localparam int unsigned COLS = 1 << COL_W;
  localparam int unsigned CNT_W = 3;

  logic rd_grant;

  dld_ldpc_sched u_dut (
      .clk     (clk),
      .rst_n   (rst_n),
      .flush   (flush),
      .rd_req  (rd_req),
      .rd_col  (rd_col),
      .rd_last (rd_last),
      .rd_grant(rd_grant),
      .wr_en   (wr_en),
      .wr_col  (wr_col)
  );

  // ==========================================================================
  // Start in reset
  // ==========================================================================
  logic started;

  initial started = 1'b0;

  always_ff @(posedge clk) begin
    started <= 1'b1;
  end

  always_comb begin
    if (!started) begin
      assume (!rst_n);
    end
  end

  // ==========================================================================
  // Shadow of reads and writes per column
  // ==========================================================================
  // open_reads counts reads by the layer now reading, due_writes the reads of
  // finished layers whose write has not come yet.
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
        due_next  = due_writes[c] - CNT_W'(wr_en && (wr_col == COL_W'(c)));
        if (rd_grant && rd_last) begin
          due_next  = due_next + open_next;
          open_next = '0;
        end
        open_reads[c] <= open_next;
        due_writes[c] <= due_next;
      end
    end
  end

  // ==========================================================================
  // Environment
  // ==========================================================================
  // The write phase stores only columns that a finished layer read, and a
  // layer reads a column at most once.
  always_comb begin
    if (rst_n && !flush && wr_en) begin
      assume (due_writes[wr_col] != '0);
    end
    if (rst_n && !flush && rd_req) begin
      assume (open_reads[rd_col] == '0);
    end
  end

  // ==========================================================================
  // Reachability of a stall and of the grant that ends it
  // ==========================================================================
  logic [COLS-1:0] stalled;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      stalled <= '0;
    end else if (rd_req && !rd_grant) begin
      stalled[rd_col] <= 1'b1;
    end
  end

  always_comb begin
    if (rst_n && !flush) begin
      cover (rd_req && !rd_grant);
      cover (rd_grant && stalled[rd_col]);
    end
  end

  // ==========================================================================
  // Properties
  // ==========================================================================
  always_comb begin
    if (rst_n && !flush && rd_grant) begin
      assert (due_writes[rd_col] == '0);
    end
    for (int c = 0; c < COLS; c++) begin
      assert (due_writes[c] <= CNT_W'(1));
      assert (open_reads[c] <= CNT_W'(1));
    end
  end

endmodule
