// ============================================================================
// mtk_dd_pll.v : decision-directed carrier PLL per symbol
// ============================================================================
`include "mtk_defs.vh"

module mtk_dd_pll #(
    parameter NUM_CHANNELS = 128,
    parameter TAG_W        = `MTK_TAG_W,
    parameter FREQ_SHIFT   = 10
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    input  wire [      TAG_W-1:0] s_tag,
    input  wire [`MTK_SIDE_W-1:0] s_side,
    input  wire [ `MTK_SYM_W-1:0] s_i,
    input  wire [ `MTK_SYM_W-1:0] s_q,
    output wire                   m_valid,
    output wire [      TAG_W-1:0] m_tag,
    output wire [`MTK_SIDE_W-1:0] m_side,
    output wire                   m_bit,
    output wire [`MTK_SOFT_W-1:0] m_soft,
    output wire                   m_lock,
    output wire                   m_slip,
    output wire [ `MTK_SNR_W-1:0] m_snr,
    output wire [`MTK_FREQ_W-1:0] m_freq
);

  // ==========================================================================
  // Widths and fields
  // ==========================================================================
  localparam CH_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam SYM_W = `MTK_SYM_W;
  localparam TRIG_W = 12;
  localparam MULT_W = 17;
  localparam PROD_W = 2 * MULT_W;
  localparam LOW_W = 8;
  localparam HIGH_W = MULT_W - LOW_W;
  localparam PART_W = MULT_W + HIGH_W;
  localparam LATENCY = 16;

  localparam PHASE_W = 24;
  localparam INTEG_W = 22;
  localparam AMP_W = 18;
  localparam AMP_FRAC = 2;
  localparam MAG_W = 20;
  localparam MAG_FRAC = 4;
  localparam METRIC_W = 21;
  localparam METRIC_FRAC = 4;
  localparam EVM_W = 32;
  localparam COUNT_W = 9;
  localparam SLIP_W = 16;
  localparam TURN_W = 16;
  localparam REF_W = 19;
  localparam REF_FRAC = 3;

  localparam ROW_PHASE_LSB = 0;
  localparam ROW_INTEG_LSB = ROW_PHASE_LSB + PHASE_W;
  localparam ROW_AMP_LSB = ROW_INTEG_LSB + INTEG_W;
  localparam ROW_MAG_LSB = ROW_AMP_LSB + AMP_W;
  localparam ROW_METRIC_LSB = ROW_MAG_LSB + MAG_W;
  localparam ROW_LOCK_BIT = ROW_METRIC_LSB + METRIC_W;
  localparam ROW_EVM_LSB = ROW_LOCK_BIT + 1;
  localparam ROW_COUNT_LSB = ROW_EVM_LSB + EVM_W;
  localparam ROW_SLIP_LSB = ROW_COUNT_LSB + COUNT_W;
  localparam ROW_TURN_RE_LSB = ROW_SLIP_LSB + SLIP_W;
  localparam ROW_TURN_IM_LSB = ROW_TURN_RE_LSB + TURN_W;
  localparam ROW_REF_LSB = ROW_TURN_IM_LSB + TURN_W;
  localparam ROW_HOLD_BIT = ROW_REF_LSB + REF_W;
  localparam ROW_GEN_LSB = ROW_HOLD_BIT + 1;
  localparam ROW_W = ROW_GEN_LSB + `MTK_GEN_W;

  // Loop gains as left shifts of the scaled error into 2^-24 turn units
  localparam KP_SHIFT_ACQ = 8;
  localparam KI_SHIFT_ACQ = 4;
  localparam KP_SHIFT_TRACK = 6;
  localparam KI_SHIFT_TRACK = 1;

  // Start phase by CORDIC, angles atan(2^-i) in 2^-24 turn. The table is
  // padded to 16 entries because the step count runs on past the last step.
  localparam CORDIC_W = 19;
  localparam CORDIC_STEPS = 12;
  localparam [PHASE_W*16-1:0] CORDIC_ANGLES = {
    {4{24'd0}},
    24'd1304, 24'd2608, 24'd5215, 24'd10430, 24'd20860, 24'd41718,
    24'd83416, 24'd166669, 24'd332050, 24'd654136, 24'd1238021, 24'd2097152
  };

  // Scaled error, 2^(4 - q) applied as a left shift by NORM_BIAS and a
  // right shift by q
  localparam ERROR_W = 16;
  localparam RECIP_W = 8;
  localparam NORM_BIAS = 4;
  localparam NORM_W = PART_W + NORM_BIAS;

  localparam LOCK_SHIFT = 4;
  localparam GEAR_MAX = 8;
  localparam MAG_GEAR_MAX = 4;
  localparam [3:0] REF_GEAR_MAX = 4'd3;
  localparam [3:0] OUTLIER_GEAR = 4'd3;
  localparam [COUNT_W-1:0] ACQ_COUNT_MAX = 9'd31;
  localparam SLIP_LEAK_SHIFT = 5;

  // Turn average of the folded square: samples in units of 2^TURN_SCALE LSB,
  // two fraction bits, weight 2^-TURN_SHIFT
  localparam TURN_SCALE = 3;
  localparam TURN_SHIFT = 2;
  localparam TURN_FRAC = 2;
  localparam SOFT_SHIFT = 5;
  localparam FREQ_SHIFT_BASE = FREQ_SHIFT;

  // 0.25 dB per 1/128 of a binary logarithm is 12.0412 / 128, as 1541 / 2^14
  localparam [11:0] SNR_SCALE = 12'd1541;
  localparam SNR_SCALE_SHIFT = 14;

  localparam signed [PHASE_W:0] INTEG_MAX = (1 <<< (INTEG_W - 1)) - 1;
  localparam signed [PHASE_W:0] INTEG_MIN = -(1 <<< (INTEG_W - 1));

  // ==========================================================================
  // Slot sequencer and input capture
  // ==========================================================================
  reg [    LATENCY-1:0] stage_reg;
  reg [      TAG_W-1:0] tag_reg;
  reg [`MTK_SIDE_W-1:0] side_reg;
  reg [      SYM_W-1:0] in_i_reg;
  reg [      SYM_W-1:0] in_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {LATENCY{1'b0}};
    end else begin
      stage_reg <= {stage_reg[LATENCY-2:0], s_valid};
    end
  end

  // A settling symbol is taken as zero, whatever its value
  always @(posedge clk) begin
    if (s_valid) begin
      tag_reg  <= s_tag;
      side_reg <= s_side;
      in_i_reg <= s_side[`MTK_SIDE_SETTLE] ? {SYM_W{1'b0}} : s_i;
      in_q_reg <= s_side[`MTK_SIDE_SETTLE] ? {SYM_W{1'b0}} : s_q;
    end
  end

  wire             track = tag_reg[`MTK_TAG_TRACK];
  wire             settle = side_reg[`MTK_SIDE_SETTLE];
  wire [ CH_W-1:0] channel = tag_reg[CH_W-1:0];

  // ==========================================================================
  // Context bank
  // ==========================================================================
  wire [ROW_W-1:0] row_rd_data;
  wire             row_wr_en = stage_reg[14];
  wire [ROW_W-1:0] row_wr_data;

  mtk_ctx_bank #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (ROW_W),
      .ADDR_W(CH_W)
  ) u_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (s_valid),
      .rd_addr(s_tag[CH_W-1:0]),
      .rd_data(row_rd_data),
      .wr_en  (row_wr_en),
      .wr_addr(channel),
      .wr_data(row_wr_data)
  );

  // A row written under another GEN is treated as cleared, so a clear takes
  // effect even when its own symbol was not delivered. A settling symbol
  // also runs from the reset values, and with its zero input it leaves them.
  wire gen_changed = (row_rd_data[ROW_GEN_LSB+:`MTK_GEN_W] != tag_reg[`MTK_TAG_GEN]);
  wire restart = tag_reg[`MTK_TAG_CLR] || tag_reg[`MTK_TAG_REACQ] || gen_changed || settle;

  // ==========================================================================
  // Stage 1: row or reset values
  // ==========================================================================
  reg [PHASE_W-1:0] phase_reg;
  reg signed [INTEG_W-1:0] integ_reg;
  reg [AMP_W-1:0] amp_reg;
  reg [MAG_W-1:0] mag_reg;
  reg signed [METRIC_W-1:0] metric_reg;
  reg lock_reg;
  reg [EVM_W-1:0] evm_reg;
  reg [COUNT_W-1:0] count_reg;
  reg [SLIP_W-1:0] slip_ref_reg;
  reg signed [TURN_W-1:0] turn_re_reg;
  reg signed [TURN_W-1:0] turn_im_reg;
  reg [REF_W-1:0] ref_reg;
  reg hold_reg;

  always @(posedge clk) begin
    if (stage_reg[0]) begin
      if (restart) begin
        phase_reg    <= {PHASE_W{1'b0}};
        integ_reg    <= {INTEG_W{1'b0}};
        amp_reg      <= {AMP_W{1'b0}};
        mag_reg      <= {MAG_W{1'b0}};
        metric_reg   <= {METRIC_W{1'b0}};
        lock_reg     <= 1'b0;
        evm_reg      <= {EVM_W{1'b0}};
        count_reg    <= {COUNT_W{1'b0}};
        slip_ref_reg <= {SLIP_W{1'b0}};
        turn_re_reg  <= {TURN_W{1'b0}};
        turn_im_reg  <= {TURN_W{1'b0}};
        ref_reg      <= {REF_W{1'b0}};
        hold_reg     <= 1'b0;
      end else begin
        phase_reg    <= row_rd_data[ROW_PHASE_LSB+:PHASE_W];
        integ_reg    <= row_rd_data[ROW_INTEG_LSB+:INTEG_W];
        amp_reg      <= row_rd_data[ROW_AMP_LSB+:AMP_W];
        mag_reg      <= row_rd_data[ROW_MAG_LSB+:MAG_W];
        metric_reg   <= row_rd_data[ROW_METRIC_LSB+:METRIC_W];
        lock_reg     <= row_rd_data[ROW_LOCK_BIT];
        evm_reg      <= row_rd_data[ROW_EVM_LSB+:EVM_W];
        count_reg    <= row_rd_data[ROW_COUNT_LSB+:COUNT_W];
        slip_ref_reg <= row_rd_data[ROW_SLIP_LSB+:SLIP_W];
        turn_re_reg  <= row_rd_data[ROW_TURN_RE_LSB+:TURN_W];
        turn_im_reg  <= row_rd_data[ROW_TURN_IM_LSB+:TURN_W];
        ref_reg      <= row_rd_data[ROW_REF_LSB+:REF_W];
        hold_reg     <= row_rd_data[ROW_HOLD_BIT];
      end
    end
  end

  // ==========================================================================
  // Stages 1 to 13: start phase
  // ==========================================================================
  // The first symbol after a restart sets the loop phase to the angle of x
  // in (-1/4, 1/4] turn. x is turned into the right half plane, then twelve
  // vectoring steps run one per clock and finish before stage 14.
  wire signed [SYM_W-1:0] start_re = in_i_reg;
  wire signed [SYM_W-1:0] start_im = in_q_reg;
  wire start_flip = start_re[SYM_W-1] || ((start_re == 0) && start_im[SYM_W-1]);
  wire signed [CORDIC_W-1:0] start_re_wide = {{(CORDIC_W - SYM_W) {start_re[SYM_W-1]}}, start_re};
  wire signed [CORDIC_W-1:0] start_im_wide = {{(CORDIC_W - SYM_W) {start_im[SYM_W-1]}}, start_im};

  reg signed [CORDIC_W-1:0] cordic_x_reg;
  reg signed [CORDIC_W-1:0] cordic_y_reg;
  reg [PHASE_W-1:0] cordic_z_reg;
  reg [3:0] cordic_step_reg;
  reg start_zero_reg;

  wire cordic_down = !cordic_y_reg[CORDIC_W-1];
  wire signed [CORDIC_W-1:0] cordic_x_shifted = cordic_x_reg >>> cordic_step_reg;
  wire signed [CORDIC_W-1:0] cordic_y_shifted = cordic_y_reg >>> cordic_step_reg;
  wire [PHASE_W-1:0] cordic_angle = CORDIC_ANGLES[cordic_step_reg*PHASE_W+:PHASE_W];

  always @(posedge clk) begin
    if (stage_reg[0]) begin
      cordic_x_reg    <= start_flip ? -start_re_wide : start_re_wide;
      cordic_y_reg    <= start_flip ? -start_im_wide : start_im_wide;
      cordic_z_reg    <= {PHASE_W{1'b0}};
      cordic_step_reg <= 4'd0;
      start_zero_reg  <= (start_re == 0) && (start_im == 0);
    end else if (|stage_reg[CORDIC_STEPS:1]) begin
      cordic_x_reg    <= cordic_down ? cordic_x_reg + cordic_y_shifted : cordic_x_reg - cordic_y_shifted;
      cordic_y_reg    <= cordic_down ? cordic_y_reg - cordic_x_shifted : cordic_y_reg + cordic_x_shifted;
      cordic_z_reg    <= cordic_down ? cordic_z_reg + cordic_angle : cordic_z_reg - cordic_angle;
      cordic_step_reg <= cordic_step_reg + 4'd1;
    end
  end

  wire [PHASE_W-1:0] start_phase = start_zero_reg ? {PHASE_W{1'b0}} : cordic_z_reg;

  // ==========================================================================
  // Stage 2: cosine and sine of the loop phase
  // ==========================================================================
  // The table is sampled at bin centres, so truncating the phase to ten bits
  // leaves no mean phase error.
  wire [       9:0] phase_index = phase_reg[PHASE_W-1-:10];
  wire [       1:0] quadrant = phase_index[9:8];
  wire [       7:0] bin = phase_index[7:0];
  wire [TRIG_W-2:0] sine_mag;
  wire [TRIG_W-2:0] cosine_mag;

  mtk_sine_table #(
      .ADDR_W (8),
      .VALUE_W(TRIG_W - 1)
  ) u_sine (
      .addr (quadrant[0] ? ~bin : bin),
      .value(sine_mag)
  );

  mtk_sine_table #(
      .ADDR_W (8),
      .VALUE_W(TRIG_W - 1)
  ) u_cosine (
      .addr (quadrant[0] ? bin : ~bin),
      .value(cosine_mag)
  );

  wire                    sine_neg = quadrant[1];
  wire                    cosine_neg = quadrant[1] ^ quadrant[0];
  reg signed [TRIG_W-1:0] sine_reg;
  reg signed [TRIG_W-1:0] cosine_reg;

  always @(posedge clk) begin
    if (stage_reg[1]) begin
      sine_reg   <= sine_neg ? -$signed({1'b0, sine_mag}) : $signed({1'b0, sine_mag});
      cosine_reg <= cosine_neg ? -$signed({1'b0, cosine_mag}) : $signed({1'b0, cosine_mag});
    end
  end

  // ==========================================================================
  // Stages 3 to 7: rotation by the loop phase
  // ==========================================================================
  reg signed [MULT_W-1:0] mult_a_x;
  reg signed [MULT_W-1:0] mult_a_y;
  reg signed [MULT_W-1:0] mult_b_x;
  reg signed [MULT_W-1:0] mult_b_y;

  wire signed [SYM_W-1:0] x_re = in_i_reg;
  wire signed [SYM_W-1:0] x_im = in_q_reg;
  wire signed [MULT_W-1:0] x_re_wide = {x_re[SYM_W-1], x_re};
  wire signed [MULT_W-1:0] x_im_wide = {x_im[SYM_W-1], x_im};
  wire signed [MULT_W-1:0] cosine_wide = {{(MULT_W - TRIG_W) {cosine_reg[TRIG_W-1]}}, cosine_reg};
  wire signed [MULT_W-1:0] sine_wide = {{(MULT_W - TRIG_W) {sine_reg[TRIG_W-1]}}, sine_reg};
  wire signed [MULT_W-1:0] evm_re;
  wire signed [MULT_W-1:0] evm_im;
  wire signed [MULT_W-1:0] phase_error;
  wire [RECIP_W-1:0] recip;

  // The second product of the imaginary part takes the negated sine, so the
  // rotation only ever adds the two products.
  always @(*) begin
    mult_a_x = x_re_wide;
    mult_a_y = cosine_wide;
    mult_b_x = x_im_wide;
    mult_b_y = sine_wide;
    if (stage_reg[3]) begin
      mult_a_x = x_im_wide;
      mult_a_y = cosine_wide;
      mult_b_x = x_re_wide;
      mult_b_y = -sine_wide;
    end else if (stage_reg[6]) begin
      mult_a_x = evm_re;
      mult_a_y = evm_re;
      mult_b_x = evm_im;
      mult_b_y = evm_im;
    end else if (stage_reg[9]) begin
      mult_a_x = phase_error;
      mult_a_y = {{(MULT_W - RECIP_W) {1'b0}}, recip};
    end
  end

  // Each product is split into two partial products on the Y operand, and
  // the next stage adds all four, because the full width misses the clock
  wire [PART_W-1:0] mult_a_high_p;
  wire [PART_W-1:0] mult_a_low_p;
  wire [PART_W-1:0] mult_b_high_p;
  wire [PART_W-1:0] mult_b_low_p;

  mtk_mult #(
      .A_W(MULT_W),
      .B_W(HIGH_W)
  ) u_mult_a_high (
      .clk(clk),
      .a  (mult_a_x),
      .b  (mult_a_y[MULT_W-1:LOW_W]),
      .p  (mult_a_high_p)
  );

  mtk_mult #(
      .A_W(MULT_W),
      .B_W(LOW_W + 1)
  ) u_mult_a_low (
      .clk(clk),
      .a  (mult_a_x),
      .b  ({1'b0, mult_a_y[LOW_W-1:0]}),
      .p  (mult_a_low_p)
  );

  mtk_mult #(
      .A_W(MULT_W),
      .B_W(HIGH_W)
  ) u_mult_b_high (
      .clk(clk),
      .a  (mult_b_x),
      .b  (mult_b_y[MULT_W-1:LOW_W]),
      .p  (mult_b_high_p)
  );

  mtk_mult #(
      .A_W(MULT_W),
      .B_W(LOW_W + 1)
  ) u_mult_b_low (
      .clk(clk),
      .a  (mult_b_x),
      .b  ({1'b0, mult_b_y[LOW_W-1:0]}),
      .p  (mult_b_low_p)
  );

  // Partial products in their place value
  localparam SUM_W = PROD_W + 1;

  wire signed [SUM_W-1:0] a_high = {{(SUM_W - PART_W) {mult_a_high_p[PART_W-1]}}, mult_a_high_p};
  wire signed [SUM_W-1:0] a_low = {{(SUM_W - PART_W) {mult_a_low_p[PART_W-1]}}, mult_a_low_p};
  wire signed [SUM_W-1:0] b_high = {{(SUM_W - PART_W) {mult_b_high_p[PART_W-1]}}, mult_b_high_p};
  wire signed [SUM_W-1:0] b_low = {{(SUM_W - PART_W) {mult_b_low_p[PART_W-1]}}, mult_b_low_p};
  wire signed [SUM_W-1:0] a_high_shifted = a_high <<< LOW_W;
  wire signed [SUM_W-1:0] b_high_shifted = b_high <<< LOW_W;

  // A rotated sample is below 2 * 2^15 * 2047 < 2^27 in magnitude, so its
  // sum is formed in ROT_W bits to keep the carry chain short.
  localparam ROT_W = 28;
  wire signed [ROT_W-1:0] rot_sum = a_high_shifted[ROT_W-1:0] + a_low[ROT_W-1:0] +
                                    b_high_shifted[ROT_W-1:0] + b_low[ROT_W-1:0];
  reg signed [ROT_W-1:0] rot_sum_reg;

  always @(posedge clk) begin
    if (stage_reg[4] || stage_reg[5]) begin
      rot_sum_reg <= rot_sum;
    end
  end

  // Rotation result rounded at 2^-11 for the table scale, saturated
  localparam signed [ROT_W-1:0] SYM_MAX = (1 <<< (SYM_W - 1)) - 1;
  localparam signed [ROT_W-1:0] SYM_MIN = -(1 <<< (SYM_W - 1));

  // Halves round away from zero, so a negated input gives a negated output
  wire signed [ROT_W-1:0] rot_bias = (1 <<< (TRIG_W - 2)) - {{(ROT_W - 1) {1'b0}}, rot_sum_reg[ROT_W-1]};
  wire signed [ROT_W-1:0] rot_scaled = (rot_sum_reg + rot_bias) >>> (TRIG_W - 1);
  wire signed [SYM_W-1:0] rot_sat = (rot_scaled > SYM_MAX) ? SYM_MAX[SYM_W-1:0] :
                                    (rot_scaled < SYM_MIN) ? SYM_MIN[SYM_W-1:0] :
                                    rot_scaled[SYM_W-1:0];
  reg signed [SYM_W-1:0] y_re_reg;
  reg signed [SYM_W-1:0] y_im_reg;

  always @(posedge clk) begin
    if (stage_reg[5]) begin
      y_re_reg <= rot_sat;
    end
    if (stage_reg[6]) begin
      y_im_reg <= rot_sat;
    end
  end

  // ==========================================================================
  // Stages 7 and 8: decision, soft value and averages
  // ==========================================================================
  reg decision_reg;

  always @(posedge clk) begin
    if (stage_reg[6]) begin
      decision_reg <= (y_re_reg > 0);
    end
  end

  wire [SYM_W-1:0] abs_re = y_re_reg[SYM_W-1] ? -y_re_reg : y_re_reg;
  wire [SYM_W-1:0] abs_im = y_im_reg[SYM_W-1] ? -y_im_reg : y_im_reg;
  wire signed [SYM_W:0] y_im_wide = {y_im_reg[SYM_W-1], y_im_reg};
  assign phase_error = decision_reg ? y_im_wide : -y_im_wide;

  // The first symbol after a restart only sets the start phase and N
  wire start = (count_reg == {COUNT_W{1'b0}});

  // Gears 2^-g of the averages, g = floor(log2(n)), and of N,
  // h = floor(log2(n + 1)), each with its limit
  reg [3:0] gear;
  reg [2:0] mag_gear;
  wire [COUNT_W:0] count_plus = {1'b0, count_reg} + 1'b1;
  integer gear_bit;

  always @(*) begin
    gear     = 4'd0;
    mag_gear = 3'd0;
    for (gear_bit = 1; gear_bit <= GEAR_MAX; gear_bit = gear_bit + 1) begin
      if ({1'b0, count_reg} >= (1 << gear_bit)) begin
        gear = gear_bit[3:0];
      end
      if ((gear_bit <= MAG_GEAR_MAX) && (count_plus >= (1 << gear_bit))) begin
        mag_gear = gear_bit[2:0];
      end
    end
  end

  // A settling symbol leaves the count at zero with the other fields.
  // Before sync found the count stops at 31, so that the averages forget
  // the noise ahead of a burst whose preamble brought no restart.
  wire count_full = track ? (&count_reg) : (count_reg >= ACQ_COUNT_MAX);
  wire [COUNT_W-1:0] count_stop = track ? count_reg : ACQ_COUNT_MAX;
  wire [COUNT_W-1:0] count_next = settle ? {COUNT_W{1'b0}} :
                                  count_full ? count_stop : count_plus[COUNT_W-1:0];

  // Amplitude and lock metric averages. An average stays between its old
  // value and the sample, so the carry bit of each sum is never set. The
  // step of A is rounded to nearest, halves up, by adding the last bit
  // shifted out.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [AMP_W:0] amp_step = $signed(
      {1'b0, abs_re, {AMP_FRAC{1'b0}}}
  ) - $signed(
      {1'b0, amp_reg}
  );
  wire [AMP_W:0] amp_step_half = amp_step << 1;
  reg signed [AMP_W:0] amp_shift_reg;
  reg amp_round_reg;

  always @(posedge clk) begin
    if (stage_reg[6]) begin
      amp_shift_reg <= start ? $signed({(AMP_W + 1) {1'b0}}) : (amp_step >>> gear);
      amp_round_reg <= !start && amp_step_half[{1'b0, gear}];
    end
  end

  wire signed [AMP_W:0] amp_sum = $signed({1'b0, amp_reg}) + amp_shift_reg +
                                  $signed({{AMP_W{1'b0}}, amp_round_reg});
  wire [AMP_W-1:0] amp_next = amp_sum[AMP_W-1:0];

  wire signed [SYM_W:0] metric_sample = $signed({1'b0, abs_re}) - $signed({1'b0, abs_im});
  wire signed [METRIC_W:0] metric_step = $signed({metric_sample, {METRIC_FRAC{1'b0}}}) - metric_reg;
  wire signed [METRIC_W:0] metric_sum = metric_reg + (metric_step >>> LOCK_SHIFT);
  wire signed [METRIC_W-1:0] metric_next = start ? metric_reg : metric_sum[METRIC_W-1:0];
  /* verilator lint_on UNUSEDSIGNAL */

  // EVM samples against the reference R. The symbol that loads the
  // averages has no reference to compare with, so its sample is Im y alone.
  wire signed [MULT_W:0] deviation = $signed(
      {2'b00, abs_re}
  ) - $signed(
      {2'b00, ref_reg[REF_W-1:REF_FRAC]}
  );
  assign evm_re = (gear == 4'd0) ? {MULT_W{1'b0}} :
                  (deviation > 65535) ? 17'sd65535 : (deviation < -65535) ? -17'sd65535 :
                  deviation[MULT_W-1:0];

  // Reference R, the same average as A with its gear limited to 3
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [REF_W:0] ref_step = $signed(
      {1'b0, abs_re, {REF_FRAC{1'b0}}}
  ) - $signed(
      {1'b0, ref_reg}
  );
  /* verilator lint_on UNUSEDSIGNAL */
  wire [3:0] ref_gear = (gear > REF_GEAR_MAX) ? REF_GEAR_MAX : gear;
  reg signed [REF_W:0] ref_shift_reg;

  always @(posedge clk) begin
    if (stage_reg[6]) begin
      ref_shift_reg <= start ? $signed({(REF_W + 1) {1'b0}}) : (ref_step >>> ref_gear);
    end
  end

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [REF_W:0] ref_sum = $signed({1'b0, ref_reg}) + ref_shift_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  // Im y is taken from the rounding, a cycle before it is registered, so
  // that the squares are issued in stage 7.
  assign evm_im = {rot_sat[SYM_W-1], rot_sat};

  // Soft decision
  localparam signed [SYM_W-1:0] SOFT_MAX = 127;
  localparam signed [SYM_W-1:0] SOFT_MIN = -127;
  wire signed [SYM_W-1:0] soft_bias = y_re_reg[SYM_W-1] ? (1 <<< SOFT_SHIFT) - 1 : 0;
  wire signed [SYM_W-1:0] soft_scaled = (y_re_reg + soft_bias) >>> SOFT_SHIFT;
  wire signed [`MTK_SOFT_W-1:0] soft_next = (soft_scaled > SOFT_MAX) ? SOFT_MAX[`MTK_SOFT_W-1:0] :
                                         (soft_scaled < SOFT_MIN) ? SOFT_MIN[`MTK_SOFT_W-1:0] :
                                         soft_scaled[`MTK_SOFT_W-1:0];

  // Magnitude of y as max + min / 2 of the components, 17 bits
  wire im_larger = (abs_im > abs_re);
  wire [SYM_W-1:0] abs_max = im_larger ? abs_im : abs_re;
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SYM_W-1:0] abs_min = im_larger ? abs_re : abs_im;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [SYM_W:0] magnitude = {1'b0, abs_max} + {2'b00, abs_min[SYM_W-1:1]};

  reg bit_reg;
  reg below_reg;
  reg [`MTK_SOFT_W-1:0] soft_reg;
  reg [AMP_W-1:0] amp_next_reg;
  reg [REF_W-1:0] ref_next_reg;
  reg signed [METRIC_W-1:0] metric_next_reg;
  reg [COUNT_W-1:0] count_next_reg;
  reg [3:0] gear_reg;
  reg [2:0] mag_gear_reg;
  reg start_reg;
  reg [SYM_W:0] magnitude_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      bit_reg <= 1'b0;
    end else if (stage_reg[7]) begin
      bit_reg <= decision_reg;
    end
  end

  always @(posedge clk) begin
    if (stage_reg[7]) begin
      soft_reg        <= soft_next;
      below_reg       <= (deviation <= 0);
      amp_next_reg    <= amp_next;
      ref_next_reg    <= ref_sum[REF_W-1:0];
      metric_next_reg <= metric_next;
      count_next_reg  <= count_next;
      gear_reg        <= gear;
      mag_gear_reg    <= mag_gear;
      start_reg       <= start;
      magnitude_reg   <= magnitude;
    end
  end

  // ==========================================================================
  // Stages 8 to 10: turn of the folded square
  // ==========================================================================
  // (|Re y| - |Im y|, +-min(|Re y|, |Im y|)) lies in the quadrant of y^2, with
  // the sign of Re y Im y on the second part. Its average crosses the
  // negative real axis when the averaged phase error passes a quarter turn.
  localparam TURN_SAMPLE_W = SYM_W + 1 - TURN_SCALE;

  wire same_sign = (y_re_reg[SYM_W-1] == y_im_reg[SYM_W-1]);
  wire signed [SYM_W:0] fold_im = same_sign ? $signed({1'b0, abs_min}) : -$signed({1'b0, abs_min});
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [SYM_W:0] turn_re_full = metric_sample >>> TURN_SCALE;
  wire signed [SYM_W:0] turn_im_full = fold_im >>> TURN_SCALE;
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [TURN_SAMPLE_W-1:0] turn_re_sample_reg;
  reg signed [TURN_SAMPLE_W-1:0] turn_im_sample_reg;

  always @(posedge clk) begin
    if (stage_reg[7]) begin
      turn_re_sample_reg <= turn_re_full[TURN_SAMPLE_W-1:0];
      turn_im_sample_reg <= turn_im_full[TURN_SAMPLE_W-1:0];
    end
  end

  // Each average stays between its old value and the sample
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [TURN_W:0] turn_re_step = $signed(
      {turn_re_sample_reg, {TURN_FRAC{1'b0}}}
  ) - turn_re_reg;
  wire signed [TURN_W:0] turn_im_step = $signed(
      {turn_im_sample_reg, {TURN_FRAC{1'b0}}}
  ) - turn_im_reg;
  wire signed [TURN_W:0] turn_re_sum = turn_re_reg + (turn_re_step >>> TURN_SHIFT);
  wire signed [TURN_W:0] turn_im_sum = turn_im_reg + (turn_im_step >>> TURN_SHIFT);
  /* verilator lint_on UNUSEDSIGNAL */
  reg signed [TURN_W-1:0] turn_re_next_reg;
  reg signed [TURN_W-1:0] turn_im_next_reg;

  always @(posedge clk) begin
    if (stage_reg[8]) begin
      turn_re_next_reg <= start_reg ? turn_re_reg : turn_re_sum[TURN_W-1:0];
      turn_im_next_reg <= start_reg ? turn_im_reg : turn_im_sum[TURN_W-1:0];
    end
  end

  wire turn_next = track && turn_re_reg[TURN_W-1] && turn_re_next_reg[TURN_W-1] &&
                   (turn_im_reg[TURN_W-1] != turn_im_next_reg[TURN_W-1]);
  reg  turn_reg;

  always @(posedge clk) begin
    if (stage_reg[9]) begin
      turn_reg <= turn_next;
    end
  end

  // ==========================================================================
  // Stage 9: magnitude average
  // ==========================================================================
  // The step is within the 20 bits of N and the sample, and N stays between
  // its old value and the sample, so the carry bit is never set.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [MAG_W:0] mag_step = $signed(
      {magnitude_reg, {MAG_FRAC{1'b0}}}
  ) - $signed(
      {1'b0, mag_reg}
  );
  wire signed [MAG_W:0] mag_sum = $signed({1'b0, mag_reg}) + (mag_step >>> mag_gear_reg);
  /* verilator lint_on UNUSEDSIGNAL */
  reg [MAG_W-1:0] mag_next_reg;

  always @(posedge clk) begin
    if (stage_reg[8]) begin
      mag_next_reg <= mag_sum[MAG_W-1:0];
    end
  end

  // ==========================================================================
  // Stage 10: reciprocal of the magnitude
  // ==========================================================================
  // Reciprocal from the leading one q of floor(N) and the bits below it,
  // issued with d Im y to the first multiplier
  localparam MAG_INT_W = MAG_W - MAG_FRAC;

  wire    [MAG_INT_W-1:0] mag_int = mag_next_reg[MAG_W-1:MAG_FRAC];
  reg     [          3:0] mag_msb;
  integer                 mag_bit;

  always @(*) begin
    mag_msb = 4'd0;
    for (mag_bit = 1; mag_bit < MAG_INT_W; mag_bit = mag_bit + 1) begin
      if (mag_int[mag_bit]) begin
        mag_msb = mag_bit[3:0];
      end
    end
  end

  // The three bits below the leading one, zeros below bit 0
  /* verilator lint_off UNUSEDSIGNAL */
  wire [MAG_INT_W+2:0] mag_norm = {mag_int, 3'b000} << (4'd15 - mag_msb);
  /* verilator lint_on UNUSEDSIGNAL */

  mtk_pll_recip_table u_recip (
      .bin  (mag_norm[MAG_INT_W+1-:3]),
      .value(recip)
  );

  reg [3:0] mag_msb_reg;
  reg       mag_zero_reg;

  always @(posedge clk) begin
    if (stage_reg[9]) begin
      mag_msb_reg  <= mag_msb;
      mag_zero_reg <= ~|mag_int;
    end
  end

  // ==========================================================================
  // Stage 12: scaled phase error
  // ==========================================================================
  // The product d Im y R(r) is scaled by 2^(4 - q) as a left shift by four
  // and an arithmetic right shift by q, which floors as required.
  localparam signed [NORM_W-1:0] ERROR_MAX = (1 <<< (ERROR_W - 1)) - 1;
  localparam signed [NORM_W-1:0] ERROR_MIN = -(1 <<< (ERROR_W - 1));

  wire signed [NORM_W-1:0] error_product = {mult_a_low_p, {NORM_BIAS{1'b0}}};
  wire signed [NORM_W-1:0] error_scaled = error_product >>> mag_msb_reg;
  wire signed [ERROR_W-1:0] error_next = mag_zero_reg ? {ERROR_W{1'b0}} :
                                         (error_scaled > ERROR_MAX) ? ERROR_MAX[ERROR_W-1:0] :
                                         (error_scaled < ERROR_MIN) ? ERROR_MIN[ERROR_W-1:0] :
                                         error_scaled[ERROR_W-1:0];
  reg signed [ERROR_W-1:0] error_reg;

  always @(posedge clk) begin
    if (stage_reg[11]) begin
      error_reg <= error_next;
    end
  end

  // ==========================================================================
  // Stages 13 and 14: loop update
  // ==========================================================================
  // Proportional and integral terms in 2^-24 turn units
  wire signed [PHASE_W-1:0] error_wide = {{(PHASE_W - ERROR_W) {error_reg[ERROR_W-1]}}, error_reg};
  wire signed [PHASE_W-1:0] prop_term = track ? (error_wide <<< KP_SHIFT_TRACK) :
                                                (error_wide <<< KP_SHIFT_ACQ);
  wire signed [PHASE_W-1:0] integ_term = track ? (error_wide <<< KI_SHIFT_TRACK) :
                                                 (error_wide <<< KI_SHIFT_ACQ);
  wire signed [PHASE_W-1:0] integ_wide = {{(PHASE_W - INTEG_W) {integ_reg[INTEG_W-1]}}, integ_reg};
  wire signed [PHASE_W:0] integ_sum = integ_wide + integ_term;
  wire signed [INTEG_W-1:0] integ_next = (integ_sum > INTEG_MAX) ? INTEG_MAX[INTEG_W-1:0] :
                                         (integ_sum < INTEG_MIN) ? INTEG_MIN[INTEG_W-1:0] :
                                         integ_sum[INTEG_W-1:0];
  reg signed [INTEG_W-1:0] integ_next_reg;
  reg [PHASE_W-1:0] phase_prop_reg;

  always @(posedge clk) begin
    if (stage_reg[12]) begin
      integ_next_reg <= start_reg ? {INTEG_W{1'b0}} : integ_next;
      phase_prop_reg <= phase_reg + prop_term;
    end
  end

  wire [PHASE_W-1:0] integ_next_wide = {
    {(PHASE_W - INTEG_W) {integ_next_reg[INTEG_W-1]}}, integ_next_reg
  };

  // The slip reference follows the phase that the integrator predicts
  wire [SLIP_W-1:0] integ_turns = {
    {(SLIP_W + 8 - INTEG_W) {integ_next_reg[INTEG_W-1]}}, integ_next_reg[INTEG_W-1:8]
  };

  // Residual frequency in header units
  wire [1:0] rate = tag_reg[`MTK_TAG_RATE];
  // The integrator limit keeps the shifted value within 12 bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [INTEG_W-1:0] integ_units = (rate == `MTK_RATE_2K4) ? (integ_next_reg >>> (FREQ_SHIFT_BASE + 2)) :
                                          (rate == `MTK_RATE_4K8) ? (integ_next_reg >>> (FREQ_SHIFT_BASE + 1)) :
                                          (integ_next_reg >>> FREQ_SHIFT_BASE);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [`MTK_FREQ_W-1:0] freq_next = side_reg[`MTK_SIDE_FREQ] + integ_units[`MTK_FREQ_W-1:0];

  reg [PHASE_W-1:0] phase_next_reg;
  reg [SLIP_W-1:0] slip_predict_reg;
  reg [`MTK_FREQ_W-1:0] freq_reg;

  always @(posedge clk) begin
    if (stage_reg[13]) begin
      phase_next_reg   <= start_reg ? start_phase : phase_prop_reg + integ_next_wide;
      slip_predict_reg <= slip_ref_reg + integ_turns;
      freq_reg         <= freq_next;
    end
  end

  // ==========================================================================
  // Stage 15: slip tracker
  // ==========================================================================
  // The reference leaks towards the loop phase, so only fast excursions
  // reach a quarter cycle. Its next value goes straight into the bank's
  // write buffer, which registers it.
  wire [SLIP_W-1:0] slip_phase = phase_next_reg[PHASE_W-1-:SLIP_W];
  wire signed [SLIP_W-1:0] slip_offset = slip_phase - slip_predict_reg;
  localparam signed [SLIP_W-1:0] QUARTER = 1 <<< (SLIP_W - 2);
  wire slip_jump = (slip_offset > QUARTER) || (slip_offset < -QUARTER);
  wire slip_next = track && (slip_jump || turn_reg);
  wire signed [SLIP_W-1:0] slip_leak = slip_offset >>> SLIP_LEAK_SHIFT;
  wire [SLIP_W-1:0] slip_ref_next = (!track || slip_next) ? slip_phase :
                                    slip_predict_reg + slip_leak;
  reg slip_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      slip_reg <= 1'b0;
    end else if (stage_reg[14]) begin
      slip_reg <= slip_next;
    end
  end

  // ==========================================================================
  // Stages 9 to 12: EVM sample, then its average
  // ==========================================================================
  // Wide sums are split at SPLIT_W. The low field is added with its carries
  // in one stage and the high field in the next, to keep each carry chain
  // short enough for the clock.
  localparam SPLIT_W = 17;
  localparam SQUARE_HIGH_W = SUM_W - SPLIT_W;

  wire [SPLIT_W+1:0] square_low = {2'b00, a_high_shifted[SPLIT_W-1:0]} +
                                  {2'b00, a_low[SPLIT_W-1:0]} +
                                  {2'b00, b_high_shifted[SPLIT_W-1:0]} +
                                  {2'b00, b_low[SPLIT_W-1:0]};
  wire [SQUARE_HIGH_W-1:0] square_high = a_high_shifted[SUM_W-1:SPLIT_W] +
                                         a_low[SUM_W-1:SPLIT_W] +
                                         b_high_shifted[SUM_W-1:SPLIT_W] +
                                         b_low[SUM_W-1:SPLIT_W];
  reg [SPLIT_W+1:0] square_low_reg;
  reg [SQUARE_HIGH_W-1:0] square_high_reg;

  always @(posedge clk) begin
    if (stage_reg[8]) begin
      square_low_reg  <= square_low;
      square_high_reg <= square_high;
    end
  end

  // The squares are not negative, so the sum is saturated from its top bits
  wire [SQUARE_HIGH_W-1:0] square_sum_high = square_high_reg + {
    {(SQUARE_HIGH_W - 2) {1'b0}}, square_low_reg[SPLIT_W+:2]
  };
  wire [SUM_W-1:0] square_sum = {square_sum_high, square_low_reg[SPLIT_W-1:0]};
  wire [31:0] square = (|square_sum[SUM_W-1:32]) ? 32'hFFFF_FFFF : square_sum[31:0];

  // Outlier test, square > 6 V with 6 V formed from the row. From the
  // eighth symbol on, an outlier and the symbol after it leave R and V as
  // they were, and A where abs(Re y) is not above R, so that A still
  // follows a rise of the level.
  // 6 V = 4 V + 2 V is summed in two stages, split at SPLIT_W.
  localparam SIX_W = EVM_W + 3;

  wire [SIX_W-1:0] evm_four = {1'b0, evm_reg, 2'b00};
  wire [SIX_W-1:0] evm_two = {2'b00, evm_reg, 1'b0};
  reg [SPLIT_W:0] six_low_reg;
  reg [SIX_W-1:0] evm_six_reg;
  reg [31:0] square_reg;
  reg outlier_reg;

  always @(posedge clk) begin
    if (stage_reg[1]) begin
      six_low_reg <= {1'b0, evm_four[SPLIT_W-1:0]} + {1'b0, evm_two[SPLIT_W-1:0]};
    end
    if (stage_reg[2]) begin
      evm_six_reg <= {
        evm_four[SIX_W-1:SPLIT_W] + evm_two[SIX_W-1:SPLIT_W] +
            {{(SIX_W - SPLIT_W - 1) {1'b0}}, six_low_reg[SPLIT_W]},
        six_low_reg[SPLIT_W-1:0]
      };
    end
    if (stage_reg[9]) begin
      square_reg <= square;
    end
    if (stage_reg[10]) begin
      outlier_reg <= (gear_reg >= OUTLIER_GEAR) &&
                     ({{(SIX_W - 32) {1'b0}}, square_reg} > evm_six_reg);
    end
  end

  wire held = outlier_reg || hold_reg;
  wire amp_held = held && below_reg;

  // The average evm + round((square - evm) / 2^g), halves up, is formed as
  // evm + ~(evm >> g) + (square >> g) + c. With a the low g bits of square
  // plus 2^(g - 1), c is bit g - 1 of square, plus one when a is not below
  // the low g bits of evm.
  wire [GEAR_MAX-1:0] low_mask = ~({GEAR_MAX{1'b1}} << gear_reg);
  wire [GEAR_MAX-1:0] half_mask = low_mask ^ (low_mask >> 1);
  wire [GEAR_MAX-1:0] square_low_bits = (square[GEAR_MAX-1:0] & low_mask) ^ half_mask;
  wire [GEAR_MAX-1:0] evm_low_bits = evm_reg[GEAR_MAX-1:0] & low_mask;
  wire square_half = |(square[GEAR_MAX-1:0] & half_mask);
  wire low_not_below = (square_low_bits >= evm_low_bits);
  reg [EVM_W-1:0] evm_term_reg;
  reg [EVM_W-1:0] square_term_reg;
  reg [1:0] evm_round_reg;

  always @(posedge clk) begin
    if (stage_reg[9]) begin
      evm_term_reg    <= ~(evm_reg >> gear_reg);
      square_term_reg <= square >> gear_reg;
      evm_round_reg   <= {1'b0, square_half} + {1'b0, low_not_below};
    end
  end

  wire [SPLIT_W+1:0] evm_low = {2'b00, evm_reg[SPLIT_W-1:0]} + {2'b00, evm_term_reg[SPLIT_W-1:0]} +
                               {2'b00, square_term_reg[SPLIT_W-1:0]} +
                               {{SPLIT_W{1'b0}}, evm_round_reg};
  reg [SPLIT_W+1:0] evm_low_reg;

  always @(posedge clk) begin
    if (stage_reg[10]) begin
      evm_low_reg <= evm_low;
    end
  end

  wire [EVM_W-SPLIT_W-1:0] evm_high = evm_reg[EVM_W-1:SPLIT_W] + evm_term_reg[EVM_W-1:SPLIT_W] +
                                      square_term_reg[EVM_W-1:SPLIT_W] +
                                      {{(EVM_W - SPLIT_W - 2) {1'b0}}, evm_low_reg[SPLIT_W+:2]};
  reg [EVM_W-1:0] evm_next_reg;

  always @(posedge clk) begin
    if (stage_reg[11]) begin
      evm_next_reg <= (start_reg || held) ? evm_reg : {evm_high, evm_low_reg[SPLIT_W-1:0]};
    end
  end

  // ==========================================================================
  // Stage 12: lock detector
  // ==========================================================================
  reg [AMP_W-1:0] amp_final_reg;

  always @(posedge clk) begin
    if (stage_reg[11]) begin
      amp_final_reg <= amp_held ? amp_reg : amp_next_reg;
    end
  end

  // Lock compares the metric with 1/2 (on) and 1/4 (off) of the amplitude,
  // M in 2^-4 LSB against A in 2^-2 LSB
  localparam LOCK_W = METRIC_W + 1;

  wire signed [LOCK_W-1:0] metric_wide = {metric_next_reg[METRIC_W-1], metric_next_reg};
  wire signed [LOCK_W-1:0] lock_on_level = $signed(
      {{(LOCK_W - AMP_W - 1) {1'b0}}, amp_final_reg, 1'b0}
  );
  wire signed [LOCK_W-1:0] lock_off_level = $signed({{(LOCK_W - AMP_W) {1'b0}}, amp_final_reg});
  wire lock_next = lock_reg ? !(metric_wide < lock_off_level) : (metric_wide > lock_on_level);

  reg lock_next_reg;

  // Output flags are reset so that they are known before the first symbol
  always @(posedge clk) begin
    if (!rst_n) begin
      lock_next_reg <= 1'b0;
    end else if (stage_reg[12]) begin
      lock_next_reg <= lock_next;
    end
  end

  // ==========================================================================
  // Stage 13: logarithms of the amplitude and the EVM
  // ==========================================================================
  localparam LOG_W = 12;
  localparam MANT_W = 6;
  localparam LOG_FRAC = 7;

  wire    [15:0] amp_int = amp_final_reg[AMP_W-1:AMP_FRAC];
  wire    [31:0] evm_int = evm_next_reg;
  reg     [ 4:0] amp_msb;
  reg     [ 4:0] evm_msb;
  integer        msb_bit;
  integer        lsb_bit;

  always @(*) begin
    amp_msb = 5'd0;
    for (msb_bit = 1; msb_bit < 16; msb_bit = msb_bit + 1) begin
      if (amp_int[msb_bit]) begin
        amp_msb = msb_bit[4:0];
      end
    end
  end

  always @(*) begin
    evm_msb = 5'd0;
    for (lsb_bit = 1; lsb_bit < 32; lsb_bit = lsb_bit + 1) begin
      if (evm_int[lsb_bit]) begin
        evm_msb = lsb_bit[4:0];
      end
    end
  end

  // Only the six bits below the leading one are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [31:0] amp_norm = {amp_int, 16'd0} << (5'd15 - amp_msb[3:0]);
  wire [31:0] evm_norm = evm_int << (5'd31 - evm_msb);
  /* verilator lint_on UNUSEDSIGNAL */
  wire [MANT_W-1:0] amp_mant = amp_norm[30-:MANT_W];
  wire [MANT_W-1:0] evm_mant = evm_norm[30-:MANT_W];
  wire [LOG_FRAC-1:0] amp_frac;
  wire [LOG_FRAC-1:0] evm_frac;

  mtk_pll_log_table u_log_amp (
      .mantissa(amp_mant),
      .fraction(amp_frac)
  );

  mtk_pll_log_table u_log_evm (
      .mantissa(evm_mant),
      .fraction(evm_frac)
  );

  reg [LOG_W-1:0] amp_log_reg;
  reg [LOG_W-1:0] evm_log_reg;
  reg             amp_zero_reg;
  reg             evm_zero_reg;

  always @(posedge clk) begin
    if (stage_reg[12]) begin
      amp_log_reg  <= {amp_msb, amp_frac};
      evm_log_reg  <= {evm_msb, evm_frac};
      amp_zero_reg <= ~|amp_int;
      evm_zero_reg <= ~|evm_int;
    end
  end

  // ==========================================================================
  // Stages 14 and 15: SNR in 0.25 dB units
  // ==========================================================================
  wire signed [LOG_W+1:0] log_ratio = $signed(
      {1'b0, amp_log_reg, 1'b0}
  ) - $signed(
      {2'b00, evm_log_reg}
  );
  reg signed [LOG_W+1:0] log_ratio_reg;

  always @(posedge clk) begin
    if (stage_reg[13]) begin
      log_ratio_reg <= log_ratio;
    end
  end

  wire signed [LOG_W+13:0] snr_product = log_ratio_reg * $signed({1'b0, SNR_SCALE[11:0]});
  wire signed [LOG_W+13:0] snr_scaled = (snr_product + (1 <<< (SNR_SCALE_SHIFT - 1))) >>> SNR_SCALE_SHIFT;
  wire [`MTK_SNR_W-1:0] snr_next = amp_zero_reg ? 8'd0 :
                                   evm_zero_reg ? 8'd255 :
                                   (snr_scaled < 0) ? 8'd0 :
                                   (snr_scaled > 255) ? 8'd255 :
                                   snr_scaled[7:0];
  reg [`MTK_SNR_W-1:0] snr_reg;

  always @(posedge clk) begin
    if (stage_reg[14]) begin
      snr_reg <= snr_next;
    end
  end

  // ==========================================================================
  // Write back
  // ==========================================================================
  assign row_wr_data[ROW_PHASE_LSB+:PHASE_W]   = phase_next_reg;
  assign row_wr_data[ROW_INTEG_LSB+:INTEG_W]   = integ_next_reg;
  assign row_wr_data[ROW_AMP_LSB+:AMP_W]       = amp_final_reg;
  assign row_wr_data[ROW_MAG_LSB+:MAG_W]       = mag_next_reg;
  assign row_wr_data[ROW_METRIC_LSB+:METRIC_W] = metric_next_reg;
  assign row_wr_data[ROW_LOCK_BIT]             = lock_next_reg;
  assign row_wr_data[ROW_EVM_LSB+:EVM_W]       = evm_next_reg;
  assign row_wr_data[ROW_COUNT_LSB+:COUNT_W]   = count_next_reg;
  assign row_wr_data[ROW_SLIP_LSB+:SLIP_W]     = slip_ref_next;
  assign row_wr_data[ROW_TURN_RE_LSB+:TURN_W]  = turn_re_next_reg;
  assign row_wr_data[ROW_TURN_IM_LSB+:TURN_W]  = turn_im_next_reg;
  assign row_wr_data[ROW_REF_LSB+:REF_W]       = held ? ref_reg : ref_next_reg;
  assign row_wr_data[ROW_HOLD_BIT]             = outlier_reg;
  assign row_wr_data[ROW_GEN_LSB+:`MTK_GEN_W]  = tag_reg[`MTK_TAG_GEN];

  // ==========================================================================
  // Outputs, held from stage 15 until the next symbol
  // ==========================================================================
  assign m_valid                               = stage_reg[LATENCY-1];
  assign m_tag                                 = tag_reg;
  assign m_side                                = side_reg;
  assign m_bit                                 = bit_reg;
  assign m_soft                                = soft_reg;
  assign m_lock                                = lock_next_reg;
  assign m_slip                                = slip_reg;
  assign m_snr                                 = snr_reg;
  assign m_freq                                = freq_reg;

endmodule
