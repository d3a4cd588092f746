// ============================================================================
// mtk_decimator.v : second-order CIC decimator to 4 sps
// ============================================================================
`include "mtk_defs.vh"

module mtk_decimator #(
    parameter NUM_CHANNELS = 128,
    parameter TAG_W        = `MTK_TAG_W,
    parameter USE_CIC      = 1
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    input  wire [      TAG_W-1:0] s_tag,
    input  wire [`MTK_SIDE_W-1:0] s_side,
    input  wire [ `MTK_ROT_W-1:0] s_i,
    input  wire [ `MTK_ROT_W-1:0] s_q,
    output wire                   m_valid,
    output wire [      TAG_W-1:0] m_tag,
    output wire [`MTK_SIDE_W-1:0] m_side,
    output wire [`MTK_LINE_W-1:0] m_i,
    output wire [`MTK_LINE_W-1:0] m_q
);

  // ==========================================================================
  // Word lengths and constants
  // ==========================================================================
  localparam ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam IN_W = `MTK_ROT_W;
  localparam OUT_W = `MTK_LINE_W;
  localparam CIC_W = 16;
  localparam CARRY_W = 15;
  localparam WEIGHT_W = 3;
  localparam ROUND_W = CIC_W + 1;
  localparam SHIFT_W = 3;
  localparam [SHIFT_W-1:0] SHIFT_D1 = 3'd2;
  localparam [SHIFT_W-1:0] SHIFT_D2 = 3'd4;
  localparam [SHIFT_W-1:0] SHIFT_D4 = 3'd6;
  localparam signed [ROUND_W-1:0] OUT_MAX = 17'sd511;
  localparam signed [ROUND_W-1:0] OUT_MIN = -17'sd511;

  // Row of the decim bank, sum and carry of I, the same of Q, then CLIP
  localparam ROW_SUM = 0;
  localparam ROW_CARRY = CIC_W;
  localparam ROW_Q = CIC_W + CARRY_W;
  localparam ROW_CLIP = 2 * ROW_Q;
  localparam ROW_W = ROW_CLIP + 1;

  // ==========================================================================
  // Slot pipeline, one-hot by cycle after s_valid
  // ==========================================================================
  reg [3:1] pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_reg <= 3'd0;
    end else begin
      pipe_reg <= {pipe_reg[2:1], s_valid};
    end
  end

  // ==========================================================================
  // Input capture
  // ==========================================================================
  reg [      TAG_W-1:0] tag_reg;
  reg [`MTK_SIDE_W-1:0] side_in_reg;
  reg [       IN_W-1:0] i_reg;
  reg [       IN_W-1:0] q_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      tag_reg     <= s_tag;
      side_in_reg <= s_side;
      i_reg       <= s_i;
      q_reg       <= s_q;
    end
  end

  wire             strobe = tag_reg[`MTK_TAG_DSTROBE];

  // ==========================================================================
  // CIC, or the D = 1 path without it
  // ==========================================================================
  wire [CIC_W-1:0] i_wide = {{(CIC_W - IN_W) {i_reg[IN_W-1]}}, i_reg};
  wire [CIC_W-1:0] q_wide = {{(CIC_W - IN_W) {q_reg[IN_W-1]}}, q_reg};
  wire [CIC_W-1:0] i_cic;
  wire [CIC_W-1:0] q_cic;
  wire             clip_any;

  generate
    if (USE_CIC != 0) begin : g_cic
      wire [ADDR_W-1:0] channel = tag_reg[ADDR_W-1:0];
      wire              clear = tag_reg[`MTK_TAG_CLR];

      // ======================================================================
      // Context bank
      // ======================================================================
      wire [ ROW_W-1:0] rd_data;
      reg  [ ROW_W-1:0] row_next;

      mtk_ctx_bank #(
          .DEPTH (NUM_CHANNELS),
          .WIDTH (ROW_W),
          .ADDR_W(ADDR_W)
      ) u_bank (
          .clk    (clk),
          .rst_n  (rst_n),
          .rd_en  (s_valid),
          .rd_addr(s_tag[ADDR_W-1:0]),
          .rd_data(rd_data),
          .wr_en  (pipe_reg[3]),
          .wr_addr(channel),
          .wr_data(row_next)
      );

      // The bank data arrive late in the cycle after s_valid, so the row is
      // registered before any sum.
      reg [ROW_W-1:0] row_reg;

      always @(posedge clk) begin
        if (pipe_reg[1]) begin
          row_reg <= clear ? {ROW_W{1'b0}} : rd_data;
        end
      end

      wire [        CIC_W-1:0] i_sum_old = row_reg[ROW_SUM+:CIC_W];
      wire [        CIC_W-1:0] q_sum_old = row_reg[ROW_Q+ROW_SUM+:CIC_W];
      wire [      CARRY_W-1:0] i_carry_old = row_reg[ROW_CARRY+:CARRY_W];
      wire [      CARRY_W-1:0] q_carry_old = row_reg[ROW_Q+ROW_CARRY+:CARRY_W];

      // ======================================================================
      // Beat weights, D - p in this sample and p in the next
      // ======================================================================
      wire [`MTK_DPHASE_W-1:0] position = tag_reg[`MTK_TAG_DPHASE];
      wire                     first_beat = (position == {`MTK_DPHASE_W{1'b0}});
      reg  [`MTK_DPHASE_W-1:0] last_position;

      always @(*) begin
        case (tag_reg[`MTK_TAG_RATE])
          `MTK_RATE_9K6: last_position = 2'd0;
          `MTK_RATE_4K8: last_position = 2'd1;
          default:       last_position = 2'd3;
        endcase
      end

      wire [WEIGHT_W-1:0] weight_now = {1'b0, last_position} - {1'b0, position} + 3'd1;
      wire [CIC_W-1:0] weight_now_wide = {{(CIC_W - WEIGHT_W) {1'b0}}, weight_now};
      wire [CARRY_W-1:0] weight_next_wide = {{(CARRY_W - `MTK_DPHASE_W) {1'b0}}, position};

      // ======================================================================
      // Sum of the sample and carry into the next
      // ======================================================================
      // Both wrap. The sum is exact because its magnitude stays within
      // 2048 D^2, and the carry within 6 x 2048.
      wire [CIC_W-1:0] i_sum_base = first_beat ? {i_carry_old[CARRY_W-1], i_carry_old} : i_sum_old;
      wire [CIC_W-1:0] q_sum_base = first_beat ? {q_carry_old[CARRY_W-1], q_carry_old} : q_sum_old;
      wire [CARRY_W-1:0] i_carry_base = first_beat ? {CARRY_W{1'b0}} : i_carry_old;
      wire [CARRY_W-1:0] q_carry_base = first_beat ? {CARRY_W{1'b0}} : q_carry_old;

      wire [CIC_W-1:0] i_sum = i_sum_base + i_wide * weight_now_wide;
      wire [CIC_W-1:0] q_sum = q_sum_base + q_wide * weight_now_wide;
      wire [CARRY_W-1:0] i_carry = i_carry_base + i_wide[CARRY_W-1:0] * weight_next_wide;
      wire [CARRY_W-1:0] q_carry = q_carry_base + q_wide[CARRY_W-1:0] * weight_next_wide;

      assign i_cic    = i_sum;
      assign q_cic    = q_sum;
      assign clip_any = row_reg[ROW_CLIP] || side_in_reg[`MTK_SIDE_CLIP];

      always @(posedge clk) begin
        if (pipe_reg[2]) begin
          row_next[ROW_SUM+:CIC_W]           <= i_sum;
          row_next[ROW_Q+ROW_SUM+:CIC_W]     <= q_sum;
          row_next[ROW_CARRY+:CARRY_W]       <= i_carry;
          row_next[ROW_Q+ROW_CARRY+:CARRY_W] <= q_carry;
          if (strobe) begin
            row_next[ROW_CLIP] <= 1'b0;
          end else begin
            row_next[ROW_CLIP] <= clip_any;
          end
        end
      end
    end else begin : g_direct
      // Every beat is a sample, and the CIC at D = 1 passes its input
      // unchanged, so no state is kept.
      assign i_cic    = i_wide;
      assign q_cic    = q_wide;
      assign clip_any = side_in_reg[`MTK_SIDE_CLIP];
    end
  endgenerate

  reg [CIC_W-1:0] i_cic_reg;
  reg [CIC_W-1:0] q_cic_reg;
  reg             clip_out_reg;

  always @(posedge clk) begin
    if (pipe_reg[2]) begin
      i_cic_reg    <= i_cic;
      q_cic_reg    <= q_cic;
      clip_out_reg <= clip_any;
    end
  end

  // ==========================================================================
  // Gain trim 1 / (4 D^2), rounding and saturation
  // ==========================================================================
  reg [SHIFT_W-1:0] rate_shift;

  always @(*) begin
    case (tag_reg[`MTK_TAG_RATE])
      `MTK_RATE_9K6: rate_shift = SHIFT_D1;
      `MTK_RATE_4K8: rate_shift = SHIFT_D2;
      default:       rate_shift = SHIFT_D4;
    endcase
  end

  wire [SHIFT_W-1:0] shift = (USE_CIC != 0) ? rate_shift : SHIFT_D1;

  wire signed [ROUND_W-1:0] half = $signed({{(ROUND_W - 1) {1'b0}}, 1'b1} << (shift - 1'b1));
  wire signed [ROUND_W-1:0] i_scaled = ($signed({i_cic_reg[CIC_W-1], i_cic_reg}) + half) >>> shift;
  wire signed [ROUND_W-1:0] q_scaled = ($signed({q_cic_reg[CIC_W-1], q_cic_reg}) + half) >>> shift;
  wire [OUT_W-1:0] i_line = (i_scaled > OUT_MAX) ? OUT_MAX[OUT_W-1:0] :
                            (i_scaled < OUT_MIN) ? OUT_MIN[OUT_W-1:0] : i_scaled[OUT_W-1:0];
  wire [OUT_W-1:0] q_line = (q_scaled > OUT_MAX) ? OUT_MAX[OUT_W-1:0] :
                            (q_scaled < OUT_MIN) ? OUT_MIN[OUT_W-1:0] : q_scaled[OUT_W-1:0];

  // ==========================================================================
  // Outputs
  // ==========================================================================
  reg m_valid_reg;
  reg [OUT_W-1:0] i_out_reg;
  reg [OUT_W-1:0] q_out_reg;
  reg [`MTK_SIDE_W-1:0] side_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= pipe_reg[3] && strobe;
    end
  end

  always @(posedge clk) begin
    if (pipe_reg[3] && strobe) begin
      i_out_reg                <= i_line;
      q_out_reg                <= q_line;
      side_reg                 <= side_in_reg;
      side_reg[`MTK_SIDE_CLIP] <= clip_out_reg;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_tag   = tag_reg;
  assign m_side  = side_reg;
  assign m_i     = i_out_reg;
  assign m_q     = q_out_reg;

endmodule
