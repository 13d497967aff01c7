// ============================================================================
// dld_ldpc_table.sv : circulant shift tables for all three rates
// ============================================================================

module dld_ldpc_table
  import dld_pkg::*;
  import dld_ldpc_pkg::*;
(
    input logic clk,
    input logic rst_n,

    // Table bus
    input  dld_tbl_req_t                  tbl_req,
    output logic         [TBL_DATA_W-1:0] tbl_rdata,

    // Decoder fetch, data one cycle after the grant
    input  logic                           fetch_req,
    input  logic           [TBL_LIN_W-1:0] fetch_addr,
    output logic                           fetch_grant,
    output dld_ldpc_circ_t                 fetch_data,

    // Limit check of each rate's list after it is written
    output logic             check_busy,
    output logic [RATES-1:0] rate_bad,
    output logic             check_error
);

  localparam int unsigned ENTRY_W = $bits(dld_ldpc_circ_t);

  logic                           bus_hit;
  logic           [TBL_LIN_W-1:0] bus_addr;
  logic                           bus_in_range;
  logic                           bus_access;
  logic                           ram_en;
  logic                           ram_we;
  logic           [TBL_LIN_W-1:0] ram_addr;
  dld_ldpc_circ_t                 ram_wdata;
  dld_ldpc_circ_t                 ram_rdata;
  logic                           rd_s1;
  logic                           rd_in_range_s1;

  // ==========================================================================
  // Bus decode
  // ==========================================================================
  // Region 9 holds linear words 0 to 1023 and region 10 words 1024 to 2047.
  // Words from 1536 up have no storage: writes are dropped, reads return 0.
  assign bus_hit = tbl_req.valid && ((tbl_req.sel == TBL_LDPC0) || (tbl_req.sel == TBL_LDPC1));
  assign bus_addr = {tbl_req.sel == TBL_LDPC1, tbl_req.addr};
  assign bus_in_range = (bus_addr < TBL_LIN_W'(TBL_WORDS));
  assign bus_access = bus_hit && bus_in_range;

  assign ram_wdata.last_rate = tbl_req.wdata[17];
  assign ram_wdata.last_layer = tbl_req.wdata[16];
  assign ram_wdata.col = tbl_req.wdata[13:8];
  assign ram_wdata.shift = tbl_req.wdata[6:0];

  // The bus wins a shared cycle and the fetch retries. The check reads only
  // in cycles that neither of them uses.
  logic                 scan_read;
  logic [TBL_LIN_W-1:0] scan_addr;

  assign fetch_grant = fetch_req && !bus_access;
  assign ram_en = bus_access || fetch_req || scan_read;
  assign ram_we = bus_access && tbl_req.write;
  assign ram_addr = bus_access ? bus_addr : fetch_req ? fetch_addr : scan_addr;

  // Four entries per register-file row, written alone under the mask. The
  // arbitration above still grants one access a cycle, as on a one-port RAM.
  dld_ram_1r1w_pack #(
      .WORDS(TBL_WORDS),
      .WIDTH(ENTRY_W),
      .SLOTS(4)
  ) u_ram (
      .clk    (clk),
      .wr_en  (ram_en && ram_we),
      .wr_addr(ram_addr),
      .wr_data(ram_wdata),
      .rd_en  (ram_en && !ram_we),
      .rd_addr(ram_addr),
      .rd_data(ram_rdata)
  );

  assign fetch_data = ram_rdata;

  // ==========================================================================
  // Limit check
  // ==========================================================================
  // A rate written since its last check is read back entry by entry, one
  // entry every two cycles, and its counts are held against the limits. The
  // checks are written as conditions so that entries never written (unknown
  // in a four-state simulator) cannot mark a rate.
  localparam int unsigned IDX_W = TBL_LIN_W - 2;
  localparam int unsigned COUNT_W = IDX_W + 1;
  localparam int unsigned COL_SPAN = 2 ** COL_W;

  logic [  RATES-1:0] dirty;
  logic               scan_active;
  logic               scan_wait;
  logic [        1:0] scan_rate;
  logic [  IDX_W-1:0] scan_idx;
  logic [COUNT_W-1:0] layer_count;
  logic [COUNT_W-1:0] rate_count;
  logic [LAYER_W-1:0] layer_num;
  logic               scan_bad;
  logic               write_rate_valid;
  logic [        1:0] write_rate;
  logic [        1:0] next_rate;
  logic [COUNT_W-1:0] layer_next;
  logic [COUNT_W-1:0] rate_next;
  logic [LAYER_W-1:0] layer_num_next;
  logic               layer_end;
  logic               rate_end;
  logic               scan_restart;
  logic               scan_start;
  logic [COL_SPAN-1:0] layer_cols;
  logic [COL_SPAN-1:0] col_bit;
  logic                col_repeat;
  logic                write_seen;
  logic [         1:0] write_seen_rate;

  assign write_rate_valid = bus_access && tbl_req.write;
  assign write_rate       = bus_addr[TBL_LIN_W-1:IDX_W];
  assign next_rate        = dirty[0] ? 2'd0 : dirty[1] ? 2'd1 : 2'd2;

  assign scan_read        = scan_active && !scan_wait && !bus_access && !fetch_req;
  assign scan_addr        = {scan_rate, scan_idx};

  assign layer_next       = layer_count + 1'b1;
  assign rate_next        = rate_count + 1'b1;
  assign layer_num_next   = layer_num + 1'b1;
  assign rate_end         = ram_rdata.last_rate || (scan_idx == '1);
  assign layer_end        = ram_rdata.last_layer || rate_end;

  // Block columns already met in the layer under check
  assign col_bit          = COL_SPAN'(1) << ram_rdata.col;
  assign col_repeat       = (layer_cols & col_bit) != '0;

  assign check_busy       = scan_active || (dirty != '0) || write_seen;

  // A write to the rate under check starts its check again, so that one
  // result follows the last write. The write is taken into the check a cycle
  // later, from a register, to keep the table bus off the scan state.
  assign scan_start       = !scan_active && (dirty != '0);
  assign scan_restart     = write_seen && scan_active && (write_seen_rate == scan_rate);

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      dirty       <= '0;
      scan_active <= 1'b0;
      scan_wait   <= 1'b0;
      scan_rate   <= '0;
      scan_idx    <= '0;
      layer_count <= '0;
      rate_count  <= '0;
      layer_num   <= '0;
      scan_bad    <= 1'b0;
      layer_cols  <= '0;
      rate_bad    <= '0;
      check_error <= 1'b0;
      write_seen      <= 1'b0;
      write_seen_rate <= '0;
    end else begin
      check_error     <= 1'b0;
      write_seen      <= write_rate_valid;
      write_seen_rate <= write_rate;

      if (scan_start) begin
        scan_active      <= 1'b1;
        scan_wait        <= 1'b0;
        scan_rate        <= next_rate;
        scan_idx         <= '0;
        layer_count      <= '0;
        rate_count       <= '0;
        layer_num        <= '0;
        scan_bad         <= 1'b0;
        layer_cols       <= '0;
        dirty[next_rate] <= 1'b0;
      end else if (scan_restart) begin
        scan_wait   <= 1'b0;
        scan_idx    <= '0;
        layer_count <= '0;
        rate_count  <= '0;
        layer_num   <= '0;
        scan_bad    <= 1'b0;
        layer_cols  <= '0;
      end else if (scan_active && scan_wait) begin
        scan_wait   <= 1'b0;
        scan_idx    <= scan_idx + 1'b1;
        layer_count <= layer_next;
        rate_count  <= rate_next;
        if (layer_next > COUNT_W'(LAYER_CIRC_MAX)) begin
          scan_bad <= 1'b1;
        end
        if (rate_next > COUNT_W'(RATE_CIRC_MAX)) begin
          scan_bad <= 1'b1;
        end
        if (ram_rdata.col >= COL_W'(BLOCK_COLS)) begin
          scan_bad <= 1'b1;
        end
        if (col_repeat) begin
          scan_bad <= 1'b1;
        end
        layer_cols <= layer_cols | col_bit;
        if (layer_end) begin
          layer_cols  <= '0;
          layer_count <= '0;
          layer_num   <= layer_num_next;
          if (layer_num_next > LAYER_W'(LAYERS_MAX)) begin
            scan_bad <= 1'b1;
          end
        end
        if (rate_end) begin
          scan_active <= 1'b0;
          rate_bad[scan_rate] <= 1'b0;
          if (scan_bad || (layer_next > COUNT_W'(LAYER_CIRC_MAX)) ||
              (rate_next > COUNT_W'(RATE_CIRC_MAX)) || (ram_rdata.col >= COL_W'(BLOCK_COLS)) ||
              col_repeat || (layer_num_next > LAYER_W'(LAYERS_MAX))) begin
            rate_bad[scan_rate] <= 1'b1;
            check_error         <= 1'b1;
          end
        end
      end else if (scan_read) begin
        // A read is never issued while one is awaited, so this branch and the
        // one above are exclusive, and the bus decode stays off the latter.
        scan_wait <= 1'b1;
      end

      // A write to another rate marks it for its own check
      if (write_seen && (write_seen_rate != 2'd3) && !scan_restart &&
          !(scan_start && (write_seen_rate == next_rate))) begin
        dirty[write_seen_rate] <= 1'b1;
      end
    end
  end

  // ==========================================================================
  // Read return
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rd_s1          <= 1'b0;
      rd_in_range_s1 <= 1'b0;
      tbl_rdata      <= '0;
    end else begin
      rd_s1          <= bus_hit && !tbl_req.write;
      rd_in_range_s1 <= bus_in_range;
      if (rd_s1 && rd_in_range_s1) begin
        tbl_rdata <= {
          14'd0,
          ram_rdata.last_rate,
          ram_rdata.last_layer,
          2'd0,
          ram_rdata.col,
          1'b0,
          ram_rdata.shift
        };
      end else begin
        tbl_rdata <= '0;
      end
    end
  end

endmodule
