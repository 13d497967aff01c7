// ============================================================================
// dld_tdi_age.sv : age of the oldest outstanding AXI transaction
// ============================================================================

module dld_tdi_age
  import dld_tdi_pkg::*;
#(
    parameter int unsigned STAMP_W = TICK_W
) (
    input logic clk,
    input logic rst_n,

    // Free-running tick count and limit, both in ticks of 16 cycles
    input logic [STAMP_W-1:0] tick_count,
    input logic [STAMP_W-2:0] limit,

    // Address issued and last response taken, in issue order
    input logic issue,
    input logic response,

    output logic expired
);

  logic                                 stamp_valid;
  logic                                 stamp_in_ready;
  logic [                  STAMP_W-1:0] stamp_head;
  logic [                  STAMP_W-1:0] age;
  logic [$clog2(MAX_OUTSTANDING+1)-1:0] stamp_count;
  logic                                 unused_ready;

  // Responses come back in issue order, because every address uses one ID
  dld_fifo #(
      .WIDTH(STAMP_W),
      .DEPTH(MAX_OUTSTANDING)
  ) u_stamps (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (issue),
      .in_ready (stamp_in_ready),
      .in_data  (tick_count),
      .out_valid(stamp_valid),
      .out_ready(response),
      .out_data (stamp_head),
      .count    (stamp_count)
  );

  assign unused_ready = ^{stamp_in_ready, stamp_count};

  // The stamp is one bit wider than the limit, so the difference is exact
  // for every age up to the limit.
  assign age = tick_count - stamp_head;

  // Registered, because the queue head into the control state missed timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      expired <= 1'b0;
    end else begin
      expired <= stamp_valid && (limit != '0) && (age >= {1'b0, limit});
    end
  end

endmodule
