// ============================================================================
// dld_tdi_rd.sv : read prefetch from DRAM into the read buffers
// ============================================================================

module dld_tdi_rd
  import dld_pkg::*;
  import dld_tdi_pkg::*;
#(
    parameter int unsigned BRANCH_COUNT = 52,
    parameter int unsigned BURST_BEATS = 4,
    parameter int unsigned M_MAX = 720,
    parameter int unsigned AXI_ID_W = 4,
    localparam int unsigned BURST_WORDS = BURST_BEATS * BEAT_WORDS,
    localparam int unsigned BRANCH_W = $clog2(BRANCH_COUNT),
    localparam int unsigned BEAT_W = $clog2(BURST_BEATS),
    localparam int unsigned ROW_W = BRANCH_W + 1 + BEAT_W,
    localparam int unsigned RING_W = $clog2(ring_bursts(0, BRANCH_COUNT, M_MAX, BURST_WORDS) + 1),
    localparam int unsigned COUNT_W = $clog2(MAX_OUTSTANDING + 1)
) (
    input logic clk,
    input logic rst_n,

    // Control
    input logic        issue_enable,
    input logic        leaving,
    input logic        drain,
    input logic [19:0] cfg_dram_base,
    input logic [ 3:0] cfg_rd_retries,

    // Branch state and events
    input  logic [BRANCH_COUNT-1:0]             branch_ok_any,
    input  logic [BRANCH_COUNT-1:0][       1:0] branch_rb_used,
    input  logic [BRANCH_COUNT-1:0]             branch_rb_next,
    input  logic [BRANCH_COUNT-1:0][RING_W-1:0] branch_rd_ring,
    output logic                                rd_commit_valid,
    output logic [    BRANCH_W-1:0]             rd_commit_branch,
    output logic                                rd_done_valid,
    output logic [    BRANCH_W-1:0]             rd_done_branch,
    output logic                                rd_done_slot,
    output logic                                rd_done_erase,

    // Read buffer write port
    input  logic                  rbuf_busy,
    output logic                  rbuf_wr_en,
    output logic [     ROW_W-1:0] rbuf_wr_row,
    output logic [AXI_DATA_W-1:0] rbuf_wr_data,

    // Status
    output logic rd_error,
    output logic rd_issue,
    output logic rd_response,
    output logic rd_pending,
    output logic rd_quiet,

    // AXI4 read channels
    output logic [  AXI_ID_W-1:0] m_axi_arid,
    output logic [AXI_ADDR_W-1:0] m_axi_araddr,
    output logic [           7:0] m_axi_arlen,
    output logic [           2:0] m_axi_arsize,
    output logic [           1:0] m_axi_arburst,
    output logic                  m_axi_arlock,
    output logic [           3:0] m_axi_arcache,
    output logic [           2:0] m_axi_arprot,
    output logic [           3:0] m_axi_arqos,
    output logic                  m_axi_arvalid,
    input  logic                  m_axi_arready,
    input  logic [AXI_DATA_W-1:0] m_axi_rdata,
    input  logic [           1:0] m_axi_rresp,
    input  logic                  m_axi_rlast,
    input  logic                  m_axi_rvalid,
    output logic                  m_axi_rready
);

  localparam int unsigned OFFSET_W = $clog2(
      ring_offset(BRANCH_COUNT, BRANCH_COUNT, M_MAX, BURST_WORDS) + 1
  );
  localparam int unsigned BURST_SHIFT = $clog2(BURST_BEATS * AXI_STRB_W);

  typedef struct packed {
    logic [BRANCH_W-1:0] branch;
    logic                slot;
    logic [RING_W-1:0]   ring;
    logic [3:0]          tries;
  } burst_t;

  // ==========================================================================
  // Ring base of each branch
  // ==========================================================================
  logic [BRANCH_COUNT-1:0][OFFSET_W-1:0] ring_base;

  for (genvar b = 0; b < BRANCH_COUNT; b++) begin : g_base
    assign ring_base[b] = OFFSET_W'(ring_offset(b, BRANCH_COUNT, M_MAX, BURST_WORDS));
  end

  // ==========================================================================
  // Burst selection
  // ==========================================================================
  logic [BRANCH_COUNT-1:0] candidate;
  logic                    found;
  logic [    BRANCH_W-1:0] found_branch;

  for (genvar b = 0; b < BRANCH_COUNT; b++) begin : g_candidate
    assign candidate[b] = branch_ok_any[b] && (branch_rb_used[b] != 2'd2);
  end

  // Branch indexes come from the search below and stay under BRANCH_COUNT.
  // Reads past the last branch are tied off, so that no netlist depends on
  // an undefined value.
  function automatic logic branch_valid(logic [BRANCH_W-1:0] branch);
    return 32'(branch) < BRANCH_COUNT;
  endfunction

  // Lowest branch first
  always_comb begin
    found        = 1'b0;
    found_branch = '0;
    for (int b = BRANCH_COUNT - 1; b >= 0; b--) begin
      if (candidate[b]) begin
        found        = 1'b1;
        found_branch = BRANCH_W'(b);
      end
    end
  end

  // ==========================================================================
  // Selected burst, retry and address
  // ==========================================================================
  logic                    sel_valid;
  burst_t                  sel_burst;
  logic                    retry_valid;
  burst_t                  retry_burst;
  logic   [   COUNT_W-1:0] retry_count;
  burst_t                  retry_entry;
  logic                    retry_in_ready;
  logic   [   COUNT_W-1:0] outstanding;
  logic                    sel_take_retry;
  logic                    sel_take_new;
  logic                    ar_load;
  logic                    r_beat;
  logic                    r_done;
  logic                    r_failed;
  logic                    r_retry;
  logic                    burst_error;
  logic   [    BEAT_W-1:0] r_beat_index;
  burst_t                  r_head;
  logic                    rq_valid;
  logic                    rq_in_ready;
  logic   [   COUNT_W-1:0] rq_count;
  logic   [AXI_ADDR_W-1:0] burst_addr;
  logic   [  OFFSET_W-1:0] sel_offset;
  logic                    sel_settled;

  assign sel_take_retry = issue_enable && !sel_valid && retry_valid;
  assign sel_take_new   = issue_enable && !sel_valid && !retry_valid && found &&
                          ((outstanding + retry_count) < COUNT_W'(MAX_OUTSTANDING));
  assign ar_load = issue_enable && !leaving && sel_valid && sel_settled &&
                   (!m_axi_arvalid || m_axi_arready);

  assign rd_commit_valid = sel_take_new;
  assign rd_commit_branch = found_branch;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_valid <= 1'b0;
      sel_burst <= '0;
    end else if (drain) begin
      sel_valid <= 1'b0;
    end else if (sel_take_retry) begin
      sel_valid <= 1'b1;
      sel_burst <= retry_burst;
    end else if (sel_take_new) begin
      sel_valid <= 1'b1;
      sel_burst <= '{
          branch: found_branch,
          slot: branch_valid(found_branch) && branch_rb_next[found_branch],
          ring: branch_valid(found_branch) ? branch_rd_ring[found_branch] : '0,
          tries: '0
      };
    end else if (ar_load) begin
      sel_valid <= 1'b0;
    end
  end

  // The ring offset of the selected burst is registered, and the address is
  // loaded no earlier than the cycle after the selection, because the ring
  // table and both adds in one cycle missed timing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_offset  <= '0;
      sel_settled <= 1'b0;
    end else begin
      sel_offset  <= (branch_valid(sel_burst.branch) ? ring_base[sel_burst.branch] : '0) +
                     OFFSET_W'(sel_burst.ring);
      sel_settled <= sel_valid && !ar_load && !drain;
    end
  end

  assign burst_addr = {cfg_dram_base, 12'b0} + (AXI_ADDR_W'(sel_offset) << BURST_SHIFT);

  // Read address channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_arvalid <= 1'b0;
      m_axi_araddr  <= '0;
    end else if (ar_load) begin
      m_axi_arvalid <= 1'b1;
      m_axi_araddr  <= burst_addr;
    end else if (m_axi_arready) begin
      m_axi_arvalid <= 1'b0;
    end
  end

  assign m_axi_arid    = '0;
  assign m_axi_arlen   = 8'(BURST_BEATS - 1);
  assign m_axi_arsize  = 3'($clog2(AXI_STRB_W));
  assign m_axi_arburst = 2'b01;
  assign m_axi_arlock  = 1'b0;
  assign m_axi_arcache = 4'b0011;
  assign m_axi_arprot  = 3'b000;
  assign m_axi_arqos   = 4'b0000;

  // Outstanding count, as on the write side
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + COUNT_W'(ar_load) - COUNT_W'(r_done);
    end
  end

  // ==========================================================================
  // Read data
  // ==========================================================================
  dld_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_rq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (ar_load),
      .in_ready (rq_in_ready),
      .in_data  (sel_burst),
      .out_valid(rq_valid),
      .out_ready(r_done),
      .out_data (r_head),
      .count    (rq_count)
  );

  assign m_axi_rready = drain || (issue_enable && !rbuf_busy);
  assign r_beat       = m_axi_rvalid && m_axi_rready;
  assign r_done       = r_beat && m_axi_rlast;
  assign r_failed     = burst_error || m_axi_rresp[1];
  assign r_retry      = r_done && !drain && r_failed && (r_head.tries < cfg_rd_retries);

  assign rbuf_wr_en   = r_beat && !drain;
  assign rbuf_wr_row  = {r_head.branch, r_head.slot, r_beat_index};
  assign rbuf_wr_data = m_axi_rdata;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      r_beat_index <= '0;
      burst_error  <= 1'b0;
    end else if (r_done) begin
      r_beat_index <= '0;
      burst_error  <= 1'b0;
    end else if (r_beat) begin
      r_beat_index <= r_beat_index + 1'b1;
      burst_error  <= r_failed;
    end
  end

  assign rd_done_valid = r_done && !drain && !r_retry;
  assign rd_done_branch = r_head.branch;
  assign rd_done_slot = r_head.slot;
  assign rd_done_erase = r_failed;
  assign rd_error = r_done && !drain && r_failed;
  assign rd_response = r_done;
  assign rd_issue = ar_load;

  // Failed bursts wait here for their retry. The queue holds every
  // outstanding burst, so responses are never held back by a retry.
  assign retry_entry = '{
          branch: r_head.branch,
          slot: r_head.slot,
          ring: r_head.ring,
          tries: r_head.tries + 1'b1
      };

  dld_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_retry (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (drain),
      .in_valid (r_retry),
      .in_ready (retry_in_ready),
      .in_data  (retry_entry),
      .out_valid(retry_valid),
      .out_ready(sel_take_retry),
      .out_data (retry_burst),
      .count    (retry_count)
  );

  // ==========================================================================
  // Status
  // ==========================================================================
  assign rd_pending = (outstanding != '0);
  assign rd_quiet   = (outstanding == '0) && !rq_valid && !sel_valid && !retry_valid && !m_axi_arvalid;

endmodule
