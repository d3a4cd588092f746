// ============================================================================
// mtk_filter_array.v : matched filter and band-edge filter pairs
// ============================================================================
`include "mtk_defs.vh"

module mtk_filter_array #(
    parameter NUM_CHANNELS = 128,
    parameter TAG_W        = `MTK_TAG_W,
    parameter BAND_EDGE    = 1,
    parameter BURST_BAND   = 1
) (
    input wire clk,
    input wire rst_n,

    input wire                   s_valid,
    input wire [      TAG_W-1:0] s_tag,
    input wire [`MTK_SIDE_W-1:0] s_side,
    input wire [`MTK_LINE_W-1:0] s_i,
    input wire [`MTK_LINE_W-1:0] s_q,

    output wire                   m_valid,
    output wire [      TAG_W-1:0] m_tag,
    output wire [`MTK_SIDE_W-1:0] m_side,
    output wire [`MTK_FILT_W-1:0] m_mf_i,
    output wire [`MTK_FILT_W-1:0] m_mf_q,
    output wire [`MTK_FILT_W-1:0] m_narrow_a_i,
    output wire [`MTK_FILT_W-1:0] m_narrow_a_q,
    output wire [`MTK_FILT_W-1:0] m_narrow_b_i,
    output wire [`MTK_FILT_W-1:0] m_narrow_b_q,
    output wire [`MTK_FILT_W-1:0] m_wide_a_i,
    output wire [`MTK_FILT_W-1:0] m_wide_a_q,
    output wire [`MTK_FILT_W-1:0] m_wide_b_i,
    output wire [`MTK_FILT_W-1:0] m_wide_b_q,

    output wire                     m_lag_valid,
    output wire [2*`MTK_LINE_W-1:0] m_lag0,
    output wire [2*`MTK_LINE_W-1:0] m_lag1,
    output wire [2*`MTK_LINE_W-1:0] m_lag4,
    output wire [2*`MTK_LINE_W-1:0] m_lag16,

    output wire                     m_burst_valid,
    output wire [2*`MTK_LINE_W-1:0] m_burst
);

  // ==========================================================================
  // Word lengths and schedule
  // ==========================================================================
  localparam LINE_W = `MTK_LINE_W;
  localparam PRE_W = LINE_W + 1;
  localparam COEF_W = 12;
  localparam PROD_W = PRE_W + COEF_W;
  localparam ACC_W = 24;
  localparam OUT_W = `MTK_FILT_W;
  localparam CYCLE_W = 4;
  localparam ISSUE_CYCLES = 14;
  localparam LANES = (BAND_EDGE != 0) ? 6 : 2;
  localparam FILTERS = (BAND_EDGE != 0) ? 5 : 1;
  localparam CH_ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;

  // Filter codes of the coefficient table
  localparam FILTER_MF = 0;
  localparam FILTER_NARROW_A = 1;
  localparam FILTER_WIDE_A = 2;
  localparam FILTER_NARROW_B = 3;
  localparam FILTER_WIDE_B = 4;

  // Output shifts, gains of 8, 4 and 16 over the coefficient scale
  localparam SHIFT_MF = 7;
  localparam SHIFT_NARROW = 8;
  localparam SHIFT_WIDE = 6;

  localparam [CYCLE_W-1:0] LAST_CYCLE = ISSUE_CYCLES - 1;

  // ==========================================================================
  // Slot sequence
  // ==========================================================================
  // The issue window opens two clocks after s_valid, when the outer tap
  // pairs are pre-added, and runs for ISSUE_CYCLES clocks. Products follow
  // two clocks later, and the outputs are registered with the last product.
  reg                stage1_reg;
  reg                issue_valid_reg;
  reg  [CYCLE_W-1:0] issue_cycle_reg;
  reg                issue_delay_valid_reg;
  reg  [CYCLE_W-1:0] issue_delay_cycle_reg;
  reg                product_valid_reg;
  reg  [CYCLE_W-1:0] product_cycle_reg;
  reg                m_valid_reg;

  wire               issue_last = issue_valid_reg && (issue_cycle_reg == LAST_CYCLE);
  wire               output_load = product_valid_reg && (product_cycle_reg == LAST_CYCLE);

  always @(posedge clk) begin
    if (!rst_n) begin
      stage1_reg            <= 1'b0;
      issue_valid_reg       <= 1'b0;
      issue_cycle_reg       <= {CYCLE_W{1'b0}};
      issue_delay_valid_reg <= 1'b0;
      issue_delay_cycle_reg <= {CYCLE_W{1'b0}};
      product_valid_reg     <= 1'b0;
      product_cycle_reg     <= {CYCLE_W{1'b0}};
      m_valid_reg           <= 1'b0;
    end else begin
      stage1_reg <= s_valid;

      if (stage1_reg) begin
        issue_valid_reg <= 1'b1;
        issue_cycle_reg <= {CYCLE_W{1'b0}};
      end else if (issue_last) begin
        issue_valid_reg <= 1'b0;
        issue_cycle_reg <= {CYCLE_W{1'b0}};
      end else if (issue_valid_reg) begin
        issue_cycle_reg <= issue_cycle_reg + 1'b1;
      end

      issue_delay_valid_reg <= issue_valid_reg;
      issue_delay_cycle_reg <= issue_cycle_reg;
      product_valid_reg     <= issue_delay_valid_reg;
      product_cycle_reg     <= issue_delay_cycle_reg;
      m_valid_reg           <= output_load;
    end
  end

  // Tag and side band, held across the overlap with the next slot
  reg [      TAG_W-1:0] front_tag_reg;
  reg [`MTK_SIDE_W-1:0] front_side_reg;
  reg [      TAG_W-1:0] back_tag_reg;
  reg [`MTK_SIDE_W-1:0] back_side_reg;
  reg [      TAG_W-1:0] m_tag_reg;
  reg [`MTK_SIDE_W-1:0] m_side_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      front_tag_reg  <= s_tag;
      front_side_reg <= s_side;
    end
    if (stage1_reg) begin
      back_tag_reg  <= front_tag_reg;
      back_side_reg <= front_side_reg;
    end
    if (output_load) begin
      m_tag_reg  <= back_tag_reg;
      m_side_reg <= back_side_reg;
    end
  end

  // ==========================================================================
  // Delay lines and pre-adders
  // ==========================================================================
  wire [ 33*PRE_W-1:0] operands_i;
  wire [ 33*PRE_W-1:0] operands_q;

  // Channel numbers stay below NUM_CHANNELS, so the upper bits go unused
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MTK_CH_W-1:0] s_channel = s_tag[`MTK_TAG_CH];
  /* verilator lint_on UNUSEDSIGNAL */

  mtk_filter_line #(
      .NUM_CHANNELS(NUM_CHANNELS),
      .LINE_W      (LINE_W),
      .PRE_W       (PRE_W),
      .CH_ADDR_W   (CH_ADDR_W),
      .BAND_EDGE   (BAND_EDGE),
      .BURST_BAND  (BURST_BAND)
  ) u_line (
      .clk        (clk),
      .rst_n      (rst_n),
      .s_valid    (s_valid),
      .s_channel  (s_channel[CH_ADDR_W-1:0]),
      .s_clear    (s_tag[`MTK_TAG_CLR]),
      .s_narrow   (s_tag[`MTK_TAG_RATE] == `MTK_RATE_9K6),
      .s_i        (s_i),
      .s_q        (s_q),
      .operands_i (operands_i),
      .operands_q (operands_q),
      .lag_valid  (m_lag_valid),
      .lag0       (m_lag0),
      .lag1       (m_lag1),
      .lag4       (m_lag4),
      .lag16      (m_lag16),
      .burst_valid(m_burst_valid),
      .burst      (m_burst)
  );

  // ==========================================================================
  // Multiplier lanes
  // ==========================================================================
  // Each lane is a pair of multipliers (I and Q) with one coefficient. Tap j
  // is the pair w[j], w[32 - j] (w[16] alone).
  //
  //   Lane  Early run            Late run
  //   0     none                 mf, taps 3-16
  //   1     mf, taps 0-2         narrow a, taps 6-16
  //   2     narrow a, taps 0-5   wide a, taps 9-16
  //   3     wide a, taps 0-8     narrow b, taps 11-15
  //   4     narrow b, taps 0-10  wide b, taps 13-15
  //   5     wide b, taps 0-12    none
  //
  // Filter f is the late run of lane f plus the early run of lane f + 1.
  // Every lane starts at a tap below 8, whose pairs are ready one cycle
  // before the others. The issue strobes feed only the bound checker, and
  // the slices of the missing runs stay unread. Without the band-edge
  // filters only lanes 0 and 1 are built, and lane 1 ends after taps 0-2.
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LANES-1:0] lane_issue;
  wire [LANES*ACC_W-1:0] late_acc_i;
  wire [LANES*ACC_W-1:0] late_acc_q;
  wire [LANES*PROD_W-1:0] late_product_i;
  wire [LANES*PROD_W-1:0] late_product_q;
  wire [LANES*ACC_W-1:0] early_i;
  wire [LANES*ACC_W-1:0] early_q;
  /* verilator lint_on UNUSEDSIGNAL */

  genvar lane;
  generate
    for (lane = 0; lane < LANES; lane = lane + 1) begin : g_lane
      localparam FIRST_FILTER = (lane == 0) ? FILTER_MF : lane - 1;
      localparam FIRST_TAP = (lane == 0) ? 3 : 0;
      localparam FIRST_LEN = (lane == 0) ? 14 : (lane == 1) ? 3 : (lane == 2) ? 6 :
          (lane == 3) ? 9 : (lane == 4) ? 11 : 13;
      localparam LAST = (lane == LANES - 1);
      localparam SECOND_FILTER = (lane == 0 || LAST) ? 0 : lane;
      localparam SECOND_TAP = LAST ? 0 : (lane == 1) ? 6 : (lane == 2) ? 9 : (lane == 3) ? 11 :
          (lane == 4) ? 13 : 0;
      localparam SECOND_LEN = (lane == 0 || LAST) ? 0 : ISSUE_CYCLES - FIRST_LEN;
      localparam FIRST_SHIFT = (FIRST_FILTER == FILTER_MF) ? SHIFT_MF :
          (FIRST_FILTER == FILTER_NARROW_A || FIRST_FILTER == FILTER_NARROW_B) ?
          SHIFT_NARROW : SHIFT_WIDE;
      localparam ROUND_BIAS = (lane == 0) ? 0 : (1 << (FIRST_SHIFT - 1));

      mtk_filter_mac #(
          .PRE_W        (PRE_W),
          .COEF_W       (COEF_W),
          .ACC_W        (ACC_W),
          .CYCLE_W      (CYCLE_W),
          .FIRST_FILTER (FIRST_FILTER),
          .FIRST_TAP    (FIRST_TAP),
          .FIRST_LEN    (FIRST_LEN),
          .SECOND_FILTER(SECOND_FILTER),
          .SECOND_TAP   (SECOND_TAP),
          .SECOND_LEN   (SECOND_LEN),
          .HAS_EARLY    (lane != 0),
          .ROUND_BIAS   (ROUND_BIAS)
      ) u_mac (
          .clk           (clk),
          .operands_i    (operands_i),
          .operands_q    (operands_q),
          .issue_valid   (issue_valid_reg),
          .issue_cycle   (issue_cycle_reg),
          .product_valid (product_valid_reg),
          .lane_issue    (lane_issue[lane]),
          .late_acc_i    (late_acc_i[lane*ACC_W+:ACC_W]),
          .late_acc_q    (late_acc_q[lane*ACC_W+:ACC_W]),
          .late_product_i(late_product_i[lane*PROD_W+:PROD_W]),
          .late_product_q(late_product_q[lane*PROD_W+:PROD_W]),
          .early_i       (early_i[lane*ACC_W+:ACC_W]),
          .early_q       (early_q[lane*ACC_W+:ACC_W])
      );
    end
  endgenerate

  // ==========================================================================
  // Output stage: late run, last product and early run, then round and clip
  // ==========================================================================
  // The rounding bias was added by the early run, so only the shift and the
  // saturation remain here.
  reg [FILTERS*OUT_W-1:0] out_i_reg;
  reg [FILTERS*OUT_W-1:0] out_q_reg;

  genvar filter;
  generate
    for (filter = 0; filter < FILTERS; filter = filter + 1) begin : g_output
      localparam SHIFT = (filter == FILTER_MF) ? SHIFT_MF :
          (filter == FILTER_NARROW_A || filter == FILTER_NARROW_B) ? SHIFT_NARROW : SHIFT_WIDE;
      localparam SHIFTED_W = ACC_W - SHIFT;

      wire [ACC_W-1:0] product_i_ext = {
        {(ACC_W - PROD_W) {late_product_i[filter*PROD_W+PROD_W-1]}},
        late_product_i[filter*PROD_W+:PROD_W]
      };
      wire [ACC_W-1:0] product_q_ext = {
        {(ACC_W - PROD_W) {late_product_q[filter*PROD_W+PROD_W-1]}},
        late_product_q[filter*PROD_W+:PROD_W]
      };
      // Fraction bits below the shift are dropped
      /* verilator lint_off UNUSEDSIGNAL */
      wire [ACC_W-1:0] total_i = late_acc_i[filter*ACC_W+:ACC_W] + product_i_ext +
          early_i[(filter+1)*ACC_W+:ACC_W];
      wire [ACC_W-1:0] total_q = late_acc_q[filter*ACC_W+:ACC_W] + product_q_ext +
          early_q[(filter+1)*ACC_W+:ACC_W];
      /* verilator lint_on UNUSEDSIGNAL */
      wire [SHIFTED_W-1:0] shifted_i = total_i[ACC_W-1:SHIFT];
      wire [SHIFTED_W-1:0] shifted_q = total_q[ACC_W-1:SHIFT];
      wire [OUT_W-1:0] clipped_i;
      wire [OUT_W-1:0] clipped_q;

      mtk_filter_clip #(
          .IN_W (SHIFTED_W),
          .OUT_W(OUT_W)
      ) u_clip_i (
          .value  (shifted_i),
          .clipped(clipped_i)
      );

      mtk_filter_clip #(
          .IN_W (SHIFTED_W),
          .OUT_W(OUT_W)
      ) u_clip_q (
          .value  (shifted_q),
          .clipped(clipped_q)
      );

      always @(posedge clk) begin
        if (output_load) begin
          out_i_reg[filter*OUT_W+:OUT_W] <= clipped_i;
          out_q_reg[filter*OUT_W+:OUT_W] <= clipped_q;
        end
      end
    end
  endgenerate

  // ==========================================================================
  // Outputs
  // ==========================================================================
  assign m_valid      = m_valid_reg;
  assign m_tag        = m_tag_reg;
  assign m_side       = m_side_reg;
  assign m_mf_i       = out_i_reg[FILTER_MF*OUT_W+:OUT_W];
  assign m_mf_q       = out_q_reg[FILTER_MF*OUT_W+:OUT_W];

  generate
    if (BAND_EDGE != 0) begin : g_band_edge_out
      assign m_narrow_a_i = out_i_reg[FILTER_NARROW_A*OUT_W+:OUT_W];
      assign m_narrow_a_q = out_q_reg[FILTER_NARROW_A*OUT_W+:OUT_W];
      assign m_narrow_b_i = out_i_reg[FILTER_NARROW_B*OUT_W+:OUT_W];
      assign m_narrow_b_q = out_q_reg[FILTER_NARROW_B*OUT_W+:OUT_W];
      assign m_wide_a_i   = out_i_reg[FILTER_WIDE_A*OUT_W+:OUT_W];
      assign m_wide_a_q   = out_q_reg[FILTER_WIDE_A*OUT_W+:OUT_W];
      assign m_wide_b_i   = out_i_reg[FILTER_WIDE_B*OUT_W+:OUT_W];
      assign m_wide_b_q   = out_q_reg[FILTER_WIDE_B*OUT_W+:OUT_W];
    end else begin : g_band_edge_zero
      assign m_narrow_a_i = {OUT_W{1'b0}};
      assign m_narrow_a_q = {OUT_W{1'b0}};
      assign m_narrow_b_i = {OUT_W{1'b0}};
      assign m_narrow_b_q = {OUT_W{1'b0}};
      assign m_wide_a_i   = {OUT_W{1'b0}};
      assign m_wide_a_q   = {OUT_W{1'b0}};
      assign m_wide_b_i   = {OUT_W{1'b0}};
      assign m_wide_b_q   = {OUT_W{1'b0}};
    end
  endgenerate

endmodule
