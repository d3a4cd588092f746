// ============================================================================
// mtk_agc.v : AGC, impulse blanker and clip detector
// ============================================================================
`include "mtk_defs.vh"

module mtk_agc #(
    parameter NUM_CHANNELS = 128,
    parameter TAG_W        = `MTK_TAG_W
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    input  wire [      TAG_W-1:0] s_tag,
    input  wire [  `MTK_IN_W-1:0] s_i,
    input  wire [  `MTK_IN_W-1:0] s_q,
    output wire                   m_valid,
    output wire [      TAG_W-1:0] m_tag,
    output wire [`MTK_SIDE_W-1:0] m_side,
    output wire [ `MTK_AGC_W-1:0] m_i,
    output wire [ `MTK_AGC_W-1:0] m_q
);

  // ==========================================================================
  // Word lengths and constants
  // ==========================================================================
  localparam ADDR_W = (NUM_CHANNELS > 1) ? $clog2(NUM_CHANNELS) : 1;
  localparam IN_W = `MTK_IN_W;
  localparam OUT_W = `MTK_AGC_W;
  localparam PROD_W = 2 * IN_W;
  localparam SQUARE_W = 2 * IN_W;
  localparam POWER_W = 32;
  localparam POWER_FRAC = 8;
  localparam MSB_W = 5;
  localparam MANT_W = 3;
  localparam GAIN_W = IN_W;
  localparam SHIFT_W = 4;
  localparam GAIN_FRAC = 2;
  localparam CODE_W = `MTK_RSSI_W;

  localparam BLANK_SHIFT = 4;
  localparam BLANK_HOLD = 2;
  localparam HOLD_W = 2;
  localparam FAST_SHIFT = 3;
  localparam SLOW_SHIFT = 8;
  localparam DROP_SHIFT = 4;
  localparam RUN_W = 3;
  localparam RUN_SHIFT = 3;
  localparam SUM_W = 23;
  localparam [POWER_W-1:0] POWER_FLOOR = 32'd1024;

  localparam signed [PROD_W-1:0] OUT_MAX = 24'sd2047;
  localparam signed [PROD_W-1:0] OUT_MIN = -24'sd2047;
  localparam signed [IN_W-1:0] FULL_POS = 12'sd2047;
  localparam signed [IN_W-1:0] FULL_NEG = -12'sd2048;

  // Row of the agc bank
  localparam ROW_POWER_LSB = 0;
  localparam ROW_SUM_LSB = ROW_POWER_LSB + POWER_W;
  localparam ROW_RUN_LSB = ROW_SUM_LSB + SUM_W;
  localparam ROW_HOLD_LSB = ROW_RUN_LSB + RUN_W;
  localparam ROW_STRETCH = ROW_HOLD_LSB + HOLD_W;
  localparam ROW_W = ROW_STRETCH + 1;

  // ==========================================================================
  // Slot pipeline, one-hot by cycle after s_valid
  // ==========================================================================
  reg [7:1] pipe_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      pipe_reg <= 7'd0;
    end else begin
      pipe_reg <= {pipe_reg[6:1], s_valid};
    end
  end

  reg m_valid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg <= 1'b0;
    end else begin
      m_valid_reg <= pipe_reg[7];
    end
  end

  // ==========================================================================
  // Input capture and clip detection
  // ==========================================================================
  reg [TAG_W-1:0] tag_reg;
  reg [IN_W-1:0] i_reg;
  reg [IN_W-1:0] q_reg;
  reg clip_reg;

  wire clip_in = (s_i == FULL_POS) || (s_i == FULL_NEG) || (s_q == FULL_POS) || (s_q == FULL_NEG);

  always @(posedge clk) begin
    if (s_valid) begin
      tag_reg  <= s_tag;
      i_reg    <= s_i;
      q_reg    <= s_q;
      clip_reg <= clip_in;
    end
  end

  wire [ADDR_W-1:0] channel = tag_reg[ADDR_W-1:0];
  wire              clear = tag_reg[`MTK_TAG_CLR];
  wire              freeze = tag_reg[`MTK_TAG_TRACK] && !tag_reg[`MTK_TAG_REACQ] && !clear;

  // ==========================================================================
  // Context bank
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
      .wr_en  (pipe_reg[6]),
      .wr_addr(channel),
      .wr_data(row_next)
  );

  // Row fields, reset values on a clear. While STRETCH is set, RUN and SUM
  // count the blanked stretch instead of the low beats.
  reg [POWER_W-1:0] power_reg;
  reg [  SUM_W-1:0] sum_reg;
  reg [  RUN_W-1:0] run_reg;
  reg [ HOLD_W-1:0] hold_reg;
  reg               stretch_reg;

  always @(posedge clk) begin
    if (pipe_reg[1]) begin
      if (clear) begin
        power_reg   <= {POWER_W{1'b0}};
        sum_reg     <= {SUM_W{1'b0}};
        run_reg     <= {RUN_W{1'b0}};
        hold_reg    <= {HOLD_W{1'b0}};
        stretch_reg <= 1'b0;
      end else begin
        power_reg   <= rd_data[ROW_POWER_LSB+:POWER_W];
        sum_reg     <= rd_data[ROW_SUM_LSB+:SUM_W];
        run_reg     <= rd_data[ROW_RUN_LSB+:RUN_W];
        hold_reg    <= rd_data[ROW_HOLD_LSB+:HOLD_W];
        stretch_reg <= rd_data[ROW_STRETCH];
      end
    end
  end

  // ==========================================================================
  // Shared multiplier: I^2, Q^2, then I and Q times the gain
  // ==========================================================================
  reg  [GAIN_W-1:0] gain_reg;
  wire [  IN_W-1:0] mult_a = s_valid ? s_i : (pipe_reg[1] || pipe_reg[5]) ? q_reg : i_reg;
  wire [GAIN_W-1:0] mult_b = s_valid ? s_i : pipe_reg[1] ? q_reg : gain_reg;
  wire [PROD_W-1:0] mult_p;

  mtk_mult #(
      .A_W(IN_W),
      .B_W(GAIN_W)
  ) u_mult (
      .clk(clk),
      .a  (mult_a),
      .b  (mult_b),
      .p  (mult_p)
  );

  // ==========================================================================
  // Leading one of the power estimate
  // ==========================================================================
  reg [MSB_W-1:0] msb;
  reg [MANT_W-1:0] mant;
  // Only the bits below the leading one are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POWER_W-1:0] power_norm = power_reg << (POWER_W - 1 - msb);
  /* verilator lint_on UNUSEDSIGNAL */
  integer bit_index;

  always @(*) begin
    msb = {MSB_W{1'b0}};
    for (bit_index = 0; bit_index < POWER_W; bit_index = bit_index + 1) begin
      if (power_reg[bit_index]) begin
        msb = bit_index[MSB_W-1:0];
      end
    end
    mant = power_norm[POWER_W-2-:MANT_W];
  end

  reg [MSB_W-1:0] msb_reg;
  reg [MANT_W-1:0] mant_reg;
  reg [SQUARE_W-1:0] square_reg;

  always @(posedge clk) begin
    if (pipe_reg[2]) begin
      msb_reg    <= msb;
      mant_reg   <= mant;
      square_reg <= mult_p;
    end
  end

  // ==========================================================================
  // Gain table and gain code
  // ==========================================================================
  // Gain mantissa 362.04 / sqrt(m) with two fraction bits, m at the centre of
  // its bin in [1, 4), so that a component leaves with rms 256.
  reg [GAIN_W-1:0] gain_mant;
  wire gain_floor = (msb_reg < POWER_FRAC);
  wire [MSB_W-1:0] exponent = gain_floor ? {MSB_W{1'b0}} : msb_reg - POWER_FRAC[MSB_W-1:0];
  wire [SHIFT_W-1:0] gain_shift = exponent[MSB_W-1:1] + GAIN_FRAC[SHIFT_W-1:0];
  wire [MANT_W-1:0] gain_bin = gain_floor ? {MANT_W{1'b0}} : mant_reg;
  wire [MANT_W:0] gain_index = {exponent[0], gain_bin};

  always @(*) begin
    case (gain_index)
      4'd0:    gain_mant = 12'd1405;
      4'd1:    gain_mant = 12'd1329;
      4'd2:    gain_mant = 12'd1264;
      4'd3:    gain_mant = 12'd1208;
      4'd4:    gain_mant = 12'd1159;
      4'd5:    gain_mant = 12'd1115;
      4'd6:    gain_mant = 12'd1076;
      4'd7:    gain_mant = 12'd1040;
      4'd8:    gain_mant = 12'd993;
      4'd9:    gain_mant = 12'd940;
      4'd10:   gain_mant = 12'd894;
      4'd11:   gain_mant = 12'd854;
      4'd12:   gain_mant = 12'd819;
      4'd13:   gain_mant = 12'd788;
      4'd14:   gain_mant = 12'd761;
      default: gain_mant = 12'd736;
    endcase
  end

  reg [ SHIFT_W-1:0] shift_reg;
  reg [  CODE_W-1:0] code_reg;
  reg [SQUARE_W-1:0] inst_power_reg;

  always @(posedge clk) begin
    if (pipe_reg[3]) begin
      gain_reg                <= gain_mant;
      shift_reg               <= gain_shift;
      code_reg[`MTK_GAIN_EXP] <= exponent;
      code_reg[`MTK_GAIN_BIN] <= gain_bin;
      inst_power_reg          <= square_reg + mult_p;
    end
  end

  // ==========================================================================
  // Blanking and power update
  // ==========================================================================
  wire [POWER_W-1:0] power_ref = (power_reg < POWER_FLOOR) ? POWER_FLOOR : power_reg;
  wire [POWER_W+BLANK_SHIFT-1:0] inst_over = {
    {POWER_W - SQUARE_W{1'b0}}, inst_power_reg, {BLANK_SHIFT{1'b0}}
  };
  wire over = inst_over > {{BLANK_SHIFT{1'b0}}, power_ref};
  wire [POWER_W-1:0] inst_fixed = {inst_power_reg, {POWER_FRAC{1'b0}}};
  wire [POWER_W+DROP_SHIFT-1:0] inst_drop = {inst_fixed, {DROP_SHIFT{1'b0}}};
  wire low = inst_drop < {{DROP_SHIFT{1'b0}}, power_reg};
  wire attack = inst_fixed > power_reg;
  wire [POWER_W-1:0] rise = (inst_fixed - power_reg) >> FAST_SHIFT;
  wire [POWER_W-1:0] fall = (power_reg - inst_fixed) >> SLOW_SHIFT;

  // Stretch of blanked beats
  wire holding = (hold_reg != {HOLD_W{1'b0}});
  wire blank = over || holding;
  wire stretch_full = stretch_reg && (run_reg == {RUN_W{1'b1}});
  wire stretch_load = over && !freeze && stretch_full;

  reg [HOLD_W-1:0] hold_next;

  always @(*) begin
    if (stretch_load) begin
      hold_next = {HOLD_W{1'b0}};
    end else if (over) begin
      hold_next = BLANK_HOLD[HOLD_W-1:0];
    end else if (holding) begin
      hold_next = hold_reg - 1'b1;
    end else begin
      hold_next = {HOLD_W{1'b0}};
    end
  end

  // Comparisons and differences are registered at pipe_reg[4], the stepped
  // power and the run sum at pipe_reg[5], and the update is chosen in the
  // cycle after, in which the bank write takes it. The 32-bit sum and the
  // select together do not fit one cycle ahead of the write buffer.
  reg               blank_reg;
  reg               load_reg;
  reg [ HOLD_W-1:0] hold_next_reg;
  reg               stretch_next_reg;
  reg               attack_reg;
  reg               low_reg;
  reg [POWER_W-1:0] step_reg;
  reg               step_carry_reg;

  always @(posedge clk) begin
    if (pipe_reg[4]) begin
      blank_reg        <= blank;
      load_reg         <= stretch_load;
      hold_next_reg    <= hold_next;
      stretch_next_reg <= blank && !freeze && !stretch_load;
      attack_reg       <= attack;
      low_reg          <= low;
      step_reg         <= attack ? rise : ~fall;
      step_carry_reg   <= !attack;
    end
  end

  // RUN and SUM go on when the beat is of the same kind as the run they
  // hold, a blanked beat in a stretch or an unblanked one in a low run.
  // A stretch keeps its beats less one in RUN, and sums x / 8 so that its
  // first eight beats fit SUM.
  wire continued = (stretch_reg == blank_reg);
  wire [SUM_W-1:0] sum_base = continued ? sum_reg : {SUM_W{1'b0}};
  wire [RUN_W-1:0] run_base = continued ? run_reg : {RUN_W{1'b0}};

  // x = 2^23 (I = Q = -2048) is taken as 2^23 - 1 in a stretch, because
  // eight full-scale beats would otherwise sum to 2^23 and wrap SUM to zero.
  wire [SQUARE_W-1:0] stretch_power = inst_power_reg[SQUARE_W-1] ?
      {1'b0, {SQUARE_W - 1{1'b1}}} : inst_power_reg;
  wire [SQUARE_W-1:0] run_addend = blank_reg ? stretch_power >> RUN_SHIFT : inst_power_reg;

  // Rise or fall, the fall as its two's complement, and the run sum
  reg [POWER_W-1:0] power_stepped_reg;
  reg [SUM_W:0] run_total_reg;

  always @(posedge clk) begin
    if (pipe_reg[5]) begin
      power_stepped_reg <= power_reg + step_reg + {{(POWER_W - 1) {1'b0}}, step_carry_reg};
      run_total_reg     <= {1'b0, sum_base} + {{SUM_W - SQUARE_W + 1{1'b0}}, run_addend};
    end
  end

  wire run_full = continued && (run_reg == {RUN_W{1'b1}});
  wire [POWER_W-1:0] run_mean = {
    {POWER_W - SUM_W - POWER_FRAC + RUN_W - 1{1'b0}}, run_total_reg, {POWER_FRAC - RUN_W{1'b0}}
  };
  wire [POWER_W-1:0] stretch_mean = {
    {POWER_W - SUM_W - POWER_FRAC{1'b0}}, sum_reg, {POWER_FRAC{1'b0}}
  };

  reg [POWER_W-1:0] power_next;
  reg [SUM_W-1:0] sum_next;
  reg [RUN_W-1:0] run_next;

  always @(*) begin
    power_next = power_reg;
    sum_next   = {SUM_W{1'b0}};
    run_next   = {RUN_W{1'b0}};
    if (!freeze) begin
      if (blank_reg) begin
        if (load_reg) begin
          power_next = stretch_mean;
        end else if (run_full) begin
          sum_next = sum_reg;
          run_next = run_reg;
        end else begin
          sum_next = run_total_reg[SUM_W-1:0];
          run_next = stretch_reg ? run_reg + 1'b1 : {RUN_W{1'b0}};
        end
      end else if (attack_reg) begin
        power_next = power_stepped_reg;
      end else if (low_reg && run_full) begin
        power_next = run_mean;
      end else begin
        power_next = power_stepped_reg;
        if (low_reg) begin
          sum_next = run_total_reg[SUM_W-1:0];
          run_next = run_base + 1'b1;
        end
      end
    end
  end

  always @(*) begin
    row_next                         = {ROW_W{1'b0}};
    row_next[ROW_POWER_LSB+:POWER_W] = power_next;
    row_next[ROW_SUM_LSB+:SUM_W]     = sum_next;
    row_next[ROW_RUN_LSB+:RUN_W]     = run_next;
    row_next[ROW_HOLD_LSB+:HOLD_W]   = hold_next_reg;
    row_next[ROW_STRETCH]            = stretch_next_reg;
  end

  // ==========================================================================
  // Scaling, rounding and saturation
  // ==========================================================================
  // Rounding by half an LSB is split into a shift by one bit less, an
  // increment and the last shift. The saturation bounds depend only on the
  // shift and are registered ahead, so they are compared with the product
  // itself in parallel with the shift.
  localparam LIMIT_W = PROD_W + 2;

  wire signed [LIMIT_W-1:0] unit = $signed({{LIMIT_W - 1{1'b0}}, 1'b1} << shift_reg);
  wire signed [LIMIT_W-1:0] half_unit = unit >>> 1;
  wire signed [LIMIT_W-1:0] high_limit = (unit <<< (OUT_W - 1)) - half_unit;
  wire signed [LIMIT_W-1:0] low_limit = unit - (unit <<< (OUT_W - 1)) - half_unit;

  reg [SHIFT_W-1:0] shift_less_reg;
  reg signed [LIMIT_W-1:0] high_limit_reg;
  reg signed [LIMIT_W-1:0] low_limit_reg;

  always @(posedge clk) begin
    if (pipe_reg[4]) begin
      shift_less_reg <= shift_reg - 1'b1;
      high_limit_reg <= high_limit;
      low_limit_reg  <= low_limit;
    end
  end

  wire signed [PROD_W-1:0] product = mult_p;
  wire signed [LIMIT_W-1:0] product_wide = {{(LIMIT_W - PROD_W) {product[PROD_W-1]}}, product};
  // Only the bits that reach the output are used
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] halved = product >>> shift_less_reg;
  wire [OUT_W:0] rounded = halved[OUT_W:0] + 1'b1;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [OUT_W-1:0] saturated = (product_wide >= high_limit_reg) ? OUT_MAX[OUT_W-1:0] :
                               (product_wide < low_limit_reg) ? OUT_MIN[OUT_W-1:0] :
                               rounded[OUT_W:1];
  wire [OUT_W-1:0] sample = blank_reg ? {OUT_W{1'b0}} : saturated;

  reg [OUT_W-1:0] i_out_reg;
  reg [OUT_W-1:0] q_out_reg;
  reg [`MTK_SIDE_W-1:0] side_reg;

  always @(posedge clk) begin
    if (pipe_reg[6]) begin
      i_out_reg <= sample;
    end
  end

  always @(posedge clk) begin
    if (pipe_reg[7]) begin
      q_out_reg                <= sample;
      side_reg                 <= {`MTK_SIDE_W{1'b0}};
      side_reg[`MTK_SIDE_RSSI] <= code_reg;
      side_reg[`MTK_SIDE_CLIP] <= clip_reg;
    end
  end

  assign m_valid = m_valid_reg;
  assign m_tag   = tag_reg;
  assign m_side  = side_reg;
  assign m_i     = i_out_reg;
  assign m_q     = q_out_reg;

endmodule
