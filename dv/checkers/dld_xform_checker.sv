// ============================================================================
// dld_xform_checker.sv : sequencer and client port assertions
// ============================================================================

module dld_xform_checker
  import dld_pkg::*;
  import dld_xform_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input dld_cfg_rx_t     cfg_rx,
    input logic            fring_fseq_frame_valid,
    input logic            fseq_fring_frame_ready,
    input dld_ring_frame_t fring_fseq_frame,
    input logic            fseq_fring_release,
    input logic            fseq_chest_step_valid,
    input logic            fseq_hdrrm_step_valid,
    input logic            fseq_eq_step_valid,
    input logic            chest_fseq_done,
    input logic            hdrrm_fseq_done,
    input logic            eq_fseq_done,
    input logic            chest_xf_load_valid,
    input logic            xf_chest_load_ready,
    input dld_xf_load_t    chest_xf_load_data,
    input logic            hdrrm_xf_load_valid,
    input logic            xf_hdrrm_load_ready,
    input dld_xf_load_t    hdrrm_xf_load_data,
    input dld_xf_client_e  load_source,
    input logic            step_open,
    input dld_xf_client_e  step_client,
    input logic            output_open
);

  int unsigned fail_count;
  int unsigned chest_words;
  int unsigned hdrrm_words;

  initial fail_count = 0;

  // Words per load, for the last flag
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      chest_words <= 0;
      hdrrm_words <= 0;
    end else if (!cfg_rx.rx_enable) begin
      // An abandoned load starts over
      chest_words <= 0;
      hdrrm_words <= 0;
    end else begin
      if (chest_xf_load_valid && xf_chest_load_ready) begin
        chest_words <= chest_xf_load_data.last ? 0 : chest_words + 1;
      end
      if (hdrrm_xf_load_valid && xf_hdrrm_load_ready) begin
        hdrrm_words <= hdrrm_xf_load_data.last ? 0 : hdrrm_words + 1;
      end
    end
  end

`ifdef DLD_IMMEDIATE_CHECKS
  // ==========================================================================
  // Clocked immediate form
  // ==========================================================================
  // The compiled simulator runs concurrent assertions only in its slower form,
  // so long runs build these checks of the same properties instead. The
  // pending flags hold the antecedent of a next-cycle property, and the past
  // values are kept through reset as $past keeps them.
  logic            frame_wait;
  dld_ring_frame_t frame_before;
  logic            release_before;
  logic            step_before;
  logic            enable_past;
  logic            output_open_past;
  logic            any_step;

  assign any_step = fseq_chest_step_valid || fseq_hdrrm_step_valid || fseq_eq_step_valid;

  always @(posedge clk) begin
    enable_past      <= cfg_rx.rx_enable;
    output_open_past <= output_open;
    frame_before     <= fring_fseq_frame;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      frame_wait     <= 1'b0;
      release_before <= 1'b0;
      step_before    <= 1'b0;
    end else begin
      frame_wait     <= fring_fseq_frame_valid && !fseq_fring_frame_ready;
      release_before <= fseq_fring_release;
      step_before    <= any_step;

      // Frame ring handshake
      frame_held :
      assert (!frame_wait || (fring_fseq_frame_valid && fring_fseq_frame == frame_before))
      else begin
        fail_count++;
        $error("%m failed");
      end

      frame_taken_only_enabled :
      assert (!fseq_fring_frame_ready || cfg_rx.rx_enable)
      else begin
        fail_count++;
        $error("%m failed");
      end

      release_one_cycle :
      assert (!release_before || !fseq_fring_release)
      else begin
        fail_count++;
        $error("%m failed");
      end

      // Steps
      one_step_at_a_time :
      assert ($onehot0({fseq_chest_step_valid, fseq_hdrrm_step_valid, fseq_eq_step_valid}))
      else begin
        fail_count++;
        $error("%m failed");
      end

      no_step_when_disabled :
      assert (!any_step || enable_past)
      else begin
        fail_count++;
        $error("%m failed");
      end

      step_pulse_one_cycle :
      assert (!step_before || !any_step)
      else begin
        fail_count++;
        $error("%m failed");
      end

      chest_done_for_open_step :
      assert (!chest_fseq_done || (step_open && step_client == CLIENT_CHEST))
      else begin
        fail_count++;
        $error("%m failed");
      end

      hdrrm_done_for_open_step :
      assert (!hdrrm_fseq_done || (step_open && step_client == CLIENT_HDRRM))
      else begin
        fail_count++;
        $error("%m failed");
      end

      eq_done_for_open_step :
      assert (!eq_fseq_done || (step_open && step_client == CLIENT_EQ) || output_open)
      else begin
        fail_count++;
        $error("%m failed");
      end

      no_step_beside_readout :
      assert (!(output_open && output_open_past) || (!fseq_eq_step_valid && !fseq_hdrrm_step_valid))
      else begin
        fail_count++;
        $error("%m failed");
      end

      // Load ports
      chest_ready_when_selected :
      assert (!xf_chest_load_ready || load_source == CLIENT_CHEST)
      else begin
        fail_count++;
        $error("%m failed");
      end

      hdrrm_ready_when_selected :
      assert (!xf_hdrrm_load_ready || load_source == CLIENT_HDRRM)
      else begin
        fail_count++;
        $error("%m failed");
      end

      chest_last_on_final_word :
      assert (!(chest_xf_load_valid && xf_chest_load_ready)
              || chest_xf_load_data.last == (chest_words == BODY_LEN - 1))
      else begin
        fail_count++;
        $error("%m failed");
      end

      hdrrm_last_on_final_word :
      assert (!(hdrrm_xf_load_valid && xf_hdrrm_load_ready)
              || hdrrm_xf_load_data.last == (hdrrm_words == BODY_LEN - 1))
      else begin
        fail_count++;
        $error("%m failed");
      end
    end
  end

`else
  // ==========================================================================
  // Frame ring handshake
  // ==========================================================================
  frame_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      fring_fseq_frame_valid && !fseq_fring_frame_ready
      |=> fring_fseq_frame_valid && $stable(
      fring_fseq_frame
  ))
  else begin
    fail_count++;
    $error("%m failed");
  end

  frame_taken_only_enabled :
  assert property (@(posedge clk) disable iff (!rst_n) fseq_fring_frame_ready |-> cfg_rx.rx_enable)
  else begin
    fail_count++;
    $error("%m failed");
  end

  release_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) fseq_fring_release |=> !fseq_fring_release)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // ==========================================================================
  // Steps
  // ==========================================================================
  one_step_at_a_time :
  assert property (@(posedge clk) disable iff (!rst_n) $onehot0(
      {fseq_chest_step_valid, fseq_hdrrm_step_valid, fseq_eq_step_valid}
  ))
  else begin
    fail_count++;
    $error("%m failed");
  end

  no_step_when_disabled :
  assert property (@(posedge clk) disable iff (!rst_n)
      fseq_chest_step_valid || fseq_hdrrm_step_valid || fseq_eq_step_valid
      |-> $past(
      cfg_rx.rx_enable
  ))
  else begin
    fail_count++;
    $error("%m failed");
  end

  step_pulse_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      fseq_chest_step_valid || fseq_hdrrm_step_valid || fseq_eq_step_valid
      |=> !(fseq_chest_step_valid || fseq_hdrrm_step_valid || fseq_eq_step_valid))
  else begin
    fail_count++;
    $error("%m failed");
  end

  chest_done_for_open_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      chest_fseq_done |-> step_open && step_client == CLIENT_CHEST)
  else begin
    fail_count++;
    $error("%m failed");
  end

  hdrrm_done_for_open_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdrrm_fseq_done |-> step_open && step_client == CLIENT_HDRRM)
  else begin
    fail_count++;
    $error("%m failed");
  end

  eq_done_for_open_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      eq_fseq_done |-> (step_open && step_client == CLIENT_EQ) || output_open)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // Only chest works beside an open readout
  no_step_beside_readout :
  assert property (@(posedge clk) disable iff (!rst_n)
      output_open && $past(output_open) |-> !fseq_eq_step_valid && !fseq_hdrrm_step_valid)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // ==========================================================================
  // Load ports
  // ==========================================================================
  chest_ready_when_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      xf_chest_load_ready |-> load_source == CLIENT_CHEST)
  else begin
    fail_count++;
    $error("%m failed");
  end

  hdrrm_ready_when_selected :
  assert property (@(posedge clk) disable iff (!rst_n)
      xf_hdrrm_load_ready |-> load_source == CLIENT_HDRRM)
  else begin
    fail_count++;
    $error("%m failed");
  end

  chest_last_on_final_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      chest_xf_load_valid && xf_chest_load_ready
      |-> chest_xf_load_data.last == (chest_words == BODY_LEN - 1))
  else begin
    fail_count++;
    $error("%m failed");
  end

  hdrrm_last_on_final_word :
  assert property (@(posedge clk) disable iff (!rst_n)
      hdrrm_xf_load_valid && xf_hdrrm_load_ready
      |-> hdrrm_xf_load_data.last == (hdrrm_words == BODY_LEN - 1))
  else begin
    fail_count++;
    $error("%m failed");
  end

`endif

endmodule
