// ============================================================================
// dld_fe_cdc.sv : tuner-to-core sample FIFO with joint reset
// ============================================================================

module dld_fe_cdc
  import dld_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input logic        adc_clk,
    input logic        adc_rst_n,
    input logic        adc_valid,
    input dld_cplx12_t adc_sample,

    output logic        rd_rst_n,
    output logic        out_valid,
    input  logic        out_ready,
    output dld_cplx12_t out_sample,

    output logic evt_overflow,
    output logic evt_sample_gap
);

  localparam int unsigned DEPTH = 16;
  localparam int unsigned IDX_W = 4;
  localparam int unsigned PTR_W = IDX_W + 1;

  typedef logic [PTR_W-1:0] ptr_t;

  function automatic ptr_t bin_to_gray(ptr_t value);
    return value ^ (value >> 1);
  endfunction

  // ==========================================================================
  // Joint resets
  // ==========================================================================
  // Each side is held in reset while either reset is asserted, so both
  // pointers restart from zero together.
  logic wr_rst_n;
  logic joint_rst_n;

  assign joint_rst_n = rst_n && adc_rst_n;

  dld_rst_sync u_wr_rst_sync (
      .clk      (adc_clk),
      .rst_n_in (joint_rst_n),
      .rst_n_out(wr_rst_n)
  );

  dld_rst_sync u_rd_rst_sync (
      .clk      (clk),
      .rst_n_in (joint_rst_n),
      .rst_n_out(rd_rst_n)
  );

  // ==========================================================================
  // Storage
  // ==========================================================================
  dld_cplx12_t mem             [DEPTH];
  ptr_t        wr_bin;
  ptr_t        wr_gray;
  ptr_t        rd_bin;
  ptr_t        rd_gray;
  ptr_t        rd_gray_wsync;
  ptr_t        wr_gray_rsync;
  logic        full;
  logic        empty;
  logic        push;
  logic        overflow_toggle;

  // ==========================================================================
  // Write side (tuner clock)
  // ==========================================================================
  assign full = (wr_gray == {~rd_gray_wsync[PTR_W-1-:2], rd_gray_wsync[PTR_W-3:0]});
  assign push = adc_valid && !full;

  always_ff @(posedge adc_clk) begin
    if (push) begin
      mem[wr_bin[IDX_W-1:0]] <= adc_sample;
    end
  end

  always_ff @(posedge adc_clk or negedge wr_rst_n) begin
    if (!wr_rst_n) begin
      wr_bin          <= '0;
      wr_gray         <= '0;
      overflow_toggle <= 1'b0;
    end else begin
      if (push) begin
        wr_bin  <= wr_bin + ptr_t'(1);
        wr_gray <= bin_to_gray(wr_bin + ptr_t'(1));
      end
      if (adc_valid && full) begin
        overflow_toggle <= !overflow_toggle;
      end
    end
  end

  dld_sync #(
      .WIDTH(PTR_W)
  ) u_rd_ptr_sync (
      .clk  (adc_clk),
      .rst_n(wr_rst_n),
      .d    (rd_gray),
      .q    (rd_gray_wsync)
  );

  // ==========================================================================
  // Read side (core clock)
  // ==========================================================================
  assign empty      = (rd_gray == wr_gray_rsync);
  assign out_valid  = !empty;
  assign out_sample = mem[rd_bin[IDX_W-1:0]];

  always_ff @(posedge clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      rd_bin  <= '0;
      rd_gray <= '0;
    end else if (out_valid && out_ready) begin
      rd_bin  <= rd_bin + ptr_t'(1);
      rd_gray <= bin_to_gray(rd_bin + ptr_t'(1));
    end
  end

  dld_sync #(
      .WIDTH(PTR_W)
  ) u_wr_ptr_sync (
      .clk  (clk),
      .rst_n(rd_rst_n),
      .d    (wr_gray),
      .q    (wr_gray_rsync)
  );

  // ==========================================================================
  // Events toward the core
  // ==========================================================================
  logic overflow_sync;
  logic overflow_seen;

  dld_sync u_overflow_sync (
      .clk  (clk),
      .rst_n(rd_rst_n),
      .d    (overflow_toggle),
      .q    (overflow_sync)
  );

  always_ff @(posedge clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      overflow_seen <= 1'b0;
      evt_overflow  <= 1'b0;
    end else begin
      overflow_seen <= overflow_sync;
      evt_overflow  <= overflow_sync ^ overflow_seen;
    end
  end

  // The restart flag is set asynchronously by the joint reset and cleared one
  // cycle after it ends. Its synchronized copy and edge flop reset to one with
  // the core reset, so only a reset that the core did not take itself (a
  // tuner reset) gives a rising edge and a sample gap.
  logic restart_flag;
  logic restart_sync;
  logic restart_seen;

  always_ff @(posedge clk or negedge rd_rst_n) begin
    if (!rd_rst_n) begin
      restart_flag <= 1'b1;
    end else begin
      restart_flag <= 1'b0;
    end
  end

  dld_sync #(
      .RESET_VALUE(1'b1)
  ) u_restart_sync (
      .clk  (clk),
      .rst_n(rst_n),
      .d    (restart_flag),
      .q    (restart_sync)
  );

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      restart_seen   <= 1'b1;
      evt_sample_gap <= 1'b0;
    end else begin
      restart_seen   <= restart_sync;
      evt_sample_gap <= restart_sync && !restart_seen;
    end
  end

endmodule
