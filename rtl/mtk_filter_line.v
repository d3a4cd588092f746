// ============================================================================
// mtk_filter_line.v : filter delay lines and symmetric pre-adders
// ============================================================================
`include "mtk_defs.vh"

module mtk_filter_line #(
    parameter NUM_CHANNELS = 128,
    parameter LINE_W       = `MTK_LINE_W,
    parameter PRE_W        = `MTK_LINE_W + 1,
    parameter CH_ADDR_W    = 7,
    parameter BAND_EDGE    = 1,
    parameter BURST_BAND   = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                 s_valid,
    input wire [CH_ADDR_W-1:0] s_channel,
    input wire                 s_clear,
    input wire                 s_narrow,
    input wire [   LINE_W-1:0] s_i,
    input wire [   LINE_W-1:0] s_q,

    output wire [33*PRE_W-1:0] operands_i,
    output wire [33*PRE_W-1:0] operands_q,

    output wire                lag_valid,
    output wire [2*LINE_W-1:0] lag0,
    output wire [2*LINE_W-1:0] lag1,
    output wire [2*LINE_W-1:0] lag4,
    output wire [2*LINE_W-1:0] lag16,

    output wire                burst_valid,
    output wire [2*LINE_W-1:0] burst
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
  reg                 narrow_reg;
  reg [ SAMPLE_W-1:0] input_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      channel_reg <= s_channel;
      clear_reg   <= s_clear;
      narrow_reg  <= s_narrow;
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

  // ==========================================================================
  // Band-limited samples of the carrier estimator and the burst detector
  // ==========================================================================
  // z0 takes w[0..8], ready at stage 1, and is summed at stage 2. z1, z4 and
  // z16 take w[1..9], w[4..12] and w[16..24], which need row B, and are
  // summed at stage 3. Below 9.6 kbaud each is the first sample of its taps.
  localparam BAND_TAPS = 9;
  localparam BAND_OUTPUTS = 4;

  wire [BAND_TAPS*SAMPLE_W-1:0] band_taps[0:BAND_OUTPUTS-1];
  wire [BAND_OUTPUTS-1:0] band_load = {stage2_reg, stage2_reg, stage2_reg, stage1_reg};
  wire [SAMPLE_W-1:0] band_out[0:BAND_OUTPUTS-1];

  assign band_taps[0] = {row_data[0+:8*SAMPLE_W], input_reg};
  assign band_taps[1] = {row_data[0+:SAMPLE_W], row_a_reg[0+:8*SAMPLE_W]};
  assign band_taps[2] = {row_data[0+:4*SAMPLE_W], row_a_reg[3*SAMPLE_W+:5*SAMPLE_W]};
  assign band_taps[3] = row_data[7*SAMPLE_W+:9*SAMPLE_W];

  genvar b;
  genvar c;
  genvar t;
  generate
    for (b = 0; b < BAND_OUTPUTS; b = b + 1) begin : g_band
      for (c = 0; c < 2; c = c + 1) begin : g_component
        localparam SUM_W = 17;
        localparam SHIFTED_W = SUM_W - 6;
        localparam signed [SHIFTED_W-1:0] HIGH = 11'sd511;
        localparam signed [SHIFTED_W-1:0] LOW = -11'sd511;

        wire [PRE_W-1:0] tap[0:BAND_TAPS-1];

        for (t = 0; t < BAND_TAPS; t = t + 1) begin : g_tap
          wire [LINE_W-1:0] value = band_taps[b][t*SAMPLE_W+c*LINE_W+:LINE_W];
          assign tap[t] = {value[LINE_W-1], value};
        end

        // Pre-adds of the symmetric pairs around the centre tap
        reg [PRE_W-1:0] outer_reg;
        reg [PRE_W-1:0] second_reg;
        reg [PRE_W-1:0] third_reg;
        reg [PRE_W-1:0] inner_reg;
        reg [PRE_W-1:0] centre_reg;
        reg             narrow_band_reg;

        always @(posedge clk) begin
          if (band_load[b]) begin
            outer_reg       <= narrow_reg ? tap[0] + tap[8] : {PRE_W{1'b0}};
            second_reg      <= narrow_reg ? tap[1] + tap[7] : {PRE_W{1'b0}};
            third_reg       <= narrow_reg ? tap[2] + tap[6] : {PRE_W{1'b0}};
            inner_reg       <= narrow_reg ? tap[3] + tap[5] : {PRE_W{1'b0}};
            centre_reg      <= narrow_reg ? tap[4] : tap[0];
            narrow_band_reg <= narrow_reg;
          end
        end

        // h = (-3, -4, 4, 20, 30, 20, 4, -4, -3), plus half, shifted by 6 and
        // saturated to -511 to 511
        wire [SUM_W-1:0] outer = {{(SUM_W - PRE_W) {outer_reg[PRE_W-1]}}, outer_reg};
        wire [SUM_W-1:0] second = {{(SUM_W - PRE_W) {second_reg[PRE_W-1]}}, second_reg};
        wire [SUM_W-1:0] third = {{(SUM_W - PRE_W) {third_reg[PRE_W-1]}}, third_reg};
        wire [SUM_W-1:0] inner = {{(SUM_W - PRE_W) {inner_reg[PRE_W-1]}}, inner_reg};
        wire [SUM_W-1:0] centre = {{(SUM_W - PRE_W) {centre_reg[PRE_W-1]}}, centre_reg};
        // The fraction bits and the sign of the limited value go unused
        /* verilator lint_off UNUSEDSIGNAL */
        wire [SUM_W-1:0] band_sum = (inner << 4) + (inner << 2) + (centre << 5) - (centre << 1) +
            (third << 2) - (second << 2) - (outer << 1) - outer + 17'd32;
        wire signed [SHIFTED_W-1:0] shifted = band_sum[SUM_W-1:6];
        wire [SHIFTED_W-1:0] limited = (shifted > HIGH) ? HIGH : (shifted < LOW) ? LOW : shifted;
        /* verilator lint_on UNUSEDSIGNAL */

        assign band_out[b][c*LINE_W+:LINE_W] = narrow_band_reg ? limited[LINE_W-1:0] :
            centre_reg[LINE_W-1:0];
      end
    end
  endgenerate

  assign lag_valid = stage2_reg;
  assign lag0      = band_out[0];
  assign lag1      = band_out[1];
  assign lag4      = band_out[2];
  assign lag16     = band_out[3];

  // ==========================================================================
  // Band limit of the burst detector's RSSI
  // ==========================================================================
  // Taps as printed by rtl/gen/gen_burst_taps.py. Tap k < 16 weights the
  // pair w[k], w[32 - k] and tap 16 the centre w[16].
  localparam BURST_PAIRS = 16;
  localparam BURST_COEFF_W = 8;

  function signed [BURST_COEFF_W-1:0] burst_coeff;
    input integer tap;
    begin
      case (tap)
        0:       burst_coeff = 8'sd1;
        1:       burst_coeff = 8'sd1;
        2:       burst_coeff = 8'sd1;
        3:       burst_coeff = -8'sd2;
        4:       burst_coeff = -8'sd3;
        5:       burst_coeff = -8'sd3;
        6:       burst_coeff = 8'sd1;
        7:       burst_coeff = 8'sd6;
        8:       burst_coeff = 8'sd7;
        9:       burst_coeff = 8'sd2;
        10:      burst_coeff = -8'sd8;
        11:      burst_coeff = -8'sd15;
        12:      burst_coeff = -8'sd10;
        13:      burst_coeff = 8'sd9;
        14:      burst_coeff = 8'sd38;
        15:      burst_coeff = 8'sd65;
        16:      burst_coeff = 8'sd76;
        default: burst_coeff = 8'sd0;
      endcase
    end
  endfunction

  // Sum of the 33 taps, or of their magnitudes
  function integer burst_sum;
    input integer magnitude;
    integer tap;
    integer coeff;
    reg [BURST_COEFF_W-1:0] value;
    begin
      burst_sum = 0;
      for (tap = 0; tap <= BURST_PAIRS; tap = tap + 1) begin
        value = burst_coeff(tap);
        coeff = $signed({{(32 - BURST_COEFF_W) {value[BURST_COEFF_W-1]}}, value});
        if (magnitude != 0 && coeff < 0) coeff = -coeff;
        burst_sum = burst_sum + ((tap < BURST_PAIRS) ? 2 * coeff : coeff);
      end
    end
  endfunction

  // The pairs are those of the matched filter. The outer eight are summed
  // at stage 2, the inner eight and the centre at stage 3 together with the
  // outer group, the half and the saturation, so b leaves at stage 4.
  reg stage4_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage4_reg <= 1'b0;
    end else begin
      stage4_reg <= stage3_reg;
    end
  end

  generate
    if (BURST_BAND != 0) begin : g_burst
      localparam BURST_GAIN = burst_sum(0);
      localparam BURST_SHIFT = $clog2(BURST_GAIN);
      localparam BURST_HALF = BURST_GAIN / 2;
      localparam BURST_BOUND = burst_sum(1) << (LINE_W - 1);
      localparam TOTAL_W = $clog2(BURST_BOUND + BURST_HALF + 1) + 1;
      localparam SCALED_W = TOTAL_W - BURST_SHIFT;
      localparam signed [TOTAL_W-1:0] HALF = BURST_HALF[TOTAL_W-1:0];
      localparam signed [SCALED_W-1:0] HIGH = (1 << (LINE_W - 1)) - 1;
      localparam signed [SCALED_W-1:0] LOW = -HIGH;

      for (c = 0; c < 2; c = c + 1) begin : g_burst_component
        wire signed [TOTAL_W-1:0] product[0:BURST_PAIRS];

        for (t = 0; t <= BURST_PAIRS; t = t + 1) begin : g_product
          localparam signed [BURST_COEFF_W-1:0] COEFF = burst_coeff(t);
          wire signed [PRE_W-1:0] pair = (c == 0) ? operands_i[t*PRE_W+:PRE_W] :
              operands_q[t*PRE_W+:PRE_W];
          assign product[t] = pair * COEFF;
        end

        // Outer pairs 0-7, registered at stage 2
        reg signed [TOTAL_W-1:0] outer_reg;

        always @(posedge clk) begin
          if (stage2_reg) begin
            outer_reg <= product[0] + product[1] + product[2] + product[3] + product[4] +
                product[5] + product[6] + product[7];
          end
        end

        // Inner pairs 8-15, the centre and the half, shifted and saturated to
        // -511 to 511. The fraction bits and the sign of the limited value go
        // unused.
        /* verilator lint_off UNUSEDSIGNAL */
        wire signed [TOTAL_W-1:0] total = outer_reg + product[8] + product[9] + product[10] +
            product[11] + product[12] + product[13] + product[14] + product[15] + product[16] +
            HALF;
        wire signed [SCALED_W-1:0] scaled = total[TOTAL_W-1:BURST_SHIFT];
        wire signed [SCALED_W-1:0] limited = (scaled > HIGH) ? HIGH : (scaled < LOW) ? LOW : scaled;
        /* verilator lint_on UNUSEDSIGNAL */
        reg [LINE_W-1:0] burst_reg;

        always @(posedge clk) begin
          if (stage3_reg) begin
            burst_reg <= limited[LINE_W-1:0];
          end
        end

        assign burst[c*LINE_W+:LINE_W] = burst_reg;
      end
    end else begin : g_no_burst
      assign burst = {(2 * LINE_W) {1'b0}};
    end
  endgenerate

  assign burst_valid = stage4_reg;

  // ==========================================================================
  // Pre-adders
  // ==========================================================================
  // Operand p < 17 is the sum of w[p] and w[32 - p] (w[16] alone for
  // p = 16), operand 17 + p the difference w[p] - w[32 - p]. Only the
  // band-edge b filters take the differences.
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

        always @(posedge clk) begin
          if (load) begin
            sum_i_reg <= near_i + far_i;
            sum_q_reg <= near_q + far_q;
          end
        end

        if (BAND_EDGE != 0) begin : g_diff
          reg [PRE_W-1:0] diff_i_reg;
          reg [PRE_W-1:0] diff_q_reg;

          always @(posedge clk) begin
            if (load) begin
              diff_i_reg <= near_i - far_i;
              diff_q_reg <= near_q - far_q;
            end
          end

          assign operands_i[(SUMS+k)*PRE_W+:PRE_W] = diff_i_reg;
          assign operands_q[(SUMS+k)*PRE_W+:PRE_W] = diff_q_reg;
        end else begin : g_no_diff
          assign operands_i[(SUMS+k)*PRE_W+:PRE_W] = {PRE_W{1'b0}};
          assign operands_q[(SUMS+k)*PRE_W+:PRE_W] = {PRE_W{1'b0}};
        end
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
