// ============================================================================
// dld_xf_engine.sv : in-place 3,780-point transform engine
// ============================================================================

module dld_xf_engine
  import dld_pkg::*;
  import dld_xform_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Jobs
    input  logic       job_valid,
    input  dld_xf_op_e job_op,
    input  logic       job_load,
    input  logic       load_abort,
    output logic       job_done,
    output logic       engine_idle,
    output dld_exp_t   result_exp,

    // Load stream
    input  logic         load_valid,
    output logic         load_ready,
    input  dld_xf_load_t load_data,
    input  dld_exp_t     load_exp,

    // Read port
    input  logic           rd_en,
    input  dld_body_addr_t rd_addr,
    output dld_cplx16_t    rd_data,

    // Read-modify-write streams
    output logic        rmw_out_valid,
    input  logic        rmw_out_ready,
    output dld_xf_rmw_t rmw_out_data,
    input  logic        rmw_in_valid,
    output logic        rmw_in_ready,
    input  dld_xf_rmw_t rmw_in_data
);

  localparam int unsigned RMW_DEPTH = 4;
  localparam int unsigned RMW_CNT_W = $clog2(RMW_DEPTH + 1);
  localparam dld_body_addr_t LAST_ADDR = BODY_ADDR_W'(BODY_LEN - 1);

  typedef enum logic [3:0] {
    ST_IDLE      = 4'd0,
    ST_LOAD      = 4'd1,
    ST_DRY_START = 4'd2,
    ST_DRY       = 4'd3,
    ST_PREP1     = 4'd4,
    ST_PASS1     = 4'd5,
    ST_PREP2     = 4'd6,
    ST_PASS2     = 4'd7,
    ST_RMW       = 4'd8,
    ST_FINISH    = 4'd9
  } state_e;

  state_e                          state;
  dld_xf_op_e                      op;
  dld_exp_t                        exp_work;
  logic           [   SHIFT_W-1:0] shift;
  logic           [    PEAK_W-1:0] peak;
  logic                            pass_done;
  logic           [DRY_PEAK_W-1:0] dry_peak;
  logic                            first_pass;
  dld_body_addr_t                  load_addr;
  logic                            load_fire;
  logic                            load_end;
  logic                            rmw_write;
  logic                            rmw_end;
  dld_body_addr_t                  rmw_wr_addr;

  // ==========================================================================
  // Job control
  // ==========================================================================
  function automatic state_e after_load(dld_xf_op_e kind);
    case (kind)
      XF_OP_FWD, XF_OP_INV: return ST_DRY_START;
      XF_OP_RMW:            return ST_RMW;
      default:              return ST_FINISH;
    endcase
  endfunction

  // Shift is the peak's bit length less the margin, never negative
  function automatic logic [SHIFT_W-1:0] peak_shift(logic [PEAK_W-1:0] value);
    logic [SHIFT_W-1:0] result;
    result = '0;
    for (int b = PEAK_MARGIN; b < PEAK_W; b++) begin
      if (value[b]) begin
        result = SHIFT_W'(b - PEAK_MARGIN + 1);
      end
    end
    return result;
  endfunction

  function automatic logic [SHIFT_W-1:0] dry_shift(logic [DRY_PEAK_W-1:0] value);
    logic [SHIFT_W-1:0] result;
    result = '0;
    for (int b = DRY_MARGIN; b < DRY_PEAK_W; b++) begin
      if (value[b]) begin
        result = SHIFT_W'(b - DRY_MARGIN + 1);
      end
    end
    return result;
  endfunction

  // A last flag before the 3,780th word ends the load early, so a short load
  // cannot hang the engine
  assign load_end = load_fire && ((load_addr == LAST_ADDR) || load_data.last);
  assign rmw_end  = rmw_write && (rmw_wr_addr == LAST_ADDR);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state      <= ST_IDLE;
      op         <= XF_OP_FWD;
      exp_work   <= '0;
      result_exp <= '0;
      shift      <= '0;
      job_done   <= 1'b0;
    end else begin
      job_done <= 1'b0;
      case (state)
        ST_IDLE: begin
          if (job_valid) begin
            op       <= job_op;
            exp_work <= result_exp;
            state    <= job_load ? ST_LOAD : after_load(job_op);
          end
        end
        ST_LOAD: begin
          if (load_fire) begin
            exp_work <= load_exp;
          end
          if (load_end) begin
            state <= after_load(op);
          end else if (load_abort) begin
            state <= ST_IDLE;
          end
        end
        ST_DRY_START: begin
          state <= ST_DRY;
        end
        ST_DRY: begin
          if (pass_done) begin
            shift <= dry_shift(dry_peak);
            state <= ST_PREP1;
          end
        end
        ST_PREP1: begin
          state <= ST_PASS1;
        end
        ST_PASS1: begin
          if (pass_done) begin
            exp_work <= exp_work + EXP_W'(shift);
            state    <= ST_PREP2;
          end
        end
        ST_PREP2: begin
          shift <= peak_shift(peak);
          state <= ST_PASS2;
        end
        ST_PASS2: begin
          if (pass_done) begin
            exp_work <= exp_work + EXP_W'(shift);
            state    <= ST_FINISH;
          end
        end
        ST_RMW: begin
          if (rmw_end) begin
            exp_work <= rmw_in_data.exp;
            state    <= ST_FINISH;
          end
        end
        default: begin
          result_exp <= exp_work;
          job_done   <= 1'b1;
          state      <= ST_IDLE;
        end
      endcase
    end
  end

  assign engine_idle = (state == ST_IDLE);

  // ==========================================================================
  // Buffer and port selection
  // ==========================================================================
  logic           ram_en;
  logic           ram_we;
  dld_body_addr_t ram_addr;
  dld_cplx16_t    ram_wdata;
  dld_cplx16_t    ram_rdata;
  logic           pass_en;
  logic           pass_we;
  dld_body_addr_t pass_addr;
  dld_cplx16_t    pass_wdata;
  logic           rmw_read;
  dld_body_addr_t rmw_rd_addr;
  logic           client_en_s1;
  dld_body_addr_t client_addr_s1;

  always_comb begin
    ram_en    = 1'b0;
    ram_we    = 1'b0;
    ram_addr  = client_addr_s1;
    ram_wdata = load_data.data;
    case (state)
      ST_LOAD: begin
        ram_en   = load_fire;
        ram_we   = 1'b1;
        ram_addr = load_addr;
      end
      ST_DRY, ST_PASS1, ST_PASS2: begin
        ram_en    = pass_en;
        ram_we    = pass_we;
        ram_addr  = pass_addr;
        ram_wdata = pass_wdata;
      end
      ST_RMW: begin
        ram_en    = rmw_write || rmw_read;
        ram_we    = rmw_write;
        ram_addr  = rmw_write ? rmw_wr_addr : rmw_rd_addr;
        ram_wdata = rmw_in_data.data;
      end
      ST_IDLE: begin
        ram_en = client_en_s1;
      end
      default: begin
        ram_en = 1'b0;
      end
    endcase
  end

  // Fifteen 256 x 32 macros, which hold 36,864 bits fewer than two 2048 x 39
  dld_ram_sp #(
      .WORDS(BODY_LEN),
      .WIDTH($bits(dld_cplx16_t))
  ) u_buffer (
      .clk  (clk),
      .en   (ram_en),
      .we   (ram_we),
      .addr (ram_addr),
      .wdata(ram_wdata),
      .rdata(ram_rdata)
  );

  // Block peak over every word written, in the form (v xor sign). The
  // written word is registered first, because the port selection and the
  // peak in one cycle missed timing. A pass ends at least two cycles before
  // the peak is read in ST_PREP2, so the last word is still counted.
  logic        peak_wr_s1;
  dld_cplx16_t peak_data_s1;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak_wr_s1 <= 1'b0;
    end else begin
      peak_wr_s1 <= ram_en && ram_we;
    end
  end

  always_ff @(posedge clk) begin
    peak_data_s1 <= ram_wdata;
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      peak <= '0;
    end else if ((state == ST_IDLE && job_valid) || state == ST_PREP1 || state == ST_PREP2) begin
      peak <= '0;
    end else if (peak_wr_s1) begin
      peak <= peak | (peak_data_s1.re[PEAK_W-1:0] ^ {PEAK_W{peak_data_s1.re[XF_W-1]}})
                   | (peak_data_s1.im[PEAK_W-1:0] ^ {PEAK_W{peak_data_s1.im[XF_W-1]}});
    end
  end

  // ==========================================================================
  // Load
  // ==========================================================================
  assign load_ready = (state == ST_LOAD);
  assign load_fire  = load_valid && load_ready;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      load_addr <= '0;
    end else if (state == ST_IDLE) begin
      load_addr <= '0;
    end else if (load_fire) begin
      load_addr <= load_addr + 1'b1;
    end
  end

  // ==========================================================================
  // Transform passes
  // ==========================================================================
  dld_xf_pass_cfg_t pass_cfg;

  assign first_pass       = (state == ST_DRY_START) || (state == ST_DRY)
                            || (state == ST_PREP1) || (state == ST_PASS1);
  assign pass_cfg.pass = (first_pass == (op == XF_OP_FWD)) ? PASS_A : PASS_B;
  assign pass_cfg.inverse = (op == XF_OP_INV);
  assign pass_cfg.twiddle = first_pass;
  assign pass_cfg.dry = (state == ST_DRY_START) || (state == ST_DRY);
  assign pass_cfg.shift = shift;

  dld_xf_pass u_pass (
      .clk      (clk),
      .rst_n    (rst_n),
      .start    (state == ST_DRY_START || state == ST_PREP1 || state == ST_PREP2),
      .cfg      (pass_cfg),
      .done     (pass_done),
      .dry_peak (dry_peak),
      .ram_en   (pass_en),
      .ram_we   (pass_we),
      .ram_addr (pass_addr),
      .ram_wdata(pass_wdata),
      .ram_rdata(ram_rdata)
  );

  // ==========================================================================
  // Read-modify-write pass
  // ==========================================================================
  logic                           rmw_pending;
  logic                           rmw_rd_more;
  logic           [RMW_CNT_W-1:0] rmw_count;
  dld_xf_rmw_t                    rmw_push;
  logic                           rmw_push_ready;
  dld_body_addr_t                 rmw_pending_addr;

  assign rmw_in_ready = (state == ST_RMW);
  assign rmw_write = rmw_in_valid && rmw_in_ready;
  assign rmw_read     = (state == ST_RMW) && rmw_rd_more && !rmw_write && rmw_push_ready
                        && (rmw_count + RMW_CNT_W'(rmw_pending) < RMW_CNT_W'(RMW_DEPTH));

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rmw_rd_addr <= '0;
      rmw_wr_addr <= '0;
      rmw_rd_more <= 1'b0;
      rmw_pending <= 1'b0;
    end else if (state != ST_RMW) begin
      rmw_rd_addr <= '0;
      rmw_wr_addr <= '0;
      rmw_rd_more <= 1'b1;
      rmw_pending <= 1'b0;
    end else begin
      rmw_pending <= rmw_read;
      if (rmw_read) begin
        rmw_rd_addr <= rmw_rd_addr + 1'b1;
        if (rmw_rd_addr == LAST_ADDR) begin
          rmw_rd_more <= 1'b0;
        end
      end
      if (rmw_write) begin
        rmw_wr_addr <= rmw_wr_addr + 1'b1;
      end
    end
  end

  always_ff @(posedge clk) begin
    if (rmw_read) begin
      rmw_pending_addr <= rmw_rd_addr;
    end
  end

  // The returned address and last flag are checked by the bound checker only
  logic unused_rmw;
  assign unused_rmw = ^{rmw_in_data.addr, rmw_in_data.last};

  assign rmw_push.addr = rmw_pending_addr;
  assign rmw_push.data = ram_rdata;
  assign rmw_push.exp = exp_work;
  assign rmw_push.last = (rmw_pending_addr == LAST_ADDR);

  dld_fifo #(
      .WIDTH($bits(dld_xf_rmw_t)),
      .DEPTH(RMW_DEPTH)
  ) u_rmw_fifo (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (state != ST_RMW),
      .in_valid (rmw_pending),
      .in_ready (rmw_push_ready),
      .in_data  (rmw_push),
      .out_valid(rmw_out_valid),
      .out_ready(rmw_out_ready),
      .out_data (rmw_out_data),
      .count    (rmw_count)
  );

  // ==========================================================================
  // Client read port, three cycles from request to data
  // ==========================================================================
  logic client_en_s2;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      client_en_s1 <= 1'b0;
      client_en_s2 <= 1'b0;
    end else begin
      client_en_s1 <= rd_en;
      client_en_s2 <= client_en_s1;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_en) begin
      client_addr_s1 <= rd_addr;
    end
    if (client_en_s2) begin
      rd_data <= ram_rdata;
    end
  end

endmodule
