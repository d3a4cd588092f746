// ============================================================================
// mtk_derotator.v : carrier NCO and complex derotator
// ============================================================================
`include "mtk_defs.vh"

module mtk_derotator #(
    parameter NUM_CHANNELS  = 128,
    parameter TAG_W         = `MTK_TAG_W,
    parameter HISTORY_COUNT = 0
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    input  wire [      TAG_W-1:0] s_tag,
    input  wire [`MTK_SIDE_W-1:0] s_side,
    input  wire [ `MTK_AGC_W-1:0] s_i,
    input  wire [ `MTK_AGC_W-1:0] s_q,
    output wire                   fll_rd_en,
    output wire [  `MTK_CH_W-1:0] fll_rd_channel,
    input  wire [`MTK_FLLH_W-1:0] fll_rd_data,
    output wire                   m_valid,
    output wire [      TAG_W-1:0] m_tag,
    output wire [`MTK_SIDE_W-1:0] m_side,
    output wire [ `MTK_ROT_W-1:0] m_i,
    output wire [ `MTK_ROT_W-1:0] m_q
);

  // ==========================================================================
  // Word lengths and constants
  // ==========================================================================
  localparam ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam IN_W = `MTK_AGC_W;
  localparam OUT_W = `MTK_ROT_W;
  localparam PHASE_W = 20;
  localparam FREQ_W = 18;
  localparam FREQ_FRAC = 4;
  localparam ERR_W = `MTK_FLL_ERR_W;
  localparam SIDX_W = `MTK_SIDX_W;
  localparam HOLD_W = 2;
  localparam [HOLD_W-1:0] FLL_SKIP = 2'd3;
  localparam [SIDX_W-1:0] FLL_DELAY = 16'd3;
  localparam signed [FREQ_W:0] FREQ_MAX = 19'sd98304;
  localparam signed [FREQ_W:0] FREQ_MIN = -19'sd98304;

  localparam TABLE_ADDR_W = 8;
  localparam TABLE_W = 11;
  localparam TRIG_W = TABLE_W + 1;
  localparam PROD_W = IN_W + TRIG_W;
  localparam SUM_W = PROD_W + 1;
  localparam TRIG_FRAC = 11;
  localparam signed [SUM_W-1:0] OUT_MAX = 25'sd2047;
  localparam signed [SUM_W-1:0] OUT_MIN = -25'sd2047;
  localparam signed [SUM_W-1:0] ROUND_HALF = 25'sd1024;

  // Row of the nco bank
  localparam ROW_PHASE_LSB = 0;
  localparam ROW_FREQ_LSB = ROW_PHASE_LSB + PHASE_W;
  localparam ROW_HOLD_LSB = ROW_FREQ_LSB + FREQ_W;
  localparam ROW_W = ROW_HOLD_LSB + HOLD_W;

  // ==========================================================================
  // Slot pipeline, one-hot by cycle after s_valid
  // ==========================================================================
  reg [5:1] pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_reg <= 5'd0;
    end else begin
      pipe_reg <= {pipe_reg[4:1], s_valid};
    end
  end

  reg m_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= pipe_reg[5];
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

  wire [ADDR_W-1:0] channel = tag_reg[ADDR_W-1:0];
  wire              clear = tag_reg[`MTK_TAG_CLR];
  wire              restart = clear || tag_reg[`MTK_TAG_REACQ];
  wire              first_beat = (tag_reg[`MTK_TAG_DPHASE] == {`MTK_DPHASE_W{1'b0}});

  // ==========================================================================
  // Context bank and FLL history read
  // ==========================================================================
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

  assign fll_rd_en      = s_valid;
  assign fll_rd_channel = s_tag[`MTK_TAG_CH];

  // ==========================================================================
  // FLL correction of sample n - 3
  // ==========================================================================
  wire [PHASE_W-1:0] phase_old = restart ? {PHASE_W{1'b0}} : rd_data[ROW_PHASE_LSB+:PHASE_W];
  wire [ FREQ_W-1:0] freq_old = restart ? {FREQ_W{1'b0}} : rd_data[ROW_FREQ_LSB+:FREQ_W];
  wire [ HOLD_W-1:0] hold_old = clear ? {HOLD_W{1'b0}} : rd_data[ROW_HOLD_LSB+:HOLD_W];

  // Entry of sample n - 3 found by equality with three targets, which are
  // registered with the sample so that only the compare follows the late
  // history data.
  reg  [ SIDX_W-1:0] target0_reg;
  reg  [ SIDX_W-1:0] target1_reg;
  reg  [ SIDX_W-1:0] target2_reg;
  reg                history_old_reg;

  wire [ SIDX_W-1:0] s_sample_index = s_tag[`MTK_TAG_SIDX];

  // With HISTORY_COUNT the skip count alone drops the entries that predate a
  // restart, so an entry is taken across the SIDX wrap. Without it, samples 0
  // to 2 after every wrap also drop their entry, as Mintaka-RX does.
  wire history_old = (HISTORY_COUNT != 0) || (s_sample_index >= FLL_DELAY);

  always @(posedge clk) begin
    if (s_valid) begin
      target0_reg     <= s_sample_index - FLL_DELAY;
      target1_reg     <= s_sample_index - FLL_DELAY + 16'd1;
      target2_reg     <= s_sample_index - FLL_DELAY + 16'd2;
      history_old_reg <= history_old;
    end
  end

  wire [SIDX_W-1:0] history_sidx = fll_rd_data[`MTK_FLLH_SIDX];
  wire history_age0 = (history_sidx == target0_reg);
  wire history_age1 = (history_sidx == target1_reg);
  wire history_age2 = (history_sidx == target2_reg);
  wire history_gen_ok = (fll_rd_data[`MTK_FLLH_GEN] == tag_reg[`MTK_TAG_GEN]);
  wire fll_due = first_beat && !restart && (hold_old == {HOLD_W{1'b0}}) && history_gen_ok &&
      history_old_reg;
  wire fll_present = history_age0 || history_age1 || history_age2;

  reg [ERR_W-1:0] correction;

  always @(*) begin
    correction = {ERR_W{1'b0}};
    if (fll_due && fll_present) begin
      if (history_age0) begin
        correction = fll_rd_data[`MTK_FLLH_ERR0];
      end else if (history_age1) begin
        correction = fll_rd_data[`MTK_FLLH_ERR1];
      end else begin
        correction = fll_rd_data[`MTK_FLLH_ERR2];
      end
    end
  end

  // ==========================================================================
  // Skip count
  // ==========================================================================
  reg [HOLD_W-1:0] hold_new;

  always @(*) begin
    if (restart) begin
      hold_new = FLL_SKIP;
    end else if (first_beat && (hold_old != {HOLD_W{1'b0}})) begin
      hold_new = hold_old - 1'b1;
    end else begin
      hold_new = hold_old;
    end
  end

  // ==========================================================================
  // Stage registers
  // ==========================================================================
  // The bank and history data arrive late in the cycle after s_valid, so the
  // frequency sum, the phase sum and the table lookups are left to the next
  // cycles. The row is written back in the third cycle.
  reg [PHASE_W-1:0] phase_reg;
  reg [ FREQ_W-1:0] freq_old_reg;
  reg [  ERR_W-1:0] correction_reg;
  reg [ HOLD_W-1:0] hold_reg;

  always @(posedge clk) begin
    if (pipe_reg[1]) begin
      phase_reg      <= phase_old;
      freq_old_reg   <= freq_old;
      correction_reg <= correction;
      hold_reg       <= hold_new;
    end
  end

  // Frequency word
  wire signed [FREQ_W:0] freq_sum = $signed(
      {freq_old_reg[FREQ_W-1], freq_old_reg}
  ) + $signed(
      {{(FREQ_W + 1 - ERR_W) {correction_reg[ERR_W-1]}}, correction_reg}
  );
  wire [FREQ_W-1:0] freq_new = (freq_sum > FREQ_MAX) ? FREQ_MAX[FREQ_W-1:0] :
                               (freq_sum < FREQ_MIN) ? FREQ_MIN[FREQ_W-1:0] : freq_sum[FREQ_W-1:0];
  reg [FREQ_W-1:0] freq_reg;

  always @(posedge clk) begin
    if (pipe_reg[2]) begin
      freq_reg <= freq_new;
    end
  end

  wire [PHASE_W-1:0] phase_next = phase_reg + {{(PHASE_W - FREQ_W) {freq_reg[FREQ_W-1]}}, freq_reg};

  always @(*) begin
    row_next                         = {ROW_W{1'b0}};
    row_next[ROW_PHASE_LSB+:PHASE_W] = phase_next;
    row_next[ROW_FREQ_LSB+:FREQ_W]   = freq_reg;
    row_next[ROW_HOLD_LSB+:HOLD_W]   = hold_reg;
  end

  // ==========================================================================
  // Quarter-wave table, cosine then sine
  // ==========================================================================
  localparam ANGLE_W = TABLE_ADDR_W + 2;

  // Address and sign of each lookup are registered the cycle before, the
  // cosine's from the bank data and the sine's from phase_reg, so that the
  // table and the multiplier rows start at a register.
  wire [     ANGLE_W-1:0] cos_angle = phase_old[PHASE_W-1-:ANGLE_W];
  wire [             1:0] cos_quadrant = cos_angle[ANGLE_W-1-:2];
  wire [TABLE_ADDR_W-1:0] cos_offset = cos_angle[TABLE_ADDR_W-1:0];
  wire [     ANGLE_W-1:0] sin_angle = phase_reg[PHASE_W-1-:ANGLE_W];
  wire [             1:0] sin_quadrant = sin_angle[ANGLE_W-1-:2];
  wire [TABLE_ADDR_W-1:0] sin_offset = sin_angle[TABLE_ADDR_W-1:0];

  reg  [TABLE_ADDR_W-1:0] table_addr_reg;
  reg                     negate_reg;

  always @(posedge clk) begin
    if (pipe_reg[1]) begin
      table_addr_reg <= cos_quadrant[0] ? cos_offset : ~cos_offset;
      negate_reg     <= cos_quadrant[1] ^ cos_quadrant[0];
    end else if (pipe_reg[2]) begin
      table_addr_reg <= sin_quadrant[0] ? ~sin_offset : sin_offset;
      negate_reg     <= sin_quadrant[1];
    end
  end

  wire [TABLE_W-1:0] table_value;

  mtk_sine_table #(
      .ADDR_W (TABLE_ADDR_W),
      .VALUE_W(TABLE_W)
  ) u_sine_table (
      .addr (table_addr_reg),
      .value(table_value)
  );

  wire [TRIG_W-1:0] trig_value = negate_reg ? -{1'b0, table_value} : {1'b0, table_value};

  // ==========================================================================
  // Complex rotation by exp(-j phase)
  // ==========================================================================
  wire [PROD_W-1:0] i_product;
  wire [PROD_W-1:0] q_product;

  mtk_mult #(
      .A_W(IN_W),
      .B_W(TRIG_W)
  ) u_mult_i (
      .clk(clk),
      .a  (i_reg),
      .b  (trig_value),
      .p  (i_product)
  );

  mtk_mult #(
      .A_W(IN_W),
      .B_W(TRIG_W)
  ) u_mult_q (
      .clk(clk),
      .a  (q_reg),
      .b  (trig_value),
      .p  (q_product)
  );

  reg [PROD_W-1:0] i_cos_reg;
  reg [PROD_W-1:0] q_cos_reg;

  always @(posedge clk) begin
    if (pipe_reg[4]) begin
      i_cos_reg <= i_product;
      q_cos_reg <= q_product;
    end
  end

  wire signed [SUM_W-1:0] i_sum = $signed(
      {i_cos_reg[PROD_W-1], i_cos_reg}
  ) + $signed(
      {q_product[PROD_W-1], q_product}
  );
  wire signed [SUM_W-1:0] q_sum = $signed(
      {q_cos_reg[PROD_W-1], q_cos_reg}
  ) - $signed(
      {i_product[PROD_W-1], i_product}
  );
  wire signed [SUM_W-1:0] i_scaled = (i_sum + ROUND_HALF) >>> TRIG_FRAC;
  wire signed [SUM_W-1:0] q_scaled = (q_sum + ROUND_HALF) >>> TRIG_FRAC;
  wire [OUT_W-1:0] i_rotated = (i_scaled > OUT_MAX) ? OUT_MAX[OUT_W-1:0] :
                               (i_scaled < OUT_MIN) ? OUT_MIN[OUT_W-1:0] : i_scaled[OUT_W-1:0];
  wire [OUT_W-1:0] q_rotated = (q_scaled > OUT_MAX) ? OUT_MAX[OUT_W-1:0] :
                               (q_scaled < OUT_MIN) ? OUT_MIN[OUT_W-1:0] : q_scaled[OUT_W-1:0];

  // ==========================================================================
  // Outputs
  // ==========================================================================
  reg [OUT_W-1:0] i_out_reg;
  reg [OUT_W-1:0] q_out_reg;
  reg [`MTK_SIDE_W-1:0] side_reg;

  always @(posedge clk) begin
    if (pipe_reg[5]) begin
      i_out_reg <= i_rotated;
      q_out_reg <= q_rotated;
      side_reg <= side_in_reg;
      side_reg[`MTK_SIDE_FREQ] <= {
        {(`MTK_FREQ_W + FREQ_FRAC - FREQ_W) {freq_reg[FREQ_W-1]}}, freq_reg[FREQ_W-1:FREQ_FRAC]
      };
    end
  end

  assign m_valid = m_valid_reg;
  assign m_tag   = tag_reg;
  assign m_side  = side_reg;
  assign m_i     = i_out_reg;
  assign m_q     = q_out_reg;

endmodule
