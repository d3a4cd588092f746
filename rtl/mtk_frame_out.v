// ============================================================================
// mtk_frame_out.v : frame pages, frame queue and output stream
// ============================================================================
`include "mtk_defs.vh"

module mtk_frame_out #(
    parameter NUM_CHANNELS = 128,
    parameter HDR_SEL_W    = `MTK_RATE_W
) (
    input wire clk,
    input wire rst_n,

    input wire                       fr_valid,
    input wire [      `MTK_CH_W-1:0] fr_channel,
    input wire [   `MTK_FR_OP_W-1:0] fr_op,
    input wire [                7:0] fr_byte,
    input wire [    `MTK_BIDX_W-1:0] fr_index,
    input wire [     `MTK_IDX_W-1:0] fr_timestamp,
    input wire [      HDR_SEL_W-1:0] fr_rate,
    input wire [    `MTK_RSSI_W-1:0] fr_rssi,
    input wire [    `MTK_FREQ_W-1:0] fr_freq,
    input wire [     `MTK_SNR_W-1:0] fr_snr,
    input wire [     `MTK_LEN_W-1:0] fr_length,
    input wire [`MTK_FR_FLAGS_W-1:0] fr_flags,
    input wire [   `MTK_ABORT_W-1:0] fr_abort,

    output wire [31:0] m_axis_tdata,
    output wire [ 3:0] m_axis_tkeep,
    output wire        m_axis_tlast,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,

    output wire                         page_ovr_valid,
    output wire [        `MTK_CH_W-1:0] page_ovr_channel,
    output wire                         crc_fail_valid,
    output wire [        `MTK_CH_W-1:0] crc_fail_channel,
    output wire                         abort_valid,
    output wire [        `MTK_CH_W-1:0] abort_channel,
    output wire [     `MTK_ABORT_W-1:0] abort_reason,
    output wire                         frame_queued_valid,
    output wire [        `MTK_CH_W-1:0] frame_queued_channel,
    output wire                         frame_sent_valid,
    output wire                         frame_lost_valid,
    output wire [`MTK_FIFO_LEVEL_W-1:0] queue_level
);

  localparam N = NUM_CHANNELS;
  localparam CH_IDX_W = $clog2(N);
  localparam PAGES = 2 * N;
  localparam PAGE_ID_W = CH_IDX_W + 1;
  localparam ROW_W = 3;
  localparam ROW_BITS = 64;
  localparam PAGE_ROWS = PAGES * 8;
  localparam PAGE_ADDR_W = PAGE_ID_W + ROW_W;
  localparam WRITE_PHASE = 4'd0;

  // Record as held in the buffer
  localparam REC_W = CH_IDX_W + `MTK_FR_OP_W + 8 + `MTK_BIDX_W + `MTK_IDX_W + HDR_SEL_W +
      `MTK_RSSI_W + `MTK_FREQ_W + `MTK_SNR_W + `MTK_LEN_W + `MTK_FR_FLAGS_W + `MTK_ABORT_W;

  // Header row of a page, captured at START
  localparam HDR_TS_LSB = 0;
  localparam HDR_FREQ_LSB = HDR_TS_LSB + `MTK_IDX_W;
  localparam HDR_RSSI_LSB = HDR_FREQ_LSB + `MTK_FREQ_W;
  localparam HDR_RATE_LSB = HDR_RSSI_LSB + `MTK_RSSI_W;
  localparam HDR_INV_BIT = HDR_RATE_LSB + HDR_SEL_W;
  localparam HDR_W = HDR_INV_BIT + 1;

  // Queue entry, completed at END
  localparam Q_PAGE_LSB = 0;
  localparam Q_LEN_LSB = Q_PAGE_LSB + PAGE_ID_W;
  localparam Q_SNR_LSB = Q_LEN_LSB + `MTK_LEN_W;
  localparam Q_CRCERR_BIT = Q_SNR_LSB + `MTK_SNR_W;
  localparam Q_CLIP_BIT = Q_CRCERR_BIT + 1;
  localparam Q_W = Q_CLIP_BIT + 1;

  // ==========================================================================
  // Slot phase
  // ==========================================================================
  // Page and header RAM writes happen only at WRITE_PHASE of this free-running
  // counter, and the reader uses the other 15 phases. It counts as the
  // register store does, from 0 in the first cycle after reset, so the event
  // strobes of a record fall in phase 1.
  reg [`MTK_PHASE_W-1:0] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {`MTK_PHASE_W{1'b1}};
    end else begin
      phase_reg <= phase_reg + 1'b1;
    end
  end

  wire write_phase = (phase_reg == WRITE_PHASE);

  // ==========================================================================
  // Record buffer
  // ==========================================================================
  // Two entries, the head registers below and a spare. A record arrives 1 to
  // 16 clocks after the synchronizer's input at phase 8, so one that waits
  // from phase 1 to 8 for the next write phase can meet the record of the
  // next slot.
  reg rec_valid_reg;
  reg [`MTK_ABORT_W-1:0] rec_abort_reg;
  reg [CH_IDX_W-1:0] rec_channel_reg;
  reg [`MTK_FR_OP_W-1:0] rec_op_reg;
  reg [7:0] rec_byte_reg;
  reg [`MTK_BIDX_W-1:0] rec_index_reg;
  reg [`MTK_IDX_W-1:0] rec_timestamp_reg;
  reg [HDR_SEL_W-1:0] rec_rate_reg;
  reg [`MTK_RSSI_W-1:0] rec_rssi_reg;
  reg [`MTK_FREQ_W-1:0] rec_freq_reg;
  reg [`MTK_SNR_W-1:0] rec_snr_reg;
  reg [`MTK_LEN_W-1:0] rec_length_reg;
  reg [`MTK_FR_FLAGS_W-1:0] rec_flags_reg;

  wire rec_take = rec_valid_reg && write_phase;

  // Channel numbers past NUM_CHANNELS never arrive
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MTK_CH_W-1:0] fr_channel_full = fr_channel;
  /* verilator lint_on UNUSEDSIGNAL */

  wire [REC_W-1:0] fr_record = {
    fr_channel_full[CH_IDX_W-1:0],
    fr_op,
    fr_byte,
    fr_index,
    fr_timestamp,
    fr_rate,
    fr_rssi,
    fr_freq,
    fr_snr,
    fr_length,
    fr_flags,
    fr_abort
  };

  reg rec_spare_valid_reg;
  reg [REC_W-1:0] rec_spare_reg;

  wire head_load = fr_valid && (!rec_valid_reg || (rec_take && !rec_spare_valid_reg));
  wire head_shift = rec_take && rec_spare_valid_reg;
  wire spare_load = fr_valid && rec_valid_reg && (!rec_take || rec_spare_valid_reg);

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_valid_reg <= 1'b0;
    end else if (fr_valid || rec_spare_valid_reg) begin
      rec_valid_reg <= 1'b1;
    end else if (rec_take) begin
      rec_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      rec_spare_valid_reg <= 1'b0;
    end else if (spare_load) begin
      rec_spare_valid_reg <= 1'b1;
    end else if (rec_take) begin
      rec_spare_valid_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (spare_load) begin
      rec_spare_reg <= fr_record;
    end
  end

  always @(posedge clk) begin
    if (head_load || head_shift) begin
      {rec_channel_reg, rec_op_reg, rec_byte_reg, rec_index_reg, rec_timestamp_reg,
       rec_rate_reg, rec_rssi_reg, rec_freq_reg, rec_snr_reg, rec_length_reg, rec_flags_reg,
       rec_abort_reg} <= head_shift ? rec_spare_reg : fr_record;
    end
  end

  wire rec_start = rec_take && (rec_op_reg == `MTK_FR_START);
  wire rec_byte = rec_take && (rec_op_reg == `MTK_FR_BYTE);
  wire rec_end = rec_take && (rec_op_reg == `MTK_FR_END);
  wire rec_abort = rec_take && (rec_op_reg == `MTK_FR_ABORT);

  // ==========================================================================
  // Page ownership
  // ==========================================================================
  reg [PAGES-1:0] page_busy_reg;
  reg [N-1:0] frame_owns_reg;
  reg [N-1:0] frame_page_reg;

  wire reader_free_valid;
  wire [PAGE_ID_W-1:0] reader_free_page_id;

  wire [    PAGES-1:0] reader_free_mask = reader_free_valid ? ({{(PAGES - 1) {1'b0}}, 1'b1} << reader_free_page_id) : {PAGES{1'b0}};

  // A page released by the reader in this cycle is free for the allocation
  wire [          1:0] channel_busy = page_busy_reg[{rec_channel_reg, 1'b0}+:2] & ~reader_free_mask[{rec_channel_reg, 1'b0}+:2];
  wire channel_owns = frame_owns_reg[rec_channel_reg];
  wire channel_page = frame_page_reg[rec_channel_reg];
  wire alloc_page = channel_busy[0];
  wire alloc_ok = !(&channel_busy);

  wire crc_bad = rec_flags_reg[`MTK_FR_FLAG_CRCERR];
  wire crc_drop = rec_flags_reg[`MTK_FR_FLAG_DROP];

  wire alloc_valid = rec_start && alloc_ok;
  wire [PAGE_ID_W-1:0] alloc_page_id = {rec_channel_reg, alloc_page};
  wire [PAGE_ID_W-1:0] owned_page_id = {rec_channel_reg, channel_page};
  wire overrun = rec_start && !alloc_ok;
  wire write_byte = rec_byte && channel_owns;
  wire push_valid = rec_end && channel_owns && (!crc_bad || !crc_drop);
  wire crc_fail = rec_end && channel_owns && crc_bad;
  wire aborted = rec_abort && channel_owns;
  wire release_valid = (rec_end && channel_owns && crc_bad && crc_drop) || aborted;

  wire [    PAGES-1:0] alloc_mask = alloc_valid ? ({{(PAGES - 1) {1'b0}}, 1'b1} << alloc_page_id) : {PAGES{1'b0}};
  wire [    PAGES-1:0] release_mask = release_valid ? ({{(PAGES - 1) {1'b0}}, 1'b1} << owned_page_id) : {PAGES{1'b0}};

  always @(posedge clk) begin
    if (!rst_n) begin
      page_busy_reg  <= {PAGES{1'b0}};
      frame_owns_reg <= {N{1'b0}};
      frame_page_reg <= {N{1'b0}};
    end else begin
      page_busy_reg <= (page_busy_reg & ~reader_free_mask & ~release_mask) | alloc_mask;
      if (rec_start) begin
        frame_owns_reg[rec_channel_reg] <= alloc_ok;
        frame_page_reg[rec_channel_reg] <= alloc_page;
      end else if (rec_end || rec_abort) begin
        frame_owns_reg[rec_channel_reg] <= 1'b0;
      end
    end
  end

  // ==========================================================================
  // Event strobes
  // ==========================================================================
  reg                    page_ovr_valid_reg;
  reg                    crc_fail_valid_reg;
  reg                    abort_valid_reg;
  reg                    frame_queued_valid_reg;
  reg                    frame_lost_valid_reg;
  reg [   `MTK_CH_W-1:0] event_channel_reg;
  reg [`MTK_ABORT_W-1:0] event_reason_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      page_ovr_valid_reg     <= 1'b0;
      crc_fail_valid_reg     <= 1'b0;
      abort_valid_reg        <= 1'b0;
      frame_queued_valid_reg <= 1'b0;
      frame_lost_valid_reg   <= 1'b0;
    end else begin
      page_ovr_valid_reg     <= overrun;
      crc_fail_valid_reg     <= crc_fail;
      abort_valid_reg        <= aborted;
      frame_queued_valid_reg <= push_valid;
      frame_lost_valid_reg   <= overrun || release_valid;
    end
  end

  always @(posedge clk) begin
    if (rec_take) begin
      event_channel_reg <= {{(`MTK_CH_W - CH_IDX_W) {1'b0}}, rec_channel_reg};
      event_reason_reg  <= rec_abort_reg;
    end
  end

  assign page_ovr_valid       = page_ovr_valid_reg;
  assign page_ovr_channel     = event_channel_reg;
  assign crc_fail_valid       = crc_fail_valid_reg;
  assign crc_fail_channel     = event_channel_reg;
  assign abort_valid          = abort_valid_reg;
  assign abort_channel        = event_channel_reg;
  assign abort_reason         = event_reason_reg;
  assign frame_queued_valid   = frame_queued_valid_reg;
  assign frame_queued_channel = event_channel_reg;
  assign frame_lost_valid     = frame_lost_valid_reg;

  // ==========================================================================
  // Header RAM
  // ==========================================================================
  wire                 header_rd_en;
  wire [PAGE_ID_W-1:0] header_rd_addr;
  wire [    HDR_W-1:0] header_rd_data;
  wire [    HDR_W-1:0] header_wr_data;

  assign header_wr_data[HDR_TS_LSB+:`MTK_IDX_W]    = rec_timestamp_reg;
  assign header_wr_data[HDR_FREQ_LSB+:`MTK_FREQ_W] = rec_freq_reg;
  assign header_wr_data[HDR_RSSI_LSB+:`MTK_RSSI_W] = rec_rssi_reg;
  assign header_wr_data[HDR_RATE_LSB+:HDR_SEL_W]   = rec_rate_reg;
  assign header_wr_data[HDR_INV_BIT]               = rec_flags_reg[`MTK_FR_FLAG_INV];

  mtk_sram_1p #(
      .DEPTH (PAGES),
      .WIDTH (HDR_W),
      .ADDR_W(PAGE_ID_W)
  ) u_header_ram (
      .clk  (clk),
      .en   (alloc_valid || header_rd_en),
      .we   (alloc_valid),
      .addr (alloc_valid ? alloc_page_id : header_rd_addr),
      .wdata(header_wr_data),
      .wmask({HDR_W{1'b1}}),
      .rdata(header_rd_data)
  );

  // ==========================================================================
  // Page RAM
  // ==========================================================================
  wire page_rd_en;
  wire [PAGE_ADDR_W-1:0] page_rd_addr;
  wire [ROW_BITS-1:0] page_rd_data;
  wire [PAGE_ADDR_W-1:0] page_wr_addr = {owned_page_id, rec_index_reg[`MTK_BIDX_W-1:3]};
  wire [   ROW_BITS-1:0] page_wr_mask = {{(ROW_BITS - 8) {1'b0}}, 8'hFF} << {rec_index_reg[2:0], 3'b000};

  mtk_sram_1p #(
      .DEPTH (PAGE_ROWS),
      .WIDTH (ROW_BITS),
      .ADDR_W(PAGE_ADDR_W)
  ) u_page_ram (
      .clk  (clk),
      .en   (write_byte || page_rd_en),
      .we   (write_byte),
      .addr (write_byte ? page_wr_addr : page_rd_addr),
      .wdata({8{rec_byte_reg}}),
      .wmask(page_wr_mask),
      .rdata(page_rd_data)
  );

  // ==========================================================================
  // Frame queue
  // ==========================================================================
  wire [    Q_W-1:0] queue_push_data;
  wire [    Q_W-1:0] queue_pop_data;
  wire               queue_pop;
  wire               queue_empty;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PAGE_ID_W:0] queue_count;
  /* verilator lint_on UNUSEDSIGNAL */

  assign queue_push_data[Q_PAGE_LSB+:PAGE_ID_W] = owned_page_id;
  assign queue_push_data[Q_LEN_LSB+:`MTK_LEN_W] = rec_length_reg;
  assign queue_push_data[Q_SNR_LSB+:`MTK_SNR_W] = rec_snr_reg;
  assign queue_push_data[Q_CRCERR_BIT]          = crc_bad;
  assign queue_push_data[Q_CLIP_BIT]            = rec_flags_reg[`MTK_FR_FLAG_CLIP];

  mtk_frame_queue #(
      .DEPTH (PAGES),
      .WIDTH (Q_W),
      .ADDR_W(PAGE_ID_W)
  ) u_frame_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_valid(push_valid),
      .push_data (queue_push_data),
      .pop_valid (queue_pop),
      .pop_data  (queue_pop_data),
      .empty     (queue_empty),
      .count     (queue_count)
  );

  // Frames queued and not yet sent, the one on the stream included
  reg [`MTK_FIFO_LEVEL_W-1:0] level_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      level_reg <= {`MTK_FIFO_LEVEL_W{1'b0}};
    end else begin
      level_reg <= level_reg + {{(`MTK_FIFO_LEVEL_W - 1) {1'b0}}, push_valid}
                             - {{(`MTK_FIFO_LEVEL_W - 1) {1'b0}}, reader_free_valid};
    end
  end

  assign queue_level = level_reg;

  // ==========================================================================
  // Stream reader
  // ==========================================================================
  mtk_axis_reader #(
      .NUM_CHANNELS(N),
      .HDR_SEL_W   (HDR_SEL_W)
  ) u_reader (
      .clk             (clk),
      .rst_n           (rst_n),
      .read_allowed    (!write_phase),
      .queue_empty     (queue_empty),
      .queue_pop       (queue_pop),
      .queue_page_id   (queue_pop_data[Q_PAGE_LSB+:PAGE_ID_W]),
      .queue_length    (queue_pop_data[Q_LEN_LSB+:`MTK_LEN_W]),
      .queue_snr       (queue_pop_data[Q_SNR_LSB+:`MTK_SNR_W]),
      .queue_crc_err   (queue_pop_data[Q_CRCERR_BIT]),
      .queue_clip      (queue_pop_data[Q_CLIP_BIT]),
      .header_rd_en    (header_rd_en),
      .header_rd_addr  (header_rd_addr),
      .header_timestamp(header_rd_data[HDR_TS_LSB+:`MTK_IDX_W]),
      .header_freq     (header_rd_data[HDR_FREQ_LSB+:`MTK_FREQ_W]),
      .header_rssi     (header_rd_data[HDR_RSSI_LSB+:`MTK_RSSI_W]),
      .header_rate     (header_rd_data[HDR_RATE_LSB+:HDR_SEL_W]),
      .header_inv      (header_rd_data[HDR_INV_BIT]),
      .page_rd_en      (page_rd_en),
      .page_rd_addr    (page_rd_addr),
      .page_rd_data    (page_rd_data),
      .m_axis_tdata    (m_axis_tdata),
      .m_axis_tkeep    (m_axis_tkeep),
      .m_axis_tlast    (m_axis_tlast),
      .m_axis_tvalid   (m_axis_tvalid),
      .m_axis_tready   (m_axis_tready),
      .free_valid      (reader_free_valid),
      .free_page_id    (reader_free_page_id),
      .frame_sent_valid(frame_sent_valid)
  );

endmodule
