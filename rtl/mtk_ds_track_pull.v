// ============================================================================
// mtk_ds_track_pull.v : carrier and phase estimate at the end of pull-in
// ============================================================================
module mtk_ds_track_pull (
    input  wire         clk,
    // The slot sequence is shared, and the estimate uses stages 1 to 14
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [ 16:0] stage,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire         run,
    input  wire [202:0] est,
    input  wire [255:0] ring,
    // The ring slot is the PULL_IN count modulo 8
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [  4:0] pull,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [  9:0] theta,
    input  wire [127:0] lane_p,
    input  wire [ 54:0] engine_state,
    output wire         lend,
    output reg  [ 63:0] lend_a,
    output reg  [ 63:0] lend_b,
    output wire [ 71:0] lend_z,
    output wire         lend_norm,
    output wire         lend_scale,
    output wire         lend_start,
    output wire         lend_resume,
    output wire [ 54:0] lend_resume_state,
    output wire         lend_step,
    output wire [  3:0] lend_index,
    output wire [202:0] est_next,
    output wire         entry_valid,
    output wire [ 17:0] entry,
    output wire [  9:0] theta_next
);

  // ==========================================================================
  // Widths and steps
  // ==========================================================================
  localparam V_W = 16;
  localparam P_W = 2 * V_W;
  localparam ACC_W = 36;
  localparam ANGLE_W = 20;
  localparam TURNS_W = 23;
  localparam ENGINE_W = 55;
  localparam STEP_W = 4;
  localparam ENTRY_W = 18;
  localparam THETA_W = 10;
  localparam PROMPTS = 8;
  localparam ENTRY_SHIFT = 10;
  localparam SPIN_SHIFT = 3;
  localparam SIN_W = 12;

  // Beats after the pull-in ends
  localparam [STEP_W-1:0] ST_PRODUCTS = 4'd1;
  localparam [STEP_W-1:0] ST_ANGLE1 = 4'd2;
  localparam [STEP_W-1:0] ST_ANGLE4 = 4'd3;
  localparam [STEP_W-1:0] ST_TURNS = 4'd4;
  localparam [STEP_W-1:0] ST_SPIN = 4'd5;
  localparam [STEP_W-1:0] ST_THETA = 4'd6;
  localparam [STEP_W-1:0] ST_LAST = 4'd7;

  // Products r1 (7) and r4 (4) issued at stages 2 to 12, spin products (8)
  // at stages 2 to 9
  localparam R1_TERMS = 7;
  localparam R4_TERMS = 4;

  // The window centre lies 1,042.5 beats before the close in the derotator
  // input, and the estimate reaches the derotator 7 beats after the close,
  // so the phase at the load is theta + t4 x 1,049.5 / 1,024.
  localparam [11:0] LOAD_NUM = 12'd2099;
  localparam LOAD_SHIFT = 11;

  // ==========================================================================
  // Row fields
  // ==========================================================================
  wire [STEP_W-1:0] step = est[0+:STEP_W];
  wire [ACC_W-1:0] field0 = est[STEP_W+0*ACC_W+:ACC_W];
  wire [ACC_W-1:0] field1 = est[STEP_W+1*ACC_W+:ACC_W];
  wire [ACC_W-1:0] field2 = est[STEP_W+2*ACC_W+:ACC_W];
  wire [ACC_W-1:0] field3 = est[STEP_W+3*ACC_W+:ACC_W];
  wire [ENGINE_W-1:0] engine_saved = est[STEP_W+4*ACC_W+:ENGINE_W];

  wire active = run && (step != {STEP_W{1'b0}});
  wire at_products = active && (step == ST_PRODUCTS);
  wire at_angle1 = active && (step == ST_ANGLE1);
  wire at_angle4 = active && (step == ST_ANGLE4);
  wire at_turns = active && (step == ST_TURNS);
  wire at_spin = active && (step == ST_SPIN);
  wire at_theta = active && (step == ST_THETA);
  wire at_last = active && (step == ST_LAST);

  assign lend = active;

  // ==========================================================================
  // Cycle count inside the beat
  // ==========================================================================
  reg [3:0] cycle_reg;

  always @(posedge clk) begin
    if (stage[1]) begin
      cycle_reg <= 4'd0;
    end else begin
      cycle_reg <= cycle_reg + 4'd1;
    end
  end

  // cycle_reg is 0 at stage 2. The row of the beat is valid from stage 2
  // on, so nothing here loads from it at stage 1.
  wire [3:0] issue = cycle_reg;
  wire [3:0] back = cycle_reg - 4'd2;

  // ==========================================================================
  // Prompts of the window, oldest first
  // ==========================================================================
  // The newest prompt sits in slot (pull - 1) mod 8, so the oldest is in
  // slot pull mod 8. Pair of issue m: r1 takes (m + 1, m), r4 takes
  // (m - 3, m - 7).
  wire             first_terms = (issue < R1_TERMS[3:0]);
  wire [      2:0] newer_offset = first_terms ? issue[2:0] + 3'd1 : issue[2:0] - 3'd3;
  wire [      2:0] older_offset = first_terms ? issue[2:0] : issue[2:0] - 3'd7;
  wire [      2:0] newer_slot = pull[2:0] + newer_offset;
  wire [      2:0] older_slot = pull[2:0] + older_offset;
  wire [P_W-1:0] newer = ring[newer_slot*P_W+:P_W];
  wire [P_W-1:0] older = ring[older_slot*P_W+:P_W];

  // ==========================================================================
  // Spin of prompt i, (7 - 2 i) t4 / 8 turn at 2^-20
  // ==========================================================================
  wire [TURNS_W-1:0] turns4 = field1[TURNS_W-1:0];
  wire [TURNS_W+3:0] turns_wide = {{4{turns4[TURNS_W-1]}}, turns4};
  wire [TURNS_W+3:0] spin_start = (turns_wide <<< 3) - turns_wide;
  reg  [TURNS_W+3:0] spin_reg;
  wire [TURNS_W+3:0] spin = stage[2] ? spin_start : spin_reg;

  always @(posedge clk) begin
    spin_reg <= spin - (turns_wide <<< 1);
  end

  // The table index is the spin in 1/1024 turn, modulo one turn
  wire [THETA_W-1:0] spin_index = spin[SPIN_SHIFT+ANGLE_W-1-:THETA_W];
  wire [THETA_W-1:0] spin_cos_index = spin_index + 10'd256;
  wire [7:0] sin_addr = spin_index[8] ? ~spin_index[7:0] : spin_index[7:0];
  wire [7:0] cos_addr = spin_cos_index[8] ? ~spin_cos_index[7:0] : spin_cos_index[7:0];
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

  wire [SIN_W-1:0] sin_word = spin_index[9] ? -{1'b0, sin_value} : {1'b0, sin_value};
  wire [SIN_W-1:0] cos_word = spin_cos_index[9] ? -{1'b0, cos_value} : {1'b0, cos_value};
  wire [  V_W-1:0] sin_wide = {{(V_W - SIN_W) {sin_word[SIN_W-1]}}, sin_word};
  wire [  V_W-1:0] cos_wide = {{(V_W - SIN_W) {cos_word[SIN_W-1]}}, cos_word};
  wire [      2:0] spun_slot = pull[2:0] + issue[2:0];
  wire [  P_W-1:0] spun = ring[spun_slot*P_W+:P_W];

  // ==========================================================================
  // Lane operands
  // ==========================================================================
  // a conj(b) as in the FLL cross product, z (c + j s) for the spin
  always @(*) begin
    lend_a = {newer[0+:V_W], newer[V_W+:V_W], newer[V_W+:V_W], newer[0+:V_W]};
    lend_b = {older[V_W+:V_W], older[0+:V_W], older[V_W+:V_W], older[0+:V_W]};
    if (at_spin) begin
      lend_a = {spun[V_W+:V_W], spun[0+:V_W], spun[V_W+:V_W], spun[0+:V_W]};
      lend_b = {cos_wide, sin_wide, sin_wide, cos_wide};
    end
  end

  // ==========================================================================
  // Sums of the products
  // ==========================================================================
  wire signed [P_W-1:0] p0 = lane_p[0*P_W+:P_W];
  wire signed [P_W-1:0] p1 = lane_p[1*P_W+:P_W];
  wire signed [P_W-1:0] p2 = lane_p[2*P_W+:P_W];
  wire signed [P_W-1:0] p3 = lane_p[3*P_W+:P_W];
  wire signed [ACC_W-1:0] w0 = {{(ACC_W - P_W) {p0[P_W-1]}}, p0};
  wire signed [ACC_W-1:0] w1 = {{(ACC_W - P_W) {p1[P_W-1]}}, p1};
  wire signed [ACC_W-1:0] w2 = {{(ACC_W - P_W) {p2[P_W-1]}}, p2};
  wire signed [ACC_W-1:0] w3 = {{(ACC_W - P_W) {p3[P_W-1]}}, p3};

  reg [ACC_W-1:0] acc0_reg;
  reg [ACC_W-1:0] acc1_reg;
  reg [ACC_W-1:0] acc2_reg;
  reg [ACC_W-1:0] acc3_reg;

  wire in_beat = |stage[14:4];
  wire products_back = in_beat && (back < (R1_TERMS + R4_TERMS));
  wire spin_back = in_beat && (back < PROMPTS);

  always @(posedge clk) begin
    if (stage[1]) begin
      acc0_reg <= {ACC_W{1'b0}};
      acc1_reg <= {ACC_W{1'b0}};
      acc2_reg <= {ACC_W{1'b0}};
      acc3_reg <= {ACC_W{1'b0}};
    end else if (at_products && products_back) begin
      if (back < R1_TERMS[3:0]) begin
        acc0_reg <= acc0_reg - (w0 + w1);
        acc1_reg <= acc1_reg - (w2 - w3);
      end else begin
        acc2_reg <= acc2_reg + (w0 + w1);
        acc3_reg <= acc3_reg + (w2 - w3);
      end
    end else if (at_spin && spin_back) begin
      // The preamble alternates, so odd prompts enter negated
      if (back[0]) begin
        acc2_reg <= acc2_reg - (w0 - w1);
        acc3_reg <= acc3_reg - (w2 + w3);
      end else begin
        acc2_reg <= acc2_reg + (w0 - w1);
        acc3_reg <= acc3_reg + (w2 + w3);
      end
    end
  end

  // ==========================================================================
  // Angle engine
  // ==========================================================================
  // First angle of a beat: leading sign at stage 2, shift 3, quarter turn 4,
  // iterations 0 to 8 at 5 to 13. The rest resume at stage 2 with 9 to 11.
  // The beat of ST_ANGLE4 first ends the angle of r1, then starts r4 at
  // stage 6.
  wire new_at2 = at_angle1 || at_theta;
  wire new_at6 = at_angle4;
  wire resume_at2 = at_angle4 || at_turns || at_last;

  assign lend_norm = (new_at2 && stage[2]) || (new_at6 && stage[6]);
  assign lend_scale = (new_at2 && stage[3]) || (new_at6 && stage[7]);
  assign lend_start = (new_at2 && stage[4]) || (new_at6 && stage[8]);
  assign lend_resume = resume_at2 && stage[2];
  assign lend_resume_state = engine_saved;

  wire steps_new2 = new_at2 && (stage[5] || stage[6] || stage[7] || stage[8] || stage[9] ||
                                stage[10] || stage[11] || stage[12] || stage[13]);
  wire steps_end = (at_angle4 || at_last) && (stage[3] || stage[4] || stage[5]);
  wire steps_new6 = new_at6 && (stage[9] || stage[10] || stage[11] || stage[12] || stage[13]);
  wire steps_turns = at_turns && (stage[3] || stage[4] || stage[5] || stage[6] || stage[7] ||
                                  stage[8] || stage[9]);
  assign lend_step = steps_new2 || steps_end || steps_new6 || steps_turns;

  reg [3:0] index_reg;

  always @(posedge clk) begin
    if (stage[2]) begin
      index_reg <= at_turns ? 4'd5 : 4'd9;
    end else if (lend_start) begin
      index_reg <= 4'd0;
    end else if (lend_step) begin
      index_reg <= index_reg + 4'd1;
    end
  end

  assign lend_index = index_reg;
  assign lend_z = at_angle1 ? {field1, field0} : at_theta ? {field3, field2} : {field3, field2};

  wire [ANGLE_W-1:0] angle = engine_state[ENGINE_W-1-:ANGLE_W];
  reg  [ANGLE_W-1:0] angle_reg;

  always @(posedge clk) begin
    if (stage[6]) begin
      angle_reg <= angle;
    end
  end

  // ==========================================================================
  // Carrier of the window, t4 = 4 turns per symbol at 2^-20 turn
  // ==========================================================================
  // t4 = a4 + round(4 a1 - a4), the whole turns that a4 cannot see taken
  // from a1.
  wire [ANGLE_W-1:0] angle1 = field0[ANGLE_W-1:0];
  wire [TURNS_W-1:0] a1_wide = {{(TURNS_W - ANGLE_W) {angle1[ANGLE_W-1]}}, angle1};
  wire [TURNS_W-1:0] a4_wide = {{(TURNS_W - ANGLE_W) {angle[ANGLE_W-1]}}, angle};
  // Only the whole turns of the difference are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [TURNS_W-1:0] wrap_diff = (a1_wide <<< 2) - a4_wide + (23'd1 <<< (ANGLE_W - 1));
  /* verilator lint_on UNUSEDSIGNAL */
  wire [TURNS_W-1:0] whole = {wrap_diff[TURNS_W-1:ANGLE_W], {ANGLE_W{1'b0}}};
  reg  [TURNS_W-1:0] turns4_reg;

  always @(posedge clk) begin
    if (stage[11]) begin
      turns4_reg <= a4_wide + whole;
    end
  end

  wire [TURNS_W-1:0] entry_round = turns4_reg + (23'd1 <<< (ENTRY_SHIFT - 1));
  assign entry_valid = at_turns;
  assign entry = {
    {(ENTRY_W - TURNS_W + ENTRY_SHIFT) {entry_round[TURNS_W-1]}}, entry_round[TURNS_W-1:ENTRY_SHIFT]
  };

  // ==========================================================================
  // Phase of the window and its value at the load
  // ==========================================================================
  localparam LOAD_W = ANGLE_W + LOAD_SHIFT;
  // Only the angle modulo one turn is kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [LOAD_W-1:0] load_product = {{(LOAD_W - TURNS_W) {turns4[TURNS_W-1]}}, turns4} *
      {{(LOAD_W - 12) {1'b0}}, LOAD_NUM};
  /* verilator lint_on UNUSEDSIGNAL */
  // The rotation takes the top bits of the angle
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ANGLE_W-1:0] theta_reg;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (stage[7]) begin
      theta_reg <= angle_reg + load_product[LOAD_SHIFT+:ANGLE_W];
    end
  end

  assign theta_next = at_last ? theta_reg[ANGLE_W-1-:THETA_W] : theta;

  // ==========================================================================
  // Row write-back
  // ==========================================================================
  reg [202:0] est_new;

  always @(*) begin
    est_new = est;
    if (active) begin
      est_new[0+:STEP_W] = (step == ST_LAST) ? {STEP_W{1'b0}} : step + 4'd1;
    end
    if (at_products) begin
      est_new[STEP_W+0*ACC_W+:ACC_W] = acc0_reg;
      est_new[STEP_W+1*ACC_W+:ACC_W] = acc1_reg;
      est_new[STEP_W+2*ACC_W+:ACC_W] = acc2_reg;
      est_new[STEP_W+3*ACC_W+:ACC_W] = acc3_reg;
    end
    if (at_angle1 || at_angle4 || at_theta) begin
      est_new[STEP_W+4*ACC_W+:ENGINE_W] = engine_state;
    end
    if (at_angle4) begin
      est_new[STEP_W+0*ACC_W+:ACC_W] = {{(ACC_W - ANGLE_W) {angle_reg[ANGLE_W-1]}}, angle_reg};
    end
    if (at_turns) begin
      est_new[STEP_W+1*ACC_W+:ACC_W] = {{(ACC_W - TURNS_W) {turns4_reg[TURNS_W-1]}}, turns4_reg};
    end
    if (at_spin) begin
      est_new[STEP_W+2*ACC_W+:ACC_W] = acc2_reg;
      est_new[STEP_W+3*ACC_W+:ACC_W] = acc3_reg;
    end
  end

  assign est_next = est_new;

endmodule
