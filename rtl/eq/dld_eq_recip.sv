// ============================================================================
// dld_eq_recip.sv : pipelined reciprocal, seed table and Newton step
// ============================================================================

module dld_eq_recip #(
    parameter int unsigned D_W = 25,
    localparam int unsigned LEAD_W = $clog2(D_W),
    localparam int unsigned MANT_W = 12,
    localparam int unsigned SEED_IDX_W = 6
) (
    input  logic              clk,
    input  logic              rst_n,
    input  logic              in_valid,
    input  logic [   D_W-1:0] d,
    output logic              lead_valid,
    output logic [LEAD_W-1:0] lead,
    output logic              out_valid,
    output logic [MANT_W-1:0] recip,
    output logic              zero
);

  localparam int unsigned STAGES = 7;

  // ==========================================================================
  // Seed table
  // ==========================================================================
  // Entry i is 2^11 / (1 + (i + 0.5) / 64), rounded, for mantissas in
  // [1 + i/64, 1 + (i+1)/64).
  typedef logic [MANT_W-1:0] seed_table_t[2**SEED_IDX_W];

  function automatic seed_table_t build_seed_table();
    seed_table_t table_value;
    for (int i = 0; i < 2 ** SEED_IDX_W; i++) begin
      table_value[i] = MANT_W'(((2 ** 19) / (129 + 2 * i) + 1) / 2);
    end
    return table_value;
  endfunction

  localparam seed_table_t SEED = build_seed_table();

  // The top seven bits of a normalized mantissa are 1 and the seed index, so
  // the product of their part of the mantissa and the seed is a table too.
  localparam int unsigned LOW_W = MANT_W - 1 - SEED_IDX_W;

  typedef logic [2*MANT_W-1:0] base_table_t[2**SEED_IDX_W];

  function automatic base_table_t build_base_table();
    base_table_t table_value;
    for (int i = 0; i < 2 ** SEED_IDX_W; i++) begin
      table_value[i] = (2 * MANT_W)'((2 ** (MANT_W - 1) + i * 2 ** LOW_W) * int'(SEED[i]));
    end
    return table_value;
  endfunction

  localparam base_table_t BASE = build_base_table();

  function automatic logic [LEAD_W-1:0] lead_one(input logic [D_W-1:0] value);
    lead_one = '0;
    for (int i = 0; i < D_W; i++) begin
      if (value[i]) begin
        lead_one = LEAD_W'(i);
      end
    end
  endfunction

  logic [    STAGES:1] valid_r;
  logic [     D_W-1:0] d_r1;
  logic [  LEAD_W-1:0] lead_r1;
  logic                zero_r1;
  logic [     D_W-1:0] norm_r2;
  logic [   LOW_W-1:0] low_r3;
  logic [2*MANT_W-1:0] base_r3;
  logic [  MANT_W-1:0] seed_r3;
  logic [2*MANT_W-1:0] est_r4;
  logic [  MANT_W-1:0] seed_r4;
  logic [  MANT_W-1:0] corr_r5;
  logic [  MANT_W-1:0] seed_r5;
  logic [2*MANT_W-1:0] refined_low_r6;
  logic [2*MANT_W-1:0] refined_high_r6;
  logic [    STAGES:2] zero_pipe;
  logic [2*MANT_W-1:0] two_minus;
  logic [2*MANT_W-1:0] rounded;

  // ==========================================================================
  // Valid chain
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      valid_r <= '0;
    end else begin
      valid_r <= {valid_r[STAGES-1:1], in_valid};
    end
  end

  // ==========================================================================
  // Leading one and normalization
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (in_valid) begin
      d_r1    <= d;
      lead_r1 <= lead_one(d);
      zero_r1 <= (d == '0);
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[1]) begin
      norm_r2 <= d_r1 << (LEAD_W'(D_W - 1) - lead_r1);
    end
  end

  // ==========================================================================
  // Seed lookup
  // ==========================================================================
  always_ff @(posedge clk) begin
    if (valid_r[2]) begin
      low_r3  <= norm_r2[D_W-1-SEED_IDX_W-1-:LOW_W];
      base_r3 <= norm_r2[D_W-1] ? BASE[norm_r2[D_W-2-:SEED_IDX_W]] : '0;
      seed_r3 <= SEED[norm_r2[D_W-2-:SEED_IDX_W]];
    end
  end

  // ==========================================================================
  // Newton step r1 = r0 (2 - m r0)
  // ==========================================================================
  // Each 12 x 12 product is split so that no stage holds all of it: m r0 as
  // the table part plus a 5 x 12 product, and r0 times the correction as two
  // 12 x 6 halves added in the rounding stage.
  always_ff @(posedge clk) begin
    if (valid_r[3]) begin
      est_r4  <= base_r3 + (2 * MANT_W)'(low_r3) * (2 * MANT_W)'(seed_r3);
      seed_r4 <= seed_r3;
    end
  end

  assign two_minus = (2 * MANT_W)'(2 ** (2 * MANT_W - 1)) - est_r4;

  always_ff @(posedge clk) begin
    if (valid_r[4]) begin
      corr_r5 <= two_minus[2*MANT_W-2-:MANT_W];
      seed_r5 <= seed_r4;
    end
  end

  always_ff @(posedge clk) begin
    if (valid_r[5]) begin
      refined_low_r6  <= (2 * MANT_W)'(seed_r5) * (2 * MANT_W)'(corr_r5[MANT_W/2-1:0]);
      refined_high_r6 <= (2 * MANT_W)'(seed_r5) * (2 * MANT_W)'(corr_r5[MANT_W-1:MANT_W/2]);
    end
  end

  assign rounded = refined_low_r6 + (refined_high_r6 << (MANT_W / 2))
                 + (2 * MANT_W)'(2 ** (MANT_W - 2));

  always_ff @(posedge clk) begin
    if (valid_r[6]) begin
      recip <= rounded[2*MANT_W-2-:MANT_W];
    end
  end

  // Zero divisor flag
  always_ff @(posedge clk) begin
    for (int s = 2; s <= STAGES; s++) begin
      if (valid_r[s-1]) begin
        zero_pipe[s] <= (s == 2) ? zero_r1 : zero_pipe[s-1];
      end
    end
  end

  logic unused_ok;
  assign unused_ok = ^{norm_r2[D_W-MANT_W-1:0], two_minus[2*MANT_W-1], two_minus[MANT_W-2:0],
                       rounded[2*MANT_W-1], rounded[MANT_W-2:0]};

  assign lead_valid = valid_r[1];
  assign lead = lead_r1;
  assign out_valid = valid_r[STAGES];
  assign zero = zero_pipe[STAGES];

endmodule
