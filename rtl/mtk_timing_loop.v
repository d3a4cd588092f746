// ============================================================================
// mtk_timing_loop.v : band-edge FLL error and timing recovery loop
// ============================================================================
`include "mtk_defs.vh"

module mtk_timing_loop #(
    parameter PHASE_W = 24,
    parameter INT_W   = 24,
    parameter POWER_W = 24
) (
    input  wire                      clk,
    // The slot sequence is shared, and each block uses only its own cycles
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [              16:0] stage,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                      tracking,
    input  wire [   `MTK_RATE_W-1:0] rate,
    input  wire                      proportional_hold,
    input  wire                      integral_hold,
    input  wire [   `MTK_FILT_W-1:0] narrow_a_i,
    input  wire [   `MTK_FILT_W-1:0] narrow_a_q,
    input  wire [   `MTK_FILT_W-1:0] narrow_b_i,
    input  wire [   `MTK_FILT_W-1:0] narrow_b_q,
    input  wire [       PHASE_W-1:0] phase,
    input  wire [         INT_W-1:0] integrator,
    input  wire [       POWER_W-1:0] power,
    output wire [`MTK_FLL_ERR_W-1:0] fll_correction,
    output wire [       PHASE_W-1:0] phase_next,
    output wire                      wrap_next,
    output wire [         INT_W-1:0] integrator_next,
    output wire [       POWER_W-1:0] power_next
);

  // ==========================================================================
  // Widths and loop constants
  // ==========================================================================
  localparam X_W = `MTK_FILT_W;
  localparam PROD_W = 2 * X_W;
  localparam SUM_W = PROD_W + 2;
  localparam FLL_W = `MTK_FLL_ERR_W;
  localparam FLL_SAT_W = 12;
  localparam NORM_W = 16;
  localparam TRIG_W = 12;
  localparam ERR_W = 16;
  localparam SHIFT_W = 5;

  // Wide sums are split into a low half with its carry and a high half in
  // the next cycle, because the full carry chains miss the clock.
  localparam HALF_W = 16;
  localparam HIGH_W = PROD_W - HALF_W;

  // Error scaling, as right shifts of 4 Im(A conj(B)), narrow pair
  localparam FLL_SCALE = 13;
  localparam FLL_GAIN_ACQ = 3;
  localparam FLL_SPLIT = 13;
  localparam FLL_HIGH_W = PROD_W + 1 - FLL_SPLIT;

  // Power average: P / 256, attack 1/4, decay 1/32
  localparam POWER_DROP = 8;
  localparam POWER_ATTACK = 2;
  localparam POWER_DECAY = 5;

  // Normalised terms keep NORM_SPAN bits below the average's leading one
  localparam NORM_SPAN = 4;

  // Rotation: quarter-cycle offset, 2^-8 cycle steps
  localparam ERR_SHIFT = 12;

  // Proportional and integral gains as left shifts of the error
  localparam KP_ACQ = 7;
  localparam KP_TRACK = 3;
  localparam KI_ACQ = 2;
  localparam KI_TRACK = 0;
  localparam INT_FRAC = 8;
  localparam KP_W = ERR_W + KP_ACQ + 1;
  localparam NCO_W = PHASE_W + 2;

  // ==========================================================================
  // Shared multipliers
  // ==========================================================================
  // Issue 1 to 3: narrow pair powers and cross product. Issue 4: FLL error.
  // Issue 8: rotation of the symbol-rate line.
  reg [X_W-1:0] mult0_a;
  reg [X_W-1:0] mult0_b;
  reg [X_W-1:0] mult1_a;
  reg [X_W-1:0] mult1_b;
  wire [PROD_W-1:0] mult0_p;
  wire [PROD_W-1:0] mult1_p;

  reg signed [NORM_W-1:0] x_norm_reg;
  reg signed [NORM_W-1:0] y_norm_reg;
  reg signed [TRIG_W-1:0] cos_reg;
  reg signed [TRIG_W-1:0] sin_reg;

  always @(*) begin
    mult0_a = narrow_a_i;
    mult0_b = narrow_a_i;
    mult1_a = narrow_b_i;
    mult1_b = narrow_b_i;
    if (stage[2]) begin
      mult0_a = narrow_a_q;
      mult0_b = narrow_a_q;
      mult1_a = narrow_b_q;
      mult1_b = narrow_b_q;
    end else if (stage[3]) begin
      mult0_a = narrow_a_i;
      mult0_b = narrow_b_i;
      mult1_a = narrow_a_q;
      mult1_b = narrow_b_q;
    end else if (stage[4]) begin
      mult0_a = narrow_a_q;
      mult0_b = narrow_b_i;
      mult1_a = narrow_a_i;
      mult1_b = narrow_b_q;
    end else if (stage[8]) begin
      mult0_a = y_norm_reg;
      mult0_b = {{(X_W - TRIG_W) {cos_reg[TRIG_W-1]}}, cos_reg};
      mult1_a = x_norm_reg;
      mult1_b = {{(X_W - TRIG_W) {sin_reg[TRIG_W-1]}}, sin_reg};
    end
  end

  mtk_mult #(
      .A_W(X_W),
      .B_W(X_W)
  ) u_mult0 (
      .clk(clk),
      .a  (mult0_a),
      .b  (mult0_b),
      .p  (mult0_p)
  );

  mtk_mult #(
      .A_W(X_W),
      .B_W(X_W)
  ) u_mult1 (
      .clk(clk),
      .a  (mult1_a),
      .b  (mult1_b),
      .p  (mult1_p)
  );

  // ==========================================================================
  // Powers and cross product of the narrow pair
  // ==========================================================================
  // X = Ai^2 + Aq^2 - Bi^2 - Bq^2 and P, the sum of the four squares, take
  // their low halves in cycle 4 and their high halves in cycle 5. The cross
  // product Y = 2 (Ai Bi + Aq Bq) follows a cycle later. The squares are
  // never negative, so their high halves are unsigned.
  localparam LOW_SUM_W = HALF_W + 3;
  localparam HIGH_SUM_W = HIGH_W + 2;

  reg [PROD_W-1:0] square_a_reg;
  reg [PROD_W-1:0] square_b_reg;
  reg [HIGH_W-1:0] square_aq_high_reg;
  reg [HIGH_W-1:0] square_bq_high_reg;
  reg [HALF_W-1:0] diff_low_reg;
  reg [2:0] diff_carry_reg;
  reg [HALF_W-POWER_DROP-1:0] total_low_reg;
  reg [1:0] total_carry_reg;
  reg [HALF_W-1:0] cross_low_reg;
  reg cross_carry_reg;
  reg [HIGH_W-1:0] cross_high0_reg;
  reg [HIGH_W-1:0] cross_high1_reg;
  reg signed [SUM_W-1:0] diff_reg;
  reg signed [SUM_W-1:0] cross_reg;
  reg [SUM_W-POWER_DROP-1:0] total_reg;

  wire signed [LOW_SUM_W-1:0] diff_low = $signed(
      {3'b000, square_a_reg[HALF_W-1:0]}
  ) + $signed(
      {3'b000, mult0_p[HALF_W-1:0]}
  ) - $signed(
      {3'b000, square_b_reg[HALF_W-1:0]}
  ) - $signed(
      {3'b000, mult1_p[HALF_W-1:0]}
  );
  // The average keeps P / 256
  /* verilator lint_off UNUSEDSIGNAL */
  wire [HALF_W+1:0] total_low = {2'b00, square_a_reg[HALF_W-1:0]} + {2'b00, mult0_p[HALF_W-1:0]} +
      {2'b00, square_b_reg[HALF_W-1:0]} + {2'b00, mult1_p[HALF_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [HALF_W:0] cross_low = {1'b0, mult0_p[HALF_W-1:0]} + {1'b0, mult1_p[HALF_W-1:0]};

  wire signed [HIGH_SUM_W-1:0] diff_high = $signed(
      {2'b00, square_a_reg[PROD_W-1:HALF_W]}
  ) + $signed(
      {2'b00, square_aq_high_reg}
  ) - $signed(
      {2'b00, square_b_reg[PROD_W-1:HALF_W]}
  ) - $signed(
      {2'b00, square_bq_high_reg}
  ) + $signed(
      {{(HIGH_SUM_W - 3) {diff_carry_reg[2]}}, diff_carry_reg}
  );
  wire [HIGH_SUM_W-1:0] total_high = {2'b00, square_a_reg[PROD_W-1:HALF_W]} +
      {2'b00, square_aq_high_reg} + {2'b00, square_b_reg[PROD_W-1:HALF_W]} +
      {2'b00, square_bq_high_reg} + {{(HIGH_SUM_W - 2) {1'b0}}, total_carry_reg};
  // Y needs one bit less than the sum of its halves
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [HIGH_SUM_W-1:0] cross_high = $signed(
      {{2{cross_high0_reg[HIGH_W-1]}}, cross_high0_reg}
  ) + $signed(
      {{2{cross_high1_reg[HIGH_W-1]}}, cross_high1_reg}
  ) + $signed(
      {{(HIGH_SUM_W - 1) {1'b0}}, cross_carry_reg}
  );
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (stage[3]) begin
      square_a_reg <= mult0_p;
      square_b_reg <= mult1_p;
    end
    if (stage[4]) begin
      square_aq_high_reg <= mult0_p[PROD_W-1:HALF_W];
      square_bq_high_reg <= mult1_p[PROD_W-1:HALF_W];
      diff_low_reg       <= diff_low[HALF_W-1:0];
      diff_carry_reg     <= diff_low[HALF_W+2:HALF_W];
      total_low_reg      <= total_low[HALF_W-1:POWER_DROP];
      total_carry_reg    <= total_low[HALF_W+1:HALF_W];
    end
    if (stage[5]) begin
      diff_reg        <= {diff_high, diff_low_reg};
      total_reg       <= {total_high, total_low_reg};
      cross_low_reg   <= cross_low[HALF_W-1:0];
      cross_carry_reg <= cross_low[HALF_W];
      cross_high0_reg <= mult0_p[PROD_W-1:HALF_W];
      cross_high1_reg <= mult1_p[PROD_W-1:HALF_W];
    end
    if (stage[6]) begin
      cross_reg <= {cross_high[HIGH_SUM_W-2:0], cross_low_reg, 1'b0};
    end
  end

  // ==========================================================================
  // FLL correction
  // ==========================================================================
  // The correction saturates to 12 bits. The history entries are wider only
  // to carry the carrier estimate.
  // The factor 4 of the error is folded into the shift, and so is the
  // decimation, which keeps the loop bandwidth in symbols the same at
  // every rate. The shift is at least FLL_SPLIT + 1, so the low bits of the
  // difference only pass on their carry, and the rounding half goes into
  // the high half.
  reg [SHIFT_W-1:0] fll_drop_reg;
  reg [2:0] fll_half_reg;
  reg [SHIFT_W-1:0] rate_shift;
  wire [SHIFT_W-1:0] fll_drop = FLL_SCALE[SHIFT_W-1:0] + FLL_GAIN_ACQ[SHIFT_W-1:0] + rate_shift -
      5'd2 - FLL_SPLIT[SHIFT_W-1:0];

  always @(*) begin
    case (rate)
      `MTK_RATE_4K8: rate_shift = 5'd1;
      `MTK_RATE_2K4: rate_shift = 5'd2;
      default:       rate_shift = 5'd0;
    endcase
  end

  always @(posedge clk) begin
    if (stage[1]) begin
      fll_drop_reg <= fll_drop;
      fll_half_reg <= 3'd1 << (fll_drop - 5'd1);
    end
  end

  reg fll_carry_reg;
  reg [PROD_W-FLL_SPLIT-1:0] fll_high0_reg;
  reg [PROD_W-FLL_SPLIT-1:0] fll_high1_reg;
  reg signed [FLL_HIGH_W-1:0] fll_rounded_reg;
  reg [FLL_W-1:0] fll_correction_reg;

  wire [FLL_SPLIT:0] fll_low = {1'b0, mult0_p[FLL_SPLIT-1:0]} + {1'b0, ~mult1_p[FLL_SPLIT-1:0]} +
      {{FLL_SPLIT{1'b0}}, 1'b1};
  wire signed [FLL_HIGH_W-1:0] fll_rounded = {fll_high0_reg[PROD_W-FLL_SPLIT-1], fll_high0_reg} +
      ~{fll_high1_reg[PROD_W-FLL_SPLIT-1], fll_high1_reg} +
      {{(FLL_HIGH_W - 1) {1'b0}}, fll_carry_reg} + {{(FLL_HIGH_W - 3) {1'b0}}, fll_half_reg};
  wire signed [FLL_HIGH_W-1:0] fll_scaled = fll_rounded_reg >>> fll_drop_reg;

  always @(posedge clk) begin
    if (stage[6]) begin
      fll_carry_reg <= fll_low[FLL_SPLIT];
      fll_high0_reg <= mult0_p[PROD_W-1:FLL_SPLIT];
      fll_high1_reg <= mult1_p[PROD_W-1:FLL_SPLIT];
    end
    if (stage[7]) begin
      fll_rounded_reg <= fll_rounded;
    end
    if (stage[8]) begin
      if (fll_scaled > $signed(
              {{(FLL_HIGH_W - FLL_SAT_W + 1) {1'b0}}, {(FLL_SAT_W - 1) {1'b1}}}
          )) begin
        fll_correction_reg <= {{(FLL_W - FLL_SAT_W + 1) {1'b0}}, {(FLL_SAT_W - 1) {1'b1}}};
      end else if (fll_scaled < $signed(
              {{(FLL_HIGH_W - FLL_SAT_W + 1) {1'b1}}, {(FLL_SAT_W - 1) {1'b0}}}
          )) begin
        fll_correction_reg <= {{(FLL_W - FLL_SAT_W + 1) {1'b1}}, {(FLL_SAT_W - 1) {1'b0}}};
      end else begin
        fll_correction_reg <= {
          {(FLL_W - FLL_SAT_W) {fll_scaled[FLL_SAT_W-1]}}, fll_scaled[FLL_SAT_W-1:0]
        };
      end
    end
  end

  assign fll_correction = fll_correction_reg;

  // ==========================================================================
  // Level normalisation
  // ==========================================================================
  reg [SHIFT_W-1:0] leading;
  integer bit_index;

  always @(*) begin
    leading = {SHIFT_W{1'b0}};
    for (bit_index = 0; bit_index < POWER_W; bit_index = bit_index + 1) begin
      if (power[bit_index]) begin
        leading = bit_index[SHIFT_W-1:0];
      end
    end
  end

  reg [SHIFT_W-1:0] norm_shift_reg;

  always @(posedge clk) begin
    if (stage[2]) begin
      norm_shift_reg <= (leading > NORM_SPAN[SHIFT_W-1:0]) ? leading - NORM_SPAN[SHIFT_W-1:0] :
          {SHIFT_W{1'b0}};
    end
  end

  // The range test shifts the unshifted word by NORM_W - 1 more bits, so
  // that it runs beside the shift instead of after it.
  function [NORM_W-1:0] normalise;
    input signed [SUM_W-1:0] value;
    input [SHIFT_W-1:0] shift;
    /* verilator lint_off UNUSEDSIGNAL */
    reg signed [SUM_W-1:0] shifted;
    /* verilator lint_on UNUSEDSIGNAL */
    reg signed [SUM_W-1:0] above;
    begin
      shifted = value >>> shift;
      above   = value >>> ({1'b0, shift} + (NORM_W - 1));
      if (above == {SUM_W{1'b0}} || above == {SUM_W{1'b1}}) begin
        normalise = shifted[NORM_W-1:0];
      end else begin
        normalise = {value[SUM_W-1], {(NORM_W - 1) {!value[SUM_W-1]}}};
      end
    end
  endfunction

  always @(posedge clk) begin
    if (stage[7]) begin
      x_norm_reg <= normalise(diff_reg, norm_shift_reg);
      y_norm_reg <= normalise(cross_reg, norm_shift_reg);
    end
  end

  // ==========================================================================
  // Power average
  // ==========================================================================
  localparam [POWER_W-1:0] POWER_MAX = {POWER_W{1'b1}};

  wire [SUM_W-POWER_DROP-1:0] power_sample_wide = total_reg;
  wire [       POWER_W-1:0] power_sample = (power_sample_wide > {{(SUM_W - POWER_DROP - POWER_W) {1'b0}}, POWER_MAX}) ?
      POWER_MAX : power_sample_wide[POWER_W-1:0];
  wire power_rise = (power_sample > power);
  wire [POWER_W-1:0] power_up = power_sample - power;
  wire [POWER_W-1:0] power_down = power - power_sample;

  // The step is registered before the add, which keeps the clamp, the
  // compare and the subtract out of the add's cycle.
  reg power_rise_reg;
  reg [POWER_W-1:0] power_step_reg;
  reg [POWER_W-1:0] power_next_reg;

  always @(posedge clk) begin
    if (stage[6]) begin
      power_rise_reg <= power_rise;
      power_step_reg <= power_rise ? (power_up >> POWER_ATTACK) : (power_down >> POWER_DECAY);
    end
    if (stage[7]) begin
      power_next_reg <= power_rise_reg ? power + power_step_reg : power - power_step_reg;
    end
  end

  assign power_next = power_next_reg;

  // ==========================================================================
  // Rotation of the line by the NCO phase
  // ==========================================================================
  // The quarter-cycle offset puts the NCO wrap one sample after the symbol
  // centre, which is where the interpolator expects it.
  wire [       7:0] angle = phase[PHASE_W-1:PHASE_W-8] + 8'd64;
  wire [       1:0] quadrant = angle[7:6];
  wire [       6:0] fine = {1'b0, angle[5:0]};
  wire [       6:0] fine_mirror = 7'd64 - fine;
  wire [TRIG_W-1:0] table_cos;
  wire [TRIG_W-1:0] table_sin;

  mtk_timing_sincos u_cos (
      .index(fine),
      .value(table_cos)
  );

  mtk_timing_sincos u_sin (
      .index(fine_mirror),
      .value(table_sin)
  );

  always @(posedge clk) begin
    if (stage[2]) begin
      case (quadrant)
        2'd0: begin
          cos_reg <= table_cos;
          sin_reg <= table_sin;
        end
        2'd1: begin
          cos_reg <= -table_sin;
          sin_reg <= table_cos;
        end
        2'd2: begin
          cos_reg <= -table_cos;
          sin_reg <= -table_sin;
        end
        default: begin
          cos_reg <= table_sin;
          sin_reg <= -table_cos;
        end
      endcase
    end
  end

  // ==========================================================================
  // Timing error
  // ==========================================================================
  // The rotation keeps the magnitude of Xn + jYn, so each product fits 27
  // bits and the error fits ERR_W bits without saturation. Only the borrow
  // of the low ERR_SHIFT bits is kept from the first cycle.
  reg rotated_carry_reg;
  reg [ERR_W-1:0] rotated_high0_reg;
  reg [ERR_W-1:0] rotated_high1_reg;
  reg signed [ERR_W-1:0] proportional_error_reg;
  reg signed [ERR_W-1:0] integral_error_reg;

  wire [ERR_SHIFT:0] rotated_low = {1'b0, mult0_p[ERR_SHIFT-1:0]} +
      {1'b0, ~mult1_p[ERR_SHIFT-1:0]} + {{ERR_SHIFT{1'b0}}, 1'b1};
  wire [ERR_W-1:0] rotated = rotated_high0_reg + ~rotated_high1_reg +
      {{(ERR_W - 1) {1'b0}}, rotated_carry_reg};

  always @(posedge clk) begin
    if (stage[10]) begin
      rotated_carry_reg <= rotated_low[ERR_SHIFT];
      rotated_high0_reg <= mult0_p[ERR_SHIFT+:ERR_W];
      rotated_high1_reg <= mult1_p[ERR_SHIFT+:ERR_W];
    end
    // Proportional and integral paths take separately gated copies
    if (stage[11]) begin
      proportional_error_reg <= proportional_hold ? {ERR_W{1'b0}} : rotated;
      integral_error_reg     <= integral_hold ? {ERR_W{1'b0}} : rotated;
    end
  end

  // ==========================================================================
  // Proportional-integral loop
  // ==========================================================================
  localparam ACC_W = INT_W + 1;

  wire signed [KP_W-1:0] proportional_wide = {
    {(KP_W - ERR_W) {proportional_error_reg[ERR_W-1]}}, proportional_error_reg
  };
  wire signed [ACC_W-1:0] integral_wide = {
    {(ACC_W - ERR_W) {integral_error_reg[ERR_W-1]}}, integral_error_reg
  };
  wire signed [KP_W-1:0] kp_next = tracking ? (proportional_wide <<< KP_TRACK) :
      (proportional_wide <<< KP_ACQ);
  wire signed [ACC_W-1:0] ki_step = tracking ? (integral_wide <<< KI_TRACK) :
      (integral_wide <<< KI_ACQ);
  wire signed [ACC_W-1:0] integrator_sum = {integrator[INT_W-1], integrator} + ki_step;

  reg signed [KP_W-1:0] kp_reg;
  reg [INT_W-1:0] integrator_next_reg;

  always @(posedge clk) begin
    if (stage[12]) begin
      kp_reg <= kp_next;
      if (integrator_sum[ACC_W-1] != integrator_sum[ACC_W-2]) begin
        integrator_next_reg <= integrator_sum[ACC_W-1] ? {1'b1, {(INT_W - 1) {1'b0}}} :
            {1'b0, {(INT_W - 1) {1'b1}}};
      end else begin
        integrator_next_reg <= integrator_sum[INT_W-1:0];
      end
    end
  end

  assign integrator_next = integrator_next_reg;

  // ==========================================================================
  // NCO, a quarter cycle per sample plus the loop output
  // ==========================================================================
  localparam [NCO_W-1:0] QUARTER = 1 << (PHASE_W - 2);

  wire signed [INT_W-1:0] integrator_term = $signed(integrator_next_reg) >>> INT_FRAC;
  wire        [NCO_W-1:0] nco_sum = {2'b00, phase} + QUARTER +
      {{(NCO_W - KP_W) {kp_reg[KP_W-1]}}, kp_reg} +
      {{(NCO_W - INT_W) {integrator_term[INT_W-1]}}, integrator_term};

  reg [PHASE_W-1:0] phase_next_reg;
  reg wrap_next_reg;

  always @(posedge clk) begin
    if (stage[13]) begin
      phase_next_reg <= nco_sum[PHASE_W-1:0];
      wrap_next_reg  <= nco_sum[PHASE_W];
    end
  end

  assign phase_next = phase_next_reg;
  assign wrap_next  = wrap_next_reg;

endmodule
