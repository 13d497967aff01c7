// ============================================================================
// dld_ldpc_ctrl.sv : codeword sequencing and termination
// ============================================================================

module dld_ldpc_ctrl
  import dld_pkg::*;
  import dld_ldpc_pkg::*;
(
    input logic          clk,
    input logic          rst_n,
    input logic          rx_enable,
    input dld_cfg_ldpc_t cfg_ldpc,

    // Table check
    input logic             tbl_check_busy,
    input logic [RATES-1:0] tbl_rate_bad,
    input logic             tbl_check_error,

    // Channel buffer
    input  logic                        cw_ready,
    input  dld_rate_e                   cw_rate,
    input  logic                        cw_disc,
    output logic                        cw_take,
    output logic                        chan_rd_en,
    output logic      [      COL_W-1:0] chan_rd_col,
    input  logic      [CHAN_WORD_W-1:0] chan_rd_data,

    // APP load and hard decision readout
    output logic                  load_wr_en,
    output logic [     COL_W-1:0] load_wr_col,
    output logic [APP_WORD_W-1:0] load_wr_data,
    output logic                  dump_rd_en,
    output logic [     COL_W-1:0] dump_rd_col,
    input  logic [APP_WORD_W-1:0] dump_rd_data,
    output logic                  dump_active,

    // Read and write phases
    output logic                   flush,
    output logic                   start,
    output dld_rate_e              start_rate,
    output logic      [ITER_W-1:0] iter_limit,
    output logic      [       1:0] offset,
    output logic                   iter_continue,
    input  logic                   iter_end,
    input  logic                   iter_fail,
    input  logic      [ITER_W-1:0] iter_num,

    // Output stage
    output logic                         hd_wr_en,
    output logic             [COL_W-1:0] hd_wr_col,
    output logic             [ CIRC-1:0] hd_wr_data,
    output logic                         out_start,
    output logic             [COL_W-1:0] out_cols,
    output dld_ldpc_result_t             out_result,
    input  logic                         out_busy,

    // Events and idle
    output logic          ldpc_demap_cw_done,
    output logic          ldpc_demap_cw_fail,
    output dld_ldpc_evt_t ldpc_ctrl_evt,
    output logic          idle
);

  typedef enum logic [2:0] {
    ST_IDLE     = 3'd0,
    ST_LOAD     = 3'd1,
    ST_RUN      = 3'd2,
    ST_WAIT_OUT = 3'd3,
    ST_DUMP     = 3'd4
  } state_e;

  localparam int unsigned BUDGET_W = RT_BUDGET_W + RT_BUDGET_SHIFT;

  state_e                   state;
  dld_rate_e                rate;
  logic                     disc;
  logic                     rt_abort;
  logic      [BUDGET_W-1:0] budget_left;
  logic      [   COL_W-1:0] col;
  logic                     rd_valid;
  logic      [   COL_W-1:0] rd_col;
  logic                     load_done;
  logic                     dump_done;
  logic      [  ITER_W-1:0] iters_done;
  logic                     stop;
  logic                     stop_rt;
  logic                     word_stop;
  logic                     refuse;
  dld_rate_e                take_rate;

  // ==========================================================================
  // Termination at the end of an iteration
  // ==========================================================================
  assign iters_done = iter_num + 1'b1;
  assign stop_rt    = rt_abort && cw_ready && (iters_done < iter_limit) && (budget_left == '0);
  assign stop       = !iter_fail || (iters_done >= iter_limit) || stop_rt;

  assign load_done  = (state == ST_LOAD) && rd_valid && (rd_col == COL_W'(BLOCK_COLS - 1))
                   && rx_enable;

  // Rate table padded to the four codes of the rate field
  logic [3:0] rate_bad;

  assign rate_bad = 4'(tbl_rate_bad);

  // The reserved rate code is decoded as rate 0.8.
  assign take_rate  = (cw_rate == RATE_04 || cw_rate == RATE_06) ? cw_rate : RATE_08;
  assign dump_done  = (state == ST_DUMP) && rd_valid && (rd_col == info_cols(rate) - 1'b1)
                   && rx_enable;
  assign word_stop  = (state == ST_RUN) && iter_end && stop && rx_enable;

  // ==========================================================================
  // State
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state         <= ST_IDLE;
      rate          <= RATE_04;
      refuse        <= 1'b0;
      disc          <= 1'b0;
      rt_abort      <= 1'b0;
      budget_left   <= '0;
      iter_limit    <= ITER_W'(1);
      offset        <= '0;
      col           <= '0;
      rd_valid      <= 1'b0;
      rd_col        <= '0;
      iter_continue <= 1'b0;
      out_result    <= '0;
    end else begin
      iter_continue <= 1'b0;
      rd_valid      <= chan_rd_en || dump_rd_en;
      rd_col        <= col;
      if (chan_rd_en || dump_rd_en) begin
        col <= col + 1'b1;
      end
      case (state)
        // A codeword waits while the table check runs
        ST_IDLE: begin
          col <= '0;
          if (cw_ready && !tbl_check_busy) begin
            state       <= ST_LOAD;
            rate        <= take_rate;
            refuse      <= rate_bad[take_rate];
            disc        <= cw_disc;
            rt_abort    <= cfg_ldpc.rt_abort;
            budget_left <= {cfg_ldpc.rt_budget, RT_BUDGET_SHIFT'(0)};
            offset      <= cfg_ldpc.offset;
            iter_limit  <= (cfg_ldpc.max_iters == '0) ? ITER_W'(1) : cfg_ldpc.max_iters;
          end
        end
        // A refused codeword is loaded only to be passed on undecoded
        ST_LOAD: begin
          if (budget_left != '0) begin
            budget_left <= budget_left - 1'b1;
          end
          if (load_done && refuse) begin
            state                <= ST_WAIT_OUT;
            out_result.rate      <= rate;
            out_result.disc      <= disc;
            out_result.converged <= 1'b0;
            out_result.iters     <= '0;
          end else if (load_done) begin
            state <= ST_RUN;
          end
        end
        ST_RUN: begin
          if (budget_left != '0) begin
            budget_left <= budget_left - 1'b1;
          end
          if (iter_end) begin
            if (word_stop) begin
              state                <= ST_WAIT_OUT;
              out_result.rate      <= rate;
              out_result.disc      <= disc;
              out_result.converged <= !iter_fail;
              out_result.iters     <= iters_done;
            end else begin
              iter_continue <= 1'b1;
            end
          end
        end
        ST_WAIT_OUT: begin
          col <= '0;
          if (!out_busy) begin
            state <= ST_DUMP;
          end
        end
        ST_DUMP: begin
          if (dump_done) begin
            state <= ST_IDLE;
          end
        end
        default: begin
          state <= ST_IDLE;
        end
      endcase

      // A stop abandons the codeword in any phase. The read and write
      // phases are flushed outside ST_RUN and the input drops its halves.
      if (!rx_enable) begin
        state         <= ST_IDLE;
        col           <= '0;
        iter_continue <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Channel load and hard decision dump
  // ==========================================================================
  assign chan_rd_en  = (state == ST_LOAD) && (col < COL_W'(BLOCK_COLS)) && !load_done;
  assign chan_rd_col = col;
  assign cw_take     = load_done;
  assign load_wr_en  = (state == ST_LOAD) && rd_valid;
  assign load_wr_col = rd_col;

  always_comb begin
    for (int p = 0; p < CIRC; p++) begin
      load_wr_data[p*APP_W+:APP_W] = APP_W'($signed(chan_rd_data[p*LLR_W+:LLR_W]));
    end
  end

  assign dump_active = (state == ST_DUMP);
  assign dump_rd_en  = (state == ST_DUMP) && (col < info_cols(rate)) && !dump_done;
  assign dump_rd_col = col;
  assign hd_wr_en    = (state == ST_DUMP) && rd_valid;
  assign hd_wr_col   = rd_col;
  assign out_start   = dump_done;
  assign out_cols    = info_cols(rate);

  always_comb begin
    for (int p = 0; p < CIRC; p++) begin
      hd_wr_data[p] = dump_rd_data[p*APP_W+APP_W-1];
    end
  end

  assign flush      = (state != ST_RUN) && !load_done;
  assign start      = load_done && !refuse;
  assign start_rate = rate;

  // ==========================================================================
  // Events
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ldpc_demap_cw_done <= 1'b0;
      ldpc_demap_cw_fail <= 1'b0;
      ldpc_ctrl_evt      <= '0;
    end else begin
      ldpc_demap_cw_done <= word_stop || (load_done && refuse);
      ldpc_demap_cw_fail    <= (word_stop && iter_fail) ||
                               (load_done && refuse);
      ldpc_ctrl_evt.cw_done <= word_stop || (load_done && refuse);
      ldpc_ctrl_evt.cw_fail  <= (word_stop && iter_fail) ||
                                (load_done && refuse);
      ldpc_ctrl_evt.rt_abort <= word_stop && iter_fail && stop_rt;
      ldpc_ctrl_evt.tbl_error <= tbl_check_error;
      ldpc_ctrl_evt.iters <= word_stop ? iters_done : '0;
    end
  end

  assign idle = (state == ST_IDLE) && !cw_ready && !out_busy;

endmodule
