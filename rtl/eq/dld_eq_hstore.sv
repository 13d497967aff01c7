// ============================================================================
// dld_eq_hstore.sv : H read sweeps and the carrier-indexed H store
// ============================================================================

module dld_eq_hstore
  import dld_pkg::*;
#(
    localparam int unsigned H_W    = 12,
    localparam int unsigned HEXP_W = EXP_W + 1
) (
    input logic clk,
    input logic rst_n,

    // H_READ step
    input  logic                     h_read_start,
    output logic                     h_read_active,
    output logic                     h_read_done,
    output logic                     h_read_busy,
    output logic signed [HEXP_W-1:0] h_exp,

    // Engine read port
    output logic           eq_xf_rd_en,
    output dld_body_addr_t eq_xf_rd_addr,
    input  dld_cplx16_t    xf_eq_rd_data,
    input  dld_exp_t       xf_eq_result_exp,

    // Carrier reads of the output step and the passes
    input  logic                   fdi_eq_valid,
    input  dld_body_addr_t         fdi_eq_carrier,
    input  logic                   rmw_active,
    input  logic                   rmw_take,
    input  dld_body_addr_t         rmw_carrier,
    output logic       [2*H_W-1:0] h_ram_rdata
);

  localparam int unsigned K1_MAX = 63;
  localparam int unsigned K2_MAX = 60;

  // ==========================================================================
  // H_READ: engine output order into the carrier-indexed H store
  // ==========================================================================
  // Two sweeps over the engine buffer. The scan sweep finds the peak of the
  // CFR words and the write sweep stores them shifted by the store shift.
  // Physical address 60 k1 + k2 holds carrier k1 + 63 k2, so the carrier
  // index follows from two counters.
  typedef enum logic [1:0] {
    H_IDLE,
    H_SCAN,
    H_WAIT,
    H_WRITE
  } h_phase_e;

  localparam int unsigned H_WAIT_CYCLES = XF_RD_LAT + 2;
  localparam int unsigned H_WAIT_W = $clog2(H_WAIT_CYCLES + 1);
  localparam int unsigned H_SHIFT_W = $clog2(XF_W - H_W + 2);

  h_phase_e                       h_phase;
  logic           [          5:0] read_k1;
  logic           [          5:0] read_k2;
  dld_body_addr_t                 read_addr;
  dld_body_addr_t                 read_carrier;
  logic                           read_last;
  logic                           read_issue;
  logic           [ H_WAIT_W-1:0] h_wait_count;
  logic           [XF_RD_LAT-1:0] h_rd_valid_pipe;
  logic           [XF_RD_LAT-1:0] h_rd_write_pipe;
  logic           [XF_RD_LAT-1:0] h_wr_last_pipe;
  dld_body_addr_t                 h_wr_carrier_pipe[XF_RD_LAT];
  logic           [     XF_W-1:0] h_peak;
  logic           [H_SHIFT_W-1:0] h_shift;
  logic signed    [    EXP_W-1:0] cfr_exp;

  assign h_read_active = (h_phase != H_IDLE);
  assign read_issue    = (h_phase == H_SCAN) || (h_phase == H_WRITE);
  assign read_last     = (read_k1 == 6'(K1_MAX - 1)) && (read_k2 == 6'(K2_MAX - 1));

  function automatic logic [XF_W-1:0] fold(input logic signed [XF_W-1:0] value);
    fold = value[XF_W-1] ? ~value : value;
  endfunction

  // Store shift from the bit length of the peak
  function automatic logic [H_SHIFT_W-1:0] store_shift(input logic [XF_W-1:0] peak);
    store_shift = '0;
    for (int b = H_W - 1; b < XF_W; b++) begin
      if (peak[b]) begin
        store_shift = H_SHIFT_W'(b - (H_W - 2));
      end
    end
  endfunction

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_phase      <= H_IDLE;
      read_addr    <= '0;
      h_wait_count <= '0;
      h_exp        <= '0;
    end else begin
      case (h_phase)
        H_IDLE: begin
          if (h_read_start) begin
            h_phase <= H_SCAN;
          end
        end
        H_WAIT: begin
          if (h_wait_count == '0) begin
            h_phase <= H_WRITE;
            h_exp   <= HEXP_W'(cfr_exp) + HEXP_W'(store_shift(h_peak));
          end else begin
            h_wait_count <= h_wait_count - 1'b1;
          end
        end
        default: begin
          if (read_last) begin
            h_phase      <= (h_phase == H_SCAN) ? H_WAIT : H_IDLE;
            h_wait_count <= H_WAIT_W'(H_WAIT_CYCLES - 1);
          end
        end
      endcase

      // Engine address
      if (!read_issue || read_last) begin
        read_addr <= '0;
      end else begin
        read_addr <= read_addr + 1'b1;
      end
    end
  end

  // Carrier counters, cleared in every cycle without a read, so they need
  // no reset
  always_ff @(posedge clk) begin
    if (!read_issue || read_last) begin
      read_k1      <= '0;
      read_k2      <= '0;
      read_carrier <= '0;
    end else if (read_k2 == 6'(K2_MAX - 1)) begin
      read_k2      <= '0;
      read_k1      <= read_k1 + 1'b1;
      read_carrier <= BODY_ADDR_W'(read_k1) + 1'b1;
    end else begin
      read_k2      <= read_k2 + 1'b1;
      read_carrier <= read_carrier + BODY_ADDR_W'(K1_MAX);
    end
  end

  // Step constants
  always_ff @(posedge clk) begin
    if ((h_phase == H_IDLE) && h_read_start) begin
      cfr_exp <= xf_eq_result_exp;
    end
    if ((h_phase == H_WAIT) && (h_wait_count == '0)) begin
      h_shift <= store_shift(h_peak);
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      h_rd_valid_pipe <= '0;
      h_rd_write_pipe <= '0;
      h_wr_last_pipe  <= '0;
    end else begin
      h_rd_valid_pipe <= {h_rd_valid_pipe[XF_RD_LAT-2:0], read_issue};
      h_rd_write_pipe <= {h_rd_write_pipe[XF_RD_LAT-2:0], h_phase == H_WRITE};
      h_wr_last_pipe  <= {h_wr_last_pipe[XF_RD_LAT-2:0], (h_phase == H_WRITE) && read_last};
    end
  end

  always_ff @(posedge clk) begin
    h_wr_carrier_pipe[0] <= read_carrier;
    for (int s = 1; s < XF_RD_LAT; s++) begin
      h_wr_carrier_pipe[s] <= h_wr_carrier_pipe[s-1];
    end
  end

  // Peak of the scan sweep
  always_ff @(posedge clk) begin
    if (h_read_start && (h_phase == H_IDLE)) begin
      h_peak <= '0;
    end else if (h_rd_valid_pipe[XF_RD_LAT-1] && !h_rd_write_pipe[XF_RD_LAT-1]) begin
      h_peak <= h_peak | fold(xf_eq_rd_data.re) | fold(xf_eq_rd_data.im);
    end
  end

  assign h_read_done = h_wr_last_pipe[XF_RD_LAT-1];

  function automatic logic signed [H_W-1:0] round_h(input logic signed [XF_W-1:0] value,
                                                    input logic [H_SHIFT_W-1:0] shift);
    logic signed [XF_W:0] sum;
    sum = ((XF_W + 1)'(value) + (XF_W + 1)'((1 << shift) >> 1)) >>> shift;
    if (sum > (XF_W + 1)'(2 ** (H_W - 1) - 1)) begin
      round_h = H_W'(2 ** (H_W - 1) - 1);
    end else begin
      round_h = H_W'(sum);
    end
  endfunction

  // ==========================================================================
  // H store
  // ==========================================================================
  logic                       h_ram_en;
  logic                       h_ram_we;
  dld_body_addr_t             h_ram_addr;
  logic           [2*H_W-1:0] h_ram_wdata;

  always_comb begin
    h_ram_we = h_rd_valid_pipe[XF_RD_LAT-1] && h_rd_write_pipe[XF_RD_LAT-1];
    h_ram_en = h_ram_we || fdi_eq_valid || rmw_take;
    if (h_ram_we) begin
      h_ram_addr = h_wr_carrier_pipe[XF_RD_LAT-1];
    end else if (rmw_active) begin
      h_ram_addr = rmw_carrier;
    end else begin
      h_ram_addr = fdi_eq_carrier;
    end
  end

  assign h_ram_wdata = {round_h(xf_eq_rd_data.re, h_shift), round_h(xf_eq_rd_data.im, h_shift)};

  // Packed 8 words to a masked register-file row. A write leaves the
  // read data unchanged, as on a one-port RAM.
  dld_ram_1r1w_pack #(
      .WORDS(BODY_LEN),
      .WIDTH(2 * H_W),
      .SLOTS(8)
  ) u_h_ram (
      .clk    (clk),
      .wr_en  (h_ram_en && h_ram_we),
      .wr_addr(h_ram_addr),
      .wr_data(h_ram_wdata),
      .rd_en  (h_ram_en && !h_ram_we),
      .rd_addr(h_ram_addr),
      .rd_data(h_ram_rdata)
  );

  always_comb begin
    eq_xf_rd_en   = read_issue;
    eq_xf_rd_addr = read_addr;
  end

  assign h_read_busy = (h_rd_valid_pipe != '0);

endmodule
