// ============================================================================
// dld_xform_engine_checker.sv : transform engine assertions
// ============================================================================

module dld_xform_engine_checker
  import dld_pkg::*;
  import dld_xform_pkg::*;
(
    input logic           clk,
    input logic           rst_n,
    input logic           job_valid,
    input logic           job_done,
    input logic           engine_idle,
    input dld_exp_t       result_exp,
    input logic           load_abort,
    input logic           load_valid,
    input logic           load_ready,
    input dld_xf_load_t   load_data,
    input logic           rd_en,
    input logic           rmw_out_valid,
    input logic           rmw_out_ready,
    input dld_xf_rmw_t    rmw_out_data,
    input logic           rmw_in_valid,
    input logic           rmw_in_ready,
    input dld_xf_rmw_t    rmw_in_data,
    input logic           rmw_mode,
    input logic           rmw_pending,
    input logic           rmw_push_ready,
    input logic           rmw_write,
    input dld_body_addr_t rmw_wr_addr,
    input dld_body_addr_t rmw_rd_addr
);

  // The testbench reads this count, because the simulator reports a failed
  // assertion only in its log under cocotb
  int unsigned fail_count;

  initial fail_count = 0;

`ifdef DLD_IMMEDIATE_CHECKS
  // ==========================================================================
  // Clocked immediate form
  // ==========================================================================
  // The compiled simulator runs concurrent assertions only in its slower form,
  // so long runs build these checks of the same properties instead. The
  // pending flags hold the antecedent of a next-cycle property.
  logic         done_before;
  logic         idle_before;
  logic         load_wait;
  logic         rmw_out_wait;
  logic         rmw_in_wait;
  dld_exp_t     exp_before;
  dld_xf_load_t load_before;
  dld_xf_rmw_t  rmw_out_before;
  dld_xf_rmw_t  rmw_in_before;

  always @(posedge clk) begin
    exp_before     <= result_exp;
    load_before    <= load_data;
    rmw_out_before <= rmw_out_data;
    rmw_in_before  <= rmw_in_data;
  end

  always @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      done_before  <= 1'b0;
      idle_before  <= 1'b0;
      load_wait    <= 1'b0;
      rmw_out_wait <= 1'b0;
      rmw_in_wait  <= 1'b0;
    end else begin
      done_before  <= job_done;
      idle_before  <= engine_idle && !job_valid;
      load_wait    <= load_valid && !load_ready;
      rmw_out_wait <= rmw_out_valid && !rmw_out_ready;
      rmw_in_wait  <= rmw_in_valid && !rmw_in_ready;

      // Jobs and read port
      job_only_when_idle :
      assert (!job_valid || engine_idle)
      else begin
        fail_count++;
        $error("%m failed");
      end

      job_done_one_cycle :
      assert (!done_before || !job_done)
      else begin
        fail_count++;
        $error("%m failed");
      end

      read_between_jobs :
      assert (!rd_en || (engine_idle && !job_valid))
      else begin
        fail_count++;
        $error("%m failed");
      end

      exponent_held_when_idle :
      assert (!idle_before || result_exp == exp_before)
      else begin
        fail_count++;
        $error("%m failed");
      end

      // Streams
      load_held :
      assert (!load_wait || load_abort || (load_valid && load_data == load_before))
      else begin
        fail_count++;
        $error("%m failed");
      end

      rmw_out_held :
      assert (!rmw_out_wait || (rmw_out_valid && rmw_out_data == rmw_out_before))
      else begin
        fail_count++;
        $error("%m failed");
      end

      rmw_in_held :
      assert (!rmw_in_wait || (rmw_in_valid && rmw_in_data == rmw_in_before))
      else begin
        fail_count++;
        $error("%m failed");
      end

      rmw_in_only_in_pass :
      assert (!rmw_in_valid || rmw_mode)
      else begin
        fail_count++;
        $error("%m failed");
      end

      // Read-modify-write FIFO and ordering
      rmw_fifo_no_overflow :
      assert (!rmw_pending || rmw_push_ready)
      else begin
        fail_count++;
        $error("%m failed");
      end

      rmw_write_in_place :
      assert (!rmw_write || ((rmw_in_data.addr == rmw_wr_addr)
              && (rmw_in_data.last == (rmw_wr_addr == BODY_ADDR_W'(BODY_LEN - 1)))))
      else begin
        fail_count++;
        $error("%m failed");
      end

      rmw_write_after_read :
      assert (!rmw_write || rmw_wr_addr < rmw_rd_addr)
      else begin
        fail_count++;
        $error("%m failed");
      end
    end
  end

`else
  // ==========================================================================
  // Jobs and read port
  // ==========================================================================
  job_only_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) job_valid |-> engine_idle)
  else begin
    fail_count++;
    $error("%m failed");
  end

  job_done_one_cycle :
  assert property (@(posedge clk) disable iff (!rst_n) job_done |=> !job_done)
  else begin
    fail_count++;
    $error("%m failed");
  end

  read_between_jobs :
  assert property (@(posedge clk) disable iff (!rst_n) rd_en |-> engine_idle && !job_valid)
  else begin
    fail_count++;
    $error("%m failed");
  end

  exponent_held_when_idle :
  assert property (@(posedge clk) disable iff (!rst_n) engine_idle && !job_valid |=> $stable(
      result_exp
  ))
  else begin
    fail_count++;
    $error("%m failed");
  end

  // ==========================================================================
  // Streams
  // ==========================================================================
  load_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      load_valid && !load_ready |=> load_abort || (load_valid && $stable(
      load_data
  )))
  else begin
    fail_count++;
    $error("%m failed");
  end

  rmw_out_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_out_valid && !rmw_out_ready |=> rmw_out_valid && $stable(
      rmw_out_data
  ))
  else begin
    fail_count++;
    $error("%m failed");
  end

  rmw_in_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_in_valid && !rmw_in_ready |=> rmw_in_valid && $stable(
      rmw_in_data
  ))
  else begin
    fail_count++;
    $error("%m failed");
  end

  rmw_in_only_in_pass :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_in_valid |-> rmw_mode)
  else begin
    fail_count++;
    $error("%m failed");
  end

  // ==========================================================================
  // Read-modify-write FIFO and ordering
  // ==========================================================================
  rmw_fifo_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_pending |-> rmw_push_ready)
  else begin
    fail_count++;
    $error("%m failed");
  end

  rmw_write_in_place :
  assert property (@(posedge clk) disable iff (!rst_n)
      rmw_write |-> (rmw_in_data.addr == rmw_wr_addr)
          && (rmw_in_data.last == (rmw_wr_addr == BODY_ADDR_W'(BODY_LEN - 1))))
  else begin
    fail_count++;
    $error("%m failed");
  end

  rmw_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n) rmw_write |-> rmw_wr_addr < rmw_rd_addr)
  else begin
    fail_count++;
    $error("%m failed");
  end

`endif

endmodule
