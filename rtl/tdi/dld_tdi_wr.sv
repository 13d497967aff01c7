// ============================================================================
// dld_tdi_wr.sv : write bursts from the write buffers to DRAM
// ============================================================================

module dld_tdi_wr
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
    input logic [ 3:0] cfg_wr_retries,

    // Branch state and events
    input  dld_tdi_wslot_e [BRANCH_COUNT-1:0][       1:0] branch_wslot,
    input  logic           [BRANCH_COUNT-1:0]             branch_head,
    input  logic           [BRANCH_COUNT-1:0][RING_W-1:0] branch_wr_ring,
    output logic                                          wr_commit_valid,
    output logic           [    BRANCH_W-1:0]             wr_commit_branch,
    output logic                                          wr_commit_slot,
    output logic                                          wr_ok_valid,
    output logic           [    BRANCH_W-1:0]             wr_ok_branch,
    output logic                                          wr_ok_slot,

    // Write buffer read port, shared with the visits
    input  logic                  visit_wbuf_busy,
    output logic                  fetch_wbuf_en,
    output logic [     ROW_W-1:0] fetch_wbuf_row,
    input  logic [AXI_DATA_W-1:0] wbuf_fetch_data,

    // Status
    output logic wr_error,
    output logic wr_fatal,
    output logic wr_issue,
    output logic wr_response,
    output logic wr_pending,
    output logic wr_quiet,

    // AXI4 write channels
    output logic [  AXI_ID_W-1:0] m_axi_awid,
    output logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    output logic [           7:0] m_axi_awlen,
    output logic [           2:0] m_axi_awsize,
    output logic [           1:0] m_axi_awburst,
    output logic                  m_axi_awlock,
    output logic [           3:0] m_axi_awcache,
    output logic [           2:0] m_axi_awprot,
    output logic [           3:0] m_axi_awqos,
    output logic                  m_axi_awvalid,
    input  logic                  m_axi_awready,
    output logic [AXI_DATA_W-1:0] m_axi_wdata,
    output logic [AXI_STRB_W-1:0] m_axi_wstrb,
    output logic                  m_axi_wlast,
    output logic                  m_axi_wvalid,
    input  logic                  m_axi_wready,
    input  logic [           1:0] m_axi_bresp,
    input  logic                  m_axi_bvalid,
    output logic                  m_axi_bready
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
  logic                    found_slot;
  logic                    found_head;

  for (genvar b = 0; b < BRANCH_COUNT; b++) begin : g_candidate
    assign candidate[b] = (branch_wslot[b][0] == WSLOT_FULL) || (branch_wslot[b][1] == WSLOT_FULL);
  end

  // Branch indexes come from the search below and stay under BRANCH_COUNT.
  // Reads past the last branch are tied off, so that no netlist depends on
  // an undefined value.
  function automatic logic branch_valid(logic [BRANCH_W-1:0] branch);
    return 32'(branch) < BRANCH_COUNT;
  endfunction

  // Lowest full branch first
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

  assign found_head = branch_valid(found_branch) && branch_head[found_branch];
  assign found_slot = (branch_valid(found_branch) &&
                       branch_wslot[found_branch][found_head] == WSLOT_FULL) ? found_head : !found_head;

  // ==========================================================================
  // Selected burst, retry and address
  // ==========================================================================
  logic                    sel_held;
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
  logic                    aw_load;
  logic                    b_done;
  burst_t                  b_head;
  logic                    b_ok;
  logic                    b_retry;
  logic                    wq_valid;
  logic   [    BRANCH_W:0] wq_head;
  logic                    wq_pop;
  logic   [AXI_ADDR_W-1:0] burst_addr;
  logic   [  OFFSET_W-1:0] sel_offset;
  logic                    sel_settled;

  assign sel_take_retry = issue_enable && !sel_held && retry_valid;
  assign sel_take_new   = issue_enable && !sel_held && !retry_valid && found &&
                          ((outstanding + retry_count) < COUNT_W'(MAX_OUTSTANDING));
  assign aw_load = issue_enable && sel_valid && (!m_axi_awvalid || m_axi_awready);

  assign wr_commit_valid = sel_take_new;
  assign wr_commit_branch = found_branch;
  assign wr_commit_slot = found_slot;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_held <= 1'b0;
      sel_burst <= '0;
    end else if (drain) begin
      sel_held <= 1'b0;
    end else if (sel_take_retry) begin
      sel_held <= 1'b1;
      sel_burst <= retry_burst;
    end else if (sel_take_new) begin
      sel_held <= 1'b1;
      sel_burst <= '{
          branch: found_branch,
          slot: found_slot,
          ring: branch_valid(found_branch) ? branch_wr_ring[found_branch] : '0,
          tries: '0
      };
    end else if (aw_load) begin
      sel_held <= 1'b0;
    end
  end

  // The ring offset is registered as on the read side, because the ring
  // table and both adds in one cycle missed timing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      sel_offset  <= '0;
      sel_settled <= 1'b0;
    end else begin
      sel_offset  <= (branch_valid(sel_burst.branch) ? ring_base[sel_burst.branch] : '0) +
                     OFFSET_W'(sel_burst.ring);
      sel_settled <= sel_held && !aw_load && !drain;
    end
  end

  // The load is held off in the cycle in which the control leaves for the
  // drain, so that the drain raises no address.
  assign sel_valid  = sel_held && sel_settled && !leaving;
  assign burst_addr = {cfg_dram_base, 12'b0} + (AXI_ADDR_W'(sel_offset) << BURST_SHIFT);

  // Write address channel
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      m_axi_awvalid <= 1'b0;
      m_axi_awaddr  <= '0;
    end else if (aw_load) begin
      m_axi_awvalid <= 1'b1;
      m_axi_awaddr  <= burst_addr;
    end else if (m_axi_awready) begin
      m_axi_awvalid <= 1'b0;
    end
  end

  assign m_axi_awid    = '0;
  assign m_axi_awlen   = 8'(BURST_BEATS - 1);
  assign m_axi_awsize  = 3'($clog2(AXI_STRB_W));
  assign m_axi_awburst = 2'b01;
  assign m_axi_awlock  = 1'b0;
  assign m_axi_awcache = 4'b0011;
  assign m_axi_awprot  = 3'b000;
  assign m_axi_awqos   = 4'b0000;

  // Outstanding count
  // A failed burst that waits for its retry keeps its credit through
  // retry_count, so a retry never waits for a new one.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + COUNT_W'(aw_load) - COUNT_W'(b_done);
    end
  end

  // ==========================================================================
  // Write responses
  // ==========================================================================
  logic bq_valid;
  logic [COUNT_W-1:0] bq_count;
  logic [COUNT_W-1:0] wq_count;
  logic wq_in_ready;
  logic bq_in_ready;

  dld_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_bq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_load),
      .in_ready (bq_in_ready),
      .in_data  (sel_burst),
      .out_valid(bq_valid),
      .out_ready(b_done),
      .out_data (b_head),
      .count    (bq_count)
  );

  assign m_axi_bready = drain || issue_enable;
  assign b_done = m_axi_bvalid && m_axi_bready;
  assign b_ok = b_done && !drain && (m_axi_bresp[1] == 1'b0);
  assign b_retry = b_done && !drain && m_axi_bresp[1] && (b_head.tries < cfg_wr_retries);

  // The release of a written slot reaches the branch state one cycle after its
  // response, because the response queue head into every branch's counters
  // missed timing.
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ok_valid  <= 1'b0;
      wr_ok_branch <= '0;
      wr_ok_slot   <= 1'b0;
    end else begin
      wr_ok_valid <= b_ok;
      if (b_ok) begin
        wr_ok_branch <= b_head.branch;
        wr_ok_slot   <= b_head.slot;
      end
    end
  end
  assign wr_error = b_done && !drain && m_axi_bresp[1];
  assign wr_fatal = wr_error && !b_retry;
  assign wr_response = b_done;
  assign wr_issue = aw_load;

  // Failed bursts wait here for their retry. The queue holds every
  // outstanding burst, so responses are never held back by a retry.
  assign retry_entry = '{
          branch: b_head.branch,
          slot: b_head.slot,
          ring: b_head.ring,
          tries: b_head.tries + 1'b1
      };

  dld_fifo #(
      .WIDTH($bits(burst_t)),
      .DEPTH(MAX_OUTSTANDING)
  ) u_retry (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (drain),
      .in_valid (b_retry),
      .in_ready (retry_in_ready),
      .in_data  (retry_entry),
      .out_valid(retry_valid),
      .out_ready(sel_take_retry),
      .out_data (retry_burst),
      .count    (retry_count)
  );

  // ==========================================================================
  // Write data
  // ==========================================================================
  logic [BEAT_W-1:0] fetch_beat;
  logic              fetch_pending;
  logic              fetch_last;
  logic [       1:0] wdata_count;
  logic              wdata_in_ready;
  logic              wdata_last;

  dld_fifo #(
      .WIDTH(BRANCH_W + 1),
      .DEPTH(MAX_OUTSTANDING)
  ) u_wq (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (aw_load),
      .in_ready (wq_in_ready),
      .in_data  ({sel_burst.branch, sel_burst.slot}),
      .out_valid(wq_valid),
      .out_ready(wq_pop),
      .out_data (wq_head),
      .count    (wq_count)
  );

  assign fetch_wbuf_en = wq_valid && !visit_wbuf_busy && ((wdata_count + 2'(fetch_pending)) < 2'd2);
  assign fetch_wbuf_row = {wq_head, fetch_beat};
  assign wq_pop = fetch_wbuf_en && (fetch_beat == BEAT_W'(BURST_BEATS - 1));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fetch_beat    <= '0;
      fetch_pending <= 1'b0;
      fetch_last    <= 1'b0;
    end else begin
      fetch_pending <= fetch_wbuf_en;
      if (fetch_wbuf_en) begin
        fetch_beat <= fetch_beat + 1'b1;
        fetch_last <= (fetch_beat == BEAT_W'(BURST_BEATS - 1));
      end
    end
  end

  dld_fifo #(
      .WIDTH(AXI_DATA_W + 1),
      .DEPTH(2)
  ) u_wdata (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (fetch_pending),
      .in_ready (wdata_in_ready),
      .in_data  ({wbuf_fetch_data, fetch_last}),
      .out_valid(m_axi_wvalid),
      .out_ready(m_axi_wready),
      .out_data ({m_axi_wdata, wdata_last}),
      .count    (wdata_count)
  );

  // The FIFO words have no reset, so WLAST is gated with WVALID to keep it
  // low and known while the FIFO is empty.
  assign m_axi_wlast = m_axi_wvalid && wdata_last;

  assign m_axi_wstrb = '1;

  // ==========================================================================
  // Status
  // ==========================================================================
  assign wr_pending = (outstanding != '0);
  assign wr_quiet   = (outstanding == '0) && !bq_valid && !sel_held && !retry_valid && !m_axi_awvalid &&
                      !wq_valid && !fetch_pending && !m_axi_wvalid;

endmodule
