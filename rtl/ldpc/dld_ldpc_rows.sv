// ============================================================================
// dld_ldpc_rows.sv : per-row check node state, two layer banks
// ============================================================================

module dld_ldpc_rows
  import dld_ldpc_pkg::*;
#(
    parameter  int unsigned LANES   = 32,
    localparam int unsigned CHUNKS  = (CIRC + LANES - 1) / LANES,
    localparam int unsigned CHUNK_W = (CHUNKS > 1) ? $clog2(CHUNKS) : 1
) (
    input logic clk,
    input logic rst_n,

    // Update from the read phase
    input logic                          upd_en,
    input logic                          upd_bank,
    input logic [CHUNK_W-1:0]            upd_chunk,
    input logic                          upd_first,
    input logic [ EDGE_W-1:0]            upd_edge,
    input logic [  LANES-1:0]            upd_sign,
    input logic [  LANES-1:0]            upd_hd,
    input logic [  LANES-1:0][MAG_W-1:0] upd_mag,

    // Chunk read by the write phase
    input  logic                        rd_bank,
    input  logic          [CHUNK_W-1:0] rd_chunk,
    output dld_ldpc_cmp_t [  LANES-1:0] rd_cmp,
    output logic          [  LANES-1:0] rd_sign,

    // Any row of a bank with odd parity
    output logic [1:0] parity_fail
);

  typedef struct packed {
    dld_ldpc_cmp_t cmp;
    logic          sign;
    logic          parity;
  } row_state_t;

  row_state_t [       1:0][  CIRC-1:0] rows;

  // ==========================================================================
  // Update register
  // ==========================================================================
  // The update is registered on entry, with its enable decoded per bank and
  // chunk ahead of the register. The write phase reads a bank no earlier than
  // two cycles after its last update.
  logic       [       1:0][CHUNKS-1:0] group_en_q;
  logic                                first_q;
  logic       [EDGE_W-1:0]             edge_q;
  logic       [ LANES-1:0]             sign_q;
  logic       [ LANES-1:0]             hd_q;
  logic       [ LANES-1:0][ MAG_W-1:0] mag_q;

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      group_en_q <= '0;
    end else begin
      for (int bank = 0; bank < 2; bank++) begin
        for (int chunk = 0; chunk < CHUNKS; chunk++) begin
          group_en_q[bank][chunk] <= upd_en && (upd_bank == 1'(bank)) &&
              (upd_chunk == CHUNK_W'(chunk));
        end
      end
    end
  end

  always_ff @(posedge clk) begin
    if (upd_en) begin
      first_q <= upd_first;
      edge_q  <= upd_edge;
      sign_q  <= upd_sign;
      hd_q    <= upd_hd;
      mag_q   <= upd_mag;
    end
  end

  // ==========================================================================
  // Min, second min and sign update
  // ==========================================================================
  // Each lane updates the row of the chunk selected by the one-hot group
  // enable, and the new state is written back to that row alone.
  row_state_t [LANES-1:0] lane_old;
  row_state_t [LANES-1:0] lane_new;

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_old[lane] = '0;
      for (int bank = 0; bank < 2; bank++) begin
        for (int chunk = 0; chunk < CHUNKS; chunk++) begin
          if (chunk * LANES + lane < CIRC) begin
            lane_old[lane] = lane_old[lane] |
                ({$bits(row_state_t) {group_en_q[bank][chunk]}} & rows[bank][chunk*LANES+lane]);
          end
        end
      end
    end
  end

  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      lane_new[lane] = lane_old[lane];
      if (first_q) begin
        lane_new[lane].cmp.min1 = mag_q[lane];
        lane_new[lane].cmp.min2 = MAG_MAX;
        lane_new[lane].cmp.idx  = edge_q;
        lane_new[lane].sign     = sign_q[lane];
        lane_new[lane].parity   = hd_q[lane];
      end else begin
        if (mag_q[lane] < lane_old[lane].cmp.min1) begin
          lane_new[lane].cmp.min1 = mag_q[lane];
          lane_new[lane].cmp.min2 = lane_old[lane].cmp.min1;
          lane_new[lane].cmp.idx  = edge_q;
        end else if (mag_q[lane] < lane_old[lane].cmp.min2) begin
          lane_new[lane].cmp.min2 = mag_q[lane];
        end
        lane_new[lane].sign   = lane_old[lane].sign ^ sign_q[lane];
        lane_new[lane].parity = lane_old[lane].parity ^ hd_q[lane];
      end
    end
  end

  // The row state has no reset. The first circulant of every layer writes
  // all rows of its bank with the first flag, and the write phase reads a
  // bank only after that layer's last update, so no reset value is ever read.
  for (genvar bank = 0; bank < 2; bank++) begin : g_bank
    for (genvar row = 0; row < CIRC; row++) begin : g_row
      always_ff @(posedge clk) begin
        if (group_en_q[bank][row/LANES]) begin
          rows[bank][row] <= lane_new[row%LANES];
        end
      end
    end
  end

  // ==========================================================================
  // Read port and parity
  // ==========================================================================
  // Rows past the circulant read as zero
  always_comb begin
    for (int lane = 0; lane < LANES; lane++) begin
      int row;

      row = int'(rd_chunk) * LANES + lane;
      rd_cmp[lane] = '0;
      rd_sign[lane] = 1'b0;
      if (row < CIRC) begin
        rd_cmp[lane]  = rows[rd_bank][row].cmp;
        rd_sign[lane] = rows[rd_bank][row].sign;
      end
    end
  end

  always_comb begin
    parity_fail = '0;
    for (int bank = 0; bank < 2; bank++) begin
      for (int row = 0; row < CIRC; row++) begin
        parity_fail[bank] = parity_fail[bank] | rows[bank][row].parity;
      end
    end
  end

endmodule
