// ============================================================================
// dld_chest_feed.sv : ring copy, correlation feed and noise reads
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
    input  logic                                    fill_start,
    input  logic                                    fill_wait,
    input  logic                                    feed_start,
    input  logic                                    corr_wait,
    input  logic                                    noise_start,
    input  logic                                    noise_wait,
    input  lag_t                                    noise_first,
    input  logic           [      NOISE_PAIR_W-1:0] noise_pairs,
    input  logic                                    noise_residual,
    input  logic                                    noise_allow,
    output logic                                    feed_take,
    output logic           [              STEP_W:0] feed_offset,
    output logic           [              STEP_W:0] noise_offset,
    output logic           [        NOISE_PAIR_W:0] noise_total,
    output logic                                    noise_read,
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
  logic                   fill_active;
  step_t                  fill_offset;
  logic                   fill_req;
  logic  [ RING_ADDR_W:0] req_sum;

  // ==========================================================================
  // Correlation feed: group g, step t takes window offset 16 g + t
  // ==========================================================================
  always_comb begin
    case (hdr_mode)
      HDR_PN595: feed_group_last = GROUP_W'((HDR595_LEN + LANES - 1) / LANES - 1);
      HDR_PN945: feed_group_last = GROUP_W'((HDR945_LEN + LANES - 1) / LANES - 1);
      default:   feed_group_last = GROUP_W'((HDR420_LEN + LANES - 1) / LANES - 1);
    endcase
  end

  assign feed_offset = (STEP_W + 1)'({feed_group, LANE_W'(0)}) + feed_step;
  assign feed_take   = feed_active && corr_wait;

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

  // ==========================================================================
  // Noise pairs from the window copy
  // ==========================================================================
  // Residual samples are read once each, in order
  assign noise_offset = noise_residual ?
      (STEP_W + 1)'(noise_first) + (STEP_W + 1)'(noise_req) :
      (STEP_W + 1)'(noise_first) + (STEP_W + 1)'(noise_req[NOISE_PAIR_W:1]) +
      (noise_req[0] ? (STEP_W + 1)'(hdr_core(hdr_mode)) : '0);
  assign noise_total = noise_residual ? (NOISE_PAIR_W + 1)'(noise_pairs) : {noise_pairs, 1'b0};
  assign noise_read = noise_wait && noise_allow && (noise_req != noise_total) && !flush;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      noise_req <= '0;
    end else if (noise_start) begin
      noise_req <= '0;
    end else if (noise_read) begin
      noise_req <= noise_req + 1'b1;
    end
  end

  // ==========================================================================
  // Ring copy: offsets 0 to 2 L - 2 of header k, in order
  // ==========================================================================
  assign fill_req = fill_wait && fill_active;
  assign req_sum  = (RING_ADDR_W + 1)'(hdr_base) + (RING_ADDR_W + 1)'(fill_offset);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      fill_active <= 1'b0;
      fill_offset <= '0;
      rd_valid    <= 1'b0;
      rd_addr     <= '0;
    end else if (flush) begin
      fill_active <= 1'b0;
      rd_valid    <= rd_valid && !rd_ready;
    end else if (fill_start) begin
      fill_active <= 1'b1;
      fill_offset <= '0;
    end else if (!rd_valid || rd_ready) begin
      rd_valid <= fill_req;
      rd_addr <= (req_sum >= RING_SIZE) ? RING_ADDR_W'(req_sum - RING_SIZE) : RING_ADDR_W'(req_sum);
      if (fill_req) begin
        fill_offset <= fill_offset + 1'b1;
        if (fill_offset == {length, 1'b0} - (STEP_W + 1)'(2)) begin
          fill_active <= 1'b0;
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
