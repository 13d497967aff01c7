// ============================================================================
// dld_acq_checker.sv : acquisition stream and state assertions
// ============================================================================

module dld_acq_checker
  import dld_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input logic            enable,
    input logic            acq_ring_valid,
    input dld_acq_ring_t   acq_ring_data,
    input dld_acq_evt_t    acq_ctrl_evt,
    input dld_acq_status_t acq_ctrl_status,
    input logic            sym_drop,
    input logic            corr_busy,
    input logic            ref_load,
    input dld_fe_evt_t     fe_acq_evt,
    input logic            timing_sign_used,
    input logic            timing_sign_match
);

  // Failures are counted so that the testbench can fail the test on them
  int unsigned failures = 0;

`ifdef DLD_IMMEDIATE_CHECKS
  // ==========================================================================
  // Clocked immediate form
  // ==========================================================================
  // The compiled simulator runs concurrent assertions only in its slower form,
  // so long runs build these checks of the same properties instead. A loss
  // event waits one cycle in loss_pending for its frame mark.
  logic loss_pending;

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      loss_pending <= 1'b0;
    end else begin
      loss_pending <= enable && (fe_acq_evt.fifo_overflow || fe_acq_evt.sample_gap);

      ring_only_when_enabled :
      assert (!acq_ring_valid || enable)
      else begin
        failures++;
        $error("ring_only_when_enabled");
      end

      frame_start_with_header :
      assert (!acq_ctrl_evt.frame_start || (acq_ring_valid && acq_ring_data.tag.hdr_start))
      else begin
        failures++;
        $error("frame_start_with_header");
      end

      no_symbol_drop :
      assert (!sym_drop)
      else begin
        failures++;
        $error("no_symbol_drop");
      end

      timing_sign_copy :
      assert (!timing_sign_used || timing_sign_match)
      else begin
        failures++;
        $error("timing_sign_copy");
      end

      reference_load_idle :
      assert (!ref_load || !corr_busy)
      else begin
        failures++;
        $error("reference_load_idle");
      end

      sync_implies_signal :
      assert (!acq_ctrl_status.frame_sync || acq_ctrl_status.signal_lock)
      else begin
        failures++;
        $error("sync_implies_signal");
      end

      events_exclusive :
      assert (!(acq_ctrl_evt.sync_found && acq_ctrl_evt.sync_lost))
      else begin
        failures++;
        $error("events_exclusive");
      end

      front_end_loss_marks_frame :
      assert (!loss_pending || !enable || acq_ctrl_evt.frame_lost)
      else begin
        failures++;
        $error("front_end_loss_marks_frame");
      end
    end
  end

`else
  ring_only_when_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) acq_ring_valid |-> enable)
  else begin
    failures++;
    $error("ring_only_when_enabled");
  end

  frame_start_with_header :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_ctrl_evt.frame_start |-> acq_ring_valid && acq_ring_data.tag.hdr_start)
  else begin
    failures++;
    $error("frame_start_with_header");
  end

  // A symbol never waits long enough to overflow the input queue
  no_symbol_drop :
  assert property (@(posedge clk) disable iff (!rst_n) !sym_drop)
  else begin
    failures++;
    $error("no_symbol_drop");
  end

  // The timing loop's copy of its error's sign equals the sign wherever the
  // frame magnitude sum takes it
  timing_sign_copy :
  assert property (@(posedge clk) disable iff (!rst_n) timing_sign_used |-> timing_sign_match)
  else begin
    failures++;
    $error("timing_sign_copy");
  end

  reference_load_idle :
  assert property (@(posedge clk) disable iff (!rst_n) ref_load |-> !corr_busy)
  else begin
    failures++;
    $error("reference_load_idle");
  end

  sync_implies_signal :
  assert property (@(posedge clk) disable iff (!rst_n)
    acq_ctrl_status.frame_sync |-> acq_ctrl_status.signal_lock)
  else begin
    failures++;
    $error("sync_implies_signal");
  end

  events_exclusive :
  assert property (@(posedge clk) disable iff (!rst_n)
    !(acq_ctrl_evt.sync_found && acq_ctrl_evt.sync_lost))
  else begin
    failures++;
    $error("events_exclusive");
  end

  front_end_loss_marks_frame :
  assert property (@(posedge clk) disable iff (!rst_n)
    enable && (fe_acq_evt.fifo_overflow || fe_acq_evt.sample_gap) |=>
      !enable || acq_ctrl_evt.frame_lost)
  else begin
    failures++;
    $error("front_end_loss_marks_frame");
  end

`endif

endmodule
