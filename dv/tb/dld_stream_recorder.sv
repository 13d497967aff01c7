// ============================================================================
// dld_stream_recorder.sv : writes every stream transfer to a file
// ============================================================================

module dld_stream_recorder #(
    parameter int unsigned WIDTH = 32,
    parameter string       NAME  = "stream"
) (
    input logic             clk,
    input logic             rst_n,
    input logic             valid,
    input logic             ready,
    input logic [WIDTH-1:0] data
);

  string  record_dir;
  integer record_fd;
  longint cycle;

  initial begin
    cycle     = 0;
    record_fd = 0;
    if ($value$plusargs("record_dir=%s", record_dir)) begin
      record_fd = $fopen($sformatf("%s/%s.txt", record_dir, NAME), "w");
      if (record_fd == 0) $fatal(1, "cannot open the record of %s", NAME);
    end
  end

  // One line per transfer: core cycle and payload in hex
  always @(posedge clk) begin
    cycle <= cycle + 1;
    if (record_fd != 0 && rst_n && valid && ready) begin
      $fdisplay(record_fd, "%0d %h", cycle, data);
      $fflush(record_fd);
    end
  end

  final if (record_fd != 0) $fclose(record_fd);

endmodule
