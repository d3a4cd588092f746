// ============================================================================
// mtk_axis_reader.v : frame page reader and AXI4-Stream master
// ============================================================================
`include "mtk_defs.vh"

module mtk_axis_reader #(
    parameter NUM_CHANNELS = 128,
    parameter HDR_SEL_W    = `MTK_RATE_W
) (
    input wire clk,
    input wire rst_n,
    input wire read_allowed,

    input  wire                          queue_empty,
    output wire                          queue_pop,
    input  wire [$clog2(NUM_CHANNELS):0] queue_page_id,
    input  wire [        `MTK_LEN_W-1:0] queue_length,
    input  wire [        `MTK_SNR_W-1:0] queue_snr,
    input  wire                          queue_crc_err,
    input  wire                          queue_clip,

    output wire                          header_rd_en,
    output wire [$clog2(NUM_CHANNELS):0] header_rd_addr,
    input  wire [        `MTK_IDX_W-1:0] header_timestamp,
    input  wire [       `MTK_FREQ_W-1:0] header_freq,
    input  wire [       `MTK_RSSI_W-1:0] header_rssi,
    input  wire [         HDR_SEL_W-1:0] header_rate,
    input  wire                          header_inv,

    output wire                            page_rd_en,
    output wire [$clog2(NUM_CHANNELS)+3:0] page_rd_addr,
    input  wire [                    63:0] page_rd_data,

    output wire [31:0] m_axis_tdata,
    output wire [ 3:0] m_axis_tkeep,
    output wire        m_axis_tlast,
    output wire        m_axis_tvalid,
    input  wire        m_axis_tready,

    output wire                          free_valid,
    output wire [$clog2(NUM_CHANNELS):0] free_page_id,
    output wire                          frame_sent_valid
);

  localparam CH_IDX_W = $clog2(NUM_CHANNELS);
  localparam PAGE_ID_W = CH_IDX_W + 1;
  localparam ROW_W = 3;
  localparam ROW_BITS = 64;
  localparam WORD_W = 32;
  localparam KEEP_W = 4;

  localparam FIFO_DEPTH = 8;
  localparam FIFO_AW = 3;
  localparam FIFO_CNT_W = 4;
  localparam HEADER_WORDS = `MTK_HDR_WORDS;
  localparam HEADER_SEL_LSB = 20;

  // ==========================================================================
  // Frame being fetched
  // ==========================================================================
  reg desc_pending_reg;
  reg frame_valid_reg;
  reg header_done_reg;
  reg [ROW_W-1:0] row_reg;
  reg [PAGE_ID_W-1:0] frame_page_id_reg;
  reg [`MTK_LEN_W-1:0] frame_length_reg;
  reg [`MTK_SNR_W-1:0] frame_snr_reg;
  reg frame_crc_err_reg;
  reg frame_clip_reg;

  // Last row holding payload, (length - 1) / 8, for lengths 1 to 64
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MTK_LEN_W-1:0] length_minus_one = frame_length_reg - 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ROW_W-1:0] last_row = length_minus_one[ROW_W+2:3];
  wire frame_empty = (frame_length_reg == {`MTK_LEN_W{1'b0}});

  // ==========================================================================
  // Word FIFO occupancy and read issue
  // ==========================================================================
  reg [FIFO_CNT_W-1:0] fifo_count_reg;
  reg [1:0] stage_words_reg;

  wire [FIFO_CNT_W-1:0] fifo_committed = fifo_count_reg + {{(FIFO_CNT_W - 2) {1'b0}}, stage_words_reg};
  wire room_header = (fifo_committed <= FIFO_DEPTH - HEADER_WORDS);
  wire room_row = (fifo_committed <= FIFO_DEPTH - 2);

  wire issue_header = frame_valid_reg && !header_done_reg && read_allowed && room_header;
  wire issue_row = frame_valid_reg && header_done_reg && read_allowed && room_row;
  wire issue_last = (issue_header && frame_empty) || (issue_row && (row_reg == last_row));

  assign queue_pop      = !frame_valid_reg && !desc_pending_reg && !queue_empty;
  assign header_rd_en   = issue_header;
  assign header_rd_addr = frame_page_id_reg;
  assign page_rd_en     = issue_row;
  assign page_rd_addr   = {frame_page_id_reg, row_reg};

  always @(posedge clk) begin
    if (!rst_n) begin
      desc_pending_reg <= 1'b0;
      frame_valid_reg  <= 1'b0;
      header_done_reg  <= 1'b0;
      row_reg          <= {ROW_W{1'b0}};
    end else begin
      desc_pending_reg <= queue_pop;
      if (desc_pending_reg) begin
        frame_valid_reg <= 1'b1;
        header_done_reg <= 1'b0;
        row_reg         <= {ROW_W{1'b0}};
      end else begin
        if (issue_header) begin
          header_done_reg <= 1'b1;
        end
        if (issue_row) begin
          row_reg <= row_reg + 1'b1;
        end
        if (issue_last) begin
          frame_valid_reg <= 1'b0;
        end
      end
    end
  end

  always @(posedge clk) begin
    if (desc_pending_reg) begin
      frame_page_id_reg <= queue_page_id;
      frame_length_reg  <= queue_length;
      frame_snr_reg     <= queue_snr;
      frame_crc_err_reg <= queue_crc_err;
      frame_clip_reg    <= queue_clip;
    end
  end

  // ==========================================================================
  // Read data stage
  // ==========================================================================
  reg                   stage_header_reg;
  reg  [     ROW_W-1:0] stage_row_reg;
  reg  [ PAGE_ID_W-1:0] stage_page_id_reg;
  reg  [`MTK_LEN_W-1:0] stage_length_reg;
  reg  [`MTK_SNR_W-1:0] stage_snr_reg;
  reg                   stage_crc_err_reg;
  reg                   stage_clip_reg;

  // Bytes of the row from its first byte to the end of the payload
  wire [`MTK_LEN_W-1:0] row_bytes_left = frame_length_reg - {1'b0, row_reg, 3'b000};

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_words_reg <= 2'd0;
    end else if (issue_header) begin
      stage_words_reg <= 2'd3;
    end else if (issue_row) begin
      stage_words_reg <= (row_bytes_left > 7'd4) ? 2'd2 : 2'd1;
    end else begin
      stage_words_reg <= 2'd0;
    end
  end

  always @(posedge clk) begin
    if (issue_header || issue_row) begin
      stage_header_reg  <= issue_header;
      stage_row_reg     <= row_reg;
      stage_page_id_reg <= frame_page_id_reg;
      stage_length_reg  <= frame_length_reg;
      stage_snr_reg     <= frame_snr_reg;
      stage_crc_err_reg <= frame_crc_err_reg;
      stage_clip_reg    <= frame_clip_reg;
    end
  end

  // Header words
  reg [WORD_W-1:0] header_word0;
  reg [WORD_W-1:0] header_word1;

  always @(*) begin
    header_word0 = {WORD_W{1'b0}};
    header_word0[`MTK_HDR0_CH] = {
      {(`MTK_CH_W - CH_IDX_W) {1'b0}}, stage_page_id_reg[PAGE_ID_W-1:1]
    };
    header_word0[`MTK_HDR0_LEN] = stage_length_reg;
    header_word0[`MTK_HDR0_CRCERR] = stage_crc_err_reg;
    header_word0[`MTK_HDR0_INV] = header_inv;
    header_word0[`MTK_HDR0_CLIP] = stage_clip_reg;
    header_word0[HEADER_SEL_LSB+:HDR_SEL_W] = header_rate;

    header_word1 = {WORD_W{1'b0}};
    header_word1[`MTK_HDR1_FREQ] = header_freq;
    header_word1[`MTK_HDR1_RSSI] = header_rssi;
    header_word1[`MTK_HDR1_SNR] = stage_snr_reg;
  end

  // Payload words, bytes past the length forced to zero
  wire [`MTK_LEN_W-1:0] low_bytes_left = stage_length_reg - {1'b0, stage_row_reg, 3'b000};
  wire [`MTK_LEN_W-1:0] high_bytes_left = low_bytes_left - 7'd4;

  function [KEEP_W-1:0] keep_of;
    input [`MTK_LEN_W-1:0] bytes_left;
    begin
      case (bytes_left)
        7'd0:    keep_of = 4'b0000;
        7'd1:    keep_of = 4'b0001;
        7'd2:    keep_of = 4'b0011;
        7'd3:    keep_of = 4'b0111;
        default: keep_of = 4'b1111;
      endcase
    end
  endfunction

  function [WORD_W-1:0] bytes_of;
    input [KEEP_W-1:0] keep;
    begin
      bytes_of = {{8{keep[3]}}, {8{keep[2]}}, {8{keep[1]}}, {8{keep[0]}}};
    end
  endfunction

  wire [KEEP_W-1:0] low_keep = keep_of(low_bytes_left);
  wire [KEEP_W-1:0] high_keep = keep_of(high_bytes_left);
  wire              low_last = (low_bytes_left <= 7'd4);
  wire              high_last = (high_bytes_left <= 7'd4);

  wire [WORD_W-1:0] low_word = page_rd_data[WORD_W-1:0] & bytes_of(low_keep);
  wire [WORD_W-1:0] high_word = page_rd_data[ROW_BITS-1:WORD_W] & bytes_of(high_keep);

  // Up to three words enter the FIFO per cycle
  reg  [WORD_W-1:0] push_data0;
  reg  [WORD_W-1:0] push_data1;
  reg  [WORD_W-1:0] push_data2;
  reg  [KEEP_W-1:0] push_keep0;
  reg  [KEEP_W-1:0] push_keep1;
  reg               push_last0;
  reg               push_last1;
  reg               push_last2;

  always @(*) begin
    if (stage_header_reg) begin
      push_data0 = header_word0;
      push_data1 = header_word1;
      push_data2 = header_timestamp;
      push_keep0 = 4'b1111;
      push_keep1 = 4'b1111;
      push_last0 = 1'b0;
      push_last1 = 1'b0;
      push_last2 = (stage_length_reg == {`MTK_LEN_W{1'b0}});
    end else begin
      push_data0 = low_word;
      push_data1 = high_word;
      push_data2 = {WORD_W{1'b0}};
      push_keep0 = low_keep;
      push_keep1 = high_keep;
      push_last0 = low_last;
      push_last1 = high_last;
      push_last2 = 1'b0;
    end
  end

  // ==========================================================================
  // Word FIFO
  // ==========================================================================
  reg  [   WORD_W-1:0] fifo_data_reg                             [0:FIFO_DEPTH-1];
  reg  [   KEEP_W-1:0] fifo_keep_reg                             [0:FIFO_DEPTH-1];
  reg                  fifo_last_reg                             [0:FIFO_DEPTH-1];
  reg  [PAGE_ID_W-1:0] fifo_page_id_reg                          [0:FIFO_DEPTH-1];
  reg  [  FIFO_AW-1:0] fifo_head_reg;
  reg  [  FIFO_AW-1:0] fifo_tail_reg;

  wire                 fifo_pop = m_axis_tvalid && m_axis_tready;
  wire [  FIFO_AW-1:0] tail_plus1 = fifo_tail_reg + 3'd1;
  wire [  FIFO_AW-1:0] tail_plus2 = fifo_tail_reg + 3'd2;

  always @(posedge clk) begin
    if (!rst_n) begin
      fifo_head_reg  <= {FIFO_AW{1'b0}};
      fifo_tail_reg  <= {FIFO_AW{1'b0}};
      fifo_count_reg <= {FIFO_CNT_W{1'b0}};
    end else begin
      fifo_tail_reg  <= fifo_tail_reg + {1'b0, stage_words_reg};
      fifo_count_reg <= fifo_committed - {{(FIFO_CNT_W - 1) {1'b0}}, fifo_pop};
      if (fifo_pop) begin
        fifo_head_reg <= fifo_head_reg + 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (stage_words_reg != 2'd0) begin
      fifo_data_reg[fifo_tail_reg]    <= push_data0;
      fifo_keep_reg[fifo_tail_reg]    <= push_keep0;
      fifo_last_reg[fifo_tail_reg]    <= push_last0;
      fifo_page_id_reg[fifo_tail_reg] <= stage_page_id_reg;
    end
    if (stage_words_reg >= 2'd2) begin
      fifo_data_reg[tail_plus1]    <= push_data1;
      fifo_keep_reg[tail_plus1]    <= push_keep1;
      fifo_last_reg[tail_plus1]    <= push_last1;
      fifo_page_id_reg[tail_plus1] <= stage_page_id_reg;
    end
    if (stage_words_reg == 2'd3) begin
      fifo_data_reg[tail_plus2]    <= push_data2;
      fifo_keep_reg[tail_plus2]    <= 4'b1111;
      fifo_last_reg[tail_plus2]    <= push_last2;
      fifo_page_id_reg[tail_plus2] <= stage_page_id_reg;
    end
  end

  // Gated by the reset itself, so no word is offered in the first cycle of a
  // reset that arrives during traffic.
  assign m_axis_tvalid = (fifo_count_reg != {FIFO_CNT_W{1'b0}}) && rst_n;
  assign m_axis_tdata  = fifo_data_reg[fifo_head_reg];

  // The FIFO entries are not reset, so TKEEP and TLAST are gated with TVALID
  // to leave reset with every control output known.
  assign m_axis_tkeep  = m_axis_tvalid ? fifo_keep_reg[fifo_head_reg] : {KEEP_W{1'b0}};
  assign m_axis_tlast  = m_axis_tvalid && fifo_last_reg[fifo_head_reg];

  // ==========================================================================
  // Page release after the last word
  // ==========================================================================
  reg                 free_valid_reg;
  reg [PAGE_ID_W-1:0] free_page_id_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      free_valid_reg <= 1'b0;
    end else begin
      free_valid_reg <= fifo_pop && m_axis_tlast;
    end
  end

  always @(posedge clk) begin
    if (fifo_pop && m_axis_tlast) begin
      free_page_id_reg <= fifo_page_id_reg[fifo_head_reg];
    end
  end

  assign free_valid       = free_valid_reg;
  assign free_page_id     = free_page_id_reg;
  assign frame_sent_valid = free_valid_reg;

endmodule
