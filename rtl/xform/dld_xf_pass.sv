// ============================================================================
// dld_xf_pass.sv : one engine pass over all groups of the buffer
// ============================================================================

module dld_xf_pass
  import dld_pkg::*;
  import dld_xform_pkg::*;
(
    input  logic                              clk,
    input  logic                              rst_n,
    input  logic                              start,
    input  dld_xf_pass_cfg_t                  cfg,
    output logic                              done,
    output logic             [DRY_PEAK_W-1:0] dry_peak,
    output logic                              ram_en,
    output logic                              ram_we,
    output dld_body_addr_t                    ram_addr,
    output dld_cplx16_t                       ram_wdata,
    input  dld_cplx16_t                       ram_rdata
);

  localparam int unsigned MAX_P = 7;
  localparam int unsigned MAX_Q = 15;
  localparam int unsigned INDEX_W = 6;
  localparam int unsigned OUT_LAT = 7;

  typedef enum logic [1:0] {
    BANK_FREE = 2'd0,
    BANK_FILL = 2'd1,
    BANK_FULL = 2'd2
  } bank_state_e;

  // ==========================================================================
  // Pass geometry
  // ==========================================================================
  logic               pass_a;
  logic [INDEX_W-1:0] size_p;
  logic [INDEX_W-1:0] size_q;
  logic [INDEX_W-1:0] size_g;
  logic [INDEX_W-1:0] last_group;
  logic [INDEX_W-1:0] crt_alpha;
  logic [INDEX_W-1:0] crt_beta;

  assign pass_a     = (cfg.pass == PASS_A);
  assign size_p     = pass_a ? INDEX_W'(7) : INDEX_W'(4);
  assign size_q     = pass_a ? INDEX_W'(9) : INDEX_W'(15);
  assign size_g     = pass_a ? INDEX_W'(63) : INDEX_W'(60);
  assign last_group = pass_a ? INDEX_W'(GROUPS_A - 1) : INDEX_W'(GROUPS_B - 1);
  assign crt_alpha  = pass_a ? INDEX_W'(36) : INDEX_W'(45);
  assign crt_beta   = pass_a ? INDEX_W'(28) : INDEX_W'(16);

  function automatic logic [INDEX_W-1:0] add_mod(
      logic [INDEX_W-1:0] value, logic [INDEX_W-1:0] step, logic [INDEX_W-1:0] modulus);
    logic [INDEX_W:0] total;
    total = {1'b0, value} + {1'b0, step};
    if (total >= {1'b0, modulus}) begin
      total = total - {1'b0, modulus};
    end
    return total[INDEX_W-1:0];
  endfunction

  function automatic dld_body_addr_t main_addr(logic is_a, logic [INDEX_W-1:0] index,
                                               logic [INDEX_W-1:0] group);
    dld_body_addr_t row;
    row = is_a ? BODY_ADDR_W'(index) : BODY_ADDR_W'(group);
    return (row << 6) - (row << 2) + (is_a ? BODY_ADDR_W'(group) : BODY_ADDR_W'(index));
  endfunction

  // ==========================================================================
  // Workspace bank ownership
  // ==========================================================================
  bank_state_e bank_state [2];
  logic        claim;
  logic        fill_done;
  logic        drain_done;
  logic        rd_bank;
  logic        s1_bank;
  logic        s2_bank;

  for (genvar i = 0; i < 2; i++) begin : g_bank
    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_state[i] <= BANK_FREE;
      end else if (start) begin
        bank_state[i] <= BANK_FREE;
      end else if (claim && rd_bank == 1'(i)) begin
        bank_state[i] <= BANK_FILL;
      end else if (fill_done && s1_bank == 1'(i)) begin
        bank_state[i] <= BANK_FULL;
      end else if (drain_done && s2_bank == 1'(i)) begin
        bank_state[i] <= BANK_FREE;
      end
    end
  end

  // ==========================================================================
  // Main buffer reader
  // ==========================================================================
  logic               wr_fire;
  logic               rd_active;
  logic               rd_in_group;
  logic [INDEX_W-1:0] rd_group;
  logic [INDEX_W-1:0] rd_a;
  logic [INDEX_W-1:0] rd_b;
  logic [INDEX_W-1:0] rd_index;
  logic [INDEX_W-1:0] rd_base;
  logic               rd_issue;
  logic               rd_block_end;

  assign claim        = rd_active && !rd_in_group && (bank_state[rd_bank] == BANK_FREE);
  assign rd_issue     = rd_in_group && !wr_fire;
  assign rd_block_end = (rd_a == size_p - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_active   <= 1'b0;
      rd_in_group <= 1'b0;
      rd_group    <= '0;
      rd_bank     <= 1'b0;
      rd_a        <= '0;
      rd_b        <= '0;
      rd_index    <= '0;
      rd_base     <= '0;
    end else if (start) begin
      rd_active   <= 1'b1;
      rd_in_group <= 1'b0;
      rd_group    <= '0;
      rd_bank     <= 1'b0;
    end else if (claim) begin
      rd_in_group <= 1'b1;
      rd_a        <= '0;
      rd_b        <= '0;
      rd_index    <= '0;
      rd_base     <= '0;
    end else if (rd_issue) begin
      if (!rd_block_end) begin
        rd_a     <= rd_a + 1'b1;
        rd_index <= add_mod(rd_index, size_q, size_g);
      end else if (rd_b != size_q - 1'b1) begin
        rd_a     <= '0;
        rd_b     <= rd_b + 1'b1;
        rd_base  <= add_mod(rd_base, size_p, size_g);
        rd_index <= add_mod(rd_base, size_p, size_g);
      end else begin
        rd_in_group <= 1'b0;
        rd_bank     <= ~rd_bank;
        rd_group    <= rd_group + 1'b1;
        if (rd_group == last_group) begin
          rd_active <= 1'b0;
        end
      end
    end
  end

  // ==========================================================================
  // First kernel: gather P points, 7-point or 4-point transform
  // ==========================================================================
  logic               rd_valid_s1;
  logic         [2:0] rd_a_s1;
  logic               rd_end_s1;
  logic               fire1;
  dld_xf_wide_t       gather1     [MAX_P];
  dld_xf_wide_t       input1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_valid_s1 <= 1'b0;
      fire1       <= 1'b0;
    end else begin
      rd_valid_s1 <= rd_issue;
      fire1       <= rd_valid_s1 && rd_end_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_issue) begin
      rd_a_s1   <= rd_a[2:0];
      rd_end_s1 <= rd_block_end;
    end
  end

  assign input1 = cfg.inverse ? swap_iq(widen(ram_rdata)) : widen(ram_rdata);

  always_ff @(posedge clk) begin
    if (rd_valid_s1) begin
      gather1[rd_a_s1] <= input1;
    end
  end

  logic         dft7_valid;
  dld_xf_wide_t dft7_out   [7];
  logic         dft4_valid;
  dld_xf_wide_t dft4_in    [4];
  dld_xf_wide_t dft4_out   [4];

  dld_xf_dft7 u_dft7 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire1 && pass_a),
      .in_data  (gather1),
      .out_valid(dft7_valid),
      .out_data (dft7_out)
  );

  assign dft4_in = gather1[0:3];

  dld_xf_dft4 u_dft4 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire1 && !pass_a),
      .in_data  (dft4_in),
      .out_valid(dft4_valid),
      .out_data (dft4_out)
  );

  // ==========================================================================
  // First kernel results into the workspace, transposed
  // ==========================================================================
  logic                         spread1_busy;
  logic         [  INDEX_W-1:0] spread1_ka;
  logic         [  INDEX_W-1:0] spread1_b;
  logic         [  INDEX_W-1:0] spread1_row;
  dld_xf_wide_t                 first_out    [MAX_P];
  dld_xf_mid_t                  spread1_late;
  logic                         ws_we;
  logic         [WS_ADDR_W-1:0] ws_waddr;
  dld_xf_mid_t                  ws_wdata;

  always_comb begin
    first_out = dft7_out;
    if (!pass_a) begin
      first_out[0:3] = dft4_out;
    end
  end

  // The words are sent from the kernel's output registers. The next block
  // lands there at the earliest in the cycle before the last word is sent,
  // so the last word is taken one cycle early.
  always_ff @(posedge clk) begin
    if (spread1_busy && (spread1_ka == size_p - INDEX_W'(2))) begin
      spread1_late.re <= pass_a ? dft7_out[6].re[MID_W-1:0] : dft4_out[3].re[MID_W-1:0];
      spread1_late.im <= pass_a ? dft7_out[6].im[MID_W-1:0] : dft4_out[3].im[MID_W-1:0];
    end
  end

  assign ws_we = spread1_busy;
  assign ws_waddr = {s1_bank, spread1_row + spread1_b};
  // Selected by compare, so no index can pass the end of the array
  dld_xf_wide_t spread1_word;

  always_comb begin
    spread1_word = first_out[0];
    for (int i = 1; i < MAX_P - 1; i++) begin
      if (spread1_ka == INDEX_W'(i)) begin
        spread1_word = first_out[i];
      end
    end
  end

  assign ws_wdata.re = (spread1_ka == size_p - 1'b1) ? spread1_late.re
                                                      : spread1_word.re[MID_W-1:0];
  assign ws_wdata.im = (spread1_ka == size_p - 1'b1) ? spread1_late.im
                                                      : spread1_word.im[MID_W-1:0];
  assign fill_done = spread1_busy && (spread1_ka == size_p - 1'b1) && (spread1_b == size_q - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spread1_busy <= 1'b0;
      spread1_ka   <= '0;
      spread1_row  <= '0;
      spread1_b    <= '0;
      s1_bank      <= 1'b0;
    end else if (start) begin
      spread1_busy <= 1'b0;
      spread1_b    <= '0;
      s1_bank      <= 1'b0;
    end else begin
      if (spread1_busy) begin
        if (spread1_ka != size_p - 1'b1) begin
          spread1_ka  <= spread1_ka + 1'b1;
          spread1_row <= spread1_row + size_q;
        end else begin
          spread1_busy <= 1'b0;
          if (spread1_b != size_q - 1'b1) begin
            spread1_b <= spread1_b + 1'b1;
          end else begin
            spread1_b <= '0;
            s1_bank   <= ~s1_bank;
          end
        end
      end

      // A new block may land in the cycle of the last write
      if (dft7_valid || dft4_valid) begin
        spread1_busy <= 1'b1;
        spread1_ka   <= '0;
        spread1_row  <= '0;
      end
    end
  end

  // Workspace, two banks of 64 words
  logic                        ws_re;
  logic        [WS_ADDR_W-1:0] ws_raddr;
  dld_xf_mid_t                 ws_rdata;

  dld_ram_1r1w #(
      .WORDS(128),
      .WIDTH(2 * MID_W)
  ) u_workspace (
      .clk    (clk),
      .wr_en  (ws_we),
      .wr_addr(ws_waddr),
      .wr_data(ws_wdata),
      .rd_en  (ws_re),
      .rd_addr(ws_raddr),
      .rd_data(ws_rdata)
  );

  // ==========================================================================
  // Second kernel: read rows back, 9-point or 15-point transform
  // ==========================================================================
  logic                       s2_active;
  logic         [INDEX_W-1:0] s2_index;
  logic         [INDEX_W-1:0] s2_b;
  logic                       s2_valid_s1;
  logic         [        3:0] s2_b_s1;
  logic                       s2_end_s1;
  logic                       fire2;
  dld_xf_wide_t               gather2     [MAX_Q];

  assign ws_re      = s2_active;
  assign ws_raddr   = {s2_bank, s2_index};
  assign drain_done = s2_active && (s2_index == size_g - 1'b1);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_active <= 1'b0;
      s2_bank   <= 1'b0;
      s2_index  <= '0;
      s2_b      <= '0;
    end else if (start) begin
      s2_active <= 1'b0;
      s2_bank   <= 1'b0;
    end else if (!s2_active) begin
      if (bank_state[s2_bank] == BANK_FULL) begin
        s2_active <= 1'b1;
        s2_index  <= '0;
        s2_b      <= '0;
      end
    end else begin
      s2_index <= s2_index + 1'b1;
      s2_b     <= (s2_b == size_q - 1'b1) ? '0 : s2_b + 1'b1;
      if (drain_done) begin
        s2_active <= 1'b0;
        s2_bank   <= ~s2_bank;
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      s2_valid_s1 <= 1'b0;
      fire2       <= 1'b0;
    end else begin
      s2_valid_s1 <= s2_active;
      fire2       <= s2_valid_s1 && s2_end_s1;
    end
  end

  // Pass A gathers its input 3 n1 + n2 into the slot that the second
  // kernel's column feed n2 reads for point n1
  function automatic logic [3:0] gather_slot(logic is_a, logic [3:0] b);
    if (!is_a) begin
      return b;
    end
    case (b)
      4'd1:    return 4'd6;
      4'd2:    return 4'd12;
      4'd3:    return 4'd5;
      4'd4:    return 4'd11;
      4'd5:    return 4'd2;
      4'd6:    return 4'd10;
      4'd7:    return 4'd1;
      4'd8:    return 4'd7;
      default: return 4'd0;
    endcase
  endfunction

  always_ff @(posedge clk) begin
    if (s2_active) begin
      s2_b_s1   <= gather_slot(pass_a, s2_b[3:0]);
      s2_end_s1 <= (s2_b == size_q - 1'b1);
    end
    if (s2_valid_s1) begin
      gather2[s2_b_s1].re <= WIDE_W'(ws_rdata.re);
      gather2[s2_b_s1].im <= WIDE_W'(ws_rdata.im);
    end
  end

  logic         second_valid;
  dld_xf_wide_t second_out   [MAX_Q];

  dld_xf_dft9_15 u_dft9_15 (
      .clk      (clk),
      .rst_n    (rst_n),
      .in_valid (fire2),
      .nine     (pass_a),
      .in_data  (gather2),
      .out_valid(second_valid),
      .out_data (second_out)
  );

  // ==========================================================================
  // Second kernel results out in output-index order
  // ==========================================================================
  logic                       spread2_busy;
  logic         [INDEX_W-1:0] spread2_kb;
  logic         [INDEX_W-1:0] spread2_ka;
  logic         [INDEX_W-1:0] spread2_k;
  logic         [INDEX_W-1:0] spread2_kbase;
  logic         [INDEX_W-1:0] spread2_count;
  logic         [INDEX_W-1:0] spread2_group;
  logic         [INDEX_W-1:0] kbase_next;
  dld_xf_wide_t               spread2_late;

  assign kbase_next = (spread2_ka == size_p - 1'b1) ? '0 : add_mod(
      spread2_kbase, crt_alpha, size_g
  );

  // The words are sent from the kernel's output registers, and the next
  // group's row k lands there at the earliest one cycle before the row's
  // last word Q - 3 + k is sent. The last word of each row is therefore
  // taken one cycle early.
  always_ff @(posedge clk) begin
    if (spread2_busy) begin
      for (int i = 6; i < MAX_Q; i++) begin
        if ((i < 9 || i >= MAX_Q - 3) && (spread2_kb == INDEX_W'(i - 1))) begin
          spread2_late <= second_out[i];
        end
      end
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      spread2_busy  <= 1'b0;
      spread2_kb    <= '0;
      spread2_ka    <= '0;
      spread2_k     <= '0;
      spread2_kbase <= '0;
      spread2_count <= '0;
    end else if (start) begin
      spread2_busy  <= 1'b0;
      spread2_ka    <= '0;
      spread2_kbase <= '0;
      spread2_count <= '0;
    end else begin
      if (spread2_busy) begin
        if (spread2_kb != size_q - 1'b1) begin
          spread2_kb <= spread2_kb + 1'b1;
          spread2_k  <= add_mod(spread2_k, crt_beta, size_g);
        end else begin
          spread2_busy  <= 1'b0;
          spread2_kbase <= kbase_next;
          if (spread2_ka != size_p - 1'b1) begin
            spread2_ka <= spread2_ka + 1'b1;
          end else begin
            spread2_ka    <= '0;
            spread2_count <= spread2_count + 1'b1;
          end
        end
      end

      if (second_valid) begin
        spread2_busy <= 1'b1;
        spread2_kb   <= '0;
        spread2_k    <= (spread2_busy && spread2_kb == size_q - 1'b1) ? kbase_next
                                                                       : spread2_kbase;
      end
    end
  end

  // Groups leave the second kernel in the order they were read
  assign spread2_group = spread2_count;

  // ==========================================================================
  // Output: scale, twiddle, write back
  // ==========================================================================
  logic           [ OUT_LAT-1:0] out_valid;
  dld_xf_wide_t                  out_value_o1;
  dld_body_addr_t                out_addr        [OUT_LAT];
  logic           [TW_EXP_W-1:0] tw_exp_o1;
  dld_cplx16_t                   scaled_o2;
  dld_cplx16_t                   scaled_o3;
  logic           [         9:0] tw_cos_index_o2;
  logic           [         9:0] tw_sin_index_o2;
  logic                          tw_cos_neg_o2;
  logic                          tw_sin_neg_o2;
  logic signed    [  COEF_W-1:0] tw_cos_raw_o3;
  logic signed    [  COEF_W-1:0] tw_sin_raw_o3;
  logic                          tw_cos_neg_o3;
  logic                          tw_sin_neg_o3;
  dld_cplx16_t                   scaled_o4;
  logic signed    [  COEF_W-1:0] tw_cos_o4;
  logic signed    [  COEF_W-1:0] tw_sin_o4;
  dld_xf_wide_t                  emit;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_valid <= '0;
    end else if (start) begin
      out_valid <= '0;
    end else begin
      out_valid <= {out_valid[OUT_LAT-2:0], spread2_busy};
    end
  end

  dld_xf_wide_t spread2_word;

  always_comb begin
    spread2_word = second_out[0];
    for (int i = 1; i < MAX_Q - 1; i++) begin
      if (spread2_kb == INDEX_W'(i)) begin
        spread2_word = second_out[i];
      end
    end
    if (spread2_kb >= size_q - INDEX_W'(3)) begin
      spread2_word = spread2_late;
    end
  end

  assign emit = cfg.inverse ? swap_iq(spread2_word) : spread2_word;

  // O1: output value, address and twiddle exponent
  always_ff @(posedge clk) begin
    if (spread2_busy) begin
      out_value_o1 <= emit;
      out_addr[0]  <= main_addr(pass_a, spread2_k, spread2_group);
      tw_exp_o1    <= cfg.twiddle ? TW_EXP_W'(spread2_k) * TW_EXP_W'(spread2_group) : '0;
    end
  end

  for (genvar i = 1; i < OUT_LAT; i++) begin : g_addr
    always_ff @(posedge clk) begin
      if (out_valid[i-1]) begin
        out_addr[i] <= out_addr[i-1];
      end
    end
  end

  // O2: block scaling with rounding, quadrant of the twiddle. The rounding
  // term is registered from the shift, which holds for the whole pass and is
  // set at least one cycle before the pass starts.
  logic signed [WIDE_W:0] round_term;

  always_ff @(posedge clk) begin
    round_term <= (cfg.shift != '0) ? ((WIDE_W + 1)'(1) << (cfg.shift - 1'b1)) : '0;
  end

  function automatic logic signed [XF_W-1:0] scale(logic signed [WIDE_W-1:0] value,
                                                   logic signed [WIDE_W:0] rounding,
                                                   logic [SHIFT_W-1:0] shift);
    logic signed [WIDE_W:0] biased;
    biased = {value[WIDE_W-1], value} + rounding;
    biased = biased >>> shift;
    return biased[XF_W-1:0];
  endfunction

  always_ff @(posedge clk) begin
    if (out_valid[0]) begin
      scaled_o2.re <= scale(out_value_o1.re, round_term, cfg.shift);
      scaled_o2.im <= scale(out_value_o1.im, round_term, cfg.shift);
      if (tw_exp_o1 <= TW_EXP_W'(dld_xf_const_pkg::TW_QUARTER)) begin
        tw_cos_index_o2 <= 10'(tw_exp_o1);
        tw_sin_index_o2 <= 10'(TW_EXP_W'(dld_xf_const_pkg::TW_QUARTER) - tw_exp_o1);
        tw_cos_neg_o2   <= 1'b0;
        tw_sin_neg_o2   <= 1'b0;
      end else if (tw_exp_o1 <= TW_EXP_W'(2 * dld_xf_const_pkg::TW_QUARTER)) begin
        tw_cos_index_o2 <= 10'(TW_EXP_W'(2 * dld_xf_const_pkg::TW_QUARTER) - tw_exp_o1);
        tw_sin_index_o2 <= 10'(tw_exp_o1 - TW_EXP_W'(dld_xf_const_pkg::TW_QUARTER));
        tw_cos_neg_o2   <= 1'b1;
        tw_sin_neg_o2   <= 1'b0;
      end else if (tw_exp_o1 <= TW_EXP_W'(3 * dld_xf_const_pkg::TW_QUARTER)) begin
        tw_cos_index_o2 <= 10'(tw_exp_o1 - TW_EXP_W'(2 * dld_xf_const_pkg::TW_QUARTER));
        tw_sin_index_o2 <= 10'(TW_EXP_W'(3 * dld_xf_const_pkg::TW_QUARTER) - tw_exp_o1);
        tw_cos_neg_o2   <= 1'b1;
        tw_sin_neg_o2   <= 1'b1;
      end else begin
        tw_cos_index_o2 <= 10'(TW_EXP_W'(4 * dld_xf_const_pkg::TW_QUARTER) - tw_exp_o1);
        tw_sin_index_o2 <= 10'(tw_exp_o1 - TW_EXP_W'(3 * dld_xf_const_pkg::TW_QUARTER));
        tw_cos_neg_o2   <= 1'b0;
        tw_sin_neg_o2   <= 1'b1;
      end
    end
  end

  // O3: twiddle table, and O4: its sign, in a stage of their own because
  // the table and the negation in one cycle missed timing
  always_ff @(posedge clk) begin
    if (out_valid[1]) begin
      scaled_o3     <= scaled_o2;
      tw_cos_raw_o3 <= dld_xf_const_pkg::twiddle_cos(tw_cos_index_o2);
      tw_sin_raw_o3 <= dld_xf_const_pkg::twiddle_cos(tw_sin_index_o2);
      tw_cos_neg_o3 <= tw_cos_neg_o2;
      tw_sin_neg_o3 <= tw_sin_neg_o2 ^ cfg.inverse;
    end
    if (out_valid[2]) begin
      scaled_o4 <= scaled_o3;
      tw_cos_o4 <= tw_cos_neg_o3 ? -tw_cos_raw_o3 : tw_cos_raw_o3;
      tw_sin_o4 <= tw_sin_neg_o3 ? -tw_sin_raw_o3 : tw_sin_raw_o3;
    end
  end

  // O5 and O6: 16 x 16 products split at bits 5 and 11 of the twiddle, so
  // that each O5 product takes at most six twiddle bits
  localparam int unsigned PART_W = XF_W + COEF_W;
  localparam int unsigned TW_TOP_W = XF_W + COEF_W - 11;
  localparam int unsigned TW_MID_W = XF_W + 7;
  localparam int unsigned TW_LOW_W = XF_W + 6;

  // Each partial product is held at its own width, so that the multiply is
  // built from the operand bits alone and not from sign-extended words.
  logic signed [ TW_TOP_W-1:0] part_top_o5[4];
  logic signed [ TW_MID_W-1:0] part_mid_o5[4];
  logic signed [ TW_LOW_W-1:0] part_low_o5[4];
  logic signed [PART_W-1:0] product_o6 [4];
  logic signed [  XF_W-1:0] factor_a   [4];
  logic signed [COEF_W-1:0] factor_b   [4];

  assign factor_a[0] = scaled_o4.re;
  assign factor_b[0] = tw_cos_o4;
  assign factor_a[1] = scaled_o4.im;
  assign factor_b[1] = tw_sin_o4;
  assign factor_a[2] = scaled_o4.im;
  assign factor_b[2] = tw_cos_o4;
  assign factor_a[3] = scaled_o4.re;
  assign factor_b[3] = tw_sin_o4;

  for (genvar i = 0; i < 4; i++) begin : g_product
    always_ff @(posedge clk) begin
      if (out_valid[3]) begin
        part_top_o5[i] <= TW_TOP_W'(factor_a[i]) * TW_TOP_W'($signed(factor_b[i][COEF_W-1:11]));
        part_mid_o5[i] <= TW_MID_W'(factor_a[i]) * TW_MID_W'($signed({1'b0, factor_b[i][10:5]}));
        part_low_o5[i] <= TW_LOW_W'(factor_a[i]) * TW_LOW_W'($signed({1'b0, factor_b[i][4:0]}));
      end
      if (out_valid[4]) begin
        product_o6[i] <= (PART_W'(part_top_o5[i]) <<< 11) + (PART_W'(part_mid_o5[i]) <<< 5) +
                         PART_W'(part_low_o5[i]);
      end
    end
  end

  // O7: complex sum and rounding
  logic signed [PART_W-1:0] sum_re;
  logic signed [PART_W-1:0] sum_im;

  assign sum_re = product_o6[0] + product_o6[1] + PART_W'(1 << (COEF_FRAC - 1));
  assign sum_im = product_o6[2] - product_o6[3] + PART_W'(1 << (COEF_FRAC - 1));

  always_ff @(posedge clk) begin
    if (out_valid[5]) begin
      ram_wdata.re <= sum_re[COEF_FRAC+:XF_W];
      ram_wdata.im <= sum_im[COEF_FRAC+:XF_W];
    end
  end

  // Rounded-off fraction and guard bits, zero by the scaling bound
  logic unused_round;

  assign unused_round = ^{sum_re[PART_W-1-:2], sum_re[COEF_FRAC-1:0],
                          sum_im[PART_W-1-:2], sum_im[COEF_FRAC-1:0]};

  assign wr_fire = out_valid[6] && !cfg.dry;

  // Output peak of a dry run, in the form (v xor sign)
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dry_peak <= '0;
    end else if (start) begin
      dry_peak <= '0;
    end else if (out_valid[0]) begin
      dry_peak <= dry_peak | (out_value_o1.re[DRY_PEAK_W-1:0] ^ {DRY_PEAK_W{out_value_o1.re[WIDE_W-1]}})
                           | (out_value_o1.im[DRY_PEAK_W-1:0] ^ {DRY_PEAK_W{out_value_o1.im[WIDE_W-1]}});
    end
  end

  // ==========================================================================
  // Port and completion
  // ==========================================================================
  logic [BODY_ADDR_W-1:0] out_count;

  assign ram_en   = rd_issue || wr_fire;
  assign ram_we   = wr_fire;
  assign ram_addr = wr_fire ? out_addr[OUT_LAT-1] : main_addr(pass_a, rd_index, rd_group);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      out_count <= '0;
      done      <= 1'b0;
    end else if (start) begin
      out_count <= '0;
      done      <= 1'b0;
    end else begin
      done <= 1'b0;
      if (out_valid[OUT_LAT-1]) begin
        out_count <= out_count + 1'b1;
        if (out_count == BODY_ADDR_W'(BODY_LEN - 1)) begin
          done <= 1'b1;
        end
      end
    end
  end

endmodule
