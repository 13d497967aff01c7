// ============================================================================
// dld_tdi_branches.sv : per-branch buffer and ring pointers
// ============================================================================

module dld_tdi_branches
  import dld_tdi_pkg::*;
#(
    parameter int unsigned BRANCH_COUNT = 52,
    parameter int unsigned BURST_BEATS = 4,
    parameter int unsigned M_MAX = 720,
    localparam int unsigned BURST_WORDS = BURST_BEATS * BEAT_WORDS,
    localparam int unsigned WORD_PTR_W = $clog2(2 * BURST_WORDS),
    localparam int unsigned BRANCH_W = $clog2(BRANCH_COUNT),
    localparam int unsigned RING_W = $clog2(ring_bursts(0, BRANCH_COUNT, M_MAX, BURST_WORDS) + 1)
) (
    input logic clk,
    input logic rst_n,
    input logic clear,

    // Visits from the input side
    input logic                visit_valid,
    input logic [BRANCH_W-1:0] visit_branch,
    input logic                visit_write,
    input logic                visit_local,
    input logic                visit_read,

    // Write channel events
    input logic                wr_commit_valid,
    input logic [BRANCH_W-1:0] wr_commit_branch,
    input logic                wr_commit_slot,
    input logic                wr_ok_valid,
    input logic [BRANCH_W-1:0] wr_ok_branch,
    input logic                wr_ok_slot,

    // Read channel events
    input logic                rd_commit_valid,
    input logic [BRANCH_W-1:0] rd_commit_branch,
    input logic                rd_done_valid,
    input logic [BRANCH_W-1:0] rd_done_branch,
    input logic                rd_done_slot,
    input logic                rd_done_erase,

    // Branch state
    output logic           [BRANCH_COUNT-1:0][WORD_PTR_W-1:0] branch_wr_word,
    output logic           [BRANCH_COUNT-1:0]                 branch_wr_half,
    output logic           [BRANCH_COUNT-1:0][WORD_PTR_W-1:0] branch_rd_word,
    output dld_tdi_wslot_e [BRANCH_COUNT-1:0][           1:0] branch_wslot,
    output logic           [BRANCH_COUNT-1:0]                 branch_head,
    output logic           [BRANCH_COUNT-1:0][    RING_W-1:0] branch_wr_ring,
    output logic           [BRANCH_COUNT-1:0][    RING_W-1:0] branch_rd_ring,
    output logic           [BRANCH_COUNT-1:0]                 branch_ok_any,
    output logic           [BRANCH_COUNT-1:0][           1:0] branch_rb_used,
    output logic           [BRANCH_COUNT-1:0]                 branch_rb_next,
    output logic           [BRANCH_COUNT-1:0][           1:0] branch_rb_avail,
    output logic           [BRANCH_COUNT-1:0][           1:0] branch_rb_erase
);

  localparam logic [WORD_PTR_W-2:0] LAST_IN_BURST = '1;

  for (genvar b = 0; b < BRANCH_COUNT; b++) begin : g_branch
    localparam logic [RING_W-1:0] RING_LAST = RING_W'(ring_bursts(
        b, BRANCH_COUNT, M_MAX, BURST_WORDS
    ) - 1);

    logic              visit_here;
    logic              wr_commit_here;
    logic              wr_ok_here;
    logic              rd_commit_here;
    logic              rd_done_here;
    logic              burst_filled;
    logic              burst_consumed;
    logic              head_done;
    logic              other_done;
    logic [       1:0] freed;
    logic [RING_W-1:0] ok_count;

    assign visit_here = visit_valid && (visit_branch == BRANCH_W'(b));
    assign wr_commit_here = wr_commit_valid && (wr_commit_branch == BRANCH_W'(b));
    assign wr_ok_here = wr_ok_valid && (wr_ok_branch == BRANCH_W'(b));
    assign rd_commit_here = rd_commit_valid && (rd_commit_branch == BRANCH_W'(b));
    assign rd_done_here = rd_done_valid && (rd_done_branch == BRANCH_W'(b));

    assign burst_filled   = visit_here && visit_write && !visit_local &&
                            (branch_wr_word[b][WORD_PTR_W-2:0] == LAST_IN_BURST);
    assign burst_consumed = visit_here && visit_read &&
                            (branch_rd_word[b][WORD_PTR_W-2:0] == LAST_IN_BURST);

    // In-order release of write slots
    // A slot whose response came back before the older slot's retry stays
    // DONE, so ring slots are offered to the reader strictly in order.
    assign head_done = wr_ok_here && (wr_ok_slot == branch_head[b]);
    assign other_done = (branch_wslot[b][!branch_head[b]] == WSLOT_DONE);
    assign freed = head_done ? (other_done ? 2'd2 : 2'd1) : 2'd0;

    // Write side
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        branch_wr_word[b] <= '0;
        branch_wslot[b]   <= {WSLOT_FREE, WSLOT_FREE};
        branch_head[b]    <= 1'b0;
        branch_wr_ring[b] <= '0;
      end else if (clear) begin
        branch_wr_word[b] <= '0;
        branch_wslot[b]   <= {WSLOT_FREE, WSLOT_FREE};
        branch_head[b]    <= 1'b0;
        branch_wr_ring[b] <= '0;
      end else begin
        if (visit_here && visit_write) begin
          branch_wr_word[b] <= branch_wr_word[b] + 1'b1;
        end

        for (int s = 0; s < 2; s++) begin
          if (burst_filled && (branch_wr_word[b][WORD_PTR_W-1] == 1'(s))) begin
            branch_wslot[b][s] <= WSLOT_FULL;
          end else if (wr_commit_here && (wr_commit_slot == 1'(s))) begin
            branch_wslot[b][s] <= WSLOT_SENT;
          end else if (head_done && (branch_head[b] == 1'(s))) begin
            branch_wslot[b][s] <= WSLOT_FREE;
          end else if (head_done && other_done && (branch_head[b] != 1'(s))) begin
            branch_wslot[b][s] <= WSLOT_FREE;
          end else if (wr_ok_here && (wr_ok_slot == 1'(s))) begin
            branch_wslot[b][s] <= WSLOT_DONE;
          end
        end

        if (freed == 2'd1) begin
          branch_head[b] <= !branch_head[b];
        end

        if (wr_commit_here) begin
          branch_wr_ring[b] <= (branch_wr_ring[b] == RING_LAST) ? '0 : branch_wr_ring[b] + 1'b1;
        end
      end
    end

    // Read side
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        ok_count           <= '0;
        branch_rd_ring[b]  <= '0;
        branch_rd_word[b]  <= '0;
        branch_rb_used[b]  <= '0;
        branch_rb_next[b]  <= 1'b0;
        branch_rb_avail[b] <= '0;
        branch_rb_erase[b] <= '0;
      end else if (clear) begin
        ok_count           <= '0;
        branch_rd_ring[b]  <= '0;
        branch_rd_word[b]  <= '0;
        branch_rb_used[b]  <= '0;
        branch_rb_next[b]  <= 1'b0;
        branch_rb_avail[b] <= '0;
        branch_rb_erase[b] <= '0;
      end else begin
        ok_count <= ok_count + RING_W'(freed) - RING_W'(rd_commit_here);

        if (rd_commit_here) begin
          branch_rd_ring[b] <= (branch_rd_ring[b] == RING_LAST) ? '0 : branch_rd_ring[b] + 1'b1;
          branch_rb_next[b] <= !branch_rb_next[b];
        end
        branch_rb_used[b] <= branch_rb_used[b] + 2'(rd_commit_here) - 2'(burst_consumed);

        if (visit_here && visit_read) begin
          branch_rd_word[b] <= branch_rd_word[b] + 1'b1;
        end

        for (int s = 0; s < 2; s++) begin
          if (rd_done_here && (rd_done_slot == 1'(s))) begin
            branch_rb_avail[b][s] <= 1'b1;
            branch_rb_erase[b][s] <= rd_done_erase;
          end else if (burst_consumed && (branch_rd_word[b][WORD_PTR_W-1] == 1'(s))) begin
            branch_rb_avail[b][s] <= 1'b0;
          end
        end
      end
    end

    assign branch_ok_any[b] = (ok_count != '0);

    // Local branch: half of its 64-word circle, write buffer or read buffer
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        branch_wr_half[b] <= 1'b0;
      end else if (clear) begin
        branch_wr_half[b] <= 1'b0;
      end else if (visit_here && visit_write && visit_local && (branch_wr_word[b] == '1)) begin
        branch_wr_half[b] <= !branch_wr_half[b];
      end
    end
  end

endmodule
