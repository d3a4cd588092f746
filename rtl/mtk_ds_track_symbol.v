// ============================================================================
// mtk_ds_track_symbol.v : DLL, FLL, floor and abandon rule per symbol
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_track_symbol (
    input  wire                      clk,
    input  wire [              16:0] stage,
    input  wire                      work,
    input  wire                      pulling,
    input  wire                      tracking,
    input  wire                      fresh,
    input  wire [              87:0] sums,
    input  wire [              87:0] sums_half,
    input  wire [              27:0] energy,
    input  wire [              27:0] floor,
    input  wire [              95:0] arms,
    input  wire [               2:0] below,
    input  wire [               4:0] pull,
    input  wire [              11:0] rate,
    input  wire                      was_lock,
    input  wire                      lock,
    input  wire [               9:0] theta,
    input  wire                      rotate,
    input  wire                      fll_resume,
    input  wire [              54:0] fll_state,
    // Lanes and angle engine lent to the pull-in estimate
    input  wire                      lend,
    input  wire [              63:0] lend_a,
    input  wire [              63:0] lend_b,
    output wire [             127:0] lane_p,
    input  wire [              71:0] lend_z,
    input  wire                      lend_norm,
    input  wire                      lend_scale,
    input  wire                      lend_start,
    input  wire                      lend_resume,
    input  wire [              54:0] lend_resume_state,
    input  wire                      lend_step,
    input  wire [               3:0] lend_index,
    output wire [              54:0] engine_state,
    output wire [              25:0] dll_step,
    output wire [              11:0] rate_next,
    output wire [              27:0] floor_next,
    output wire [              95:0] arms_next,
    output wire [               2:0] below_next,
    output wire [               4:0] pull_next,
    output wire                      was_lock_next,
    output wire                      store,
    output wire                      done,
    output wire                      leave,
    output wire [              15:0] prompt_i,
    output wire [              15:0] prompt_q,
    output wire [`MTK_FLL_ERR_W-1:0] fll_entry,
    output wire [    `MTK_SYM_W-1:0] m_i,
    output wire [    `MTK_SYM_W-1:0] m_q
);

  // ==========================================================================
  // Widths, gains and limits
  // ==========================================================================
  localparam SUM_W = 22;
  localparam V_W = 16;
  localparam PROMPT_SHIFT = 6;
  localparam POWER_W = 32;
  localparam ENERGY_W = 28;
  localparam CROSS_W = 36;
  localparam NUM_W = 32;
  localparam RECIP_W = 10;
  localparam SCALED_W = NUM_W + RECIP_W;
  localparam ERR_W = 16;
  localparam NCO_W = 26;
  localparam RATE_W = 12;
  localparam ANGLE_W = 20;
  localparam ENTRY_W = `MTK_FLL_ERR_W;
  localparam SIN_W = 12;
  localparam ROT_SHIFT = 11;
  localparam TRACK_FLOOR_LEAK = 3;
  localparam ARM_LEAK = 2;
  localparam LOW_SHIFT = 2;
  localparam [4:0] NORM_UNIT = 5'd4;
  localparam DLL_PHASE_PULL = 10;
  localparam DLL_PHASE = 8;
  localparam DLL_RATE_PULL = 2;
  localparam DLL_RATE = 5;
  localparam FLL_SHIFT = 16;
  localparam [RATE_W:0] RATE_LIMIT = 13'd1048;
  localparam [2:0] ABANDON_RUN = 3'd4;
  localparam [4:0] PULL_SKIP = 5'd2;
  localparam [4:0] PULL_FULL = 5'd10;
  localparam [4:0] PULL_TIMEOUT = 5'd24;

  localparam CROSS_STAGE = 2;
  localparam POWER_STAGE = 3;
  localparam LATE_STAGE = 4;
  localparam ROTATE_STAGE = 5;
  localparam NORM_STAGE = 5;
  localparam SCALE_STAGE = 6;
  localparam START_STAGE = 7;
  localparam DIV_STAGE = 7;
  localparam LEAD_STAGE = 8;
  localparam ERROR_STAGE = 11;
  localparam LOOP_STAGE = 12;
  localparam RESUME_STAGE = 2;
  localparam [3:0] FLL_RESUME_INDEX = 4'd6;

  // ==========================================================================
  // Correlator words, 16 bits
  // ==========================================================================
  // Low bits of the sums go with the shift
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SUM_W-1:0] prompt_sum_i = sums[0*SUM_W+:SUM_W];
  wire [SUM_W-1:0] prompt_sum_q = sums[1*SUM_W+:SUM_W];
  wire [SUM_W-1:0] first_sum_i = sums[2*SUM_W+:SUM_W];
  wire [SUM_W-1:0] first_sum_q = sums[3*SUM_W+:SUM_W];
  wire [SUM_W-1:0] second_sum_i = prompt_sum_i - first_sum_i;
  wire [SUM_W-1:0] second_sum_q = prompt_sum_q - first_sum_q;
  wire [SUM_W-1:0] early_sum_i = sums_half[0*SUM_W+:SUM_W];
  wire [SUM_W-1:0] early_sum_q = sums_half[1*SUM_W+:SUM_W];
  wire [SUM_W-1:0] late_sum_i = sums_half[2*SUM_W+:SUM_W];
  wire [SUM_W-1:0] late_sum_q = sums_half[3*SUM_W+:SUM_W];
  /* verilator lint_on UNUSEDSIGNAL */

  wire [  V_W-1:0] pv_i = prompt_sum_i[PROMPT_SHIFT+:V_W];
  wire [  V_W-1:0] pv_q = prompt_sum_q[PROMPT_SHIFT+:V_W];
  wire [  V_W-1:0] fv_i = first_sum_i[PROMPT_SHIFT+:V_W];
  wire [  V_W-1:0] fv_q = first_sum_q[PROMPT_SHIFT+:V_W];
  wire [  V_W-1:0] sv_i = second_sum_i[PROMPT_SHIFT+:V_W];
  wire [  V_W-1:0] sv_q = second_sum_q[PROMPT_SHIFT+:V_W];
  wire [  V_W-1:0] ev_i = early_sum_i[PROMPT_SHIFT+:V_W];
  wire [  V_W-1:0] ev_q = early_sum_q[PROMPT_SHIFT+:V_W];
  wire [  V_W-1:0] lv_i = late_sum_i[PROMPT_SHIFT+:V_W];
  wire [  V_W-1:0] lv_q = late_sum_q[PROMPT_SHIFT+:V_W];

  assign prompt_i = pv_i;
  assign prompt_q = pv_q;

  // ==========================================================================
  // Rotation by the pull-in phase
  // ==========================================================================
  // Quarter-wave table, entry k = 2047 sin(2 pi (k + 0.5) / 1024)
  wire [ 9:0] cos_phase = theta + 10'd256;
  wire [ 7:0] sin_addr = theta[8] ? ~theta[7:0] : theta[7:0];
  wire [ 7:0] cos_addr = cos_phase[8] ? ~cos_phase[7:0] : cos_phase[7:0];
  wire [10:0] sin_value;
  wire [10:0] cos_value;

  mtk_sine_table u_sin (
      .addr (sin_addr),
      .value(sin_value)
  );

  mtk_sine_table u_cos (
      .addr (cos_addr),
      .value(cos_value)
  );

  wire [SIN_W-1:0] sin_word = theta[9] ? -{1'b0, sin_value} : {1'b0, sin_value};
  wire [SIN_W-1:0] cos_word = cos_phase[9] ? -{1'b0, cos_value} : {1'b0, cos_value};

  // ==========================================================================
  // Lanes, four 16 x 16 products per cycle
  // ==========================================================================
  function [V_W-1:0] extend_sin;
    input [SIN_W-1:0] value;
    begin
      extend_sin = {{(V_W - SIN_W) {value[SIN_W-1]}}, value};
    end
  endfunction

  reg [4*V_W-1:0] lane_a;
  reg [4*V_W-1:0] lane_b;

  always @(*) begin
    lane_a = lend_a;
    lane_b = lend_b;
    if (!lend) begin
      if (stage[CROSS_STAGE]) begin
        lane_a = {sv_i, sv_q, sv_q, sv_i};
        lane_b = {fv_q, fv_i, fv_q, fv_i};
      end else if (stage[POWER_STAGE]) begin
        lane_a = {pv_q, pv_i, ev_q, ev_i};
        lane_b = {pv_q, pv_i, ev_q, ev_i};
      end else if (stage[LATE_STAGE]) begin
        lane_a = {pv_q, pv_i, lv_q, lv_i};
        lane_b = {pv_q, pv_i, lv_q, lv_i};
      end else if (stage[ROTATE_STAGE]) begin
        lane_a = {pv_i, pv_q, pv_q, pv_i};
        lane_b = {
          extend_sin(sin_word), extend_sin(cos_word), extend_sin(sin_word), extend_sin(cos_word)
        };
      end
    end
  end

  genvar lane;
  generate
    for (lane = 0; lane < 4; lane = lane + 1) begin : g_lane
      mtk_mult #(
          .A_W(V_W),
          .B_W(V_W)
      ) u_mult (
          .clk(clk),
          .a  (lane_a[lane*V_W+:V_W]),
          .b  (lane_b[lane*V_W+:V_W]),
          .p  (lane_p[lane*2*V_W+:2*V_W])
      );
    end
  endgenerate

  wire signed [2*V_W-1:0] p0 = lane_p[0*2*V_W+:2*V_W];
  wire signed [2*V_W-1:0] p1 = lane_p[1*2*V_W+:2*V_W];
  wire signed [2*V_W-1:0] p2 = lane_p[2*2*V_W+:2*V_W];
  wire signed [2*V_W-1:0] p3 = lane_p[3*2*V_W+:2*V_W];

  // ==========================================================================
  // Products back
  // ==========================================================================
  // cross = second x conj(first), powers unsigned, rotated prompt rounded
  localparam ROT_W = CROSS_W;
  localparam [ROT_W-1:0] ROT_HALF = 36'd1024;

  reg [CROSS_W-1:0] cross_re_reg;
  reg [CROSS_W-1:0] cross_im_reg;
  reg [POWER_W-1:0] early_power_reg;
  reg [POWER_W-1:0] prompt_power_reg;
  reg [POWER_W-1:0] late_power_reg;
  reg [  ROT_W-1:0] rot_i_reg;
  reg [  ROT_W-1:0] rot_q_reg;

  localparam EXT_W = CROSS_W - 2 * V_W;
  wire [CROSS_W-1:0] sum01 = {{EXT_W{p0[2*V_W-1]}}, p0} + {{EXT_W{p1[2*V_W-1]}}, p1};
  // A power fits 32 bits, so its sum drops the top bits
  /* verilator lint_off UNUSEDSIGNAL */
  wire [CROSS_W-1:0] sum23 = {{EXT_W{p2[2*V_W-1]}}, p2} + {{EXT_W{p3[2*V_W-1]}}, p3};
  /* verilator lint_on UNUSEDSIGNAL */
  wire [CROSS_W-1:0] diff23 = {{EXT_W{p2[2*V_W-1]}}, p2} - {{EXT_W{p3[2*V_W-1]}}, p3};

  always @(posedge clk) begin
    if (stage[CROSS_STAGE+2]) begin
      cross_re_reg <= sum01;
      cross_im_reg <= diff23;
    end
    if (stage[POWER_STAGE+2]) begin
      early_power_reg  <= sum01[POWER_W-1:0];
      prompt_power_reg <= sum23[POWER_W-1:0];
    end
    if (stage[LATE_STAGE+2]) begin
      late_power_reg <= sum01[POWER_W-1:0];
    end
    if (stage[ROTATE_STAGE+2]) begin
      rot_i_reg <= sum01 + ROT_HALF;
      rot_q_reg <= diff23 + ROT_HALF;
    end
  end

  // ==========================================================================
  // Noise floor and abandon count
  // ==========================================================================
  wire [ENERGY_W:0] floor_diff = {1'b0, energy} - {1'b0, floor};
  // The step is added modulo the floor width
  /* verilator lint_off UNUSEDSIGNAL */
  wire [ENERGY_W:0] floor_step = {
    {TRACK_FLOOR_LEAK{floor_diff[ENERGY_W]}}, floor_diff[ENERGY_W:TRACK_FLOOR_LEAK]
  };
  /* verilator lint_on UNUSEDSIGNAL */
  wire [ENERGY_W-1:0] floor_new = fresh ? energy : floor + floor_step[ENERGY_W-1:0];

  reg [ENERGY_W-1:0] floor_reg;
  reg low_reg;

  always @(posedge clk) begin
    if (stage[CROSS_STAGE]) begin
      floor_reg <= floor_new;
    end
    if (stage[POWER_STAGE+3]) begin
      low_reg <= ({prompt_power_reg, {LOW_SHIFT{1'b0}}} < {{(POWER_W + LOW_SHIFT - ENERGY_W) {1'b0}},
                                                           floor_reg});
    end
  end

  assign floor_next = floor_reg;

  // ==========================================================================
  // Arm powers, leaky averages for the settle test
  // ==========================================================================
  // The step is added modulo the average width
  /* verilator lint_off UNUSEDSIGNAL */
  function [POWER_W-1:0] arm_update;
    input [POWER_W-1:0] arm;
    input [POWER_W-1:0] power;
    input load;
    reg [POWER_W:0] diff;
    reg [POWER_W:0] step;
    begin
      diff = {1'b0, power} - {1'b0, arm};
      step = {{ARM_LEAK{diff[POWER_W]}}, diff[POWER_W:ARM_LEAK]};
      arm_update = load ? power : arm + step[POWER_W-1:0];
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  reg [POWER_W-1:0] arm_e_reg;
  reg [POWER_W-1:0] arm_p_reg;
  reg [POWER_W-1:0] arm_l_reg;
  reg settled_reg;

  always @(posedge clk) begin
    if (stage[POWER_STAGE+3]) begin
      arm_e_reg <= arm_update(arms[0*POWER_W+:POWER_W], early_power_reg, fresh);
      arm_p_reg <= arm_update(arms[1*POWER_W+:POWER_W], prompt_power_reg, fresh);
    end
    if (stage[LATE_STAGE+3]) begin
      arm_l_reg <= arm_update(arms[2*POWER_W+:POWER_W], late_power_reg, fresh);
    end
    if (stage[LEAD_STAGE]) begin
      settled_reg <= (arm_p_reg >= arm_e_reg) && (arm_p_reg >= arm_l_reg);
    end
  end

  assign arms_next = {arm_l_reg, arm_p_reg, arm_e_reg};

  // ==========================================================================
  // DLL discriminator, (E - L) / (E + L) in Q12
  // ==========================================================================
  // The quotient is the numerator times a 3-bit reciprocal table of the
  // denominator's mantissa, shifted by its leading one.
  reg  [NUM_W-1:0] numerator_reg;
  reg  [NUM_W-1:0] denominator_reg;

  // Difference and sum are halved
  /* verilator lint_off UNUSEDSIGNAL */
  wire [POWER_W:0] arm_sum = {1'b0, early_power_reg} + {1'b0, late_power_reg};
  wire [POWER_W:0] arm_diff = {1'b0, early_power_reg} - {1'b0, late_power_reg};
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (stage[DIV_STAGE]) begin
      numerator_reg <= arm_diff[POWER_W:1];
      denominator_reg <= (arm_sum[POWER_W:1] == {NUM_W{1'b0}}) ? {{(NUM_W - 1) {1'b0}}, 1'b1} :
          arm_sum[POWER_W:1];
    end
  end

  reg [4:0] lead;
  integer bit_index;

  always @(*) begin
    lead = 5'd0;
    for (bit_index = 0; bit_index < NUM_W; bit_index = bit_index + 1) begin
      if (denominator_reg[bit_index]) begin
        lead = bit_index[4:0];
      end
    end
  end

  reg [4:0] lead_reg;
  reg [2:0] mantissa_reg;
  // Only the three bits below the leading one index the table
  /* verilator lint_off UNUSEDSIGNAL */
  wire [NUM_W-1:0] aligned = denominator_reg >> (lead - 5'd3);
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (stage[LEAD_STAGE]) begin
      lead_reg     <= lead;
      mantissa_reg <= (lead >= 5'd3) ? aligned[2:0] : 3'd0;
    end
  end

  function [RECIP_W-1:0] reciprocal;
    input [2:0] index;
    begin
      case (index)
        3'd0:    reciprocal = 10'd241;
        3'd1:    reciprocal = 10'd216;
        3'd2:    reciprocal = 10'd195;
        3'd3:    reciprocal = 10'd178;
        3'd4:    reciprocal = 10'd164;
        3'd5:    reciprocal = 10'd152;
        3'd6:    reciprocal = 10'd141;
        default: reciprocal = 10'd132;
      endcase
    end
  endfunction

  wire [SCALED_W-1:0] scaled;

  mtk_mult #(
      .A_W(NUM_W),
      .B_W(RECIP_W)
  ) u_recip (
      .clk(clk),
      .a  (numerator_reg),
      .b  (reciprocal(mantissa_reg)),
      .p  (scaled)
  );

  // Only the low bits of the shifted quotient are in range
  /* verilator lint_off UNUSEDSIGNAL */
  wire [SCALED_W-1:0] scaled_down = $signed(scaled) >>> (lead_reg - NORM_UNIT);
  wire [SCALED_W-1:0] scaled_up = scaled << (NORM_UNIT - lead_reg);
  /* verilator lint_on UNUSEDSIGNAL */

  reg [ERR_W-1:0] error_reg;

  always @(posedge clk) begin
    if (stage[ERROR_STAGE]) begin
      error_reg <= (lead_reg >= NORM_UNIT) ? scaled_down[ERR_W-1:0] : scaled_up[ERR_W-1:0];
    end
  end

  // ==========================================================================
  // Code loop
  // ==========================================================================
  wire signed [NCO_W-1:0] error_wide = {{(NCO_W - ERR_W) {error_reg[ERR_W-1]}}, error_reg};
  wire signed [NCO_W-1:0] phase_step = pulling ? error_wide <<< DLL_PHASE_PULL :
      error_wide <<< DLL_PHASE;
  wire signed [ERR_W-1:0] rate_step = pulling ? ($signed(
      error_reg
  ) + $signed(
      16'd2
  )) >>> DLL_RATE_PULL : ($signed(
      error_reg
  ) + $signed(
      16'd16
  )) >>> DLL_RATE;
  wire signed [ERR_W-1:0] rate_sum = {{(ERR_W - RATE_W) {rate[RATE_W-1]}}, rate} + rate_step;
  wire signed [ERR_W-1:0] rate_high = {{(ERR_W - RATE_W - 1) {1'b0}}, RATE_LIMIT};
  wire signed [ERR_W-1:0] rate_low = -rate_high;
  wire [RATE_W-1:0] rate_clipped = (rate_sum > rate_high) ? rate_high[RATE_W-1:0] :
      (rate_sum < rate_low) ? rate_low[RATE_W-1:0] : rate_sum[RATE_W-1:0];

  reg [NCO_W-1:0] dll_step_reg;
  reg [RATE_W-1:0] rate_reg;

  always @(posedge clk) begin
    if (stage[LOOP_STAGE]) begin
      dll_step_reg <= work ? phase_step : {NCO_W{1'b0}};
      rate_reg     <= work ? rate_clipped : rate;
    end
  end

  assign dll_step  = dll_step_reg;
  assign rate_next = rate_reg;

  // ==========================================================================
  // FLL angle of the two half prompts
  // ==========================================================================
  localparam X_W = 17;
  localparam Y_W = 18;

  // Iterations 0 to 5 at stages 8 to 13 of the symbol's beat, and 6 to 11
  // at stages 3 to 8 of the channel's next beat, resumed from the row
  wire fll_first = !lend && work;
  wire fll_last = !lend && fll_resume;
  wire engine_norm = lend ? lend_norm : fll_first && stage[NORM_STAGE];
  wire engine_scale = lend ? lend_scale : fll_first && stage[SCALE_STAGE];
  wire engine_start = lend ? lend_start : fll_first && stage[START_STAGE];
  wire engine_resume = lend ? lend_resume : fll_last && stage[RESUME_STAGE];
  wire [54:0] resume_state = lend ? lend_resume_state : fll_state;
  wire engine_step = lend ? lend_step :
      (fll_first && (stage[8] || stage[9] || stage[10] || stage[11] || stage[12] || stage[13])) ||
      (fll_last && (stage[3] || stage[4] || stage[5] || stage[6] || stage[7] || stage[8]));
  reg [3:0] step_index_reg;

  always @(posedge clk) begin
    if (stage[RESUME_STAGE]) begin
      step_index_reg <= FLL_RESUME_INDEX;
    end else if (engine_start) begin
      step_index_reg <= 4'd0;
    end else if (engine_step) begin
      step_index_reg <= step_index_reg + 4'd1;
    end
  end

  wire [X_W-1:0] engine_x;
  wire [Y_W-1:0] engine_y;
  wire [ANGLE_W-1:0] engine_angle;

  mtk_freq_cordic #(
      .Z_W(CROSS_W)
  ) u_cordic (
      .clk         (clk),
      .z_re        (lend ? lend_z[0+:CROSS_W] : cross_re_reg),
      .z_im        (lend ? lend_z[CROSS_W+:CROSS_W] : cross_im_reg),
      .norm_en     (engine_norm),
      .scale_en    (engine_scale),
      .start_en    (engine_start),
      .resume_en   (engine_resume),
      .resume_x    (resume_state[0+:X_W]),
      .resume_y    (resume_state[X_W+:Y_W]),
      .resume_angle(resume_state[X_W+Y_W+:ANGLE_W]),
      .step_en     (engine_step),
      .step_index  (lend ? lend_index : step_index_reg),
      .x           (engine_x),
      .y           (engine_y),
      .angle       (engine_angle)
  );

  assign engine_state = {engine_angle, engine_y, engine_x};

  // Rounded to the entry, 2^-4 turn per half symbol
  wire [ANGLE_W-1:0] angle_round = engine_angle + (20'd1 << (FLL_SHIFT - 1));
  assign fll_entry = {
    {(ENTRY_W - ANGLE_W + FLL_SHIFT) {angle_round[ANGLE_W-1]}}, angle_round[ANGLE_W-1:FLL_SHIFT]
  };

  // ==========================================================================
  // Decisions of the symbol
  // ==========================================================================
  wire [2:0] below_count = low_reg ? ((below == 3'd7) ? below : below + 3'd1) : 3'd0;
  wire [4:0] pull_count = (pull == 5'd31) ? pull : pull + 5'd1;
  wire abandon = (below_count >= ABANDON_RUN);
  wire pull_done = (pull_count >= PULL_FULL) && settled_reg && !abandon;
  wire pull_late = (pull_count >= PULL_TIMEOUT) && !abandon && !pull_done;
  wire lost_lock = was_lock && !lock;

  reg [2:0] below_reg;
  reg [4:0] pull_reg;
  reg was_lock_reg;
  reg store_reg;
  reg done_reg;
  reg leave_reg;

  always @(posedge clk) begin
    if (stage[LOOP_STAGE]) begin
      below_reg <= work ? below_count : below;
      pull_reg <= (work && pulling) ? pull_count : pull;
      was_lock_reg <= (work && tracking) ? lock : was_lock;
      store_reg <= work && pulling && (pull_count > PULL_SKIP);
      done_reg <= work && pulling && pull_done;
      leave_reg    <= work && ((pulling && (abandon || pull_late)) ||
                               (tracking && (abandon || lost_lock)));
    end
  end

  assign below_next    = below_reg;
  assign pull_next     = pull_reg;
  assign was_lock_next = was_lock_reg;
  assign store         = store_reg;
  assign done          = done_reg;
  assign leave         = leave_reg;

  // ==========================================================================
  // Symbol handed on
  // ==========================================================================
  // The rounding bits of the sum are dropped
  /* verilator lint_off UNUSEDSIGNAL */
  function [V_W-1:0] saturate;
    input [ROT_W-1:0] value;
    reg [ROT_W-ROT_SHIFT-1:0] high;
    begin
      high = value[ROT_W-1:ROT_SHIFT];
      if (!high[ROT_W-ROT_SHIFT-1] && (high[ROT_W-ROT_SHIFT-2:V_W-1] != 0)) begin
        saturate = {1'b0, {(V_W - 1) {1'b1}}};
      end else if (high[ROT_W-ROT_SHIFT-1] && (high[ROT_W-ROT_SHIFT-2:V_W-1] != {(ROT_W - ROT_SHIFT - V_W) {1'b1}})) begin
        saturate = {1'b1, {(V_W - 1) {1'b0}}};
      end else begin
        saturate = high[V_W-1:0];
      end
    end
  endfunction
  /* verilator lint_on UNUSEDSIGNAL */

  assign m_i = rotate ? saturate(rot_i_reg) : pv_i;
  assign m_q = rotate ? saturate(rot_q_reg) : pv_q;

endmodule
