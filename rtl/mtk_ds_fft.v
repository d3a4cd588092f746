// ============================================================================
// mtk_ds_fft.v : code search despreading, FFT and bin powers
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_fft (
    input  wire                                      clk,
    input  wire                                      rst_n,
    input  wire                                      s_valid,
    input  wire [                 `MTK_DS_TAG_W-1:0] s_tag,
    input  wire [`MTK_DS_LINE_LEN*2*`MTK_DS_Q_W-1:0] s_window,
    output wire [            `MTK_DS_CODE_SEL_W-1:0] code_rd_sel,
    input  wire [                 `MTK_DS_CHIPS-1:0] code_rd_chips,
    output wire                                      m_start,
    output wire [                 `MTK_DS_TAG_W-1:0] m_tag,
    output wire [              `MTK_DS_ENERGY_W-1:0] m_energy,
    output wire [                 `MTK_DS_LANES-1:0] m_bin_valid,
    output wire [   `MTK_DS_LANES*`MTK_DS_BIN_W-1:0] m_bin_index,
    output wire [ `MTK_DS_LANES*`MTK_DS_POWER_W-1:0] m_bin_power
);

  // ==========================================================================
  // Word lengths
  // ==========================================================================
  localparam LANES = `MTK_DS_LANES;
  localparam POINTS = `MTK_DS_LINE_LEN;
  localparam Q_W = `MTK_DS_Q_W;
  localparam SAMPLE_W = 2 * Q_W;
  localparam TW_W = `MTK_DS_TW_W;
  localparam TW_ADDR_W = 7;
  localparam BIN_W = `MTK_DS_BIN_W;
  localparam ENERGY_W = `MTK_DS_ENERGY_W;
  localparam SQUARE_W = 2 * Q_W;
  localparam SQUARE_SUM_W = SQUARE_W + 3;
  localparam TAU_W = 4;
  localparam LANE_POINTS = POINTS / LANES;

  localparam DOUBLED_W = Q_W + 1;
  localparam A_W = `MTK_DS_FFT_IN_W;
  localparam S1_W = `MTK_DS_FFT_S1_W;
  localparam T1_W = `MTK_DS_FFT_T1_W;
  localparam S2_W = `MTK_DS_FFT_S2_W;
  localparam T2_W = `MTK_DS_FFT_T2_W;
  localparam X_W = `MTK_DS_FFT_OUT_W;

  // Sideband of every stage: valid, beat time tau (0 to 15), odd half
  localparam CTL_VALID = 0;
  localparam CTL_TAU_LSB = 1;
  localparam CTL_ODD = CTL_TAU_LSB + TAU_W;
  localparam CTL_W = CTL_ODD + 1;

  // ==========================================================================
  // Stage schedule, cycles after s_valid
  // ==========================================================================
  // The stream carries four points per clock for 16 clocks. Point
  // n = 16 n1 + 4 n2 + n3 enters in lane n1 at tau = 4 n2 + n3. The wide
  // swap brings n2 into the lanes (tau = 4 k1 + n3), the narrow swap n3
  // (tau = 4 k1 + k2), so bin m = k1 + 4 k2 + 16 k3 leaves in lane k3.
  localparam CAPTURE_LAT = 1;
  localparam SELECT_LAT = 1;
  localparam ROTATE_LAT = 2;
  localparam BUTTERFLY_LAT = 1;
  localparam WIDE_SWAP_LAT = 3 * 4 + 1;
  localparam NARROW_SWAP_LAT = 3 * 1 + 1;
  localparam POWER_LAT = 2;

  localparam SELECT_START = CAPTURE_LAT;
  localparam A_START = SELECT_START + SELECT_LAT + ROTATE_LAT;
  localparam S1_START = A_START + BUTTERFLY_LAT;
  localparam T1_START = S1_START + ROTATE_LAT;
  localparam WIDE_START = T1_START + WIDE_SWAP_LAT;
  localparam S2_START = WIDE_START + BUTTERFLY_LAT;
  localparam T2_START = S2_START + ROTATE_LAT;
  localparam NARROW_START = T2_START + NARROW_SWAP_LAT;
  localparam X_START = NARROW_START + BUTTERFLY_LAT;
  localparam BIN_START = X_START + POWER_LAT;
  // Read by the bound checker only
  /* verilator lint_off UNUSEDPARAM */
  localparam FFT_LAT = BIN_START - 1;
  /* verilator lint_on UNUSEDPARAM */

  // ==========================================================================
  // Despreading at s_valid
  // ==========================================================================
  assign code_rd_sel = s_tag[`MTK_DS_TAG_CODE];

  wire [POINTS*SAMPLE_W-1:0] despread;

  // A line sample of -8 would negate to itself, but the quantizer limits
  // samples to 7 in magnitude, so only an incomplete window can hold one.
  genvar point;
  generate
    for (point = 0; point < POINTS; point = point + 1) begin : g_despread
      wire [Q_W-1:0] sample_i = s_window[point*SAMPLE_W+:Q_W];
      wire [Q_W-1:0] sample_q = s_window[point*SAMPLE_W+Q_W+:Q_W];
      wire           flip = code_rd_chips[point];
      assign despread[point*SAMPLE_W+:SAMPLE_W] = flip ? {-sample_q, -sample_i} :
          {sample_q, sample_i};
    end
  endgenerate

  // Only the parity of j, which selects the half, is read here
  /* verilator lint_off UNUSEDSIGNAL */
  wire [    `MTK_SIDX_W-1:0] s_index = s_tag[`MTK_TAG_SIDX];
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [POINTS*SAMPLE_W-1:0] despread_reg;
  reg  [  `MTK_DS_TAG_W-1:0] tag_reg;
  reg                        odd_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      despread_reg <= despread;
      tag_reg      <= s_tag;
      odd_reg      <= !s_index[0];
    end
  end

  // ==========================================================================
  // Point selection and odd twiddles
  // ==========================================================================
  reg             select_active_reg;
  reg [TAU_W-1:0] select_tau_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      select_active_reg <= 1'b0;
    end else if (s_valid) begin
      select_active_reg <= 1'b1;
    end else if (select_tau_reg == {TAU_W{1'b1}}) begin
      select_active_reg <= 1'b0;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      select_tau_reg <= {TAU_W{1'b0}};
    end else if (s_valid) begin
      select_tau_reg <= {TAU_W{1'b0}};
    end else if (select_active_reg) begin
      select_tau_reg <= select_tau_reg + 1'b1;
    end
  end

  reg [CTL_W-1:1] point_ctl_reg;
  reg             point_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      point_valid_reg <= 1'b0;
    end else begin
      point_valid_reg <= select_active_reg;
    end
  end

  always @(posedge clk) begin
    point_ctl_reg <= {odd_reg, select_tau_reg};
  end

  wire [             CTL_W-1:0] point_ctl = {point_ctl_reg, point_valid_reg};
  wire [ LANES*2*DOUBLED_W-1:0] point_data;
  wire [      LANES*2*TW_W-1:0] point_twiddle;
  wire [LANES*SQUARE_SUM_W-1:0] point_squares;

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_select
      localparam [1:0] LANE_DIGIT = lane;
      localparam LANE_W = LANE_POINTS * SAMPLE_W;
      wire [LANE_W-1:0] lane_points = despread_reg[lane*LANE_W+:LANE_W];
      wire [SAMPLE_W-1:0] sample = lane_points[select_tau_reg*SAMPLE_W+:SAMPLE_W];
      wire [TW_ADDR_W-1:0] address = odd_reg ? {1'b0, LANE_DIGIT, select_tau_reg} :
          {TW_ADDR_W{1'b0}};
      wire [TW_W-1:0] twiddle_real;
      wire [TW_W-1:0] twiddle_imag;

      mtk_ds_twiddles u_twiddles (
          .addr     (address),
          .real_part(twiddle_real),
          .imag_part(twiddle_imag)
      );

      reg [SAMPLE_W-1:0] sample_reg;
      reg [    TW_W-1:0] twiddle_real_reg;
      reg [    TW_W-1:0] twiddle_imag_reg;

      always @(posedge clk) begin
        sample_reg       <= sample;
        twiddle_real_reg <= twiddle_real;
        twiddle_imag_reg <= twiddle_imag;
      end

      // The rotator takes 2 d, so that R(2 d W128(0)) = 2 d for the even half
      wire signed [Q_W-1:0] despread_i = sample_reg[Q_W-1:0];
      wire signed [Q_W-1:0] despread_q = sample_reg[SAMPLE_W-1:Q_W];
      wire signed [SQUARE_W-1:0] square_i = despread_i * despread_i;
      wire signed [SQUARE_W-1:0] square_q = despread_q * despread_q;

      assign point_data[lane*2*DOUBLED_W+:2*DOUBLED_W] = {despread_q, 1'b0, despread_i, 1'b0};
      assign point_twiddle[lane*2*TW_W+:2*TW_W] = {twiddle_imag_reg, twiddle_real_reg};
      wire [SQUARE_SUM_W-1:0] square_sum = {{(SQUARE_SUM_W - SQUARE_W) {1'b0}}, square_i} +
          {{(SQUARE_SUM_W - SQUARE_W) {1'b0}}, square_q};

      assign point_squares[lane*SQUARE_SUM_W+:SQUARE_SUM_W] = square_sum;
    end
  endgenerate

  // ==========================================================================
  // Window energy
  // ==========================================================================
  wire [SQUARE_SUM_W-1:0] squares_sum = point_squares[0+:SQUARE_SUM_W] +
      point_squares[SQUARE_SUM_W+:SQUARE_SUM_W] + point_squares[2*SQUARE_SUM_W+:SQUARE_SUM_W] +
      point_squares[3*SQUARE_SUM_W+:SQUARE_SUM_W];
  wire point_first = (point_ctl[CTL_TAU_LSB+:TAU_W] == {TAU_W{1'b0}});
  wire point_last = (point_ctl[CTL_TAU_LSB+:TAU_W] == {TAU_W{1'b1}});
  reg [ENERGY_W-1:0] energy_sum_reg;
  reg [ENERGY_W-1:0] energy_reg;
  wire [ENERGY_W-1:0] energy_total = (point_first ? {ENERGY_W{1'b0}} : energy_sum_reg) +
      {{(ENERGY_W - SQUARE_SUM_W) {1'b0}}, squares_sum};

  always @(posedge clk) begin
    if (point_ctl[CTL_VALID]) begin
      energy_sum_reg <= energy_total;
    end
  end

  always @(posedge clk) begin
    if (point_ctl[CTL_VALID] && point_last) begin
      energy_reg <= energy_total;
    end
  end

  // Tag from the last select cycle until the output
  reg [`MTK_DS_TAG_W-1:0] tag_held_reg;

  always @(posedge clk) begin
    if (select_active_reg && (select_tau_reg == {TAU_W{1'b1}})) begin
      tag_held_reg <= tag_reg;
    end
  end

  // ==========================================================================
  // FFT input a
  // ==========================================================================
  wire [      CTL_W-1:0] a_ctl;
  wire [LANES*2*A_W-1:0] a_data;

  mtk_ds_fft_rotate #(
      .IN_W (DOUBLED_W),
      .OUT_W(A_W),
      .CTL_W(CTL_W)
  ) u_odd_rotate (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_ctl    (point_ctl),
      .s_data   (point_data),
      .s_twiddle(point_twiddle),
      .m_ctl    (a_ctl),
      .m_data   (a_data)
  );

  // ==========================================================================
  // Stage 1: butterfly over n1, twiddle W64(4 n2 k1)
  // ==========================================================================
  wire [       CTL_W-1:0] s1_ctl;
  wire [LANES*2*S1_W-1:0] s1_data;
  wire [LANES*2*TW_W-1:0] s1_twiddle;

  mtk_ds_fft_butterfly #(
      .IN_W (A_W),
      .CTL_W(CTL_W)
  ) u_butterfly1 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_ctl (a_ctl),
      .s_data(a_data),
      .m_ctl (s1_ctl),
      .m_data(s1_data)
  );

  wire [1:0] a_n2 = a_ctl[CTL_TAU_LSB+2+:2];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_twiddle1
      localparam [TW_ADDR_W-1:0] STEP = 8 * lane;
      wire [TW_ADDR_W-1:0] address = STEP * {{(TW_ADDR_W - 2) {1'b0}}, a_n2};
      wire [     TW_W-1:0] twiddle_real;
      wire [     TW_W-1:0] twiddle_imag;
      reg  [   2*TW_W-1:0] twiddle_reg;

      mtk_ds_twiddles u_twiddles (
          .addr     (address),
          .real_part(twiddle_real),
          .imag_part(twiddle_imag)
      );

      always @(posedge clk) begin
        twiddle_reg <= {twiddle_imag, twiddle_real};
      end

      assign s1_twiddle[lane*2*TW_W+:2*TW_W] = twiddle_reg;
    end
  endgenerate

  wire [       CTL_W-1:0] t1_ctl;
  wire [LANES*2*T1_W-1:0] t1_data;

  mtk_ds_fft_rotate #(
      .IN_W (S1_W),
      .OUT_W(T1_W),
      .CTL_W(CTL_W)
  ) u_rotate1 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_ctl    (s1_ctl),
      .s_data   (s1_data),
      .s_twiddle(s1_twiddle),
      .m_ctl    (t1_ctl),
      .m_data   (t1_data)
  );

  // ==========================================================================
  // Wide swap: n2 into the lanes
  // ==========================================================================
  wire [       CTL_W-1:0] wide_ctl;
  wire [LANES*2*T1_W-1:0] wide_data;

  mtk_ds_fft_swap #(
      .WORD_W(2 * T1_W),
      .STRIDE(4),
      .CTL_W (CTL_W)
  ) u_wide_swap (
      .clk   (clk),
      .rst_n (rst_n),
      .s_ctl (t1_ctl),
      .s_data(t1_data),
      .m_ctl (wide_ctl),
      .m_data(wide_data)
  );

  // ==========================================================================
  // Stage 2: butterfly over n2, twiddle W64(n3 (k1 + 4 k2))
  // ==========================================================================
  wire [       CTL_W-1:0] s2_ctl;
  wire [LANES*2*S2_W-1:0] s2_data;
  wire [LANES*2*TW_W-1:0] s2_twiddle;

  mtk_ds_fft_butterfly #(
      .IN_W (T1_W),
      .CTL_W(CTL_W)
  ) u_butterfly2 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_ctl (wide_ctl),
      .s_data(wide_data),
      .m_ctl (s2_ctl),
      .m_data(s2_data)
  );

  wire [TAU_W-1:0] wide_tau = wide_ctl[CTL_TAU_LSB+:TAU_W];

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_twiddle2
      localparam [1:0] LANE_DIGIT = lane;
      wire [TW_ADDR_W-1:0] base = {{(TW_ADDR_W - 4) {1'b0}}, LANE_DIGIT, wide_tau[3:2]};
      wire [TW_ADDR_W-1:0] address = base * {{(TW_ADDR_W - 3) {1'b0}}, wide_tau[1:0], 1'b0};
      wire [     TW_W-1:0] twiddle_real;
      wire [     TW_W-1:0] twiddle_imag;
      reg  [   2*TW_W-1:0] twiddle_reg;

      mtk_ds_twiddles u_twiddles (
          .addr     (address),
          .real_part(twiddle_real),
          .imag_part(twiddle_imag)
      );

      always @(posedge clk) begin
        twiddle_reg <= {twiddle_imag, twiddle_real};
      end

      assign s2_twiddle[lane*2*TW_W+:2*TW_W] = twiddle_reg;
    end
  endgenerate

  wire [       CTL_W-1:0] t2_ctl;
  wire [LANES*2*T2_W-1:0] t2_data;

  mtk_ds_fft_rotate #(
      .IN_W (S2_W),
      .OUT_W(T2_W),
      .CTL_W(CTL_W)
  ) u_rotate2 (
      .clk      (clk),
      .rst_n    (rst_n),
      .s_ctl    (s2_ctl),
      .s_data   (s2_data),
      .s_twiddle(s2_twiddle),
      .m_ctl    (t2_ctl),
      .m_data   (t2_data)
  );

  // ==========================================================================
  // Narrow swap: n3 into the lanes
  // ==========================================================================
  wire [       CTL_W-1:0] narrow_ctl;
  wire [LANES*2*T2_W-1:0] narrow_data;

  mtk_ds_fft_swap #(
      .WORD_W(2 * T2_W),
      .STRIDE(1),
      .CTL_W (CTL_W)
  ) u_narrow_swap (
      .clk   (clk),
      .rst_n (rst_n),
      .s_ctl (t2_ctl),
      .s_data(t2_data),
      .m_ctl (narrow_ctl),
      .m_data(narrow_data)
  );

  // ==========================================================================
  // Stage 3: butterfly over n3
  // ==========================================================================
  wire [      CTL_W-1:0] x_ctl;
  wire [LANES*2*X_W-1:0] x_data;

  mtk_ds_fft_butterfly #(
      .IN_W (T2_W),
      .CTL_W(CTL_W)
  ) u_butterfly3 (
      .clk   (clk),
      .rst_n (rst_n),
      .s_ctl (narrow_ctl),
      .s_data(narrow_data),
      .m_ctl (x_ctl),
      .m_data(x_data)
  );

  // ==========================================================================
  // Bins and powers
  // ==========================================================================
  // Output m = k1 + 4 k2 + 16 k3 read as a signed 6-bit word is m', and the
  // 7-bit word {m', odd} is the bin k = 2 m' + odd.
  wire [      TAU_W-1:0] x_tau = x_ctl[CTL_TAU_LSB+:TAU_W];
  wire [      LANES-1:0] x_keep;
  wire [LANES*BIN_W-1:0] x_index;

  localparam signed [BIN_W-1:0] BIN_HIGH = `MTK_DS_BIN_MAX;
  localparam signed [BIN_W-1:0] BIN_LOW = -`MTK_DS_BIN_MAX;

  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_bins
      localparam [1:0] LANE_DIGIT = lane;
      wire signed [BIN_W-1:0] bin = {LANE_DIGIT, x_tau[1:0], x_tau[3:2], x_ctl[CTL_ODD]};
      assign x_keep[lane] = x_ctl[CTL_VALID] && (bin >= BIN_LOW) && (bin <= BIN_HIGH);
      assign x_index[lane*BIN_W+:BIN_W] = bin;
    end
  endgenerate

  mtk_ds_fft_power u_power (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_keep (x_keep),
      .s_index(x_index),
      .s_data (x_data),
      .m_keep (m_bin_valid),
      .m_index(m_bin_index),
      .m_power(m_bin_power)
  );

  // ==========================================================================
  // Beat outputs with m_start
  // ==========================================================================
  wire                     x_first = x_ctl[CTL_VALID] && (x_tau == {TAU_W{1'b0}});

  reg                      m_start_reg;
  reg  [`MTK_DS_TAG_W-1:0] m_tag_reg;
  reg  [     ENERGY_W-1:0] m_energy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_start_reg <= 1'b0;
    end else begin
      m_start_reg <= x_first;
    end
  end

  always @(posedge clk) begin
    if (x_first) begin
      m_tag_reg    <= tag_held_reg;
      m_energy_reg <= energy_reg;
    end
  end

  assign m_start  = m_start_reg;
  assign m_tag    = m_tag_reg;
  assign m_energy = m_energy_reg;

endmodule
