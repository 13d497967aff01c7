// ============================================================================
// dld_tdi_ctrl.sv : deinterleaver control state and input checks
// ============================================================================

module dld_tdi_ctrl
  import dld_pkg::*;
  import dld_tdi_pkg::*;
#(
    parameter  bit          SMALL        = 1'b0,
    parameter  int unsigned BRANCH_COUNT = BRANCHES,
    parameter  int unsigned FRAME_LEN    = DATA_LEN,
    parameter  int unsigned M_MAX        = SMALL ? TDI_M_SMALL : TDI_M_MAX,
    localparam int unsigned DEPTH_W      = $clog2((BRANCH_COUNT - 1) * M_MAX + 1),
    localparam int unsigned POS_W        = $clog2(FRAME_LEN)
) (
    input logic clk,
    input logic rst_n,
    input logic rx_enable,

    // Input symbol
    input  logic           fdi_tdi_valid,
    output logic           tdi_fdi_ready,
    input  logic           in_frame_start,
    input  logic           in_disc,
    input  dld_data_mode_t in_mode,

    // Visit decision and pipeline
    input logic [POS_W-1:0] cur_pos,
    input logic             cur_first,
    input logic             pre_ok,
    input logic             out_credit,
    input logic             pipe_busy,

    // DRAM traffic and mode queue
    input logic wr_fatal,
    input logic timeout_fire,
    input logic wr_quiet,
    input logic rd_quiet,
    input logic drain_expired,
    input logic modeq_full,

    output dld_tdi_state_e                 state,
    output logic                           active,
    output logic                           draining,
    output logic                           restart,
    output logic                           leaving,
    output logic                           clear,
    output logic                           hung,
    output logic                           accept,
    output logic                           modeq_push,
    output logic                           modeq_overflow,
    output dld_data_mode_t                 last_mode,
    output logic           [TDI_M_W-1:0]   m_value,
    output logic           [DEPTH_W-1:0]   m51_value
);

  logic drain_done;
  logic run_fail;
  logic sync_start;
  logic m_changed;
  logic start_seen;
  logic start_wait;

  // ==========================================================================
  // Control state
  // ==========================================================================
  assign active     = (state == ST_SYNC) || (state == ST_ARM) || (state == ST_RUN);
  assign draining   = (state == ST_DRAIN);
  assign restart    = active && (run_fail || wr_fatal || timeout_fire);
  assign leaving    = restart || (active && !rx_enable);

  assign drain_done = draining && wr_quiet && rd_quiet && !pipe_busy;
  assign clear      = drain_done;
  assign hung       = draining && !drain_done && drain_expired;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state <= ST_IDLE;
    end else begin
      unique case (state)
        ST_IDLE: begin
          if (rx_enable) begin
            state <= ST_SYNC;
          end
        end
        ST_SYNC, ST_ARM, ST_RUN: begin
          if (leaving) begin
            state <= ST_DRAIN;
          end else if (state == ST_SYNC && sync_start) begin
            state <= ST_ARM;
          end else if (state == ST_ARM) begin
            state <= ST_RUN;
          end
        end
        ST_DRAIN: begin
          if (drain_done) begin
            state <= rx_enable ? ST_SYNC : ST_IDLE;
          end else if (drain_expired) begin
            state <= ST_HUNG;
          end
        end
        // A DRAM that holds back responses past the drain limit leaves the
        // unit here until reset, because its open transactions cannot be
        // closed from this side of the port.
        ST_HUNG: begin
          state <= ST_HUNG;
        end
        default: state <= ST_IDLE;
      endcase
    end
  end

  // ==========================================================================
  // Interleaver depth
  // ==========================================================================
  if (SMALL) begin : g_fixed_m
    // The small build runs M = 240 only, whatever the mode register says
    assign m_value   = TDI_M_W'(M_MAX);
    assign m51_value = DEPTH_W'((BRANCH_COUNT - 1) * M_MAX);
    assign m_changed = 1'b0;
  end else begin : g_var_m
    logic [TDI_M_W-1:0] m_reg;
    logic [TDI_M_W-1:0] in_m;
    logic [TDI_M_W-1:0] in_m_q;

    assign in_m      = (in_mode.tdi_m == '0) ? TDI_M_W'(1) :
                       (in_mode.tdi_m > TDI_M_W'(M_MAX)) ? TDI_M_W'(M_MAX) : in_mode.tdi_m;
    assign m_value = m_reg;
    assign m51_value = DEPTH_W'(m_reg) * DEPTH_W'(BRANCH_COUNT - 1);
    assign m_changed = (in_m_q != m_reg);

    // The frame's M is clamped one cycle late, because the clamp in front of
    // the input ready and the visit decode missed timing. A frame start is
    // therefore held one cycle before it is looked at (start_wait).
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        in_m_q <= TDI_M_W'(1);
        m_reg  <= TDI_M_W'(1);
      end else begin
        in_m_q <= in_m;
        if (sync_start) begin
          m_reg <= in_m_q;
        end
      end
    end
  end

  // ==========================================================================
  // Input checks
  // ==========================================================================
  dld_carrier_e carrier_reg;
  logic         misaligned;
  logic         mode_restart;
  logic         disc_restart;
  logic         mode_new;

  // First cycle of a frame start on offer
  assign start_wait = fdi_tdi_valid && in_frame_start && !start_seen;

  assign misaligned = in_frame_start != (cur_pos == '0);
  assign mode_restart   = in_frame_start &&
                          (m_changed || (in_mode.carrier != carrier_reg));
  assign disc_restart = in_disc && !cur_first;
  assign mode_new = in_frame_start && (in_mode != last_mode);
  assign modeq_overflow = (state == ST_RUN) && fdi_tdi_valid && !start_wait && !misaligned &&
                          !mode_restart && !disc_restart && mode_new && modeq_full;
  assign run_fail       = (state == ST_RUN) && fdi_tdi_valid && !start_wait &&
                          (misaligned || mode_restart || disc_restart || modeq_full && mode_new);

  assign sync_start = (state == ST_SYNC) && rx_enable && fdi_tdi_valid &&
                      in_frame_start && !start_wait;

  // Symbols before the first frame start are taken and dropped. The frame
  // start itself waits one cycle in ST_ARM and is then the first visit.
  // While the enable is clear every symbol is taken and dropped, so that the
  // equalizer can finish an abandoned readout.
  logic awake;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      awake <= 1'b0;
    end else begin
      awake <= 1'b1;
    end
  end

  always_comb begin
    unique case (state)
      ST_SYNC: tdi_fdi_ready = !rx_enable || !in_frame_start;
      ST_RUN:  tdi_fdi_ready = !rx_enable || (pre_ok && out_credit && !run_fail && !start_wait);
      ST_HUNG: tdi_fdi_ready = 1'b0;
      default: tdi_fdi_ready = awake && !rx_enable;
    endcase
  end

  assign accept     = fdi_tdi_valid && tdi_fdi_ready && (state == ST_RUN) && rx_enable;
  assign modeq_push = accept && mode_new;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      start_seen <= 1'b0;
    end else begin
      start_seen <= fdi_tdi_valid && in_frame_start && !accept;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      carrier_reg <= CARRIER_MULTI;
      last_mode   <= '0;
    end else if (sync_start) begin
      carrier_reg <= in_mode.carrier;
      last_mode   <= in_mode;
    end else if (modeq_push) begin
      last_mode <= in_mode;
    end
  end

endmodule
