// ============================================================================
// dld_xf_fseq.sv : frame sequencer, per-frame job lists
// ============================================================================

module dld_xf_fseq
  import dld_pkg::*;
  import dld_xform_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic        clk,
    input logic        rst_n,
    input dld_cfg_rx_t cfg_rx,

    // Frame ring
    input  logic            fring_fseq_frame_valid,
    output logic            fseq_fring_frame_ready,
    input  dld_ring_frame_t fring_fseq_frame,
    output logic            fseq_fring_release,
    output dld_ring_frame_t fseq_all_frame,

    // Client steps
    output logic         fseq_chest_step_valid,
    output dld_ch_step_e fseq_chest_step,
    input  logic         chest_fseq_done,
    output logic         fseq_hdrrm_step_valid,
    output dld_hr_step_e fseq_hdrrm_step,
    input  logic         hdrrm_fseq_done,
    output logic         fseq_eq_step_valid,
    output dld_eq_step_e fseq_eq_step,
    input  logic         eq_fseq_done,

    // Engine jobs and port ownership
    output logic           job_valid,
    output dld_xf_op_e     job_op,
    output logic           job_load,
    input  logic           job_done,
    input  logic           engine_idle,
    output dld_xf_client_e load_source,
    output dld_xf_grant_e  read_grant,
    output logic           fseq_idle
);

  localparam int unsigned INDEX_W = 6;
  localparam int unsigned BASE_MC1 = 0;
  localparam int unsigned BASE_MC2 = 5;
  localparam int unsigned BASE_SC1 = 19;
  localparam int unsigned BASE_SC2 = 26;

  typedef enum logic [1:0] {
    ST_IDLE    = 2'd0,
    ST_ISSUE   = 2'd1,
    ST_WAIT    = 2'd2,
    ST_RELEASE = 2'd3
  } state_e;

  // ==========================================================================
  // Job lists
  // ==========================================================================
  function automatic dld_xf_entry_t make(dld_xf_client_e client, logic [2:0] step, dld_xf_job_e job,
                                         dld_xf_grant_e grant, logic last);
    dld_xf_entry_t entry;
    entry.client = client;
    entry.step   = step;
    entry.job    = job;
    entry.grant  = grant;
    entry.last   = last;
    return entry;
  endfunction

  function automatic dld_xf_entry_t list_entry(logic [INDEX_W-1:0] index);
    case (index)
      // Multi-carrier, one iteration
      6'd0: return make(CLIENT_CHEST, CH_STEP_CORR, JOB_NONE, GRANT_NONE, 1'b0);
      6'd1: return make(CLIENT_CHEST, CH_STEP_CFR_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd2: return make(CLIENT_EQ, EQ_STEP_H_READ, JOB_NONE, GRANT_EQ, 1'b0);
      6'd3: return make(CLIENT_HDRRM, HR_STEP_BODY_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd4: return make(CLIENT_EQ, EQ_STEP_OUTPUT, JOB_NONE, GRANT_FDI, 1'b1);

      // Multi-carrier, two iterations
      6'd5:  return make(CLIENT_CHEST, CH_STEP_CORR, JOB_NONE, GRANT_NONE, 1'b0);
      6'd6:  return make(CLIENT_HDRRM, HR_STEP_BODY_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd7:  return make(CLIENT_EQ, EQ_STEP_SLICE, JOB_RMW, GRANT_NONE, 1'b0);
      6'd8:  return make(CLIENT_NONE, 3'd0, JOB_INV, GRANT_NONE, 1'b0);
      6'd9:  return make(CLIENT_HDRRM, HR_STEP_DEC_READ, JOB_NONE, GRANT_HDRRM, 1'b0);
      6'd10: return make(CLIENT_HDRRM, HR_STEP_WIN_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd11: return make(CLIENT_EQ, EQ_STEP_MUL_H, JOB_RMW, GRANT_NONE, 1'b0);
      6'd12: return make(CLIENT_NONE, 3'd0, JOB_INV, GRANT_NONE, 1'b0);
      6'd13: return make(CLIENT_HDRRM, HR_STEP_ECHO_READ, JOB_NONE, GRANT_HDRRM, 1'b0);
      6'd14: return make(CLIENT_CHEST, CH_STEP_WIN_CORR, JOB_NONE, GRANT_NONE, 1'b0);
      6'd15: return make(CLIENT_CHEST, CH_STEP_CFR_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd16: return make(CLIENT_EQ, EQ_STEP_H_READ, JOB_NONE, GRANT_EQ, 1'b0);
      6'd17: return make(CLIENT_HDRRM, HR_STEP_BODY_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd18: return make(CLIENT_EQ, EQ_STEP_OUTPUT, JOB_NONE, GRANT_FDI, 1'b1);

      // Single carrier, one iteration
      6'd19: return make(CLIENT_CHEST, CH_STEP_CORR, JOB_NONE, GRANT_NONE, 1'b0);
      6'd20: return make(CLIENT_CHEST, CH_STEP_CFR_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd21: return make(CLIENT_EQ, EQ_STEP_H_READ, JOB_NONE, GRANT_EQ, 1'b0);
      6'd22: return make(CLIENT_HDRRM, HR_STEP_BODY_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd23: return make(CLIENT_EQ, EQ_STEP_MUL_W, JOB_RMW, GRANT_NONE, 1'b0);
      6'd24: return make(CLIENT_NONE, 3'd0, JOB_INV, GRANT_NONE, 1'b0);
      6'd25: return make(CLIENT_EQ, EQ_STEP_OUTPUT, JOB_NONE, GRANT_FDI, 1'b1);

      // Single carrier, two iterations
      6'd26:   return make(CLIENT_CHEST, CH_STEP_CORR, JOB_NONE, GRANT_NONE, 1'b0);
      6'd27:   return make(CLIENT_HDRRM, HR_STEP_BODY_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd28:   return make(CLIENT_EQ, EQ_STEP_MUL_W, JOB_RMW, GRANT_NONE, 1'b0);
      6'd29:   return make(CLIENT_NONE, 3'd0, JOB_INV, GRANT_NONE, 1'b0);
      6'd30:   return make(CLIENT_EQ, EQ_STEP_SLICE, JOB_RMW, GRANT_NONE, 1'b0);
      6'd31:   return make(CLIENT_HDRRM, HR_STEP_DEC_READ, JOB_NONE, GRANT_HDRRM, 1'b0);
      6'd32:   return make(CLIENT_HDRRM, HR_STEP_WIN_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd33:   return make(CLIENT_EQ, EQ_STEP_MUL_H, JOB_RMW, GRANT_NONE, 1'b0);
      6'd34:   return make(CLIENT_NONE, 3'd0, JOB_INV, GRANT_NONE, 1'b0);
      6'd35:   return make(CLIENT_HDRRM, HR_STEP_ECHO_READ, JOB_NONE, GRANT_HDRRM, 1'b0);
      6'd36:   return make(CLIENT_CHEST, CH_STEP_WIN_CORR, JOB_NONE, GRANT_NONE, 1'b0);
      6'd37:   return make(CLIENT_CHEST, CH_STEP_CFR_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd38:   return make(CLIENT_EQ, EQ_STEP_H_READ, JOB_NONE, GRANT_EQ, 1'b0);
      6'd39:   return make(CLIENT_HDRRM, HR_STEP_BODY_LOAD, JOB_FWD, GRANT_NONE, 1'b0);
      6'd40:   return make(CLIENT_EQ, EQ_STEP_MUL_W, JOB_RMW, GRANT_NONE, 1'b0);
      6'd41:   return make(CLIENT_NONE, 3'd0, JOB_INV, GRANT_NONE, 1'b0);
      default: return make(CLIENT_EQ, EQ_STEP_OUTPUT, JOB_NONE, GRANT_FDI, 1'b1);
    endcase
  endfunction

  // The small build has no single-carrier lists
  function automatic logic [INDEX_W-1:0] list_base(dld_carrier_e carrier, logic two_iter);
    logic single;
    single = !SMALL && (carrier == CARRIER_SINGLE);
    case ({
      single, two_iter
    })
      2'b00:   return INDEX_W'(BASE_MC1);
      2'b01:   return INDEX_W'(BASE_MC2);
      2'b10:   return INDEX_W'(BASE_SC1);
      default: return INDEX_W'(BASE_SC2);
    endcase
  endfunction

  // ==========================================================================
  // Step control
  // ==========================================================================
  state_e                       state;
  logic           [INDEX_W-1:0] index;
  dld_xf_entry_t                entry;
  dld_xf_client_e               current_client;
  dld_xf_job_e                  current_job;
  dld_xf_grant_e                current_grant;
  logic                         wait_client;
  logic                         wait_job;
  logic                         client_done;
  logic                         step_complete;
  logic                         frame_fire;

  // Readout of the previous frame, still open while the next one starts
  logic                         output_open;
  dld_xf_grant_e                output_grant;
  logic                         output_done;
  logic                         overlap_ok;
  logic                         issue_held;

  // No frame is taken while reset is asserted
  logic                         out_of_reset;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_of_reset <= 1'b0;
    end else begin
      out_of_reset <= 1'b1;
    end
  end

  assign entry                  = list_entry(index);
  assign fseq_fring_frame_ready = out_of_reset && (state == ST_IDLE) && cfg_rx.rx_enable;
  assign frame_fire             = fring_fseq_frame_valid && fseq_fring_frame_ready;

  always_comb begin
    case (current_client)
      CLIENT_CHEST: client_done = chest_fseq_done;
      CLIENT_HDRRM: client_done = hdrrm_fseq_done;
      CLIENT_EQ:    client_done = eq_fseq_done;
      default:      client_done = 1'b0;
    endcase
  end

  // chest and hdrrm abandon a step without done when the enable falls, and
  // the engine then drops an open load, so neither is waited for.
  logic abandoned;
  logic job_over;

  assign abandoned = !cfg_rx.rx_enable
                     && (current_client == CLIENT_CHEST || current_client == CLIENT_HDRRM);
  assign job_over = job_done || (!cfg_rx.rx_enable && engine_idle && !job_valid);
  assign step_complete = (!wait_client || client_done || abandoned) && (!wait_job || job_over);

  // The last entry of every list is the readout, which holds the engine and
  // eq until the deinterleaver has taken the frame. The next frame is taken
  // as soon as the readout is issued, and its steps that touch neither the
  // engine nor eq (the ring correlation) run beside it. Everything else waits
  // for the readout to finish.
  assign output_done = output_open && eq_fseq_done;
  assign overlap_ok  = (entry.job == JOB_NONE) && (entry.grant == GRANT_NONE)
                       && (entry.client != CLIENT_EQ);
  assign issue_held  = output_open && !overlap_ok;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state              <= ST_IDLE;
      index              <= '0;
      current_client     <= CLIENT_NONE;
      current_job        <= JOB_NONE;
      current_grant      <= GRANT_NONE;
      wait_client        <= 1'b0;
      wait_job           <= 1'b0;
      output_open        <= 1'b0;
      output_grant       <= GRANT_NONE;
      fseq_fring_release <= 1'b0;
    end else begin
      fseq_fring_release <= output_done;
      if (output_done) begin
        output_open  <= 1'b0;
        output_grant <= GRANT_NONE;
      end
      case (state)
        ST_IDLE: begin
          if (frame_fire) begin
            index <= list_base(fring_fseq_frame.mode.carrier, fring_fseq_frame.two_iter);
            state <= ST_ISSUE;
          end
        end

        // A cleared enable lets the open step finish and starts no new one
        ST_ISSUE: begin
          if (!cfg_rx.rx_enable) begin
            state <= ST_RELEASE;
          end else if (issue_held) begin
            state <= ST_ISSUE;
          end else if (entry.last) begin
            output_open    <= 1'b1;
            output_grant   <= entry.grant;
            current_client <= CLIENT_NONE;
            current_job    <= JOB_NONE;
            current_grant  <= GRANT_NONE;
            state          <= ST_IDLE;
          end else begin
            current_client <= entry.client;
            current_job    <= entry.job;
            current_grant  <= entry.grant;
            wait_client    <= (entry.client != CLIENT_NONE);
            wait_job       <= (entry.job != JOB_NONE);
            state          <= ST_WAIT;
          end
        end

        ST_WAIT: begin
          if (client_done) begin
            wait_client <= 1'b0;
          end
          if (job_done) begin
            wait_job <= 1'b0;
          end
          if (step_complete) begin
            wait_client <= 1'b0;
            wait_job    <= 1'b0;
            index       <= index + 1'b1;
            state       <= ST_ISSUE;
          end
        end

        // Releases stay in frame order and one cycle apart
        default: begin
          if (!output_open && !fseq_fring_release) begin
            fseq_fring_release <= 1'b1;
            current_client     <= CLIENT_NONE;
            current_job        <= JOB_NONE;
            current_grant      <= GRANT_NONE;
            state              <= ST_IDLE;
          end
        end
      endcase
    end
  end

  assign fseq_idle = (state == ST_IDLE) && !output_open;

  // The lists follow the mode tagged on the frame, never the bus
  logic unused_cfg;

  assign unused_cfg = ^{cfg_rx.auto_mode, cfg_rx.hdr_auto, cfg_rx.hdr_forced, cfg_rx.two_iter,
                        cfg_rx.mode};

  // Frame held for the clients
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fseq_all_frame <= '0;
    end else if (frame_fire) begin
      fseq_all_frame <= fring_fseq_frame;
    end
  end

  // ==========================================================================
  // Step and job pulses
  // ==========================================================================
  logic issue;

  assign issue = (state == ST_ISSUE) && cfg_rx.rx_enable && !issue_held;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fseq_chest_step_valid <= 1'b0;
      fseq_hdrrm_step_valid <= 1'b0;
      fseq_eq_step_valid    <= 1'b0;
      fseq_chest_step       <= CH_STEP_CORR;
      fseq_hdrrm_step       <= HR_STEP_BODY_LOAD;
      fseq_eq_step          <= EQ_STEP_H_READ;
      job_valid             <= 1'b0;
      job_op                <= XF_OP_FWD;
      job_load              <= 1'b0;
    end else begin
      fseq_chest_step_valid <= issue && (entry.client == CLIENT_CHEST);
      fseq_hdrrm_step_valid <= issue && (entry.client == CLIENT_HDRRM);
      fseq_eq_step_valid    <= issue && (entry.client == CLIENT_EQ);
      job_valid             <= issue && (entry.job != JOB_NONE);
      if (issue) begin
        fseq_chest_step <= dld_ch_step_e'(entry.step);
        fseq_hdrrm_step <= dld_hr_step_e'(entry.step);
        fseq_eq_step    <= dld_eq_step_e'(entry.step);
        job_load        <= (entry.job == JOB_FWD);
        case (entry.job)
          JOB_INV: job_op <= XF_OP_INV;
          JOB_RMW: job_op <= XF_OP_RMW;
          default: job_op <= XF_OP_FWD;
        endcase
      end
    end
  end

  // Load source and read grant follow the open step
  assign load_source = (current_job == JOB_FWD) ? current_client : CLIENT_NONE;
  assign read_grant  = output_open ? output_grant : current_grant;

endmodule
