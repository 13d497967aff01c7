// ============================================================================
// dld_tb_apb_loader.sv : plays a file of APB writes
// ============================================================================
module dld_tb_apb_loader #(
    parameter int unsigned ADDR_W = 16,
    parameter int unsigned DATA_W = 32
) (
    input  logic              clk,
    input  logic              kick,
    output logic              busy,
    output logic [      31:0] words,
    output logic [      31:0] errors,
    output logic              psel,
    output logic              penable,
    output logic [ADDR_W-1:0] paddr,
    output logic [DATA_W-1:0] pwdata,
    input  logic              pready,
    input  logic              pslverr
);

  string               file_dir;
  integer              file_fd;
  integer              file_got;
  logic   [ADDR_W-1:0] file_address;
  logic   [DATA_W-1:0] file_data;
  logic                kick_q;

  initial begin
    if (!$value$plusargs("sample_dir=%s", file_dir)) file_dir = ".";
    file_fd = 0;
    kick_q  = 1'b0;
    busy    = 1'b0;
    words   = '0;
    errors  = '0;
    psel    = 1'b0;
    penable = 1'b0;
    paddr   = '0;
    pwdata  = '0;
  end

  // One write per line, address and data in hex. Each write takes a setup
  // and an access cycle, and the next setup follows its completing edge.
  always @(posedge clk) begin
    kick_q <= kick;

    if (kick !== kick_q && !busy) begin
      if (file_fd != 0) $fclose(file_fd);
      file_fd = $fopen($sformatf("%s/apb_writes.hex", file_dir), "r");
      if (file_fd == 0) $fatal(1, "APB write file not found in %s", file_dir);
      words    <= '0;
      errors   <= '0;
      file_got = $fscanf(file_fd, "%h %h\n", file_address, file_data);
      if (file_got == 2) begin
        busy    <= 1'b1;
        psel    <= 1'b1;
        penable <= 1'b0;
        paddr   <= file_address;
        pwdata  <= file_data;
      end
    end else if (busy && !penable) begin
      penable <= 1'b1;
    end else if (busy && pready) begin
      words <= words + 1;
      if (pslverr) errors <= errors + 1;
      file_got = $fscanf(file_fd, "%h %h\n", file_address, file_data);
      penable <= 1'b0;
      if (file_got == 2) begin
        paddr  <= file_address;
        pwdata <= file_data;
      end else begin
        busy <= 1'b0;
        psel <= 1'b0;
      end
    end
  end

endmodule
