// ============================================================================
// dld_tdi_age.sv : age of the oldest outstanding AXI transaction
// ============================================================================

module dld_tdi_age
  import dld_tdi_pkg::*;
#(
    parameter  int unsigned STAMP_W = TICK_W,
    localparam int unsigned SLOT_W  = $clog2(MAX_OUTSTANDING)
) (
    input logic clk,
    input logic rst_n,

    // Free-running tick count, and the count less the limit, in ticks of 16
    // cycles
    input logic [STAMP_W-1:0] tick_count,
    input logic [STAMP_W-1:0] threshold,
    input logic [ SLOT_W-1:0] scan_slot,
    input logic               limit_off,

    // Address issued and last response taken, in issue order
    input logic issue,
    input logic response,

    output logic expired
);

  logic [        STAMP_W-1:0] stamp     [MAX_OUTSTANDING];
  logic [MAX_OUTSTANDING-1:0] stamp_valid;
  logic [MAX_OUTSTANDING-1:0] stamp_old;
  logic [         SLOT_W-1:0] issue_slot;
  logic [         SLOT_W-1:0] head_slot;
  logic [        STAMP_W-1:0] scan_age;
  logic [        STAMP_W-1:0] head_margin;

  // ==========================================================================
  // Stamps in issue order
  // ==========================================================================
  // Responses come back in issue order, because every address uses one ID
  always_ff @(posedge clk) begin
    if (issue) begin
      stamp[issue_slot] <= tick_count;
    end
  end

  // A stamp older than half the count range is marked old before its
  // difference can wrap. Every slot is scanned once per tick, while the
  // difference takes another 2^(STAMP_W-1) ticks to wrap, so the mark is
  // exact however long the burst stays open.
  assign scan_age = tick_count - stamp[scan_slot];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      issue_slot  <= '0;
      head_slot   <= '0;
      stamp_valid <= '0;
      stamp_old   <= '0;
    end else begin
      if (stamp_valid[scan_slot] && scan_age[STAMP_W-1]) begin
        stamp_old[scan_slot] <= 1'b1;
      end
      if (response) begin
        head_slot              <= head_slot + 1'b1;
        stamp_valid[head_slot] <= 1'b0;
      end
      if (issue) begin
        issue_slot              <= issue_slot + 1'b1;
        stamp_valid[issue_slot] <= 1'b1;
        stamp_old[issue_slot]   <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Oldest burst against the limit
  // ==========================================================================
  // The margin is the age less the limit. Both are below 2^(STAMP_W-1)
  // unless the stamp is marked old, so its top bit alone says whether the
  // age has reached the limit, and no compare follows the subtract.
  assign head_margin = threshold - stamp[head_slot];

  // Registered, because the queue head into the control state missed timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired <= 1'b0;
    end else begin
      expired <= stamp_valid[head_slot] && !limit_off &&
                 (stamp_old[head_slot] || !head_margin[STAMP_W-1]);
    end
  end

endmodule
