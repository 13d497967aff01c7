// ============================================================================
// dld_chest_feed.sv : correlation feed sequence and ring requests
// ============================================================================

module dld_chest_feed
  import dld_pkg::*;
  import dld_chest_pkg::*;
(
    input  logic                                    clk,
    input  logic                                    rst_n,
    input  logic                                    flush,
    input  dld_hdr_mode_e                           hdr_mode,
    input  dld_ring_addr_t                          hdr_base,
    input  lag_t                                    length,
    input  logic                                    feed_start,
    input  logic                                    auto_wait,
    input  logic                                    corr_wait,
    input  logic                                    noise_start,
    input  logic                                    noise_wait,
    input  logic                                    win_mode,
    input  lag_t                                    noise_first,
    input  logic           [      NOISE_PAIR_W-1:0] noise_pairs,
    output logic                                    feed_take,
    output logic           [              STEP_W:0] feed_offset,
    output logic           [              STEP_W:0] noise_offset,
    output logic           [        NOISE_PAIR_W:0] noise_total,
    output logic                                    win_noise_read,
    output logic                                    rd_valid,
    input  logic                                    rd_ready,
    output dld_ring_addr_t                          rd_addr,
    input  logic                                    rd_data_valid,
    output logic           [FEED_OUTSTANDING_W-1:0] outstanding
);

  typedef logic [STEP_W:0] step_t;

  localparam logic [RING_ADDR_W:0] RING_SIZE = (RING_ADDR_W + 1)'(RING_WORDS);

  logic                   feed_active;
  logic  [   GROUP_W-1:0] feed_group;
  step_t                  feed_step;
  logic  [   GROUP_W-1:0] feed_group_last;
  logic  [NOISE_PAIR_W:0] noise_req;
  logic                   req_pending;
  logic  [ RING_ADDR_W:0] req_sum;

  // Group g, step t reads header offset 16 g + t
  always_comb begin
    case (hdr_mode)
      HDR_PN595: feed_group_last = GROUP_W'((HDR595_LEN + LANES - 1) / LANES - 1);
      HDR_PN945: feed_group_last = GROUP_W'((HDR945_LEN + LANES - 1) / LANES - 1);
      default:   feed_group_last = GROUP_W'((HDR420_LEN + LANES - 1) / LANES - 1);
    endcase
  end

  assign feed_offset = (STEP_W + 1)'({feed_group, LANE_W'(0)}) + feed_step;
  assign noise_offset = (STEP_W + 1)'(noise_first) + (STEP_W + 1)'(noise_req[NOISE_PAIR_W:1]) +
                        (noise_req[0] ? (STEP_W + 1)'(hdr_core(hdr_mode)) : '0);
  assign noise_total = {noise_pairs, 1'b0};

  assign feed_take = feed_active &&
                     (auto_wait || (corr_wait && win_mode) || (corr_wait && (!rd_valid || rd_ready)));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      feed_active <= 1'b0;
      feed_group  <= '0;
      feed_step   <= '0;
    end else if (flush) begin
      feed_active <= 1'b0;
    end else if (feed_start) begin
      feed_active <= 1'b1;
      feed_group  <= '0;
      feed_step   <= '0;
    end else if (feed_take) begin
      if (feed_step == step_t'(length) + step_t'(LANES - 2)) begin
        feed_step  <= '0;
        feed_group <= feed_group + 1'b1;
        if (feed_group == feed_group_last) begin
          feed_active <= 1'b0;
        end
      end else begin
        feed_step <= feed_step + 1'b1;
      end
    end
  end

  // Ring requests for the correlation and noise passes
  assign req_pending = !win_mode && ((corr_wait && feed_active) ||
                                     (noise_wait && (noise_req != noise_total)));
  assign win_noise_read = win_mode && noise_wait && (noise_req != noise_total) && !flush;
  assign req_sum = (RING_ADDR_W + 1)'(hdr_base) +
                   (RING_ADDR_W + 1)'(noise_wait ? noise_offset : feed_offset);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid  <= 1'b0;
      rd_addr   <= '0;
      noise_req <= '0;
    end else begin
      if (noise_start) begin
        noise_req <= '0;
      end
      if (win_noise_read) begin
        noise_req <= noise_req + 1'b1;
      end
      if (!rd_valid || rd_ready) begin
        rd_valid <= req_pending && !flush;
        rd_addr <= (req_sum >= RING_SIZE) ? RING_ADDR_W'(req_sum - RING_SIZE) :
                                                         RING_ADDR_W'(req_sum);
        if (req_pending && !flush && noise_wait) begin
          noise_req <= noise_req + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      outstanding <= '0;
    end else begin
      outstanding <= outstanding + FEED_OUTSTANDING_W'(rd_valid && rd_ready) -
                     FEED_OUTSTANDING_W'(rd_data_valid);
    end
  end

endmodule
