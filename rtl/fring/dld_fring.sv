// ============================================================================
// dld_fring.sv : frame ring, frame records and read arbiter
// ============================================================================

module dld_fring
  import dld_pkg::*;
(
    input logic        clk,
    input logic        rst_n,
    input dld_cfg_rx_t cfg_rx,

    input  logic          acq_ring_valid,
    input  dld_acq_ring_t acq_ring_data,
    output logic          fring_acq_overrun,

    output logic            fring_fseq_frame_valid,
    input  logic            fseq_fring_frame_ready,
    output dld_ring_frame_t fring_fseq_frame,
    input  logic            fseq_fring_release,

    input  logic           chest_fring_rd_valid,
    output logic           fring_chest_rd_ready,
    input  dld_ring_addr_t chest_fring_rd_addr,
    output logic           fring_chest_rd_data_valid,
    output dld_cplx12_t    fring_chest_rd_data,

    input  logic           hdrrm_fring_rd_valid,
    output logic           fring_hdrrm_rd_ready,
    input  dld_ring_addr_t hdrrm_fring_rd_addr,
    output logic           fring_hdrrm_rd_data_valid,
    output dld_cplx12_t    fring_hdrrm_rd_data
);

  // ==========================================================================
  // Parameters and types
  // ==========================================================================
  localparam int unsigned RECORDS = 4;
  localparam int unsigned REC_IDX_W = 2;
  localparam int unsigned REC_PTR_W = REC_IDX_W + 1;
  localparam int unsigned SPAN_W = 10;
  localparam int unsigned SAMPLE_BITS = 2 * SAMPLE_W;

  localparam dld_ring_addr_t RING_LAST = dld_ring_addr_t'(RING_WORDS - 1);
  localparam logic [SPAN_W-1:0] CIR_SPAN = SPAN_W'(CIR_MAX_LEN);

  typedef logic [REC_PTR_W-1:0] rec_ptr_t;
  typedef logic [REC_IDX_W-1:0] rec_idx_t;

  typedef struct packed {
    logic           two_iter;
    dld_data_mode_t data_mode;
    dld_ring_addr_t base;
    dld_ring_addr_t next_base;
    dld_hdr_mode_e  mode;
    dld_frame_num_t num;
    logic           lost;
    logic           done;
  } frame_record_t;

  // ==========================================================================
  // Record queue state
  // ==========================================================================
  frame_record_t               records          [RECORDS];
  rec_ptr_t                    rec_push_ptr;
  rec_ptr_t                    rec_announce_ptr;
  rec_ptr_t                    rec_release_ptr;
  dld_ring_addr_t              wr_addr;
  logic                        cur_active;
  logic                        cur_stopped;
  logic           [SPAN_W-1:0] cur_count;

  rec_ptr_t                    rec_used;
  rec_idx_t                    cur_idx;
  rec_idx_t                    prev_idx;
  rec_idx_t                    push_idx;
  rec_idx_t                    oldest_idx;
  rec_idx_t                    announce_idx;
  logic                        prev_open;
  logic                        ring_full;
  logic                        sample_in;
  logic                        hdr_in;
  logic                        contiguous;
  logic                        push_ok;
  logic                        push_drop;
  logic                        body_write;
  logic                        body_stop;
  logic                        span_reached;
  logic                        ram_write;
  logic                        announce_fire;
  logic                        release_fire;

  logic                        unused_cfg_rx;

  assign unused_cfg_rx = ^{cfg_rx.auto_mode, cfg_rx.hdr_auto, cfg_rx.hdr_forced, cfg_rx.two_iter, cfg_rx.mode};

  assign rec_used = rec_push_ptr - rec_release_ptr;
  assign cur_idx = rec_idx_t'(rec_push_ptr - rec_ptr_t'(1));
  assign prev_idx = rec_idx_t'(rec_push_ptr - rec_ptr_t'(2));
  assign push_idx = rec_idx_t'(rec_push_ptr);
  assign oldest_idx = rec_idx_t'(rec_release_ptr);
  assign announce_idx = rec_idx_t'(rec_announce_ptr);

  // The predecessor of the frame being written still waits for its span
  assign prev_open = cur_active && (rec_used >= rec_ptr_t'(2)) && !records[prev_idx].done;

  // The writer has come round to the oldest unreleased frame
  assign ring_full = (rec_used != '0) && (wr_addr == records[oldest_idx].base);

  // ==========================================================================
  // Sample classification
  // ==========================================================================
  assign sample_in = acq_ring_valid && cfg_rx.rx_enable;
  assign hdr_in = sample_in && acq_ring_data.tag.hdr_start;
  assign contiguous = cur_active &&
      (acq_ring_data.tag.frame_num == records[cur_idx].num + dld_frame_num_t'(1));

  assign push_ok = hdr_in && !ring_full && (rec_used != rec_ptr_t'(RECORDS));
  assign push_drop = hdr_in && !push_ok;
  assign body_write = sample_in && !hdr_in && cur_active && !cur_stopped && !ring_full;
  assign body_stop = sample_in && !hdr_in && cur_active && !cur_stopped && ring_full;
  assign span_reached = body_write && (cur_count == CIR_SPAN - SPAN_W'(1));
  assign ram_write = push_ok || body_write;

  // ==========================================================================
  // Announcement and release
  // ==========================================================================
  assign fring_fseq_frame_valid = (rec_announce_ptr != rec_push_ptr) && records[announce_idx].done;
  assign announce_fire = fring_fseq_frame_valid && fseq_fring_frame_ready;
  assign release_fire = fseq_fring_release && (rec_release_ptr != rec_announce_ptr);

  always_comb begin
    fring_fseq_frame.two_iter  = records[announce_idx].two_iter;
    fring_fseq_frame.mode      = records[announce_idx].data_mode;
    fring_fseq_frame.hdr_base  = records[announce_idx].base;
    fring_fseq_frame.next_base = records[announce_idx].next_base;
    fring_fseq_frame.hdr_mode  = records[announce_idx].mode;
    fring_fseq_frame.frame_num = records[announce_idx].num;
    fring_fseq_frame.lost      = records[announce_idx].lost;
  end

  // ==========================================================================
  // Record queue
  // ==========================================================================
  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      rec_push_ptr      <= '0;
      rec_announce_ptr  <= '0;
      rec_release_ptr   <= '0;
      wr_addr           <= '0;
      cur_active        <= 1'b0;
      cur_stopped       <= 1'b0;
      cur_count         <= '0;
      fring_acq_overrun <= 1'b0;
    end else if (!cfg_rx.rx_enable) begin
      rec_push_ptr      <= '0;
      rec_announce_ptr  <= '0;
      rec_release_ptr   <= '0;
      wr_addr           <= '0;
      cur_active        <= 1'b0;
      cur_stopped       <= 1'b0;
      cur_count         <= '0;
      fring_acq_overrun <= 1'b0;
    end else begin
      fring_acq_overrun <= push_drop || body_stop;

      // Body samples and overrun inside a frame
      if (body_write && (cur_count != CIR_SPAN)) begin
        cur_count <= cur_count + SPAN_W'(1);
      end
      if (body_stop) begin
        cur_stopped <= 1'b1;
      end

      // Open a new frame
      if (push_ok) begin
        rec_push_ptr <= rec_push_ptr + rec_ptr_t'(1);
        cur_active   <= 1'b1;
        cur_stopped  <= 1'b0;
        cur_count    <= SPAN_W'(1);
      end else if (push_drop) begin
        cur_active <= 1'b0;
      end

      // Ring write address
      if (ram_write) begin
        wr_addr <= (wr_addr == RING_LAST) ? '0 : wr_addr + dld_ring_addr_t'(1);
      end

      if (announce_fire) begin
        rec_announce_ptr <= rec_announce_ptr + rec_ptr_t'(1);
      end
      if (release_fire) begin
        rec_release_ptr <= rec_release_ptr + rec_ptr_t'(1);
      end
    end
  end

  // A record is read only between the release and push pointers, and every
  // field is written when the record is opened, so the records need no
  // reset. next_base is announced only with done, which is always set
  // together with it.
  always_ff @(posedge clk) begin
    if (cfg_rx.rx_enable) begin
      // Close the frame in progress at a header
      if (hdr_in && cur_active) begin
        if (!contiguous || push_drop) begin
          records[cur_idx].done      <= 1'b1;
          records[cur_idx].lost      <= 1'b1;
          records[cur_idx].next_base <= wr_addr;
        end
      end

      // A predecessor whose successor ends or stops short of a span is lost
      if (prev_open && (hdr_in || body_stop) && (cur_count < CIR_SPAN)) begin
        records[prev_idx].done      <= 1'b1;
        records[prev_idx].lost      <= 1'b1;
        records[prev_idx].next_base <= records[cur_idx].base;
      end

      // A whole span of the successor lets the predecessor go out
      if (prev_open && span_reached) begin
        records[prev_idx].done      <= 1'b1;
        records[prev_idx].next_base <= records[cur_idx].base;
      end

      // Lost tags and overrun inside a frame
      if (body_write) begin
        records[cur_idx].lost <= records[cur_idx].lost || acq_ring_data.tag.lost;
      end
      if (body_stop) begin
        records[cur_idx].lost <= 1'b1;
      end

      // Open a new frame
      if (push_ok) begin
        records[push_idx].base      <= wr_addr;
        records[push_idx].two_iter  <= acq_ring_data.tag.two_iter;
        records[push_idx].data_mode <= acq_ring_data.tag.mode;
        records[push_idx].mode      <= acq_ring_data.tag.hdr_mode;
        records[push_idx].num       <= acq_ring_data.tag.frame_num;
        records[push_idx].lost      <= acq_ring_data.tag.lost;
        records[push_idx].done      <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Read arbitration
  // ==========================================================================
  logic           reads_open;
  logic           chest_grant;
  logic           hdrrm_grant;
  logic           hdrrm_last;
  dld_ring_addr_t rd_addr;
  dld_ring_addr_t rd_addr_wrapped;

  // Any acq sample takes the cycle, written or not, to keep ready simple
  assign fring_chest_rd_ready = reads_open && !acq_ring_valid &&
      (!hdrrm_fring_rd_valid || hdrrm_last);
  assign fring_hdrrm_rd_ready = reads_open && !acq_ring_valid &&
      (!chest_fring_rd_valid || !hdrrm_last);
  assign chest_grant = chest_fring_rd_valid && fring_chest_rd_ready;
  assign hdrrm_grant = hdrrm_fring_rd_valid && fring_hdrrm_rd_ready;

  // Addresses past the ring wrap by clearing bits 13:12 (12,288 = 2'b11 << 12)
  assign rd_addr = hdrrm_grant ? hdrrm_fring_rd_addr : chest_fring_rd_addr;
  always_comb begin
    rd_addr_wrapped = rd_addr;
    if (rd_addr[RING_ADDR_W-1-:2] == 2'b11) begin
      rd_addr_wrapped[RING_ADDR_W-1-:2] = 2'b00;
    end
  end

  always_ff @(posedge clk or negedge rst_n) begin
    if (!rst_n) begin
      reads_open                <= 1'b0;
      hdrrm_last                <= 1'b0;
      fring_chest_rd_data_valid <= 1'b0;
      fring_hdrrm_rd_data_valid <= 1'b0;
    end else begin
      reads_open <= 1'b1;
      if (chest_grant || hdrrm_grant) begin
        hdrrm_last <= hdrrm_grant;
      end
      fring_chest_rd_data_valid <= chest_grant;
      fring_hdrrm_rd_data_valid <= hdrrm_grant;
    end
  end

  // ==========================================================================
  // Sample RAM
  // ==========================================================================
  // Eight samples share one 192-bit word, so the ring fills three columns of
  // 128 x 64 register files exactly. A sample is written alone under the
  // write mask, and a read takes its slot out of the word.
  localparam int unsigned GROUP_SAMPLES = 8;
  localparam int unsigned SLOT_W = $clog2(GROUP_SAMPLES);
  localparam int unsigned GROUPS = RING_WORDS / GROUP_SAMPLES;
  localparam int unsigned GROUP_BITS = GROUP_SAMPLES * SAMPLE_BITS;
  localparam int unsigned GROUP_ADDR_W = RING_ADDR_W - SLOT_W;
  localparam int unsigned BANK_GROUPS = 128;
  localparam int unsigned BANK_LOW_W = $clog2(BANK_GROUPS);
  localparam int unsigned BANKS = GROUPS / BANK_GROUPS;
  localparam int unsigned BANK_W = GROUP_ADDR_W - BANK_LOW_W;

  typedef logic [GROUP_SAMPLES-1:0] slot_hot_t;
  typedef logic [GROUP_SAMPLES-1:0][SAMPLE_BITS-1:0] group_t;

  logic      [  GROUP_ADDR_W-1:0] wr_group;
  logic      [  GROUP_ADDR_W-1:0] rd_group;
  logic      [        BANK_W-1:0] wr_bank;
  logic      [        BANK_W-1:0] rd_bank;
  logic      [        BANK_W-1:0] rd_bank_q;
  logic      [        SLOT_W-1:0] rd_slot_q;
  logic                           rd_fire;
  slot_hot_t [         BANKS-1:0] bank_slot_hot;
  group_t                         ram_wdata;
  group_t    [         BANKS-1:0] bank_word;
  group_t                         ram_word;
  logic      [   SAMPLE_BITS-1:0] ram_rdata;

  assign wr_group = wr_addr[RING_ADDR_W-1:SLOT_W];
  assign rd_group = rd_addr_wrapped[RING_ADDR_W-1:SLOT_W];
  assign wr_bank  = wr_group[GROUP_ADDR_W-1:BANK_LOW_W];
  assign rd_bank  = rd_group[GROUP_ADDR_W-1:BANK_LOW_W];
  assign rd_fire  = chest_grant || hdrrm_grant;

  always_comb begin
    for (int slot = 0; slot < GROUP_SAMPLES; slot++) begin
      ram_wdata[slot] = acq_ring_data.sample;
    end
  end

  always_ff @(posedge clk) begin
    if (rd_fire) begin
      rd_slot_q <= rd_addr_wrapped[SLOT_W-1:0];
      rd_bank_q <= rd_bank;
    end
  end

  // Each bank keeps its own one-hot write slot, which turns only on writes to
  // that bank, so that no select net reaches the masks of all 36 macros. The
  // write address only counts up by one or restarts at 0, so every bank is
  // entered at slot 0 after a multiple of eight of its own writes, and its
  // copy equals wr_addr[2:0] while it is written.
  for (genvar bank = 0; bank < BANKS; bank++) begin : g_bank
    logic   bank_wr_en;
    group_t bank_wmask;

    assign bank_wr_en = ram_write && (wr_bank == BANK_W'(bank));

    always_ff @(posedge clk or negedge rst_n) begin
      if (!rst_n) begin
        bank_slot_hot[bank] <= slot_hot_t'(1);
      end else if (!cfg_rx.rx_enable) begin
        bank_slot_hot[bank] <= slot_hot_t'(1);
      end else if (bank_wr_en) begin
        bank_slot_hot[bank] <= {bank_slot_hot[bank][GROUP_SAMPLES-2:0],
                                bank_slot_hot[bank][GROUP_SAMPLES-1]};
      end
    end

    always_comb begin
      for (int slot = 0; slot < GROUP_SAMPLES; slot++) begin
        bank_wmask[slot] = {SAMPLE_BITS{bank_slot_hot[bank][slot]}};
      end
    end

    dld_ram_1r1w_mask #(
        .WORDS(BANK_GROUPS),
        .WIDTH(GROUP_BITS)
    ) u_ring_ram (
        .clk    (clk),
        .wr_en  (bank_wr_en),
        .wr_addr(wr_group[BANK_LOW_W-1:0]),
        .wr_data(ram_wdata),
        .wr_mask(bank_wmask),
        .rd_en  (rd_fire && (rd_bank == BANK_W'(bank))),
        .rd_addr(rd_group[BANK_LOW_W-1:0]),
        .rd_data(bank_word[bank])
    );
  end

  assign ram_word  = bank_word[rd_bank_q];
  assign ram_rdata = ram_word[rd_slot_q];

  assign fring_chest_rd_data = ram_rdata;
  assign fring_hdrrm_rd_data = ram_rdata;

endmodule
