// ============================================================================
// dld_outer_tsout.sv : TS packet FIFO and byte output port
// ============================================================================

module dld_outer_tsout
  import dld_pkg::*;
  import dld_outer_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Slot writes and bookkeeping from the packetizer
    input  logic                 pkt_out_wr_en,
    input  logic [TS_ADDR_W-1:0] pkt_out_wr_addr,
    input  logic [         31:0] pkt_out_wr_data,
    input  logic [ TS_CNT_W-1:0] pkt_out_visible_add,
    input  logic [ TS_SLOTS-1:0] pkt_out_error,
    output logic                 out_pkt_slot_free,

    // TS port
    output logic [7:0] ts_data,
    output logic       ts_valid,
    output logic       ts_start,
    output logic       ts_error,
    input  logic       ts_ready,

    // Events
    output logic out_pkt_out,
    output logic out_pkt_error
);

  // ==========================================================================
  // Read scheduling: writes own the port, reads fill a two-word queue
  // ==========================================================================
  typedef struct packed {
    logic [31:0] data;
    logic        first;
    logic        last;
    logic        error;
  } out_word_t;

  localparam int unsigned QUEUE_DEPTH = 2;

  logic [ TS_CNT_W-1:0] visible_q;
  logic [TS_SLOT_W-1:0] rd_slot_q;
  logic [          5:0] rd_word_q;
  logic                 rd_issue;
  logic                 rd_last_word;
  logic                 inflight_q;
  logic [          2:0] inflight_meta_q;
  logic [          1:0] queue_count;
  logic                 ram_en;
  logic [TS_ADDR_W-1:0] ram_addr;
  logic [TS_ADDR_W-1:0] rd_addr_q;
  logic [         31:0] ram_rdata;

  assign rd_last_word = (rd_word_q == 6'(TS_PKT_WORDS - 1));
  assign rd_issue     = !pkt_out_wr_en && (visible_q != '0) &&
                        ((32'(queue_count) + 32'(inflight_q)) < QUEUE_DEPTH);
  assign ram_en = pkt_out_wr_en || rd_issue;
  assign ram_addr = pkt_out_wr_en ? pkt_out_wr_addr : rd_addr_q;

  assign out_pkt_slot_free = rd_issue && rd_last_word;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      visible_q       <= '0;
      rd_slot_q       <= '0;
      rd_word_q       <= '0;
      rd_addr_q       <= '0;
      inflight_q      <= 1'b0;
      inflight_meta_q <= '0;
    end else begin
      visible_q  <= visible_q + pkt_out_visible_add - TS_CNT_W'(out_pkt_slot_free);
      inflight_q <= rd_issue;
      if (rd_issue) begin
        inflight_meta_q <= {
          (rd_word_q == '0), rd_last_word, |(pkt_out_error & (TS_SLOTS'(1) << rd_slot_q))
        };
        // Slots are contiguous, so the read address steps by one and wraps
        // with the slot index instead of being formed from it.
        rd_addr_q <= (rd_last_word && (rd_slot_q == TS_SLOT_W'(TS_SLOTS - 1))) ? '0
                                                                                : rd_addr_q + 1'b1;
        if (rd_last_word) begin
          rd_word_q <= '0;
          rd_slot_q <= (rd_slot_q == TS_SLOT_W'(TS_SLOTS - 1)) ? '0 : rd_slot_q + 1'b1;
        end else begin
          rd_word_q <= rd_word_q + 6'd1;
        end
      end
    end
  end

  dld_ram_sp #(
      .WORDS(TS_RAM_WORDS),
      .WIDTH(32)
  ) u_ram (
      .clk  (clk),
      .en   (ram_en),
      .we   (pkt_out_wr_en),
      .addr (ram_addr),
      .wdata(pkt_out_wr_data),
      .rdata(ram_rdata)
  );

  // ==========================================================================
  // Word queue and byte serializer
  // ==========================================================================
  out_word_t       queue_in;
  out_word_t       queue_out;
  logic            queue_valid;
  logic            queue_pop;
  logic      [1:0] byte_q;
  logic            take;
  logic            queue_in_ready;
  logic            unused_queue_in_ready;

  // Reads are issued only with room in the queue
  assign unused_queue_in_ready = queue_in_ready;

  assign queue_in = {ram_rdata, inflight_meta_q};

  dld_fifo #(
      .WIDTH($bits(out_word_t)),
      .DEPTH(QUEUE_DEPTH)
  ) u_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .clear    (1'b0),
      .in_valid (inflight_q),
      .in_ready (queue_in_ready),
      .in_data  (queue_in),
      .out_valid(queue_valid),
      .out_ready(queue_pop),
      .out_data (queue_out),
      .count    (queue_count)
  );

  // The queue words have no reset, so the flags are gated with the valid to
  // keep them low and known while the queue is empty.
  assign ts_valid  = queue_valid;
  assign ts_data   = queue_out.data[8*byte_q+:8];
  assign ts_start  = queue_valid && queue_out.first && (byte_q == 2'd0);
  assign ts_error  = queue_valid && queue_out.error;
  assign take      = ts_valid && ts_ready;
  assign queue_pop = take && (byte_q == 2'd3);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      byte_q <= '0;
    end else if (take) begin
      byte_q <= byte_q + 2'd1;
    end
  end

  assign out_pkt_out   = queue_pop && queue_out.last;
  assign out_pkt_error = out_pkt_out && queue_out.error;

endmodule
