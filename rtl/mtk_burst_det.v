// ============================================================================
// mtk_burst_det.v : in-band power, RSSI and squelch at 4 sps
// ============================================================================
`include "mtk_defs.vh"

module mtk_burst_det #(
    parameter NUM_CHANNELS    = 128,
    parameter TAG_W           = `MTK_TAG_W,
    parameter OFFSET_9K6      = 19444,
    parameter OFFSET_BAND     = 19102,
    parameter OFFSET_BAND_4K8 = 19049,
    parameter OFFSET_BAND_2K4 = 19036,
    parameter LEAK_SHIFT      = 6,
    parameter GAIN_SHIFT      = 5,
    parameter GAIN_LEAK_SHIFT = 6,
    parameter GAIN_JUMP       = 3072,
    parameter LAG             = 1,
    parameter BAND            = 1
) (
    input  wire                     clk,
    input  wire                     rst_n,
    input  wire                     s_valid,
    // Only CH, RATE, CLR and SQ_LEVEL of the tag and the gain code of the
    // side band are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [        TAG_W-1:0] s_tag,
    input  wire [  `MTK_SIDE_W-1:0] s_side,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                     s_lag_valid,
    input  wire [2*`MTK_LINE_W-1:0] s_lag0,
    // Taken at 4.8 and 2.4 kbaud only, and never without the lag-one term
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [2*`MTK_LINE_W-1:0] s_lag1,
    // The band limit of the RSSI is taken only with BAND set
    input  wire                     s_burst_valid,
    input  wire [2*`MTK_LINE_W-1:0] s_burst,
    /* verilator lint_on UNUSEDSIGNAL */
    output wire                     m_valid,
    output wire                     m_sq,
    output wire [  `MTK_RSSI_W-1:0] m_rssi
);

  // ==========================================================================
  // Word lengths and constants
  // ==========================================================================
  localparam ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam X_W = `MTK_LINE_W;
  localparam SQUARE_W = 2 * X_W;
  localparam POWER_W = SQUARE_W + 4;
  localparam AVG_W = ((LAG != 0) ? 21 : 20) + LEAK_SHIFT;
  localparam GAIN_W = 11;
  localparam MSB_W = 5;
  localparam integer AVG_TOP_INT = AVG_W - 1;
  localparam [MSB_W-1:0] AVG_TOP = AVG_TOP_INT[MSB_W-1:0];
  localparam MANT_W = 4;
  localparam CODE_W = `MTK_RSSI_W;
  localparam RSSI_W = `MTK_RSSI_W;
  localparam SUM_W = 18;
  localparam GAIN_AVG_W = GAIN_W + GAIN_SHIFT;
  localparam LATENCY = 18;
  localparam BANK_FLOP_LIMIT = 1024;

  // Cycle after s_valid at which each step is registered, z(n) from the
  // filter array arriving at LAG_STAGE, z(n - 1) a cycle later and the
  // sample of the RSSI band limit at BAND_STAGE
  localparam LAG_STAGE = 2;
  localparam PREVIOUS_STAGE = LAG_STAGE + 1;
  localparam BAND_STAGE = PREVIOUS_STAGE + 1;
  localparam POWER_STAGE = BAND_STAGE + 3;
  localparam AVG_STAGE = POWER_STAGE + 1;
  localparam MSB_STAGE = AVG_STAGE + 1;
  localparam SUM_STAGE = MSB_STAGE + 1;
  localparam DECIDE_STAGE = SUM_STAGE + 1;
  localparam WRITE_STAGE = DECIDE_STAGE + 1;

  localparam signed [SUM_W-1:0] LOG2_STEP = 18'sd771;
  localparam signed [SUM_W-1:0] GAIN_STEP = 18'sd1541;
  // Offsets at 6 fraction bits of B, and the log of the further fraction
  // bits of a longer average
  localparam signed [SUM_W-1:0] FULL_SCALE_LOG = 18'sd19265;
  localparam signed [SUM_W-1:0] LAG_GAIN_LOG = 18'sd1357;
  localparam integer FRACTION_BITS = LEAK_SHIFT - 6;
  localparam integer OFFSET_9K6_INT = OFFSET_9K6;
  localparam signed [SUM_W-1:0] FRACTION_COUNT = FRACTION_BITS[SUM_W-1:0];
  localparam signed [SUM_W-1:0] OFFSET_9K6_LOG = OFFSET_9K6_INT[SUM_W-1:0];
  localparam signed [SUM_W-1:0] FRACTION_LOG = FRACTION_COUNT * LOG2_STEP;
  localparam signed [SUM_W-1:0] FULL_SCALE_LOG_LAG = FULL_SCALE_LOG + LAG_GAIN_LOG + FRACTION_LOG;
  localparam signed [SUM_W-1:0] FULL_SCALE_LOG_9K6 = OFFSET_9K6_LOG + FRACTION_LOG;

  // The band average takes p / 64, 6 bits of the log less
  localparam BAND_SHIFT = 6;
  localparam BAND_AVG_W = 13 + LEAK_SHIFT;
  localparam signed [SUM_W-1:0] BAND_SHIFT_COUNT = BAND_SHIFT;
  localparam signed [SUM_W-1:0] BAND_SHIFT_LOG = FRACTION_LOG - BAND_SHIFT_COUNT * LOG2_STEP;
  localparam integer OFFSET_BAND_INT = OFFSET_BAND;
  localparam integer BAND_4K8_INT = OFFSET_BAND_4K8;
  localparam integer BAND_2K4_INT = OFFSET_BAND_2K4;
  localparam signed [SUM_W-1:0] OFFSET_BAND_LOG = OFFSET_BAND_INT[SUM_W-1:0] + BAND_SHIFT_LOG;
  localparam signed [SUM_W-1:0] BAND_4K8_LOG = BAND_4K8_INT[SUM_W-1:0] + BAND_SHIFT_LOG;
  localparam signed [SUM_W-1:0] BAND_2K4_LOG = BAND_2K4_INT[SUM_W-1:0] + BAND_SHIFT_LOG;
  localparam signed [SUM_W-1:0] HALF = 18'sd128;
  localparam signed [SUM_W-1:0] RSSI_MAX = 18'sd127;
  localparam signed [SUM_W-1:0] RSSI_MIN = -18'sd128;
  localparam signed [SUM_W-1:0] SQ_HYSTERESIS = 18'sd3;

  // Row of the burst bank
  localparam ROW_AVG_LSB = 0;
  localparam ROW_SQ = ROW_AVG_LSB + AVG_W;
  localparam ROW_GAIN_LSB = ROW_SQ + 1;
  localparam ROW_BAND_LSB = ROW_GAIN_LSB + GAIN_AVG_W;
  localparam ROW_W = ROW_BAND_LSB + ((BAND != 0) ? BAND_AVG_W : 0);

  // ==========================================================================
  // Leading one and mantissa log of an average
  // ==========================================================================
  function [MSB_W-1:0] leading_one;
    input [AVG_W-1:0] value;
    integer bit_index;
    begin
      leading_one = {MSB_W{1'b0}};
      for (bit_index = 0; bit_index < AVG_W; bit_index = bit_index + 1) begin
        if (value[bit_index]) begin
          leading_one = bit_index[MSB_W-1:0];
        end
      end
    end
  endfunction

  // round(2560 log10(1 + (k + 0.5) / 16)) at the centre of each mantissa bin
  function [SUM_W-1:0] mantissa_log;
    input [MANT_W-1:0] mantissa;
    begin
      case (mantissa)
        4'd0:    mantissa_log = 18'd34;
        4'd1:    mantissa_log = 18'd100;
        4'd2:    mantissa_log = 18'd161;
        4'd3:    mantissa_log = 18'd220;
        4'd4:    mantissa_log = 18'd276;
        4'd5:    mantissa_log = 18'd328;
        4'd6:    mantissa_log = 18'd379;
        4'd7:    mantissa_log = 18'd427;
        4'd8:    mantissa_log = 18'd474;
        4'd9:    mantissa_log = 18'd518;
        4'd10:   mantissa_log = 18'd561;
        4'd11:   mantissa_log = 18'd602;
        4'd12:   mantissa_log = 18'd642;
        4'd13:   mantissa_log = 18'd680;
        4'd14:   mantissa_log = 18'd717;
        default: mantissa_log = 18'd753;
      endcase
    end
  endfunction

  // ==========================================================================
  // Slot pipeline, one-hot by cycle after s_valid
  // ==========================================================================
  reg  [LATENCY-1:1] pipe_reg;
  wire [LATENCY-1:0] stage = {pipe_reg, s_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_reg <= {(LATENCY - 1) {1'b0}};
    end else begin
      pipe_reg <= stage[LATENCY-2:0];
    end
  end

  reg m_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= stage[LATENCY-1];
    end
  end

  // ==========================================================================
  // Input capture
  // ==========================================================================
  reg [ADDR_W-1:0] channel_reg;
  reg              clear_reg;
  reg [       7:0] sq_level_reg;
  reg [CODE_W-1:0] code_reg;
  reg              narrow_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      channel_reg  <= s_tag[ADDR_W-1:0];
      clear_reg    <= s_tag[`MTK_TAG_CLR];
      sq_level_reg <= s_tag[`MTK_TAG_SQ_LEVEL];
      code_reg     <= s_side[`MTK_SIDE_RSSI];
      narrow_reg   <= s_tag[`MTK_TAG_RATE] == `MTK_RATE_9K6;
    end
  end

  // ==========================================================================
  // Context bank
  // ==========================================================================
  wire [ROW_W-1:0] rd_data;
  wire [ROW_W-1:0] row_next;

  // The row is narrow, so the bank would fall under the wrapper's default
  // limit and become flip-flops with a wide read multiplexer. A lower limit
  // places it in a macro from 17 channels up (21 for Mintaka-DS).
  mtk_ctx_bank #(
      .DEPTH     (NUM_CHANNELS),
      .WIDTH     (ROW_W),
      .ADDR_W    (ADDR_W),
      .FLOP_LIMIT(BANK_FLOP_LIMIT)
  ) u_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (s_valid),
      .rd_addr(s_tag[ADDR_W-1:0]),
      .rd_data(rd_data),
      .wr_en  (stage[WRITE_STAGE]),
      .wr_addr(channel_reg),
      .wr_data(row_next)
  );

  reg        [     AVG_W-1:0] avg_reg;
  reg                         sq_reg;
  reg signed [GAIN_AVG_W-1:0] gain_avg_reg;

  always @(posedge clk) begin
    if (stage[1]) begin
      avg_reg      <= clear_reg ? {AVG_W{1'b0}} : rd_data[ROW_AVG_LSB+:AVG_W];
      sq_reg       <= !clear_reg && rd_data[ROW_SQ];
      gain_avg_reg <= $signed(rd_data[ROW_GAIN_LSB+:GAIN_AVG_W]);
    end
  end

  // ==========================================================================
  // Band-limited sample and its squares
  // ==========================================================================
  reg [X_W-1:0] i_reg;
  reg [X_W-1:0] q_reg;

  always @(posedge clk) begin
    if (s_lag_valid) begin
      i_reg <= s_lag0[0+:X_W];
      q_reg <= s_lag0[X_W+:X_W];
    end
  end

  wire [SQUARE_W-1:0] i_square;
  wire [SQUARE_W-1:0] q_square;

  mtk_mult #(
      .A_W(X_W),
      .B_W(X_W)
  ) u_mult_i (
      .clk(clk),
      .a  (i_reg),
      .b  (i_reg),
      .p  (i_square)
  );

  mtk_mult #(
      .A_W(X_W),
      .B_W(X_W)
  ) u_mult_q (
      .clk(clk),
      .a  (q_reg),
      .b  (q_reg),
      .p  (q_square)
  );

  // ==========================================================================
  // Lag-one products with the previous sample of the line
  // ==========================================================================
  // Below 9.6 kbaud z1 of the filter array is x(n - 1), zero after a clear
  wire [SQUARE_W-1:0] i_cross;
  wire [SQUARE_W-1:0] q_cross;

  generate
    if (LAG != 0) begin : g_lag
      reg [X_W-1:0] previous_i_reg;
      reg [X_W-1:0] previous_q_reg;

      always @(posedge clk) begin
        if (stage[PREVIOUS_STAGE]) begin
          previous_i_reg <= s_lag1[0+:X_W];
          previous_q_reg <= s_lag1[X_W+:X_W];
        end
      end

      mtk_mult #(
          .A_W(X_W),
          .B_W(X_W)
      ) u_mult_cross_i (
          .clk(clk),
          .a  (i_reg),
          .b  (previous_i_reg),
          .p  (i_cross)
      );

      mtk_mult #(
          .A_W(X_W),
          .B_W(X_W)
      ) u_mult_cross_q (
          .clk(clk),
          .a  (q_reg),
          .b  (previous_q_reg),
          .p  (q_cross)
      );
    end else begin : g_no_lag
      assign i_cross = {SQUARE_W{1'b0}};
      assign q_cross = {SQUARE_W{1'b0}};
    end
  endgenerate

  // ==========================================================================
  // Power average
  // ==========================================================================
  // At 4.8 and 2.4 kbaud three times the lag-one product Re z(n) conj z(n-1)
  // is added, which cancels the decimator's noise outside the occupied band.
  // The sum can be negative, so B' is held at zero from below.
  localparam PAD_W = POWER_W - SQUARE_W;
  wire signed [POWER_W-1:0] i_square_wide = {{PAD_W{1'b0}}, i_square};
  wire signed [POWER_W-1:0] q_square_wide = {{PAD_W{1'b0}}, q_square};
  wire signed [POWER_W-1:0] i_cross_wide = {{PAD_W{i_cross[SQUARE_W-1]}}, i_cross};
  wire signed [POWER_W-1:0] q_cross_wide = {{PAD_W{q_cross[SQUARE_W-1]}}, q_cross};
  wire signed [POWER_W-1:0] square_sum = i_square_wide + q_square_wide;
  wire signed [POWER_W-1:0] cross_sum = i_cross_wide + q_cross_wide;
  wire use_lag = (LAG != 0) && !narrow_reg;

  reg signed [POWER_W-1:0] power_reg;
  reg [AVG_W-1:0] leaked_reg;

  always @(posedge clk) begin
    if (stage[POWER_STAGE]) begin
      power_reg  <= use_lag ? square_sum + cross_sum + (cross_sum <<< 1) : square_sum;
      leaked_reg <= avg_reg - (avg_reg >> LEAK_SHIFT);
    end
  end

  wire signed [AVG_W:0] leaked_wide = {1'b0, leaked_reg};
  wire signed [AVG_W:0] power_wide = {{(AVG_W + 1 - POWER_W) {power_reg[POWER_W-1]}}, power_reg};
  wire signed [AVG_W:0] avg_sum = leaked_wide + power_wide;
  reg [AVG_W-1:0] avg_next_reg;

  always @(posedge clk) begin
    if (stage[AVG_STAGE]) begin
      avg_next_reg <= avg_sum[AVG_W] ? {AVG_W{1'b0}} : avg_sum[AVG_W-1:0];
    end
  end

  // ==========================================================================
  // Gain of the code, with the offset and the rounding half
  // ==========================================================================
  wire [      4:0] gain_exp = code_reg[`MTK_GAIN_EXP];
  wire [      2:0] gain_bin = code_reg[`MTK_GAIN_BIN];
  wire [      3:0] gain_index = {gain_exp[0], gain_bin};
  reg  [SUM_W-1:0] gain_log;

  // round(5120 log10(M)) of the mantissas of the AGC
  always @(*) begin
    case (gain_index)
      4'd0:    gain_log = 18'd16116;
      4'd1:    gain_log = 18'd15992;
      4'd2:    gain_log = 18'd15881;
      4'd3:    gain_log = 18'd15780;
      4'd4:    gain_log = 18'd15688;
      4'd5:    gain_log = 18'd15602;
      4'd6:    gain_log = 18'd15523;
      4'd7:    gain_log = 18'd15447;
      4'd8:    gain_log = 18'd15344;
      4'd9:    gain_log = 18'd15222;
      4'd10:   gain_log = 18'd15111;
      4'd11:   gain_log = 18'd15009;
      4'd12:   gain_log = 18'd14916;
      4'd13:   gain_log = 18'd14830;
      4'd14:   gain_log = 18'd14753;
      default: gain_log = 18'd14678;
    endcase
  end

  wire signed [SUM_W-1:0] gain_steps = $signed({{(SUM_W - 4) {1'b0}}, gain_exp[4:1]}) + 18'sd2;
  reg signed  [SUM_W-1:0] gain_now_reg;

  always @(posedge clk) begin
    if (stage[1]) begin
      gain_now_reg <= gain_steps * GAIN_STEP - $signed(gain_log);
    end
  end

  // Gain average in 1/16 dB with GAIN_SHIFT fraction bits and a time
  // constant of 2^GAIN_LEAK_SHIFT samples. It restarts from the sample's own
  // gain whenever B is zero, a clear included, because the AGC blanks the
  // first beats after a clear as a step and the gain of its empty P on those
  // beats must not enter A. It also restarts when the gain drops by more
  // than GAIN_JUMP below A (g16 rises, its sign being reversed), because the
  // step of the AGC at the start of a burst would otherwise stay in A until
  // sync found. A rise never restarts it, because the AGC lifts the gain for
  // a sample or two where the envelope of a burst dips.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] gain_now_rounded = (gain_now_reg + 18'sd8) >>> 4;
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [GAIN_AVG_W-1:0] gain_now_wide = {
    {GAIN_SHIFT{gain_now_rounded[GAIN_W-1]}}, gain_now_rounded[GAIN_W-1:0]
  };
  wire signed [GAIN_AVG_W-1:0] gain_restart = gain_now_wide <<< GAIN_SHIFT;
  wire avg_empty = (avg_reg == {AVG_W{1'b0}});

  // Without a rounded step or a step restart (Mintaka-DS) the difference
  // goes unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [GAIN_AVG_W:0] gain_difference = {gain_restart[GAIN_AVG_W-1], gain_restart} -
      {gain_avg_reg[GAIN_AVG_W-1], gain_avg_reg};
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [GAIN_AVG_W-1:0] gain_avg_step;
  wire gain_jump;

  // A leak longer than the fraction bits takes a rounded step. With equal
  // ones g16 enters whole and A keeps the truncated leak (Mintaka-DS).
  generate
    if (GAIN_LEAK_SHIFT != GAIN_SHIFT) begin : g_gain_round
      localparam signed [GAIN_AVG_W:0] GAIN_HALF = 1 << (GAIN_LEAK_SHIFT - 1);
      // The step is far smaller than A, so its top bit goes unused
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [GAIN_AVG_W:0] gain_step = (gain_difference + GAIN_HALF) >>> GAIN_LEAK_SHIFT;
      /* verilator lint_on UNUSEDSIGNAL */

      assign gain_avg_step = gain_step[GAIN_AVG_W-1:0];
    end else begin : g_gain_truncate
      assign gain_avg_step = gain_now_wide - (gain_avg_reg >>> GAIN_SHIFT);
    end

    if (GAIN_JUMP != 0) begin : g_gain_jump
      localparam signed [GAIN_AVG_W:0] GAIN_JUMP_HIGH = GAIN_JUMP;

      assign gain_jump = (gain_difference > GAIN_JUMP_HIGH);
    end else begin : g_no_gain_jump
      assign gain_jump = 1'b0;
    end
  endgenerate

  reg signed [GAIN_AVG_W-1:0] gain_avg_next_reg;

  always @(posedge clk) begin
    if (stage[2]) begin
      gain_avg_next_reg <= (avg_empty || gain_jump) ? gain_restart : gain_avg_reg + gain_avg_step;
    end
  end

  // The offset also takes out the mean gain of the band limit (9.6 kbaud)
  // or of the lag-one term (4.8 and 2.4 kbaud) on the preamble tail and sync
  // word
  localparam GAIN_WIDE_W = SUM_W + GAIN_SHIFT;
  wire signed [GAIN_WIDE_W-1:0] gain_avg_wide = {
    {(GAIN_WIDE_W - GAIN_AVG_W) {gain_avg_next_reg[GAIN_AVG_W-1]}}, gain_avg_next_reg
  };
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [GAIN_WIDE_W-1:0] gain_avg_whole = gain_avg_wide >>> (GAIN_SHIFT - 4);
  /* verilator lint_on UNUSEDSIGNAL */
  wire signed [SUM_W-1:0] offset = narrow_reg ? FULL_SCALE_LOG_9K6 : FULL_SCALE_LOG_LAG;
  reg signed [SUM_W-1:0] gain_term_reg;

  always @(posedge clk) begin
    if (stage[3]) begin
      gain_term_reg <= gain_avg_whole[SUM_W-1:0] - offset + HALF;
    end
  end

  // ==========================================================================
  // Leading one of the new average
  // ==========================================================================
  wire [MSB_W-1:0] msb = leading_one(avg_next_reg);

  // Only the four bits below the leading one are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [AVG_W+MANT_W-1:0] avg_norm = {avg_next_reg, {MANT_W{1'b0}}} << (AVG_TOP - msb);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [MSB_W-1:0] msb_reg;
  reg [MANT_W-1:0] mant_reg;
  reg avg_zero_reg;

  always @(posedge clk) begin
    if (stage[MSB_STAGE]) begin
      msb_reg      <= msb;
      mant_reg     <= avg_norm[AVG_W+MANT_W-2-:MANT_W];
      avg_zero_reg <= (avg_next_reg == {AVG_W{1'b0}});
    end
  end

  // ==========================================================================
  // RSSI in 1/256 dB
  // ==========================================================================
  wire [SUM_W-1:0] mant_log = mantissa_log(mant_reg);
  wire signed [SUM_W-1:0] msb_log = $signed({{(SUM_W - MSB_W) {1'b0}}, msb_reg}) * LOG2_STEP;
  reg signed [SUM_W-1:0] rssi_sum_reg;

  always @(posedge clk) begin
    if (stage[SUM_STAGE]) begin
      rssi_sum_reg <= msb_log + $signed(mant_log) + gain_term_reg;
    end
  end

  // ==========================================================================
  // Saturation and squelch with hysteresis
  // ==========================================================================
  wire signed [SUM_W-1:0] rssi_whole = rssi_sum_reg >>> 8;
  wire signed [SUM_W-1:0] rssi_wide = avg_zero_reg ? RSSI_MIN :
                                      (rssi_whole > RSSI_MAX) ? RSSI_MAX :
                                      (rssi_whole < RSSI_MIN) ? RSSI_MIN : rssi_whole;
  wire signed [SUM_W-1:0] open_level = -$signed({{(SUM_W - 8) {1'b0}}, sq_level_reg});
  wire signed [SUM_W-1:0] close_level = open_level - SQ_HYSTERESIS;
  wire sq_next = sq_reg ? (rssi_wide > close_level) : (rssi_wide >= open_level);

  // The RSSI that the squelch follows is kept for the checker alone, because
  // with BAND the RSSI output is that of the band limit
  /* verilator lint_off UNUSEDSIGNAL */
  reg [RSSI_W-1:0] rssi_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg sq_next_reg;

  always @(posedge clk) begin
    if (stage[DECIDE_STAGE]) begin
      rssi_reg    <= rssi_wide[RSSI_W-1:0];
      sq_next_reg <= sq_next;
    end
  end

  // ==========================================================================
  // RSSI from the power behind the band limit
  // ==========================================================================
  // The squelch keeps following B. A second average B2 of the same time
  // constant takes p / 64 of the band limit b, and RSSI is read from it at
  // every rate through the same gain average.
  wire [RSSI_W-1:0] rssi_select;

  generate
    if (BAND != 0) begin : g_band
      reg [X_W-1:0] band_i_reg;
      reg [X_W-1:0] band_q_reg;

      always @(posedge clk) begin
        if (s_burst_valid) begin
          band_i_reg <= s_burst[0+:X_W];
          band_q_reg <= s_burst[X_W+:X_W];
        end
      end

      wire [SQUARE_W-1:0] band_i_square;
      wire [SQUARE_W-1:0] band_q_square;

      mtk_mult #(
          .A_W(X_W),
          .B_W(X_W)
      ) u_mult_band_i (
          .clk(clk),
          .a  (band_i_reg),
          .b  (band_i_reg),
          .p  (band_i_square)
      );

      mtk_mult #(
          .A_W(X_W),
          .B_W(X_W)
      ) u_mult_band_q (
          .clk(clk),
          .a  (band_q_reg),
          .b  (band_q_reg),
          .p  (band_q_square)
      );

      // Power p / 64, rounded, the fraction bits dropped
      localparam BAND_POWER_W = SQUARE_W + 1 - BAND_SHIFT;
      /* verilator lint_off UNUSEDSIGNAL */
      wire [SQUARE_W:0] band_square_sum = {1'b0, band_i_square} + {1'b0, band_q_square} +
          {{(SQUARE_W + 1 - BAND_SHIFT) {1'b0}}, 1'b1, {(BAND_SHIFT - 1) {1'b0}}};
      /* verilator lint_on UNUSEDSIGNAL */

      reg [BAND_AVG_W-1:0] band_avg_reg;
      reg [BAND_POWER_W-1:0] band_power_reg;
      reg [BAND_AVG_W-1:0] band_leaked_reg;
      reg [BAND_AVG_W-1:0] band_avg_next_reg;

      always @(posedge clk) begin
        if (stage[1]) begin
          band_avg_reg <= clear_reg ? {BAND_AVG_W{1'b0}} : rd_data[ROW_BAND_LSB+:BAND_AVG_W];
        end
        if (stage[POWER_STAGE]) begin
          band_power_reg  <= band_square_sum[SQUARE_W:BAND_SHIFT];
          band_leaked_reg <= band_avg_reg - (band_avg_reg >> LEAK_SHIFT);
        end
        if (stage[AVG_STAGE]) begin
          band_avg_next_reg <= band_leaked_reg +
              {{(BAND_AVG_W - BAND_POWER_W) {1'b0}}, band_power_reg};
        end
      end

      // Gain term with the offset of the band limit at the rate
      reg [`MTK_RATE_W-1:0] rate_reg;
      reg signed [SUM_W-1:0] band_offset;
      reg signed [SUM_W-1:0] band_gain_term_reg;

      always @(posedge clk) begin
        if (s_valid) begin
          rate_reg <= s_tag[`MTK_TAG_RATE];
        end
      end

      always @(*) begin
        case (rate_reg)
          `MTK_RATE_9K6: band_offset = OFFSET_BAND_LOG;
          `MTK_RATE_4K8: band_offset = BAND_4K8_LOG;
          default:       band_offset = BAND_2K4_LOG;
        endcase
      end

      always @(posedge clk) begin
        if (stage[3]) begin
          band_gain_term_reg <= gain_avg_whole[SUM_W-1:0] - band_offset + HALF;
        end
      end

      // Leading one, mantissa and sum of the logs
      wire [AVG_W-1:0] band_avg_wide = {{(AVG_W - BAND_AVG_W) {1'b0}}, band_avg_next_reg};
      wire [MSB_W-1:0] band_msb = leading_one(band_avg_wide);
      // Only the four bits below the leading one are used
      /* verilator lint_off UNUSEDSIGNAL */
      wire [AVG_W+MANT_W-1:0] band_norm = {band_avg_wide, {MANT_W{1'b0}}} << (AVG_TOP - band_msb);
      /* verilator lint_on UNUSEDSIGNAL */

      reg [MSB_W-1:0] band_msb_reg;
      reg [MANT_W-1:0] band_mant_reg;
      reg band_zero_reg;

      always @(posedge clk) begin
        if (stage[MSB_STAGE]) begin
          band_msb_reg  <= band_msb;
          band_mant_reg <= band_norm[AVG_W+MANT_W-2-:MANT_W];
          band_zero_reg <= (band_avg_next_reg == {BAND_AVG_W{1'b0}});
        end
      end

      wire signed [SUM_W-1:0] band_msb_log = $signed(
          {{(SUM_W - MSB_W) {1'b0}}, band_msb_reg}
      ) * LOG2_STEP;
      reg signed [SUM_W-1:0] band_sum_reg;

      always @(posedge clk) begin
        if (stage[SUM_STAGE]) begin
          band_sum_reg <= band_msb_log + $signed(mantissa_log(band_mant_reg)) + band_gain_term_reg;
        end
      end

      // The saturated value fits the 8 bits of RSSI
      wire signed [SUM_W-1:0] band_whole = band_sum_reg >>> 8;
      /* verilator lint_off UNUSEDSIGNAL */
      wire signed [SUM_W-1:0] band_rssi = band_zero_reg ? RSSI_MIN :
                                          (band_whole > RSSI_MAX) ? RSSI_MAX :
                                          (band_whole < RSSI_MIN) ? RSSI_MIN : band_whole;
      /* verilator lint_on UNUSEDSIGNAL */

      assign rssi_select = band_rssi[RSSI_W-1:0];
      assign row_next = {band_avg_next_reg, gain_avg_next_reg, sq_next_reg, avg_next_reg};
    end else begin : g_no_band
      assign rssi_select = rssi_wide[RSSI_W-1:0];
      assign row_next = {gain_avg_next_reg, sq_next_reg, avg_next_reg};
    end
  endgenerate

  // ==========================================================================
  // Outputs, held until the next result
  // ==========================================================================
  reg [RSSI_W-1:0] rssi_select_reg;
  reg [RSSI_W-1:0] rssi_out_reg;
  reg sq_out_reg;

  always @(posedge clk) begin
    if (stage[DECIDE_STAGE]) begin
      rssi_select_reg <= rssi_select;
    end
    if (stage[LATENCY-1]) begin
      rssi_out_reg <= rssi_select_reg;
      sq_out_reg   <= sq_next_reg;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_sq    = sq_out_reg;
  assign m_rssi  = rssi_out_reg;

endmodule
