// ============================================================================
// dld_change_recorder.sv : writes a control bus to a file when it changes
// ============================================================================

module dld_change_recorder #(
    parameter int unsigned WIDTH = 32,
    parameter string       NAME  = "control"
) (
    input logic             clk,
    input logic             rst_n,
    input logic [WIDTH-1:0] data
);

  string              record_dir;
  integer             record_fd;
  longint             cycle;
  logic   [WIDTH-1:0] last_data;
  logic               seen;

  initial begin
    cycle     = 0;
    seen      = 1'b0;
    record_fd = 0;
    if ($value$plusargs("record_dir=%s", record_dir)) begin
      record_fd = $fopen($sformatf("%s/%s.txt", record_dir, NAME), "w");
      if (record_fd == 0) $fatal(1, "cannot open the record of %s", NAME);
    end
  end

  // One line per change: core cycle and new value in hex
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (!rst_n) begin
      seen <= 1'b0;
    end else if (record_fd != 0 && (!seen || data !== last_data)) begin
      $fdisplay(record_fd, "%0d %h", cycle, data);
      $fflush(record_fd);
      seen      <= 1'b1;
      last_data <= data;
    end
  end

  final if (record_fd != 0) $fclose(record_fd);

endmodule
