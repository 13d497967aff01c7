// ============================================================================
// dld_tb_dram_queue.sv : address queue of the DRAM model
// ============================================================================
// Fixed arrays only, so that the simulator keeps its compiled form.
module dld_tb_dram_queue #(
    parameter int unsigned ID_W       = 4,
    parameter int unsigned ADDR_W     = 32,
    parameter int unsigned QUEUE_LOG2 = 5
) (
    input logic clk,
    input logic rst_n,

    input logic              push,
    input logic [  ID_W-1:0] push_id,
    input logic [ADDR_W-1:0] push_addr,
    input logic [       7:0] push_len,

    input  logic              pop,
    output logic [  ID_W-1:0] head_id,
    output logic [ADDR_W-1:0] head_addr,
    output logic [       7:0] head_len,
    output logic [QUEUE_LOG2:0] count
);

  localparam int unsigned DEPTH = 1 << QUEUE_LOG2;

  logic [  ID_W-1:0] id_q  [DEPTH];
  logic [ADDR_W-1:0] addr_q[DEPTH];
  logic [       7:0] len_q [DEPTH];
  logic [QUEUE_LOG2:0] head, tail;

  initial begin
    head = '0;
    tail = '0;
  end

  assign count     = tail - head;
  assign head_id   = id_q[head[QUEUE_LOG2-1:0]];
  assign head_addr = addr_q[head[QUEUE_LOG2-1:0]];
  assign head_len  = len_q[head[QUEUE_LOG2-1:0]];

  always @(posedge clk) begin
    if (!rst_n) begin
      head <= '0;
      tail <= '0;
    end else begin
      if (push) begin
        id_q[tail[QUEUE_LOG2-1:0]]   <= push_id;
        addr_q[tail[QUEUE_LOG2-1:0]] <= push_addr;
        len_q[tail[QUEUE_LOG2-1:0]]  <= push_len;
        tail                         <= tail + 1'b1;
      end
      if (pop) head <= head + 1'b1;
    end
  end

endmodule
