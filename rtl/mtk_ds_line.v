// ============================================================================
// mtk_ds_line.v : code search quantizer and search line
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_line #(
    parameter NUM_CHANNELS = 128
) (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      s_valid,
    input  wire [                 `MTK_DS_TAG_W-1:0] s_tag,
    input  wire [                   `MTK_FILT_W-1:0] s_mf_i,
    input  wire [                   `MTK_FILT_W-1:0] s_mf_q,
    output wire                                      m_valid,
    output wire [                 `MTK_DS_TAG_W-1:0] m_tag,
    output wire [`MTK_DS_LINE_LEN*2*`MTK_DS_Q_W-1:0] m_window
);

  // ==========================================================================
  // Layout and slot phases
  // ==========================================================================
  // Row {channel, parity, u[5:3]} holds sub-line samples u[5:3] x 8 to
  // u[5:3] x 8 + 7, sample u[2:0] at bits [8 u[2:0] +: 8].
  localparam CH_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam Q_W = `MTK_DS_Q_W;
  localparam SAMPLE_W = 2 * Q_W;
  localparam ROW_SAMPLES = 8;
  localparam ROW_SEL_W = 3;
  localparam ROW_W = ROW_SAMPLES * SAMPLE_W;
  localparam SUBLINE_ROWS = `MTK_DS_LINE_LEN / ROW_SAMPLES;
  localparam ROWS_PER_CHANNEL = 2 * SUBLINE_ROWS;
  localparam DEPTH = NUM_CHANNELS * ROWS_PER_CHANNEL;
  localparam ADDR_W = CH_ADDR_W + 1 + ROW_SEL_W;
  localparam WINDOW_W = `MTK_DS_LINE_LEN * SAMPLE_W;
  localparam POS_W = 6;
  localparam T_W = `MTK_SIDX_W - 1;

  localparam WRITE_PHASE = 1;
  localparam READ_PHASE = 2;
  localparam READS = SUBLINE_ROWS;
  localparam DATA_PHASE = READ_PHASE + 1;
  localparam ROTATE_PHASE = DATA_PHASE + READS;
  localparam LINE_LAT = ROTATE_PHASE + 1;

  // Quantizer
  localparam SHIFT = `MTK_DS_Q_SHIFT;
  localparam WIDE_W = `MTK_FILT_W + 1;
  localparam SHIFTED_W = WIDE_W - SHIFT;
  localparam signed [SHIFTED_W-1:0] Q_HIGH = `MTK_DS_Q_MAX;
  localparam signed [SHIFTED_W-1:0] Q_LOW = -`MTK_DS_Q_MAX;

  // ==========================================================================
  // Slot phases, one-hot by cycle after s_valid
  // ==========================================================================
  reg [LINE_LAT-1:1] phase_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      phase_reg <= {(LINE_LAT - 1) {1'b0}};
    end else begin
      phase_reg <= {phase_reg[LINE_LAT-2:1], s_valid};
    end
  end

  wire read_phase = |phase_reg[READ_PHASE+:READS];
  wire data_phase = |phase_reg[DATA_PHASE+:READS];

  // ==========================================================================
  // Quantizer
  // ==========================================================================
  function [Q_W-1:0] quantize;
    input [`MTK_FILT_W-1:0] value;
    // Bits below the shift are dropped
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [WIDE_W-1:0] rounded;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [SHIFTED_W-1:0] shifted;
    begin
      rounded = $signed({value[`MTK_FILT_W-1], value}) + (17'sd1 <<< (SHIFT - 1));
      shifted = rounded[WIDE_W-1:SHIFT];
      if (shifted > Q_HIGH) begin
        quantize = Q_HIGH[Q_W-1:0];
      end else if (shifted < Q_LOW) begin
        quantize = Q_LOW[Q_W-1:0];
      end else begin
        quantize = shifted[Q_W-1:0];
      end
    end
  endfunction

  // ==========================================================================
  // Beat capture and addresses
  // ==========================================================================
  // An even j writes line sample j / 2. Beat j computes the half of
  // hypothesis t = j / 2, less one for an even j, whose window is read from
  // row (u + 1) / 8 of its sub-line on, then turned by (u + 1) mod 8.
  wire [  `MTK_SIDX_W-1:0] s_index = s_tag[`MTK_TAG_SIDX];
  wire [          T_W-1:0] s_write_t = s_index[`MTK_SIDX_W-1:1];
  // Only the sub-line and position bits of t address the line
  /* verilator lint_off UNUSEDSIGNAL */
  wire [          T_W-1:0] s_read_t = s_write_t - {{(T_W - 1) {1'b0}}, !s_index[0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [        POS_W-1:0] s_read_start = s_read_t[POS_W:1] + 1'b1;

  reg  [`MTK_DS_TAG_W-1:0] tag_reg;
  reg  [    CH_ADDR_W-1:0] channel_reg;
  reg                      write_reg;
  reg  [     SAMPLE_W-1:0] sample_reg;
  reg                      write_parity_reg;
  reg  [        POS_W-1:0] write_pos_reg;
  reg                      read_parity_reg;
  reg  [    ROW_SEL_W-1:0] read_row_reg;
  reg  [    ROW_SEL_W-1:0] turn_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      tag_reg          <= s_tag;
      channel_reg      <= s_tag[CH_ADDR_W-1:0];
      sample_reg       <= {quantize(s_mf_q), quantize(s_mf_i)};
      write_parity_reg <= s_write_t[0];
      write_pos_reg    <= s_write_t[POS_W:1];
      read_parity_reg  <= s_read_t[0];
      turn_reg         <= s_read_start[ROW_SEL_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      write_reg <= 1'b0;
    end else if (s_valid) begin
      write_reg <= !s_index[0];
    end
  end

  always @(posedge clk) begin
    if (s_valid) begin
      read_row_reg <= s_read_start[POS_W-1:ROW_SEL_W];
    end else if (read_phase) begin
      read_row_reg <= read_row_reg + 1'b1;
    end
  end

  // ==========================================================================
  // Line array, one write and eight reads per slot
  // ==========================================================================
  wire                 write_now = phase_reg[WRITE_PHASE] && write_reg;
  wire                 array_en = write_now || read_phase;
  wire                 array_we = write_now;
  wire [   ADDR_W-1:0] array_addr;
  wire [    ROW_W-1:0] array_wdata = {ROW_SAMPLES{sample_reg}};
  wire [    ROW_W-1:0] array_wmask;
  wire [    ROW_W-1:0] array_rdata;

  wire [ROW_SEL_W-1:0] write_row = write_pos_reg[POS_W-1:ROW_SEL_W];

  assign array_addr = write_now ? {channel_reg, write_parity_reg, write_row} :
      {channel_reg, read_parity_reg, read_row_reg};
  assign array_wmask = {{(ROW_W - SAMPLE_W) {1'b0}}, {SAMPLE_W{1'b1}}} <<
      (write_pos_reg[ROW_SEL_W-1:0] * SAMPLE_W);

  mtk_sram_1p #(
      .DEPTH (DEPTH),
      .WIDTH (ROW_W),
      .ADDR_W(ADDR_W)
  ) u_array (
      .clk  (clk),
      .en   (array_en),
      .we   (array_we),
      .addr (array_addr),
      .wdata(array_wdata),
      .wmask(array_wmask),
      .rdata(array_rdata)
  );

  // ==========================================================================
  // Window assembly
  // ==========================================================================
  reg [WINDOW_W-1:0] rows_reg;

  always @(posedge clk) begin
    if (data_phase) begin
      rows_reg <= {array_rdata, rows_reg[WINDOW_W-1:ROW_W]};
    end
  end

  wire [   2*WINDOW_W-1:0] rows_twice = {rows_reg, rows_reg};
  wire [     WINDOW_W-1:0] window_next = rows_twice[turn_reg*SAMPLE_W+:WINDOW_W];

  reg  [     WINDOW_W-1:0] window_reg;
  reg  [`MTK_DS_TAG_W-1:0] m_tag_reg;
  reg                      m_valid_reg;

  always @(posedge clk) begin
    if (phase_reg[ROTATE_PHASE]) begin
      window_reg <= window_next;
      m_tag_reg  <= tag_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= phase_reg[ROTATE_PHASE];
    end
  end

  assign m_valid  = m_valid_reg;
  assign m_tag    = m_tag_reg;
  assign m_window = window_reg;

endmodule
