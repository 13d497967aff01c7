// ============================================================================
// dld_ctrl.sv : control unit top, registers, tables and counters
// ============================================================================

module dld_ctrl
  import dld_pkg::*;
  import dld_ctrl_pkg::*;
#(
    parameter bit SMALL = 1'b0
) (
    input logic clk,
    input logic rst_n,

    // APB4 slave
    input  logic                  psel,
    input  logic                  penable,
    input  logic                  pwrite,
    input  logic [APB_ADDR_W-1:0] paddr,
    input  logic [APB_DATA_W-1:0] pwdata,
    input  logic [           3:0] pstrb,
    input  logic [           2:0] pprot,
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    // Configuration and tables
    output dld_cfg_t            ctrl_all_cfg,
    output dld_tbl_req_t        ctrl_all_tbl_req,
    input  logic         [31:0] fe_ctrl_tbl_rdata,
    input  logic         [31:0] acq_ctrl_tbl_rdata,
    input  logic         [31:0] eq_ctrl_tbl_rdata,
    input  logic         [31:0] fdi_ctrl_tbl_rdata,
    input  logic         [31:0] demap_ctrl_tbl_rdata,
    input  logic         [31:0] ldpc_ctrl_tbl_rdata,
    input  logic         [31:0] outer_ctrl_tbl_rdata,

    // Events and status
    input dld_fe_evt_t              fe_ctrl_evt,
    input logic              [11:0] fe_ctrl_agc_gain,
    input dld_acq_evt_t             acq_ctrl_evt,
    input dld_acq_status_t          acq_ctrl_status,
    input dld_chest_evt_t           chest_ctrl_evt,
    input dld_chest_status_t        chest_ctrl_status,
    input dld_eq_evt_t              eq_ctrl_evt,
    input dld_eq_status_t           eq_ctrl_status,
    input dld_tdi_evt_t             tdi_ctrl_evt,
    input dld_tdi_status_t          tdi_ctrl_status,
    input dld_demap_evt_t           demap_ctrl_evt,
    input dld_ldpc_evt_t            ldpc_ctrl_evt,
    input dld_ldpc_status_t         ldpc_ctrl_status,
    input dld_outer_evt_t           outer_ctrl_evt,
    input dld_idle_t                all_ctrl_idle,

    // Status outputs
    output logic irq,
    output logic lock,
    output logic ctrl_acq_relock
);

  logic                  apb_reg_access;
  logic                  apb_reg_write;
  logic [REG_WORD_W-1:0] apb_reg_word;
  logic [APB_DATA_W-1:0] apb_reg_wdata;
  logic [           3:0] apb_reg_strb;
  logic                  regs_apb_hit;
  logic                  regs_apb_refuse;
  logic [APB_DATA_W-1:0] regs_apb_rdata;
  logic                  stats_apb_hit;
  logic [APB_DATA_W-1:0] stats_apb_rdata;
  logic                  regs_tbl_open;
  logic                  regs_stats_cnt_clear;
  logic [           3:0] regs_stats_relock_frames;
  logic [          15:0] stats_regs_mer;
  logic                  apb_stats_error;
  logic [          31:0] all_ctrl_tbl_rdata;

  // Protection attributes are accepted and not checked
  logic                  unused_pprot;

  assign unused_pprot = ^pprot;

  // Units drive zero except on their own read returns
  assign all_ctrl_tbl_rdata = fe_ctrl_tbl_rdata | acq_ctrl_tbl_rdata | eq_ctrl_tbl_rdata |
                              fdi_ctrl_tbl_rdata | demap_ctrl_tbl_rdata |
                              ldpc_ctrl_tbl_rdata | outer_ctrl_tbl_rdata;

  // ==========================================================================
  // APB slave
  // ==========================================================================
  dld_ctrl_apb #(
      .SMALL(SMALL)
  ) u_apb (
      .clk               (clk),
      .rst_n             (rst_n),
      .psel              (psel),
      .penable           (penable),
      .pwrite            (pwrite),
      .paddr             (paddr),
      .pwdata            (pwdata),
      .pstrb             (pstrb),
      .pready            (pready),
      .prdata            (prdata),
      .pslverr           (pslverr),
      .apb_reg_access    (apb_reg_access),
      .apb_reg_write     (apb_reg_write),
      .apb_reg_word      (apb_reg_word),
      .apb_reg_wdata     (apb_reg_wdata),
      .apb_reg_strb      (apb_reg_strb),
      .reg_apb_hit       (regs_apb_hit || stats_apb_hit),
      .reg_apb_refuse    (regs_apb_refuse),
      .reg_apb_rdata     (regs_apb_rdata | stats_apb_rdata),
      .tbl_open          (regs_tbl_open),
      .ctrl_all_tbl_req  (ctrl_all_tbl_req),
      .all_ctrl_tbl_rdata(all_ctrl_tbl_rdata),
      .apb_stats_error   (apb_stats_error)
  );

  // ==========================================================================
  // Configuration and status registers
  // ==========================================================================
  dld_ctrl_regs #(
      .SMALL(SMALL)
  ) u_regs (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_reg_access          (apb_reg_access),
      .apb_reg_write           (apb_reg_write),
      .apb_reg_word            (apb_reg_word),
      .apb_reg_wdata           (apb_reg_wdata),
      .apb_reg_strb            (apb_reg_strb),
      .regs_apb_hit            (regs_apb_hit),
      .regs_apb_refuse         (regs_apb_refuse),
      .regs_apb_rdata          (regs_apb_rdata),
      .acq_frame_start         (acq_ctrl_evt.frame_start),
      .acq_ctrl_status         (acq_ctrl_status),
      .chest_ctrl_status       (chest_ctrl_status),
      .eq_ctrl_status          (eq_ctrl_status),
      .tdi_ctrl_status         (tdi_ctrl_status),
      .ldpc_ctrl_status        (ldpc_ctrl_status),
      .fe_ctrl_agc_gain        (fe_ctrl_agc_gain),
      .all_ctrl_idle           (all_ctrl_idle),
      .stats_regs_lock         (lock),
      .stats_regs_mer          (stats_regs_mer),
      .ctrl_all_cfg            (ctrl_all_cfg),
      .regs_tbl_open           (regs_tbl_open),
      .regs_stats_cnt_clear    (regs_stats_cnt_clear),
      .regs_stats_relock_frames(regs_stats_relock_frames)
  );

  // ==========================================================================
  // Counters, interrupt and lock
  // ==========================================================================
  dld_ctrl_stats u_stats (
      .clk                     (clk),
      .rst_n                   (rst_n),
      .apb_reg_access          (apb_reg_access),
      .apb_reg_write           (apb_reg_write),
      .apb_reg_word            (apb_reg_word),
      .apb_reg_wdata           (apb_reg_wdata),
      .apb_reg_strb            (apb_reg_strb),
      .stats_apb_hit           (stats_apb_hit),
      .stats_apb_rdata         (stats_apb_rdata),
      .regs_stats_cnt_clear    (regs_stats_cnt_clear),
      .apb_stats_error         (apb_stats_error),
      .regs_stats_relock_frames(regs_stats_relock_frames),
      .stats_regs_mer          (stats_regs_mer),
      .fe_ctrl_evt             (fe_ctrl_evt),
      .acq_ctrl_evt            (acq_ctrl_evt),
      .acq_ctrl_status         (acq_ctrl_status),
      .chest_ctrl_evt          (chest_ctrl_evt),
      .eq_ctrl_evt             (eq_ctrl_evt),
      .eq_ctrl_status          (eq_ctrl_status),
      .tdi_ctrl_evt            (tdi_ctrl_evt),
      .demap_ctrl_evt          (demap_ctrl_evt),
      .ldpc_ctrl_evt           (ldpc_ctrl_evt),
      .outer_ctrl_evt          (outer_ctrl_evt),
      .irq                     (irq),
      .lock                    (lock),
      .ctrl_acq_relock         (ctrl_acq_relock)
  );

endmodule
