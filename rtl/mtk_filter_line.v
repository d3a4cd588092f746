// ============================================================================
// mtk_filter_line.v : filter delay lines and symmetric pre-adders
// ============================================================================
`include "mtk_defs.vh"

module mtk_filter_line #(
    parameter NUM_CHANNELS = 128,
    parameter LINE_W       = `MTK_LINE_W,
    parameter PRE_W        = `MTK_LINE_W + 1,
    parameter CH_ADDR_W    = 7
) (
    input wire clk,
    input wire rst_n,

    input wire                 s_valid,
    input wire [CH_ADDR_W-1:0] s_channel,
    input wire                 s_clear,
    input wire [   LINE_W-1:0] s_i,
    input wire [   LINE_W-1:0] s_q,

    output wire [33*PRE_W-1:0] operands_i,
    output wire [33*PRE_W-1:0] operands_q,

    output wire                lag_valid,
    output wire [2*LINE_W-1:0] lag1,
    output wire [2*LINE_W-1:0] lag4,
    output wire [2*LINE_W-1:0] lag16
);

  // ==========================================================================
  // Line layout
  // ==========================================================================
  // Sample w[0] is the new input and w[32] the oldest. Row A holds w[1..8] in
  // slots 0-7 and w[25..32] in slots 8-15, so the outer eight tap pairs can
  // be pre-added from the first read. Row B holds w[9..24].
  localparam SAMPLE_W = 2 * LINE_W;
  localparam ROW_SAMPLES = 16;
  localparam ROW_W = ROW_SAMPLES * SAMPLE_W;
  localparam EARLY_PAIRS = 8;
  localparam SUMS = 17;
  localparam DIFFS = 16;
  localparam HELD_SAMPLES = ROW_SAMPLES - 1;
  localparam BANK_ADDR_W = CH_ADDR_W + 1;
  localparam BANK_DEPTH = 2 * NUM_CHANNELS;
  localparam ROW_A = 1'b0;
  localparam ROW_B = 1'b1;

  // ==========================================================================
  // Sequence
  // ==========================================================================
  // Stage 0 reads row A, stage 1 reads row B and pre-adds the outer pairs,
  // stage 2 pre-adds the inner pairs and writes row B back, stage 3 writes
  // row A back.
  reg stage1_reg;
  reg stage2_reg;
  reg stage3_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_reg <= 1'b0;
      stage2_reg <= 1'b0;
      stage3_reg <= 1'b0;
    end else begin
      stage1_reg <= s_valid;
      stage2_reg <= stage1_reg;
      stage3_reg <= stage2_reg;
    end
  end

  // Sample of the slot
  reg [CH_ADDR_W-1:0] channel_reg;
  reg                 clear_reg;
  reg [ SAMPLE_W-1:0] input_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      channel_reg <= s_channel;
      clear_reg   <= s_clear;
      input_reg   <= {s_q, s_i};
    end
  end

  // ==========================================================================
  // Line bank, two rows per channel
  // ==========================================================================
  wire                   bank_rd_en = s_valid || stage1_reg;
  wire [BANK_ADDR_W-1:0] bank_rd_addr;
  wire [      ROW_W-1:0] bank_rd_data;
  wire                   bank_wr_en = stage2_reg || stage3_reg;
  wire [BANK_ADDR_W-1:0] bank_wr_addr = {channel_reg, stage3_reg ? ROW_A : ROW_B};
  wire [      ROW_W-1:0] bank_wr_data;

  assign bank_rd_addr = s_valid ? {s_channel, ROW_A} : {channel_reg, ROW_B};

  mtk_ctx_bank #(
      .DEPTH (BANK_DEPTH),
      .WIDTH (ROW_W),
      .ADDR_W(BANK_ADDR_W)
  ) u_line_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (bank_rd_en),
      .rd_addr(bank_rd_addr),
      .rd_data(bank_rd_data),
      .wr_en  (bank_wr_en),
      .wr_addr(bank_wr_addr),
      .wr_data(bank_wr_data)
  );

  // A clear reads the previous samples as zero
  wire [                ROW_W-1:0] row_data = clear_reg ? {ROW_W{1'b0}} : bank_rd_data;

  // ==========================================================================
  // Held samples for the write-back
  // ==========================================================================
  // Row A slots 0-14 and row B slot 15 (w[24]) are all that the shifted
  // rows need beyond the read data of stage 2.
  reg  [HELD_SAMPLES*SAMPLE_W-1:0] row_a_reg;
  reg  [             SAMPLE_W-1:0] w24_reg;

  always @(posedge clk) begin
    if (stage1_reg) begin
      row_a_reg <= row_data[HELD_SAMPLES*SAMPLE_W-1:0];
    end
  end

  always @(posedge clk) begin
    if (stage2_reg) begin
      w24_reg <= row_data[15*SAMPLE_W+:SAMPLE_W];
    end
  end

  // Shifted rows: new row B is w[8..23], new row A is w[0..7] and w[24..31]
  wire [ROW_W-1:0] row_b_next = {
    row_data[HELD_SAMPLES*SAMPLE_W-1:0], row_a_reg[7*SAMPLE_W+:SAMPLE_W]
  };
  wire [ROW_W-1:0] row_a_next = {
    row_a_reg[HELD_SAMPLES*SAMPLE_W-1:8*SAMPLE_W], w24_reg, row_a_reg[7*SAMPLE_W-1:0], input_reg
  };

  assign bank_wr_data = stage3_reg ? row_a_next : row_b_next;

  // ==========================================================================
  // Window of the 33 samples
  // ==========================================================================
  // Valid at stage 1 for w[0..8] and w[25..32], at stage 2 for the rest.
  wire [SAMPLE_W-1:0] window[0:32];

  assign window[0] = input_reg;

  genvar k;
  generate
    for (k = 0; k < ROW_SAMPLES; k = k + 1) begin : g_window
      if (k < EARLY_PAIRS - 1) begin : g_row_a_near
        assign window[1+k] = row_data[k*SAMPLE_W+:SAMPLE_W];
      end else if (k >= EARLY_PAIRS) begin : g_row_a_far
        assign window[17+k] = row_data[k*SAMPLE_W+:SAMPLE_W];
      end
      assign window[9+k] = row_data[k*SAMPLE_W+:SAMPLE_W];
    end
  endgenerate

  // Pair 8 is added at stage 2, when w[8] is no longer on the read port
  assign window[8] = row_a_reg[7*SAMPLE_W+:SAMPLE_W];

  // Lagged samples of the carrier estimator at stage 2
  assign lag_valid = stage2_reg;
  assign lag1      = row_a_reg[0+:SAMPLE_W];
  assign lag4      = row_a_reg[3*SAMPLE_W+:SAMPLE_W];
  assign lag16     = window[16];

  // ==========================================================================
  // Pre-adders
  // ==========================================================================
  // Operand p < 17 is the sum of w[p] and w[32 - p] (w[16] alone for
  // p = 16), operand 17 + p the difference w[p] - w[32 - p].
  generate
    for (k = 0; k < SUMS; k = k + 1) begin : g_pairs
      wire load = (k < EARLY_PAIRS) ? stage1_reg : stage2_reg;
      wire signed [PRE_W-1:0] near_i = {window[k][LINE_W-1], window[k][LINE_W-1:0]};
      wire signed [PRE_W-1:0] near_q = {window[k][SAMPLE_W-1], window[k][SAMPLE_W-1:LINE_W]};
      reg [PRE_W-1:0] sum_i_reg;
      reg [PRE_W-1:0] sum_q_reg;

      assign operands_i[k*PRE_W+:PRE_W] = sum_i_reg;
      assign operands_q[k*PRE_W+:PRE_W] = sum_q_reg;

      if (k < DIFFS) begin : g_pair
        wire signed [PRE_W-1:0] far_i = {window[32-k][LINE_W-1], window[32-k][LINE_W-1:0]};
        wire signed [PRE_W-1:0] far_q = {window[32-k][SAMPLE_W-1], window[32-k][SAMPLE_W-1:LINE_W]};
        reg [PRE_W-1:0] diff_i_reg;
        reg [PRE_W-1:0] diff_q_reg;

        always @(posedge clk) begin
          if (load) begin
            sum_i_reg  <= near_i + far_i;
            sum_q_reg  <= near_q + far_q;
            diff_i_reg <= near_i - far_i;
            diff_q_reg <= near_q - far_q;
          end
        end

        assign operands_i[(SUMS+k)*PRE_W+:PRE_W] = diff_i_reg;
        assign operands_q[(SUMS+k)*PRE_W+:PRE_W] = diff_q_reg;
      end else begin : g_centre
        always @(posedge clk) begin
          if (load) begin
            sum_i_reg <= near_i;
            sum_q_reg <= near_q;
          end
        end
      end
    end
  endgenerate

endmodule
