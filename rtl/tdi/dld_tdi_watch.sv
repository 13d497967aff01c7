// ============================================================================
// dld_tdi_watch.sv : response timeout and drain limit
// ============================================================================

module dld_tdi_watch
  import dld_tdi_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Timeout in ticks of 16 cycles, 0 for off
    input logic [15:0] cfg_timeout,
    input logic        draining,

    // Address issues and last responses of each direction
    input logic wr_issue,
    input logic wr_response,
    input logic rd_issue,
    input logic rd_response,

    output logic wr_expired,
    output logic rd_expired,
    output logic drain_expired
);

  localparam int unsigned DRAIN_TICK_W = TICK_W + 3;

  logic [$clog2(TICK_CYCLES)-1:0] tick_div;
  logic [             TICK_W-1:0] tick_count;
  logic [             TICK_W-1:0] tick_next;
  logic [             TICK_W-1:0] threshold;
  logic                           limit_off;
  logic                           tick;
  logic [       DRAIN_TICK_W-1:0] drain_limit;
  logic [       DRAIN_TICK_W-1:0] drain_ticks;

  // ==========================================================================
  // Free-running tick
  // ==========================================================================
  assign tick      = (tick_div == '1);
  assign tick_next = tick_count + TICK_W'(tick);

  // The count less the limit is registered from the next count, so that it
  // matches the count in every cycle and leaves only a subtract per age. A
  // new limit takes effect one cycle after it is written.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      tick_div   <= '0;
      tick_count <= '0;
      threshold  <= '0;
      limit_off  <= 1'b1;
    end else begin
      tick_div   <= tick_div + 1'b1;
      tick_count <= tick_next;
      threshold  <= tick_next - TICK_W'(cfg_timeout);
      limit_off  <= (cfg_timeout == '0);
    end
  end

  // ==========================================================================
  // Age of the oldest burst in each direction
  // ==========================================================================
  dld_tdi_age u_wr_age (
      .clk       (clk),
      .rst_n     (rst_n),
      .tick_count(tick_count),
      .threshold (threshold),
      .scan_slot (tick_div),
      .limit_off (limit_off),
      .issue     (wr_issue),
      .response  (wr_response),
      .expired   (wr_expired)
  );

  dld_tdi_age u_rd_age (
      .clk       (clk),
      .rst_n     (rst_n),
      .tick_count(tick_count),
      .threshold (threshold),
      .scan_slot (tick_div),
      .limit_off (limit_off),
      .issue     (rd_issue),
      .response  (rd_response),
      .expired   (rd_expired)
  );

  // ==========================================================================
  // Drain limit
  // ==========================================================================
  // A drain is given 16 timeouts, because a DRAM that stalled once often
  // answers its whole queue late, and the longest limit when the check is off.
  assign drain_limit   = (cfg_timeout == '0) ? '1 : {cfg_timeout, 4'd0};
  assign drain_expired = (drain_ticks >= drain_limit);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      drain_ticks <= '0;
    end else if (!draining) begin
      drain_ticks <= '0;
    end else if (tick && !drain_expired) begin
      drain_ticks <= drain_ticks + 1'b1;
    end
  end

endmodule
