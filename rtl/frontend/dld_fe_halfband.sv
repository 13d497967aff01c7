// ============================================================================
// dld_fe_halfband.sv : half-band prefilter ahead of the resampler
// ============================================================================

module dld_fe_halfband
  import dld_pkg::*;
(
    input logic clk,
    input logic rst_n,
    input logic enable,

    input  logic        in_valid,
    output logic        in_ready,
    input  dld_cplx12_t in_sample,

    output logic        out_valid,
    input  logic        out_ready,
    output dld_cplx12_t out_sample,

    output logic busy
);

  localparam int unsigned TAPS = 11;
  localparam int unsigned PAIR_W = SAMPLE_W + 1;
  localparam int unsigned ACC_W = SAMPLE_W + 9;

  typedef enum logic [1:0] {
    HB_IDLE,
    HB_PAIRS,
    HB_PARTS,
    HB_SUM
  } halfband_state_e;

  typedef struct packed {
    logic signed [PAIR_W-1:0] outer;
    logic signed [PAIR_W-1:0] middle;
    logic signed [PAIR_W-1:0] inner;
  } pairs_t;

  typedef struct packed {
    logic signed [ACC_W-1:0] outer_part;
    logic signed [ACC_W-1:0] inner_part;
  } parts_t;

  // Coefficients 2, -9, 39 and 64 over 128, taken as shifts and adds
  function automatic parts_t weigh(pairs_t pairs, logic signed [SAMPLE_W-1:0] centre);
    parts_t                  parts;
    logic signed [ACC_W-1:0] outer;
    logic signed [ACC_W-1:0] middle;
    logic signed [ACC_W-1:0] inner;
    outer            = ACC_W'(pairs.outer);
    middle           = ACC_W'(pairs.middle);
    inner            = ACC_W'(pairs.inner);
    parts.outer_part = (outer <<< 1) - (middle <<< 3) - middle;
    parts.inner_part = (inner <<< 5) + (inner <<< 3) - inner + (ACC_W'(centre) <<< 6);
    return parts;
  endfunction

  function automatic logic signed [SAMPLE_W-1:0] round_sat(parts_t parts);
    logic signed [ACC_W-1:0] total;
    total = (parts.outer_part + parts.inner_part + ACC_W'(64)) >>> 7;
    if (total > ACC_W'(2047)) begin
      return SAMPLE_W'(2047);
    end else if (total < -ACC_W'(2048)) begin
      return SAMPLE_W'(-2048);
    end
    return total[SAMPLE_W-1:0];
  endfunction

  halfband_state_e state;
  dld_cplx12_t     line     [TAPS];
  pairs_t          pairs_re;
  pairs_t          pairs_im;
  parts_t          parts_re;
  parts_t          parts_im;

  assign in_ready = (state == HB_IDLE) && !out_valid && enable;
  assign busy     = (state != HB_IDLE) || out_valid;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= HB_IDLE;
      line       <= '{default: '0};
      pairs_re   <= '0;
      pairs_im   <= '0;
      parts_re   <= '0;
      parts_im   <= '0;
      out_sample <= '0;
      out_valid  <= 1'b0;
    end else if (!enable) begin
      state     <= HB_IDLE;
      line      <= '{default: '0};
      out_valid <= 1'b0;
    end else begin
      if (out_valid && out_ready) begin
        out_valid <= 1'b0;
      end

      unique case (state)
        // line[0] is the newest sample
        HB_IDLE: begin
          if (in_valid && in_ready) begin
            line[0] <= in_sample;
            for (int tap = 1; tap < TAPS; tap++) begin
              line[tap] <= line[tap-1];
            end
            state <= HB_PAIRS;
          end
        end

        HB_PAIRS: begin
          pairs_re.outer  <= PAIR_W'(line[0].re) + PAIR_W'(line[10].re);
          pairs_re.middle <= PAIR_W'(line[2].re) + PAIR_W'(line[8].re);
          pairs_re.inner  <= PAIR_W'(line[4].re) + PAIR_W'(line[6].re);
          pairs_im.outer  <= PAIR_W'(line[0].im) + PAIR_W'(line[10].im);
          pairs_im.middle <= PAIR_W'(line[2].im) + PAIR_W'(line[8].im);
          pairs_im.inner  <= PAIR_W'(line[4].im) + PAIR_W'(line[6].im);
          state           <= HB_PARTS;
        end

        HB_PARTS: begin
          parts_re <= weigh(pairs_re, line[5].re);
          parts_im <= weigh(pairs_im, line[5].im);
          state    <= HB_SUM;
        end

        HB_SUM: begin
          out_sample.re <= round_sat(parts_re);
          out_sample.im <= round_sat(parts_im);
          out_valid     <= 1'b1;
          state         <= HB_IDLE;
        end

        default: state <= HB_IDLE;
      endcase
    end
  end

endmodule
