// ============================================================================
// tb_eq_fdi.sv : equalizer and deinterleaver with an engine buffer model
// ============================================================================

module tb_eq_fdi
  import dld_pkg::*;
(
    input  logic                          clk,
    input  logic                          rst_n,
    input  dld_cfg_rx_t                   cfg_rx,
    input  dld_cfg_eq_t                   cfg_eq,
    input  dld_tbl_req_t                  tbl_req,
    output logic         [TBL_DATA_W-1:0] eq_ctrl_tbl_rdata,
    output logic         [TBL_DATA_W-1:0] fdi_ctrl_tbl_rdata,

    // Engine buffer load and job exponent
    input logic           load_en,
    input dld_body_addr_t load_addr,
    input dld_cplx16_t    load_data,
    input dld_exp_t       result_exp,

    // Sequencer
    input  logic                   step_valid,
    input  dld_eq_step_e           step,
    input  dld_ring_frame_t        frame,
    output logic                   eq_fseq_done,
    input  logic            [15:0] noise_var,

    // Engine read-modify-write stream
    input  logic        xf_eq_rmw_valid,
    output logic        eq_xf_rmw_ready,
    input  dld_xf_rmw_t xf_eq_rmw_data,
    output logic        eq_xf_rmw_valid,
    input  logic        xf_eq_rmw_ready,
    output dld_xf_rmw_t eq_xf_rmw_data,

    // Output toward tdi
    output logic        fdi_tdi_valid,
    input  logic        tdi_fdi_ready,
    output dld_eq_tdi_t fdi_tdi_data,

    // Engine reads seen by the testbench
    output logic           fdi_xf_rd_en,
    output dld_body_addr_t fdi_xf_rd_addr,

    output dld_eq_evt_t    eq_ctrl_evt,
    output dld_eq_status_t eq_ctrl_status,
    output logic           eq_ctrl_idle
);

  // ==========================================================================
  // Engine buffer model
  // ==========================================================================
  dld_cplx16_t    engine_mem    [ BODY_LEN];
  logic           eq_xf_rd_en;
  dld_body_addr_t eq_xf_rd_addr;
  dld_cplx16_t    read_pipe     [XF_RD_LAT];
  dld_cplx16_t    xf_rd_data;

  always_ff @(posedge clk) begin
    if (load_en) begin
      engine_mem[load_addr] <= load_data;
    end
    read_pipe[0] <= 'x;
    if (eq_xf_rd_en) begin
      read_pipe[0] <= engine_mem[eq_xf_rd_addr];
    end else if (fdi_xf_rd_en) begin
      read_pipe[0] <= engine_mem[fdi_xf_rd_addr];
    end
    for (int s = 1; s < XF_RD_LAT; s++) begin
      read_pipe[s] <= read_pipe[s-1];
    end
  end

  assign xf_rd_data = read_pipe[XF_RD_LAT-1];

  // ==========================================================================
  // Frame tag
  // ==========================================================================
  // The testbench drives each frame's mode on cfg_rx. The units get it in the
  // frame tag only, with the bus fields cleared.
  dld_ring_frame_t frame_tagged;
  dld_cfg_rx_t     cfg_units;

  always_comb begin
    frame_tagged          = frame;
    frame_tagged.mode     = cfg_rx.mode;
    frame_tagged.two_iter = cfg_rx.two_iter;
    cfg_units             = cfg_rx;
    cfg_units.mode        = '0;
    cfg_units.two_iter    = 1'b0;
  end

  // ==========================================================================
  // Units under test
  // ==========================================================================
  logic           eq_fdi_pos_rd_en;
  dld_body_addr_t eq_fdi_pos_rd_carrier;
  dld_body_addr_t fdi_eq_pos;
  logic           fdi_eq_valid;
  dld_body_addr_t fdi_eq_carrier;
  logic           fdi_eq_last;
  logic           eq_fdi_valid;
  logic           fdi_eq_ready;
  dld_sym_t       eq_fdi_sym;
  dld_data_mode_t eq_fdi_mode;
  logic           eq_fdi_disc;

  dld_eq #(
      .SMALL(1'b0)
  ) u_eq (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_rx               (cfg_units),
      .cfg_eq               (cfg_eq),
      .tbl_req              (tbl_req),
      .eq_ctrl_tbl_rdata    (eq_ctrl_tbl_rdata),
      .fseq_eq_step_valid   (step_valid),
      .fseq_eq_step         (step),
      .fseq_eq_frame        (frame_tagged),
      .eq_fseq_done         (eq_fseq_done),
      .eq_xf_rd_en          (eq_xf_rd_en),
      .eq_xf_rd_addr        (eq_xf_rd_addr),
      .xf_eq_rd_data        (xf_rd_data),
      .xf_eq_result_exp     (result_exp),
      .xf_eq_rmw_valid      (xf_eq_rmw_valid),
      .eq_xf_rmw_ready      (eq_xf_rmw_ready),
      .xf_eq_rmw_data       (xf_eq_rmw_data),
      .eq_xf_rmw_valid      (eq_xf_rmw_valid),
      .xf_eq_rmw_ready      (xf_eq_rmw_ready),
      .eq_xf_rmw_data       (eq_xf_rmw_data),
      .chest_eq_noise_var   (noise_var),
      .eq_fdi_pos_rd_en     (eq_fdi_pos_rd_en),
      .eq_fdi_pos_rd_carrier(eq_fdi_pos_rd_carrier),
      .fdi_eq_pos           (fdi_eq_pos),
      .fdi_eq_valid         (fdi_eq_valid),
      .fdi_eq_carrier       (fdi_eq_carrier),
      .fdi_eq_last          (fdi_eq_last),
      .eq_fdi_valid         (eq_fdi_valid),
      .fdi_eq_ready         (fdi_eq_ready),
      .eq_fdi_sym           (eq_fdi_sym),
      .eq_fdi_mode          (eq_fdi_mode),
      .eq_fdi_disc          (eq_fdi_disc),
      .eq_ctrl_evt          (eq_ctrl_evt),
      .eq_ctrl_status       (eq_ctrl_status),
      .eq_ctrl_idle         (eq_ctrl_idle)
  );

  dld_fdi u_fdi (
      .clk                  (clk),
      .rst_n                (rst_n),
      .cfg_rx               (cfg_units),
      .tbl_req              (tbl_req),
      .fdi_ctrl_tbl_rdata   (fdi_ctrl_tbl_rdata),
      .fseq_fdi_step_valid  (step_valid),
      .fseq_fdi_step        (step),
      .fseq_fdi_frame       (frame_tagged),
      .fdi_xf_rd_en         (fdi_xf_rd_en),
      .fdi_xf_rd_addr       (fdi_xf_rd_addr),
      .eq_fdi_pos_rd_en     (eq_fdi_pos_rd_en),
      .eq_fdi_pos_rd_carrier(eq_fdi_pos_rd_carrier),
      .fdi_eq_pos           (fdi_eq_pos),
      .fdi_eq_valid         (fdi_eq_valid),
      .fdi_eq_carrier       (fdi_eq_carrier),
      .fdi_eq_last          (fdi_eq_last),
      .eq_fdi_valid         (eq_fdi_valid),
      .fdi_eq_ready         (fdi_eq_ready),
      .eq_fdi_sym           (eq_fdi_sym),
      .eq_fdi_mode          (eq_fdi_mode),
      .eq_fdi_disc          (eq_fdi_disc),
      .fdi_tdi_valid        (fdi_tdi_valid),
      .tdi_fdi_ready        (tdi_fdi_ready),
      .fdi_tdi_data         (fdi_tdi_data)
  );

endmodule
