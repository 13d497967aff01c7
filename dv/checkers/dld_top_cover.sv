// ============================================================================
// dld_top_cover.sv : cover point counters of the top-level streams
// ============================================================================

module dld_top_cover
  import dld_pkg::*;
(
    input logic            clk,
    input logic            rst_n,
    input dld_acq_status_t acq_ctrl_status,
    input logic            demap_accept,
    input logic            demap_supported,
    input logic            demap_cw_complete,
    input logic            demap_frame_start,
    input logic            demap_in_codeword,
    input logic            demap_realign,
    input dld_qam_e        demap_cw_qam,
    input dld_rate_e       demap_cw_rate,
    input logic            demap_phase_switch,
    input logic            m_axi_awvalid,
    input logic            m_axi_awready,
    input logic            m_axi_wvalid,
    input logic            m_axi_wready,
    input logic            m_axi_bvalid,
    input logic            m_axi_bready,
    input logic            m_axi_arvalid,
    input logic            m_axi_arready,
    input logic            m_axi_rvalid,
    input logic            m_axi_rready,
    input logic            tdi_wr_open,
    input logic            tdi_rd_open
);

  // The simulator's fast form counts no covergroup, so the same events as
  // the unit cover checkers are counted here and written out at the end of
  // the run, under the covergroup names of the test plan.
  localparam int unsigned QAMS = 5;
  localparam int unsigned RATES = 3;

  // ==========================================================================
  // Events
  // ==========================================================================
  logic cw_end;
  logic straddle;
  logic aw_pause;
  logic w_pause;
  logic b_pause;
  logic ar_pause;
  logic r_pause;

  assign cw_end   = demap_accept && demap_supported && demap_cw_complete;
  assign straddle = demap_accept && demap_frame_start && demap_in_codeword && !demap_realign;
  assign aw_pause = m_axi_awvalid && !m_axi_awready;
  assign w_pause  = m_axi_wvalid && !m_axi_wready;
  assign b_pause  = tdi_wr_open && m_axi_bready && !m_axi_bvalid;
  assign ar_pause = m_axi_arvalid && !m_axi_arready;
  assign r_pause  = tdi_rd_open && m_axi_rready && !m_axi_rvalid;

  // ==========================================================================
  // Counters
  // ==========================================================================
  longint sync_count     [   3];
  longint cw_count       [QAMS] [RATES];
  longint straddle_count;
  longint switch_count;
  longint pause_count    [   5];

  initial begin
    sync_count     = '{default: 0};
    cw_count       = '{default: '{default: 0}};
    straddle_count = 0;
    switch_count   = 0;
    pause_count    = '{default: 0};
  end

  always @(posedge clk) begin
    if (rst_n) begin
      if (acq_ctrl_status.frame_sync && (acq_ctrl_status.hdr_mode <= HDR_PN945)) begin
        sync_count[acq_ctrl_status.hdr_mode] <= sync_count[acq_ctrl_status.hdr_mode] + 1;
      end
      if (cw_end && (int'(demap_cw_qam) < QAMS) && (int'(demap_cw_rate) < RATES)) begin
        cw_count[demap_cw_qam][demap_cw_rate] <= cw_count[demap_cw_qam][demap_cw_rate] + 1;
      end
      if (straddle) begin
        straddle_count <= straddle_count + 1;
      end
      if (demap_phase_switch) begin
        switch_count <= switch_count + 1;
      end
      if (aw_pause) pause_count[0] <= pause_count[0] + 1;
      if (w_pause) pause_count[1] <= pause_count[1] + 1;
      if (b_pause) pause_count[2] <= pause_count[2] + 1;
      if (ar_pause) pause_count[3] <= pause_count[3] + 1;
      if (r_pause) pause_count[4] <= pause_count[4] + 1;
    end
  end

  // ==========================================================================
  // Count file, one line per point
  // ==========================================================================
  // Names are picked by case, because an array of strings makes the
  // simulator step down to its slower form.
  final begin
    string  record_dir;
    string  name;
    string  rate_name;
    integer fd;

    if ($value$plusargs("record_dir=%s", record_dir)) begin
      fd = $fopen($sformatf("%s/cover_counts.tsv", record_dir), "w");
      if (fd == 0) $fatal(1, "cannot open the cover point counts");
      $fdisplay(fd, "point\tcount");

      for (int mode = 0; mode < 3; mode++) begin
        case (mode)
          0:       name = "pn420";
          1:       name = "pn595";
          default: name = "pn945";
        endcase
        $fdisplay(fd, "acq_cover_cg.c_sync.%s\t%0d", name, sync_count[mode]);
      end

      for (int qam = 0; qam < QAMS; qam++) begin
        case (qam)
          0:       name = "qam4nr";
          1:       name = "qam4";
          2:       name = "qam16";
          3:       name = "qam32";
          default: name = "qam64";
        endcase
        for (int rate = 0; rate < RATES; rate++) begin
          case (rate)
            0:       rate_name = "r04";
            1:       rate_name = "r06";
            default: rate_name = "r08";
          endcase
          $fdisplay(fd, "demap_cover_cg.c_cw.%s_x_%s\t%0d", name, rate_name, cw_count[qam][rate]);
        end
      end
      $fdisplay(fd, "demap_cover_cg.c_straddle\t%0d", straddle_count);
      $fdisplay(fd, "demap_cover_cg.c_phase_switch\t%0d", switch_count);

      for (int pause = 0; pause < 5; pause++) begin
        case (pause)
          0:       name = "aw";
          1:       name = "w";
          2:       name = "b";
          3:       name = "ar";
          default: name = "r";
        endcase
        $fdisplay(fd, "tdi_cover_cg.c_%s_pause\t%0d", name, pause_count[pause]);
      end
      $fclose(fd);
    end
  end

endmodule
