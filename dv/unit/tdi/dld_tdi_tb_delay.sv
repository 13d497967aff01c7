// ============================================================================
// dld_tdi_tb_delay.sv : fixed-latency channel delay for the DRAM model
// ============================================================================

module dld_tdi_tb_delay #(
    parameter int unsigned WIDTH = 32,
    parameter int unsigned DEPTH = 32
) (
    input  logic             clk,
    input  logic             rst_n,
    input  logic [     15:0] latency,
    input  logic             in_valid,
    output logic             in_ready,
    input  logic [WIDTH-1:0] in_data,
    output logic             out_valid,
    input  logic             out_ready,
    output logic [WIDTH-1:0] out_data
);

  localparam int unsigned PTR_W = $clog2(DEPTH);

  logic [WIDTH-1:0] data_q [DEPTH];
  logic [     31:0] stamp_q[DEPTH];
  logic [PTR_W-1:0] wr_ptr;
  logic [PTR_W-1:0] rd_ptr;
  logic [  PTR_W:0] count;
  logic [     31:0] now;

  // Each request leaves no earlier than latency cycles after it was taken
  assign in_ready  = (count != (PTR_W + 1)'(DEPTH));
  assign out_valid = (count != '0) && ((now - stamp_q[rd_ptr]) >= 32'(latency));
  assign out_data  = data_q[rd_ptr];

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      wr_ptr <= '0;
      rd_ptr <= '0;
      count  <= '0;
      now    <= '0;
    end else begin
      now <= now + 1'b1;
      if (in_valid && in_ready) begin
        data_q[wr_ptr]  <= in_data;
        stamp_q[wr_ptr] <= now;
        wr_ptr          <= wr_ptr + 1'b1;
      end
      if (out_valid && out_ready) begin
        rd_ptr <= rd_ptr + 1'b1;
      end
      count <= count + (PTR_W + 1)'(in_valid && in_ready) - (PTR_W + 1)'(out_valid && out_ready);
    end
  end

endmodule
