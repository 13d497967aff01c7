// ============================================================================
// dld_tdi_checker.sv : time deinterleaver stream, AXI and queue assertions
// ============================================================================

module dld_tdi_checker
  import dld_pkg::*;
  import dld_tdi_pkg::*;
#(
    parameter int unsigned BURST_BEATS  = 4,
    parameter int unsigned BRANCH_COUNT = 52,
    parameter int unsigned M_MAX        = 720
) (
    input logic clk,
    input logic rst_n,
    input logic rx_enable,

    // Streams
    input logic           fdi_tdi_valid,
    input logic           tdi_fdi_ready,
    input logic           tdi_demap_valid,
    input logic           demap_tdi_ready,
    input dld_tdi_demap_t tdi_demap_data,

    // AXI master
    input logic [AXI_ADDR_W-1:0] m_axi_awaddr,
    input logic [           7:0] m_axi_awlen,
    input logic                  m_axi_awvalid,
    input logic                  m_axi_awready,
    input logic [AXI_DATA_W-1:0] m_axi_wdata,
    input logic                  m_axi_wlast,
    input logic                  m_axi_wvalid,
    input logic                  m_axi_wready,
    input logic                  m_axi_bvalid,
    input logic                  m_axi_bready,
    input logic [AXI_ADDR_W-1:0] m_axi_araddr,
    input logic [           7:0] m_axi_arlen,
    input logic                  m_axi_arvalid,
    input logic                  m_axi_arready,
    input logic                  m_axi_rlast,
    input logic                  m_axi_rvalid,
    input logic                  m_axi_rready,

    // Internal state
    input dld_tdi_state_e       state,
    input logic                 tdi_ctrl_idle,
    input logic           [4:0] wr_outstanding,
    input logic           [4:0] rd_outstanding,
    input logic                 wr_queue_valid,
    input logic                 rd_queue_valid,
    input logic                 wr_quiet,
    input logic                 rd_quiet,
    input logic                 out_push,
    input logic                 out_push_ready,
    input logic                 wdata_push,
    input logic                 wdata_push_ready,
    input logic                 bq_push,
    input logic                 bq_push_ready,
    input logic                 wq_push,
    input logic                 wq_push_ready,
    input logic                 rq_push,
    input logic                 rq_push_ready,
    input logic                 wretry_push,
    input logic                 wretry_push_ready,
    input logic                 rretry_push,
    input logic                 rretry_push_ready,
    input logic                 modeq_push,
    input logic                 modeq_push_ready,
    input logic                 rd_beat_last,
    input logic                 clear,
    input logic                 wr_commit_valid,
    input logic           [5:0] wr_commit_branch,
    input logic                 rd_done_valid,
    input logic           [5:0] rd_done_branch
);

  localparam int unsigned BURST_BYTES = BURST_BEATS * AXI_STRB_W;

  // The testbench reads this count, because a failed assertion does not
  // change the simulator's exit code under cocotb.
  int unsigned fail_count;

  initial fail_count = 0;

  function automatic void note_failure();
    fail_count++;
    $error("tdi checker: assertion failed at %0t", $time);
  endfunction

  logic [7:0] w_beat;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      w_beat <= '0;
    end else if (m_axi_wvalid && m_axi_wready) begin
      w_beat <= m_axi_wlast ? '0 : w_beat + 1'b1;
    end
  end

  // ==========================================================================
  // Ring slots in use
  // ==========================================================================
  localparam int unsigned BURST_WORDS = BURST_BEATS * BEAT_WORDS;

  int unsigned ring_used[BRANCH_COUNT];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n || clear) begin
      for (int b = 0; b < BRANCH_COUNT; b++) begin
        ring_used[b] <= 0;
      end
    end else begin
      for (int b = 0; b < BRANCH_COUNT; b++) begin
        ring_used[b] <= ring_used[b] + ((wr_commit_valid && wr_commit_branch == 6'(b)) ? 1 : 0)
                      - ((rd_done_valid && rd_done_branch == 6'(b)) ? 1 : 0);
      end
    end
  end

`ifdef DLD_IMMEDIATE_CHECKS
  // ==========================================================================
  // Clocked immediate form
  // ==========================================================================
  // The compiled simulator runs concurrent assertions only in its slower
  // form, so long runs build these checks of the same properties instead.
  // Registers stand in for $past, $stable, $rose and the next-cycle checks.
  logic                  rst_n_q;
  logic                  awvalid_q;
  logic                  arvalid_q;
  dld_tdi_demap_t        out_data_q;
  logic [AXI_ADDR_W-1:0] awaddr_q;
  logic [AXI_ADDR_W-1:0] araddr_q;
  logic [AXI_DATA_W-1:0] wdata_q;
  logic                  wlast_q;
  logic                  out_hold_q;
  logic                  aw_hold_q;
  logic                  w_hold_q;
  logic                  ar_hold_q;
  logic                  hung_q;

  always @(posedge clk) begin
    rst_n_q    <= rst_n;
    awvalid_q  <= m_axi_awvalid;
    arvalid_q  <= m_axi_arvalid;
    out_data_q <= tdi_demap_data;
    awaddr_q   <= m_axi_awaddr;
    araddr_q   <= m_axi_araddr;
    wdata_q    <= m_axi_wdata;
    wlast_q    <= m_axi_wlast;

    // Reset: no valid or ready output while rst_n is low
    if (!rst_n) begin
      a_reset_quiet :
      assert (!tdi_fdi_ready && !tdi_demap_valid && !m_axi_awvalid && !m_axi_wvalid &&
              !m_axi_bready && !m_axi_arvalid && !m_axi_rready)
      else note_failure();
    end
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_hold_q <= 1'b0;
      aw_hold_q  <= 1'b0;
      w_hold_q   <= 1'b0;
      ar_hold_q  <= 1'b0;
      hung_q     <= 1'b0;
    end else begin
      out_hold_q <= tdi_demap_valid && !demap_tdi_ready;
      aw_hold_q  <= m_axi_awvalid && !m_axi_awready;
      w_hold_q   <= m_axi_wvalid && !m_axi_wready;
      ar_hold_q  <= m_axi_arvalid && !m_axi_arready;
      hung_q     <= state == ST_HUNG;

      // Output stream
      a_out_hold :
      assert (!out_hold_q || (tdi_demap_valid && (tdi_demap_data == out_data_q)))
      else note_failure();

      // AXI handshakes and burst shape
      a_aw_hold :
      assert (!aw_hold_q || (m_axi_awvalid && (m_axi_awaddr == awaddr_q)))
      else note_failure();

      a_w_hold :
      assert (!w_hold_q || (m_axi_wvalid && (m_axi_wdata == wdata_q) && (m_axi_wlast == wlast_q)))
      else note_failure();

      a_ar_hold :
      assert (!ar_hold_q || (m_axi_arvalid && (m_axi_araddr == araddr_q)))
      else note_failure();

      a_aw_shape :
      assert (!m_axi_awvalid || ((m_axi_awaddr % BURST_BYTES == 0) &&
              (m_axi_awlen == 8'(BURST_BEATS - 1))))
      else note_failure();

      a_ar_shape :
      assert (!m_axi_arvalid || ((m_axi_araddr % BURST_BYTES == 0) &&
              (m_axi_arlen == 8'(BURST_BEATS - 1))))
      else note_failure();

      a_wlast :
      assert (!m_axi_wvalid || (m_axi_wlast == (w_beat == 8'(BURST_BEATS - 1))))
      else note_failure();

      a_wlast_low_when_idle :
      assert (m_axi_wvalid || !m_axi_wlast)
      else note_failure();

      a_rlast :
      assert (!(m_axi_rvalid && m_axi_rready) || (m_axi_rlast == rd_beat_last))
      else note_failure();

      a_b_expected :
      assert (!m_axi_bvalid || wr_queue_valid)
      else note_failure();

      a_r_expected :
      assert (!m_axi_rvalid || rd_queue_valid)
      else note_failure();

      a_wr_limit :
      assert (wr_outstanding <= 5'(MAX_OUTSTANDING))
      else note_failure();

      a_rd_limit :
      assert (rd_outstanding <= 5'(MAX_OUTSTANDING))
      else note_failure();

      // Restart and idle
      a_drain_no_address :
      assert (state != ST_DRAIN || (!(m_axi_awvalid && !awvalid_q) &&
              !(m_axi_arvalid && !arvalid_q)))
      else note_failure();

      a_drain_takes_responses :
      assert (state != ST_DRAIN || (m_axi_bready && m_axi_rready &&
              (!tdi_fdi_ready || !rx_enable)))
      else note_failure();

      a_hung_no_address :
      assert (state != ST_HUNG || (!(m_axi_awvalid && !awvalid_q) &&
              !(m_axi_arvalid && !arvalid_q)))
      else note_failure();

      a_hung_stays :
      assert (!hung_q || ((state == ST_HUNG) && !tdi_fdi_ready && !tdi_ctrl_idle))
      else note_failure();

      a_idle_quiet :
      assert (!tdi_ctrl_idle || (wr_quiet && rd_quiet && !m_axi_awvalid && !m_axi_arvalid &&
              !m_axi_wvalid && (!tdi_fdi_ready || !rx_enable)))
      else note_failure();

      a_stop_drops_input :
      assert (!(rst_n_q && !rx_enable && (state != ST_HUNG)) || tdi_fdi_ready)
      else note_failure();

      // Ring slots
      for (int b = 0; b < BRANCH_COUNT; b++) begin
        a_ring_room :
        assert (ring_used[b] <= ring_bursts(b, BRANCH_COUNT, M_MAX, BURST_WORDS))
        else note_failure();
      end

      // Queues never overflow
      a_out_room :
      assert (!out_push || out_push_ready)
      else note_failure();

      a_wdata_room :
      assert (!wdata_push || wdata_push_ready)
      else note_failure();

      a_bq_room :
      assert (!bq_push || bq_push_ready)
      else note_failure();

      a_wq_room :
      assert (!wq_push || wq_push_ready)
      else note_failure();

      a_rq_room :
      assert (!rq_push || rq_push_ready)
      else note_failure();

      a_wretry_room :
      assert (!wretry_push || wretry_push_ready)
      else note_failure();

      a_rretry_room :
      assert (!rretry_push || rretry_push_ready)
      else note_failure();

      a_modeq_room :
      assert (!modeq_push || modeq_push_ready)
      else note_failure();

      // Cover points
      c_drain :
      cover (state == ST_DRAIN);
      c_full_wr :
      cover (wr_outstanding == 5'(MAX_OUTSTANDING));
      c_in_stall :
      cover ((state == ST_RUN) && fdi_tdi_valid && !tdi_fdi_ready);
    end
  end

`else
  // ==========================================================================
  // Concurrent form
  // ==========================================================================
  // Reset: no valid or ready output while rst_n is low
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |-> !tdi_fdi_ready && !tdi_demap_valid &&
                   !m_axi_awvalid && !m_axi_wvalid && !m_axi_bready && !m_axi_arvalid &&
                   !m_axi_rready)
  else note_failure();

  // Output stream
  a_out_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tdi_demap_valid && !demap_tdi_ready |=> tdi_demap_valid &&
                   $stable(
      tdi_demap_data
  ))
  else note_failure();

  // AXI handshakes and burst shape
  a_aw_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid && !m_axi_awready |=> m_axi_awvalid && $stable(
      m_axi_awaddr
  ))
  else note_failure();

  a_w_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid && !m_axi_wready |=> m_axi_wvalid && $stable(
      m_axi_wdata
  ) && $stable(
      m_axi_wlast
  ))
  else note_failure();

  a_ar_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid && !m_axi_arready |=> m_axi_arvalid && $stable(
      m_axi_araddr
  ))
  else note_failure();

  a_aw_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_awvalid |-> (m_axi_awaddr % BURST_BYTES == 0) &&
                   (m_axi_awlen == 8'(BURST_BEATS - 1)))
  else note_failure();

  a_ar_shape :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_arvalid |-> (m_axi_araddr % BURST_BYTES == 0) &&
                   (m_axi_arlen == 8'(BURST_BEATS - 1)))
  else note_failure();

  a_wlast :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_wvalid |-> m_axi_wlast == (w_beat == 8'(BURST_BEATS - 1)))
  else note_failure();

  a_wlast_low_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) !m_axi_wvalid |-> !m_axi_wlast)
  else note_failure();

  a_rlast :
  assert property (@(posedge clk) disable iff (!rst_n)
                   m_axi_rvalid && m_axi_rready |-> m_axi_rlast == rd_beat_last)
  else note_failure();

  // Responses only for bursts that are outstanding
  a_b_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_bvalid |-> wr_queue_valid)
  else note_failure();

  a_r_expected :
  assert property (@(posedge clk) disable iff (!rst_n) m_axi_rvalid |-> rd_queue_valid)
  else note_failure();

  a_wr_limit :
  assert property (@(posedge clk) disable iff (!rst_n) wr_outstanding <= 5'(MAX_OUTSTANDING))
  else note_failure();

  a_rd_limit :
  assert property (@(posedge clk) disable iff (!rst_n) rd_outstanding <= 5'(MAX_OUTSTANDING))
  else note_failure();

  // Restart and idle
  a_drain_no_address :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_DRAIN |-> !$rose(
      m_axi_awvalid
  ) && !$rose(
      m_axi_arvalid
  ))
  else note_failure();

  a_drain_takes_responses :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == ST_DRAIN |-> m_axi_bready && m_axi_rready && (!tdi_fdi_ready || !rx_enable))
  else note_failure();

  a_hung_no_address :
  assert property (@(posedge clk) disable iff (!rst_n) state == ST_HUNG |-> !$rose(
      m_axi_awvalid
  ) && !$rose(
      m_axi_arvalid
  ))
  else note_failure();

  a_hung_stays :
  assert property (@(posedge clk) disable iff (!rst_n)
                   state == ST_HUNG |=> state == ST_HUNG && !tdi_fdi_ready && !tdi_ctrl_idle)
  else note_failure();

  a_idle_quiet :
  assert property (@(posedge clk) disable iff (!rst_n)
                   tdi_ctrl_idle |-> wr_quiet && rd_quiet && !m_axi_awvalid && !m_axi_arvalid &&
                   !m_axi_wvalid && (!tdi_fdi_ready || !rx_enable))
  else note_failure();

  // Stopped: every symbol offered is taken and dropped
  a_stop_drops_input :
  assert property (@(posedge clk) disable iff (!rst_n)
                   $past(rst_n) && !rx_enable && state != ST_HUNG |-> tdi_fdi_ready)
  else note_failure();

  // A ring slot is rewritten only after it was read
  for (genvar b = 0; b < BRANCH_COUNT; b++) begin : g_ring
    a_ring_room :
    assert property (@(posedge clk) disable iff (!rst_n) ring_used[b] <= ring_bursts(
        b, BRANCH_COUNT, M_MAX, BURST_WORDS
    ))
    else note_failure();
  end

  // Queues never overflow
  a_out_room :
  assert property (@(posedge clk) disable iff (!rst_n) out_push |-> out_push_ready)
  else note_failure();

  a_wdata_room :
  assert property (@(posedge clk) disable iff (!rst_n) wdata_push |-> wdata_push_ready)
  else note_failure();

  a_bq_room :
  assert property (@(posedge clk) disable iff (!rst_n) bq_push |-> bq_push_ready)
  else note_failure();

  a_wq_room :
  assert property (@(posedge clk) disable iff (!rst_n) wq_push |-> wq_push_ready)
  else note_failure();

  a_rq_room :
  assert property (@(posedge clk) disable iff (!rst_n) rq_push |-> rq_push_ready)
  else note_failure();

  a_wretry_room :
  assert property (@(posedge clk) disable iff (!rst_n) wretry_push |-> wretry_push_ready)
  else note_failure();

  a_rretry_room :
  assert property (@(posedge clk) disable iff (!rst_n) rretry_push |-> rretry_push_ready)
  else note_failure();

  a_modeq_room :
  assert property (@(posedge clk) disable iff (!rst_n) modeq_push |-> modeq_push_ready)
  else note_failure();

  // Cover points
  c_drain :
  cover property (@(posedge clk) disable iff (!rst_n) state == ST_DRAIN);
  c_full_wr :
  cover property (@(posedge clk) disable iff (!rst_n) wr_outstanding == 5'(MAX_OUTSTANDING));
  c_in_stall :
  cover property (@(posedge clk) disable iff (!rst_n)
                               state == ST_RUN && fdi_tdi_valid && !tdi_fdi_ready);

`endif

endmodule
