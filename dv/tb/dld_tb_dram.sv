// ============================================================================
// dld_tb_dram.sv : AXI4 DRAM model with random stalls and error injection
// ============================================================================
// Fixed arrays only, because queues and associative arrays make the
// simulator step down to its slower program form.
module dld_tb_dram #(
    parameter int unsigned ID_W       = 4,
    parameter int unsigned ADDR_W     = 32,
    parameter int unsigned DATA_W     = 128,
    parameter int unsigned MEM_BYTES  = 1 << 24,
    parameter int unsigned QUEUE_LOG2 = 5
) (
    input logic clk,
    input logic rst_n,

    // Stall probability in 1/256 per channel and cycle, 256 holds every channel
    input logic [ 8:0] stall_level,
    input logic [31:0] seed,

    // No new write response or read beat is offered while hold is high
    input logic hold,

    // Every Nth write beat or read burst answered with SLVERR, 0 is never
    input  logic [15:0] write_error_every,
    input  logic [15:0] read_error_every,
    output logic [31:0] write_errors,
    output logic [31:0] read_errors,

    // An edge of erase_kick makes the next read burst fail on erase_attempts
    // tries at its address, after which its cycle is kept in erased_cycle
    input  logic        erase_kick,
    input  logic [ 7:0] erase_attempts,
    input  logic [63:0] cycle,
    output logic [31:0] erasures,
    output logic [63:0] erased_cycle,

    input  logic [  ID_W-1:0] awid,
    input  logic [ADDR_W-1:0] awaddr,
    input  logic [       7:0] awlen,
    input  logic              awvalid,
    output logic              awready,
    input  logic [DATA_W-1:0] wdata,
    input  logic              wlast,
    input  logic              wvalid,
    output logic              wready,
    output logic [  ID_W-1:0] bid,
    output logic [       1:0] bresp,
    output logic              bvalid,
    input  logic              bready,
    input  logic [  ID_W-1:0] arid,
    input  logic [ADDR_W-1:0] araddr,
    input  logic [       7:0] arlen,
    input  logic              arvalid,
    output logic              arready,
    output logic [  ID_W-1:0] rid,
    output logic [DATA_W-1:0] rdata,
    output logic [       1:0] rresp,
    output logic              rlast,
    output logic              rvalid,
    input  logic              rready
);

  localparam int unsigned BEAT_BYTES = DATA_W / 8;
  localparam int unsigned BEATS = MEM_BYTES / BEAT_BYTES;
  localparam int unsigned BEAT_W = $clog2(BEATS);
  localparam int unsigned DEPTH = 1 << QUEUE_LOG2;
  localparam logic [1:0] RESP_OKAY = 2'b00;
  localparam logic [1:0] RESP_SLVERR = 2'b10;

  // Memory of beats, the address taken modulo its size
  logic [DATA_W-1:0] mem[BEATS];

  initial begin
    for (int beat = 0; beat < BEATS; beat++) mem[beat] = '0;
  end

  function automatic logic [BEAT_W-1:0] beat_of(input logic [ADDR_W-1:0] addr,
                                                 input logic [7:0] offset);
    return BEAT_W'(addr / BEAT_BYTES) + BEAT_W'(offset);
  endfunction

  // ==========================================================================
  // Stall draws, restarted from the seed in reset
  // ==========================================================================
  logic [31:0] draw_state;
  logic [ 4:0] stall;

  initial begin
    draw_state   = 32'h1;
    stall        = '0;
    write_errors = '0;
    read_errors  = '0;
  end

  function automatic logic [31:0] xorshift(input logic [31:0] state);
    logic [31:0] next;
    next = state ^ (state << 13);
    next = next ^ (next >> 17);
    next = next ^ (next << 5);
    return next;
  endfunction

  function automatic logic stalled(input logic [7:0] draw);
    return stall_level[8] || ({1'b0, draw} < stall_level);
  endfunction

  always @(posedge clk) begin
    logic [31:0] next;
    logic [31:0] more;
    next = !rst_n ? (seed | 32'h1) : xorshift(draw_state);
    more = xorshift(next);
    draw_state <= more;
    stall <= {
      stalled(more[7:0]), stalled(next[31:24]), stalled(next[23:16]), stalled(next[15:8]),
      stalled(next[7:0])
    };
  end

  // ==========================================================================
  // Write path
  // ==========================================================================
  logic [  ID_W-1:0] aw_head_id;
  logic [ADDR_W-1:0] aw_head_addr;
  logic [       7:0] aw_head_len;
  logic              aw_pop;
  logic [  ID_W-1:0] b_id  [DEPTH];
  logic [       1:0] b_resp[DEPTH];
  logic [QUEUE_LOG2:0] b_head, b_tail;
  logic [       7:0] w_beat;
  logic              w_failed;
  logic [      15:0] w_error_count;

  logic [QUEUE_LOG2:0] aw_count;
  logic [QUEUE_LOG2:0] b_count;

  assign b_count = b_tail - b_head;
  assign awready = rst_n && !stall[0] && aw_count < DEPTH && b_count < DEPTH - 1;
  assign wready  = rst_n && !stall[2] && aw_count != 0;
  assign aw_pop  = wvalid && wready && w_beat == aw_head_len;

  dld_tb_dram_queue #(
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .QUEUE_LOG2(QUEUE_LOG2)
  ) u_aw_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (awvalid && awready),
      .push_id  (awid),
      .push_addr(awaddr),
      .push_len (awlen),
      .pop      (aw_pop),
      .head_id  (aw_head_id),
      .head_addr(aw_head_addr),
      .head_len (aw_head_len),
      .count    (aw_count)
  );

  initial begin
    b_head        = '0;
    b_tail        = '0;
    w_beat        = '0;
    w_failed      = 1'b0;
    w_error_count = '0;
    bvalid        = 1'b0;
    bid           = '0;
    bresp         = RESP_OKAY;
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      b_head   <= '0;
      b_tail   <= '0;
      w_beat   <= '0;
      w_failed <= 1'b0;
      bvalid   <= 1'b0;
    end else begin
      logic fail;

      // A failed beat stores nothing and turns the burst's response to SLVERR
      if (wvalid && wready) begin
        fail = 1'b0;
        if (write_error_every != 0) begin
          if (w_error_count + 16'd1 >= write_error_every) begin
            w_error_count <= '0;
            fail = 1'b1;
            write_errors <= write_errors + 1;
          end else begin
            w_error_count <= w_error_count + 16'd1;
          end
        end
        if (!fail) mem[beat_of(aw_head_addr, w_beat)] <= wdata;
        if (w_beat == aw_head_len) begin
          if (!wlast) $error("DRAM model: wlast missing at the end of a write burst");
          b_id[b_tail[QUEUE_LOG2-1:0]]   <= aw_head_id;
          b_resp[b_tail[QUEUE_LOG2-1:0]] <= (w_failed || fail) ? RESP_SLVERR : RESP_OKAY;
          b_tail                         <= b_tail + 1'b1;
          w_beat                         <= '0;
          w_failed                       <= 1'b0;
        end else begin
          if (wlast) $error("DRAM model: wlast before the end of a write burst");
          w_beat   <= w_beat + 8'd1;
          w_failed <= w_failed || fail;
        end
      end

  // A response once offered stays until taken
      if (bvalid && bready) bvalid <= 1'b0;
      if ((!bvalid || bready) && b_count != 0 && !stall[3] && !hold) begin
        bvalid <= 1'b1;
        bid    <= b_id[b_head[QUEUE_LOG2-1:0]];
        bresp  <= b_resp[b_head[QUEUE_LOG2-1:0]];
        b_head <= b_head + 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read path
  // ==========================================================================
  logic [  ID_W-1:0] ar_head_id;
  logic [ADDR_W-1:0] ar_head_addr;
  logic [       7:0] ar_head_len;
  logic              ar_pop;
  logic              r_offer;
  logic [       7:0] r_beat;
  logic              r_failed;
  logic [      15:0] r_error_count;
  logic              erase_kick_q;
  logic              erase_armed;
  logic              erase_latched;
  logic [ADDR_W-1:0] erase_addr;
  logic [       7:0] erase_tries;

  logic [QUEUE_LOG2:0] ar_count;

  assign arready = rst_n && !stall[1] && ar_count < DEPTH;
  assign r_offer = (!rvalid || rready) && ar_count != 0 && !stall[4] && !hold;
  assign ar_pop  = r_offer && r_beat == ar_head_len;

  dld_tb_dram_queue #(
      .ID_W      (ID_W),
      .ADDR_W    (ADDR_W),
      .QUEUE_LOG2(QUEUE_LOG2)
  ) u_ar_queue (
      .clk      (clk),
      .rst_n    (rst_n),
      .push     (arvalid && arready),
      .push_id  (arid),
      .push_addr(araddr),
      .push_len (arlen),
      .pop      (ar_pop),
      .head_id  (ar_head_id),
      .head_addr(ar_head_addr),
      .head_len (ar_head_len),
      .count    (ar_count)
  );

  initial begin
    r_beat        = '0;
    r_failed      = 1'b0;
    r_error_count = '0;
    rvalid        = 1'b0;
    rid           = '0;
    rdata         = '0;
    rresp         = RESP_OKAY;
    rlast         = 1'b0;
    erase_kick_q  = 1'b0;
    erase_armed   = 1'b0;
    erase_latched = 1'b0;
    erase_addr    = '0;
    erase_tries   = '0;
    erasures      = '0;
    erased_cycle  = '0;
  end

  always @(posedge clk) begin
    erase_kick_q <= erase_kick;
    if (!rst_n) begin
      r_beat        <= '0;
      r_failed      <= 1'b0;
      rvalid        <= 1'b0;
      erase_armed   <= 1'b0;
      erase_latched <= 1'b0;
    end else begin
      logic fail;
      logic erase_hit;

      if (erase_kick !== erase_kick_q) begin
        erase_armed   <= 1'b1;
        erase_latched <= 1'b0;
        erase_tries   <= '0;
      end

      if (rvalid && rready) rvalid <= 1'b0;
      if (r_offer) begin

        // Error decisions are taken at the first beat of a burst
        fail = r_failed;
        if (r_beat == 0) begin
          if (read_error_every != 0) begin
            if (r_error_count + 16'd1 >= read_error_every) begin
              r_error_count <= '0;
              fail = 1'b1;
            end else begin
              r_error_count <= r_error_count + 16'd1;
            end
          end

          erase_hit = erase_armed && (!erase_latched || ar_head_addr == erase_addr);
          if (erase_hit) begin
            fail = 1'b1;
            erase_latched <= 1'b1;
            erase_addr    <= ar_head_addr;
            erase_tries   <= erase_tries + 8'd1;
            if (erase_tries + 8'd1 >= erase_attempts) begin
              erase_armed  <= 1'b0;
              erasures     <= erasures + 1;
              erased_cycle <= cycle;
            end
          end
          if (fail) read_errors <= read_errors + 1;
        end

        rvalid <= 1'b1;
        rid    <= ar_head_id;
        rresp  <= fail ? RESP_SLVERR : RESP_OKAY;
        rdata  <= fail ? '0 : mem[beat_of(ar_head_addr, r_beat)];
        rlast  <= r_beat == ar_head_len;
        if (r_beat == ar_head_len) begin
          r_beat   <= '0;
          r_failed <= 1'b0;
        end else begin
          r_beat   <= r_beat + 8'd1;
          r_failed <= fail;
        end
      end
    end
  end

endmodule
