// ============================================================================
// dld_ctrl_apb.sv : APB4 slave and table request sequencer
// ============================================================================

module dld_ctrl_apb
  import dld_pkg::*;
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
    output logic                  pready,
    output logic [APB_DATA_W-1:0] prdata,
    output logic                  pslverr,

    // Register file port
    output logic                  apb_reg_access,
    output logic                  apb_reg_write,
    output logic [TBL_ADDR_W-1:0] apb_reg_word,
    output logic [APB_DATA_W-1:0] apb_reg_wdata,
    output logic [           3:0] apb_reg_strb,
    input  logic                  reg_apb_hit,
    input  logic                  reg_apb_refuse,
    input  logic [APB_DATA_W-1:0] reg_apb_rdata,

    // Table bus
    input  logic                          tbl_open,
    output dld_tbl_req_t                  ctrl_all_tbl_req,
    input  logic         [TBL_DATA_W-1:0] all_ctrl_tbl_rdata,

    // Error strobe toward the counters
    output logic apb_stats_error
);

  // ==========================================================================
  // Region sizes in words
  // ==========================================================================
  localparam int unsigned REGION_W = 4;

  function automatic logic [TBL_ADDR_W:0] region_words(input logic [REGION_W-1:0] region);
    case (region)
      TBL_HDR:   region_words = 11'd192;
      TBL_RRC:   region_words = 11'd65;
      TBL_SI:    region_words = 11'd320;
      TBL_PERM0: region_words = 11'd1024;
      TBL_PERM1: region_words = 11'd1024;
      TBL_PERM2: region_words = 11'd1024;
      TBL_PERM3: region_words = 11'd708;
      TBL_NR:    region_words = SMALL ? 11'd0 : 11'd256;
      TBL_LDPC0: region_words = 11'd1024;
      TBL_LDPC1: region_words = 11'd512;
      TBL_OUTER: region_words = 11'd4;
      default:   region_words = 11'd0;
    endcase
  endfunction

  // ==========================================================================
  // Transfer state
  // ==========================================================================
  typedef enum logic [1:0] {
    APB_IDLE,
    APB_RESP,
    APB_TBL_WAIT
  } apb_state_e;

  apb_state_e                  state_q;
  logic                        access;
  logic       [  REGION_W-1:0] region;
  logic       [TBL_ADDR_W-1:0] word;
  logic                        is_reg;
  logic                        is_tbl;
  logic                        tbl_error;
  logic                        tbl_go;
  logic                        reg_done;
  logic                        reg_error;
  logic       [  TBL_RD_LAT:0] rd_pipe_q;

  // Byte offset within a word is ignored
  logic                        unused_paddr;

  assign unused_paddr = ^paddr[1:0];

  assign access = psel && penable && (state_q == APB_IDLE);
  assign region = paddr[APB_ADDR_W-1:APB_ADDR_W-REGION_W];
  assign word   = paddr[TBL_ADDR_W+1:2];
  assign is_reg = (region == '0);
  assign is_tbl = !is_reg && ({1'b0, word} < region_words(region));

  // Full words only on the table bus, and only while the receiver is stopped
  assign tbl_error = !is_reg && (!is_tbl || !tbl_open || (pwrite && (pstrb != 4'hF)));
  assign tbl_go    = access && !is_reg && !tbl_error;
  assign reg_done  = access && (is_reg || tbl_error);
  assign reg_error = is_reg ? (!reg_apb_hit || reg_apb_refuse) : tbl_error;

  // Register file strobes
  assign apb_reg_access = access && is_reg;
  assign apb_reg_write  = pwrite;
  assign apb_reg_word   = word;
  assign apb_reg_wdata  = pwdata;
  assign apb_reg_strb   = pstrb;

  // ==========================================================================
  // Sequencer
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      state_q   <= APB_IDLE;
      pready    <= 1'b0;
      pslverr   <= 1'b0;
      prdata    <= '0;
      rd_pipe_q <= '0;
    end else begin
      pready    <= 1'b0;
      pslverr   <= 1'b0;
      prdata    <= '0;
      rd_pipe_q <= {rd_pipe_q[TBL_RD_LAT-1:0], tbl_go && !pwrite};

      case (state_q)
        APB_IDLE: begin
          if (reg_done) begin
            state_q <= APB_RESP;
            pready  <= 1'b1;
            pslverr <= reg_error;
            if (!pwrite && !reg_error) begin
              prdata <= reg_apb_rdata;
            end
          end else if (tbl_go && pwrite) begin
            state_q <= APB_RESP;
            pready  <= 1'b1;
          end else if (tbl_go) begin
            state_q <= APB_TBL_WAIT;
          end
        end

        // The request is on the bus while rd_pipe_q[0] is set
        APB_TBL_WAIT: begin
          if (rd_pipe_q[TBL_RD_LAT]) begin
            state_q <= APB_RESP;
            pready  <= 1'b1;
            prdata  <= all_ctrl_tbl_rdata;
          end
        end

        default: begin
          state_q <= APB_IDLE;
        end
      endcase
    end
  end

  // ==========================================================================
  // Table request
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      ctrl_all_tbl_req <= '0;
    end else begin
      ctrl_all_tbl_req.valid <= tbl_go;
      if (tbl_go) begin
        ctrl_all_tbl_req.write <= pwrite;
        ctrl_all_tbl_req.sel   <= dld_tbl_sel_e'(region);
        ctrl_all_tbl_req.addr  <= word;
        ctrl_all_tbl_req.wdata <= pwrite ? pwdata : '0;
      end
    end
  end

  // Counted from a register in the response cycle, because the decode of a
  // refused address into the counter missed timing
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      apb_stats_error <= 1'b0;
    end else begin
      apb_stats_error <= access && reg_done && reg_error;
    end
  end

endmodule
