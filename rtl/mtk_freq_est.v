// ============================================================================
// mtk_freq_est.v : feed-forward carrier and timing estimate
// ============================================================================
`include "mtk_defs.vh"

module mtk_freq_est #(
    parameter NUM_CHANNELS = 128
) (
    input  wire                        clk,
    input  wire                        rst_n,
    input  wire                        s_valid,
    // Only CH, RATE, SIDX, CLR, REACQ and TRACK are used
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [      `MTK_TAG_W-1:0] s_tag,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire                        s_lag_valid,
    input  wire [   2*`MTK_LINE_W-1:0] s_lag0,
    input  wire [   2*`MTK_LINE_W-1:0] s_lag1,
    input  wire [   2*`MTK_LINE_W-1:0] s_lag4,
    input  wire [   2*`MTK_LINE_W-1:0] s_lag16,
    output wire                        m_valid,
    output wire                        m_est_valid,
    output wire [      `MTK_EST_W-1:0] m_est_freq,
    output wire [`MTK_EST_THETA_W-1:0] m_est_theta,
    output wire                        m_est_busy,
    output wire                        m_est_settle
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam CH_W = `MTK_CH_W;
  localparam X_W = `MTK_LINE_W;
  localparam PROD_W = 2 * X_W;
  localparam TERM_W = 21;
  localparam POWER_TERM_W = 20;
  localparam SUM_W = 24;
  localparam POWER_W = 23;
  localparam COUNT_W = 5;
  localparam STATE_W = 2;
  localparam STEP_W = 5;
  localparam ABS_W = SUM_W;
  localparam MAG_W = ABS_W + 1;
  localparam LIMIT_W = MAG_W + 4;
  localparam CORDIC_X_W = 17;
  localparam CORDIC_Y_W = 18;
  localparam ANGLE_W = 20;
  localparam OFFSET_W = 23;
  localparam EST_W = `MTK_EST_W;
  localparam THETA_W = `MTK_EST_THETA_W;
  localparam LAST_STAGE = 17;
  localparam WRITE_STAGE = 15;

  // ==========================================================================
  // Bank row
  // ==========================================================================
  // Sums C1, C4, C16 and T, then P, count, state, step, the lag guard and
  // the power reference R. In SOLVE the four CORDIC states take the place of
  // the sums, P and count.
  localparam SUMS = 4;
  localparam SUM_C1 = 0;
  localparam SUM_C4 = 1;
  localparam SUM_C16 = 2;
  localparam SUM_T = 3;
  localparam SUMS_W = 2 * SUM_W * SUMS;
  localparam POWER_LSB = SUMS_W;
  localparam COUNT_LSB = POWER_LSB + POWER_W;
  localparam STATE_LSB = COUNT_LSB + COUNT_W;
  localparam STEP_LSB = STATE_LSB + STATE_W;
  localparam GUARD_BIT = STEP_LSB + STEP_W;
  localparam REFERENCE_LSB = GUARD_BIT + 1;
  localparam ROW_W = REFERENCE_LSB + POWER_W;
  localparam FIELDS_W = STATE_LSB;
  localparam ENGINE_W = CORDIC_X_W + CORDIC_Y_W + ANGLE_W;

  // ==========================================================================
  // States and counts
  // ==========================================================================
  localparam [STATE_W-1:0] STATE_WAIT = 2'd0;
  localparam [STATE_W-1:0] STATE_SOLVE = 2'd1;
  localparam [STATE_W-1:0] STATE_SETTLE = 2'd2;
  localparam [STATE_W-1:0] STATE_IDLE = 2'd3;

  localparam [COUNT_W-1:0] COUNT_MAX = 5'd31;
  localparam [COUNT_W-1:0] EST_COUNT = 5'd24;
  localparam POWER_FLOOR_SHIFT = 8;
  localparam REFERENCE_SHIFT = 6;
  localparam [STEP_W-1:0] EST_HOLD = 5'd16;
  localparam [STEP_W-1:0] SOLVE_LAST = 5'd2;
  localparam [STEP_W-1:0] SETTLE_LAST_9K6 = `MTK_EST_SETTLE_9K6 - 1;
  localparam [STEP_W-1:0] SETTLE_LAST_4K8 = `MTK_EST_SETTLE_4K8 - 1;
  localparam [STEP_W-1:0] SETTLE_LAST_2K4 = `MTK_EST_SETTLE_2K4 - 1;

  // Samples after a restarting REACQ for which each term still reaches line
  // samples from before it, z0 first (band limit of 9.6 kbaud only)
  localparam [COUNT_W-1:0] BAND_SPAN = 5'd8;
  localparam [COUNT_W-1:0] LAG1 = 5'd1;
  localparam [COUNT_W-1:0] LAG4 = 5'd4;
  localparam [COUNT_W-1:0] LAG16 = 5'd16;

  // ==========================================================================
  // Slot sequence
  // ==========================================================================
  reg  [LAST_STAGE:1] stage_reg;
  wire [LAST_STAGE:0] stage = {stage_reg, s_valid};

  always @(posedge clk) begin
    if (!rst_n) begin
      stage_reg <= {LAST_STAGE{1'b0}};
    end else begin
      stage_reg <= stage[LAST_STAGE-1:0];
    end
  end

  // ==========================================================================
  // Tag and band-limited samples
  // ==========================================================================
  // T and theta0 take SIDX modulo 4
  /* verilator lint_off UNUSEDSIGNAL */
  wire [`MTK_SIDX_W-1:0] s_sidx = s_tag[`MTK_TAG_SIDX];
  /* verilator lint_on UNUSEDSIGNAL */

  reg  [       CH_W-1:0] channel_reg;
  reg  [`MTK_RATE_W-1:0] rate_reg;
  reg  [            1:0] phase_reg;
  reg                    clear_reg;
  reg                    reacquire_reg;
  reg                    track_reg;
  reg                    narrow_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      channel_reg   <= s_tag[`MTK_TAG_CH];
      rate_reg      <= s_tag[`MTK_TAG_RATE];
      phase_reg     <= s_sidx[1:0];
      clear_reg     <= s_tag[`MTK_TAG_CLR];
      reacquire_reg <= s_tag[`MTK_TAG_REACQ];
      track_reg     <= s_tag[`MTK_TAG_TRACK];
      narrow_reg    <= s_tag[`MTK_TAG_RATE] == `MTK_RATE_9K6;
    end
  end

  // z0 comes with s_lag_valid at stage 2, z1, z4 and z16 a clock later
  reg [X_W-1:0] z0_i_reg;
  reg [X_W-1:0] z0_q_reg;
  reg [PROD_W-1:0] z1_reg;
  reg [PROD_W-1:0] z4_reg;
  reg [PROD_W-1:0] z16_reg;

  always @(posedge clk) begin
    if (s_lag_valid) begin
      z0_i_reg <= s_lag0[0+:X_W];
      z0_q_reg <= s_lag0[X_W+:X_W];
    end
    if (stage[3]) begin
      z1_reg  <= s_lag1;
      z4_reg  <= s_lag4;
      z16_reg <= s_lag16;
    end
  end

  // ==========================================================================
  // Estimate bank
  // ==========================================================================
  wire [ROW_W-1:0] bank_rd_data;
  wire [ROW_W-1:0] bank_wr_data;

  mtk_ctx_bank #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (ROW_W),
      .ADDR_W(CH_W)
  ) u_estimate_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (s_valid),
      .rd_addr(s_tag[`MTK_TAG_CH]),
      .rd_data(bank_rd_data),
      .wr_en  (stage[WRITE_STAGE]),
      .wr_addr(channel_reg),
      .wr_data(bank_wr_data)
  );

  // A clear restarts the channel, and so does a reacquire once the channel
  // has left WAIT. TRACK holds it in IDLE.
  wire [STATE_W-1:0] state_read = bank_rd_data[STATE_LSB+:STATE_W];
  wire restart = clear_reg || (reacquire_reg && state_read != STATE_WAIT);

  reg [FIELDS_W-1:0] fields_reg;
  reg restart_reg;
  reg [STATE_W-1:0] state_reg;
  reg [STEP_W-1:0] step_reg;
  reg guard_reg;

  // The guard marks a restart by REACQ, whose line still holds the samples
  // from before it. A clear leaves a zero line and no guard.
  always @(posedge clk) begin
    if (stage[1]) begin
      fields_reg  <= bank_rd_data[FIELDS_W-1:0];
      restart_reg <= restart;
      state_reg   <= track_reg ? STATE_IDLE : restart ? STATE_WAIT : state_read;
      step_reg    <= restart ? {STEP_W{1'b0}} : bank_rd_data[STEP_LSB+:STEP_W];
      guard_reg   <= restart ? !clear_reg : bank_rd_data[GUARD_BIT];
    end
  end

  wire waiting = state_reg == STATE_WAIT;
  wire solving = state_reg == STATE_SOLVE;
  wire settling = state_reg == STATE_SETTLE;
  wire solve_first = solving && step_reg == 5'd0;
  wire solve_second = solving && step_reg == 5'd1;
  wire solve_last = solving && step_reg == SOLVE_LAST;

  // ==========================================================================
  // Products
  // ==========================================================================
  // Four multipliers: z0 times itself at stage 3, then times z4, z16 and z1
  // at stages 4, 5 and 6. C4 and C16 go first for the coherence test.
  reg [X_W-1:0] other_i;
  reg [X_W-1:0] other_q;

  always @(*) begin
    other_i = {X_W{1'b0}};
    other_q = {X_W{1'b0}};
    case (1'b1)
      stage[3]: begin
        other_i = z0_i_reg;
        other_q = z0_q_reg;
      end
      stage[4]: begin
        other_i = z4_reg[0+:X_W];
        other_q = z4_reg[X_W+:X_W];
      end
      stage[5]: begin
        other_i = z16_reg[0+:X_W];
        other_q = z16_reg[X_W+:X_W];
      end
      stage[6]: begin
        other_i = z1_reg[0+:X_W];
        other_q = z1_reg[X_W+:X_W];
      end
      default: ;
    endcase
  end

  wire [X_W-1:0] mult_a[0:3];
  wire [X_W-1:0] mult_b[0:3];
  wire [PROD_W-1:0] product[0:3];

  assign mult_a[0] = z0_i_reg;
  assign mult_b[0] = other_i;
  assign mult_a[1] = z0_q_reg;
  assign mult_b[1] = other_q;
  assign mult_a[2] = z0_q_reg;
  assign mult_b[2] = other_i;
  assign mult_a[3] = z0_i_reg;
  assign mult_b[3] = other_q;

  genvar m;
  generate
    for (m = 0; m < 4; m = m + 1) begin : g_mult
      mtk_mult #(
          .A_W(X_W),
          .B_W(X_W)
      ) u_mult (
          .clk(clk),
          .a  (mult_a[m]),
          .b  (mult_b[m]),
          .p  (product[m])
      );
    end
  endgenerate

  function [TERM_W-1:0] widen_product;
    input [PROD_W-1:0] value;
    begin
      widen_product = {{(TERM_W - PROD_W) {value[PROD_W-1]}}, value};
    end
  endfunction

  // Real and imaginary part of z0 conj(zk), or the power at stage 5
  reg [TERM_W-1:0] term_re_reg;
  reg [TERM_W-1:0] term_im_reg;

  always @(posedge clk) begin
    term_re_reg <= widen_product(product[0]) + widen_product(product[1]);
    term_im_reg <= widen_product(product[2]) - widen_product(product[3]);
  end

  // ==========================================================================
  // Leaky sums
  // ==========================================================================
  // S' = S + t - floor(S / 16). The leak is taken from the row at stage 2,
  // and the term is added when it arrives: P at stage 6, C4 and T at 7, C16
  // at 8 and C1 at 9.
  function [SUM_W-1:0] leak;
    input [SUM_W-1:0] value;
    begin
      leak = value - {{4{value[SUM_W-1]}}, value[SUM_W-1:4]};
    end
  endfunction

  function [SUM_W-1:0] widen_term;
    input [TERM_W-1:0] value;
    begin
      widen_term = {{(SUM_W - TERM_W) {value[TERM_W-1]}}, value};
    end
  endfunction

  function [SUM_W-1:0] gated_term;
    input [TERM_W-1:0] value;
    input gate;
    begin
      gated_term = gate ? {SUM_W{1'b0}} : widen_term(value);
    end
  endfunction

  reg [SUM_W-1:0] leak_reg[0:2*SUMS-1];
  reg [POWER_W-1:0] power_leak_reg;
  reg [COUNT_W-1:0] count_next_reg;

  wire [COUNT_W-1:0] count_read = restart_reg ? {COUNT_W{1'b0}} : fields_reg[COUNT_LSB+:COUNT_W];
  wire [POWER_W-1:0] power_read = fields_reg[POWER_LSB+:POWER_W];

  // Lag guard: after a REACQ a term is taken as zero while its line samples
  // reach back before the REACQ, as with the zero line after a clear
  wire [COUNT_W-1:0] span = narrow_reg ? BAND_SPAN : {COUNT_W{1'b0}};
  reg                gate_z0_reg;
  reg                gate_c1_reg;
  reg                gate_c4_reg;
  reg                gate_c16_reg;

  always @(posedge clk) begin
    if (stage[2]) begin
      gate_z0_reg  <= guard_reg && count_read < span;
      gate_c1_reg  <= guard_reg && count_read < span + LAG1;
      gate_c4_reg  <= guard_reg && count_read < span + LAG4;
      gate_c16_reg <= guard_reg && count_read < span + LAG16;
    end
  end

  integer s;

  always @(posedge clk) begin
    if (stage[2]) begin
      for (s = 0; s < 2 * SUMS; s = s + 1) begin
        leak_reg[s] <= restart_reg ? {SUM_W{1'b0}} : leak(fields_reg[s*SUM_W+:SUM_W]);
      end
      power_leak_reg <= restart_reg ? {POWER_W{1'b0}} :
          power_read - {4'b0000, power_read[POWER_W-1:4]};
      count_next_reg <= (count_read == COUNT_MAX) ? COUNT_MAX : count_read + 1'b1;
    end
  end

  // T takes the power times (-j)^n, n the SIDX of the sample modulo 4
  wire [TERM_W-1:0] power_term = gate_z0_reg ? {TERM_W{1'b0}} :
      {1'b0, term_re_reg[POWER_TERM_W-1:0]};
  reg  [TERM_W-1:0] rotated_re_reg;
  reg  [TERM_W-1:0] rotated_im_reg;

  always @(posedge clk) begin
    if (stage[6]) begin
      rotated_re_reg <= (phase_reg == 2'd0) ? power_term :
          (phase_reg == 2'd2) ? -power_term : {TERM_W{1'b0}};
      rotated_im_reg <= (phase_reg == 2'd3) ? power_term :
          (phase_reg == 2'd1) ? -power_term : {TERM_W{1'b0}};
    end
  end

  reg [SUM_W-1:0] sum_reg[0:2*SUMS-1];
  reg [POWER_W-1:0] power_reg;

  always @(posedge clk) begin
    if (stage[6]) begin
      power_reg <= power_leak_reg + {{(POWER_W - POWER_TERM_W) {1'b0}}, power_term[POWER_TERM_W-1:0]};
    end
    if (stage[7]) begin
      sum_reg[2*SUM_T]    <= leak_reg[2*SUM_T] + widen_term(rotated_re_reg);
      sum_reg[2*SUM_T+1]  <= leak_reg[2*SUM_T+1] + widen_term(rotated_im_reg);
      sum_reg[2*SUM_C4]   <= leak_reg[2*SUM_C4] + gated_term(term_re_reg, gate_c4_reg);
      sum_reg[2*SUM_C4+1] <= leak_reg[2*SUM_C4+1] + gated_term(term_im_reg, gate_c4_reg);
    end
    if (stage[8]) begin
      sum_reg[2*SUM_C16]   <= leak_reg[2*SUM_C16] + gated_term(term_re_reg, gate_c16_reg);
      sum_reg[2*SUM_C16+1] <= leak_reg[2*SUM_C16+1] + gated_term(term_im_reg, gate_c16_reg);
    end
    if (stage[9]) begin
      sum_reg[2*SUM_C1]   <= leak_reg[2*SUM_C1] + gated_term(term_re_reg, gate_c1_reg);
      sum_reg[2*SUM_C1+1] <= leak_reg[2*SUM_C1+1] + gated_term(term_im_reg, gate_c1_reg);
    end
  end

  // ==========================================================================
  // Power reference
  // ==========================================================================
  // R' = R + floor(X / 64) - floor(R / 64), X = P in WAIT and 16 abs(z0)^2
  // in the other states, zero after a clear. The sample rises when P > 2 R.
  reg [POWER_W-1:0] reference_row_reg;
  reg [POWER_W-1:0] reference_leak_reg;
  reg [POWER_W-1:0] quarter_power_reg;
  reg [POWER_W-1:0] reference_reg;
  reg               rising_reg;

  always @(posedge clk) begin
    if (stage[1]) begin
      reference_row_reg <= clear_reg ? {POWER_W{1'b0}} : bank_rd_data[REFERENCE_LSB+:POWER_W];
    end
    if (stage[2]) begin
      reference_leak_reg <= reference_row_reg -
          {{REFERENCE_SHIFT{1'b0}}, reference_row_reg[POWER_W-1:REFERENCE_SHIFT]};
    end
    if (stage[6]) begin
      quarter_power_reg <= {
        {(POWER_W - POWER_TERM_W + 2) {1'b0}}, term_re_reg[POWER_TERM_W-1:2]
      };
    end
    if (stage[7]) begin
      reference_reg <= reference_leak_reg + (waiting ?
          {{REFERENCE_SHIFT{1'b0}}, power_reg[POWER_W-1:REFERENCE_SHIFT]} : quarter_power_reg);
    end
    if (stage[8]) begin
      rising_reg <= {1'b0, power_reg} > {reference_reg, 1'b0};
    end
  end

  // ==========================================================================
  // Coherence
  // ==========================================================================
  // One chain takes C4 at stage 8, C16 at 9 and T at 10: absolute values,
  // larger and smaller, mag = larger + floor(smaller / 2), then 16 mag above
  // c P (c = 12 at 9.6 kbaud, else 9) for C4 and C16 and above 4 P for T.
  reg [LIMIT_W-1:0] coherence_limit_reg;
  reg               power_floor_reg;

  // P >= 2^8, so that the residues of a silent channel never pass
  always @(posedge clk) begin
    if (stage[7]) begin
      power_floor_reg <= |power_reg[POWER_W-1:POWER_FLOOR_SHIFT];
      coherence_limit_reg <= {{(LIMIT_W - POWER_W - 3) {1'b0}}, power_reg, 3'b000} +
          (narrow_reg ? {{(LIMIT_W - POWER_W - 2) {1'b0}}, power_reg, 2'b00} :
                    {{(LIMIT_W - POWER_W) {1'b0}}, power_reg});
    end
  end

  wire [LIMIT_W-1:0] line_limit = {{(LIMIT_W - POWER_W - 2) {1'b0}}, power_reg, 2'b00};
  wire [LIMIT_W-1:0] limit = stage[13] ? line_limit : coherence_limit_reg;

  reg  [  SUM_W-1:0] judged_re;
  reg  [  SUM_W-1:0] judged_im;

  always @(*) begin
    judged_re = sum_reg[2*SUM_T];
    judged_im = sum_reg[2*SUM_T+1];
    if (stage[8]) begin
      judged_re = sum_reg[2*SUM_C4];
      judged_im = sum_reg[2*SUM_C4+1];
    end else if (stage[9]) begin
      judged_re = sum_reg[2*SUM_C16];
      judged_im = sum_reg[2*SUM_C16+1];
    end
  end

  reg [ABS_W-1:0] abs_re_reg;
  reg [ABS_W-1:0] abs_im_reg;
  reg [ABS_W-1:0] larger_reg;
  reg [ABS_W-2:0] half_smaller_reg;
  reg [MAG_W-1:0] magnitude_reg;
  reg coherent_reg;
  reg coherent_c4_reg;
  reg coherent_c16_reg;

  always @(posedge clk) begin
    abs_re_reg    <= judged_re[SUM_W-1] ? -judged_re : judged_re;
    abs_im_reg    <= judged_im[SUM_W-1] ? -judged_im : judged_im;
    larger_reg    <= (abs_re_reg > abs_im_reg) ? abs_re_reg : abs_im_reg;
    half_smaller_reg <= (abs_re_reg > abs_im_reg) ? abs_im_reg[ABS_W-1:1] : abs_re_reg[ABS_W-1:1];
    magnitude_reg <= {1'b0, larger_reg} + {2'b00, half_smaller_reg};
    coherent_reg  <= {magnitude_reg, 4'b0000} > limit;
    if (stage[12]) begin
      coherent_c4_reg <= coherent_reg;
    end
    if (stage[13]) begin
      coherent_c16_reg <= coherent_reg;
    end
  end

  // ==========================================================================
  // Next state, decided at stage 14
  // ==========================================================================
  wire [STEP_W-1:0] settle_last = (rate_reg == `MTK_RATE_4K8) ? SETTLE_LAST_4K8 :
      (rate_reg == `MTK_RATE_2K4) ? SETTLE_LAST_2K4 : SETTLE_LAST_9K6;

  // In WAIT the step field holds the symbols left of the hold after silence
  wire quiet = count_next_reg >= EST_COUNT && !power_floor_reg;
  wire [STEP_W-1:0] hold_next = quiet ? EST_HOLD :
      (step_reg != 5'd0 && phase_reg == 2'd0) ? step_reg - 1'b1 : step_reg;

  reg [STATE_W-1:0] state_next;
  reg [STEP_W-1:0] step_next;

  always @(*) begin
    state_next = state_reg;
    step_next  = {STEP_W{1'b0}};
    case (state_reg)
      STATE_WAIT: begin
        step_next = hold_next;
        if (count_next_reg >= EST_COUNT && power_floor_reg && hold_next == 5'd0 && !rising_reg &&
            coherent_c4_reg && coherent_c16_reg && (coherent_reg || !narrow_reg)) begin
          state_next = STATE_SOLVE;
        end
      end
      STATE_SOLVE: begin
        if (step_reg == SOLVE_LAST) begin
          state_next = STATE_SETTLE;
        end else begin
          step_next = step_reg + 1'b1;
        end
      end
      STATE_SETTLE: begin
        if (step_reg == settle_last) begin
          state_next = STATE_IDLE;
        end else begin
          step_next = step_reg + 1'b1;
        end
      end
      default: ;
    endcase
  end

  reg [STATE_W-1:0] state_next_reg;
  reg [ STEP_W-1:0] step_next_reg;

  always @(posedge clk) begin
    if (stage[14]) begin
      state_next_reg <= state_next;
      step_next_reg  <= step_next;
    end
  end

  // ==========================================================================
  // Angles
  // ==========================================================================
  // First sample of SOLVE: leading sign (stage 2), shift (3), quarter turn
  // (4), iterations 0 to 4 (5 to 9). Second: state from the row (2),
  // iterations 5 to 12 (3 to 10). Third: iterations 13 to 15 (3 to 5).
  wire norm_en = stage[2] && solve_first;
  wire scale_en = stage[3] && solve_first;
  wire start_en = stage[4] && solve_first;
  wire resume_en = stage[2] && solving && !solve_first;
  wire step_en = (solve_first && (stage[5] || stage[6] || stage[7] || stage[8] || stage[9])) ||
      (solve_second && (stage[3] || stage[4] || stage[5] || stage[6] || stage[7] ||
                        stage[8] || stage[9] || stage[10])) ||
      (solve_last && (stage[3] || stage[4] || stage[5]));

  reg [3:0] step_index_reg;

  always @(posedge clk) begin
    if (stage[2]) begin
      step_index_reg <= solve_last ? 4'd13 : solve_second ? 4'd5 : 4'd0;
    end else if (step_en) begin
      step_index_reg <= step_index_reg + 4'd1;
    end
  end

  wire [SUMS*ENGINE_W-1:0] engines;
  wire [ANGLE_W-1:0] angle[0:SUMS-1];

  genvar e;
  generate
    for (e = 0; e < SUMS; e = e + 1) begin : g_cordic
      localparam LSB = e * ENGINE_W;

      mtk_freq_cordic #(
          .Z_W(SUM_W)
      ) u_cordic (
          .clk         (clk),
          .z_re        (fields_reg[2*e*SUM_W+:SUM_W]),
          .z_im        (fields_reg[(2*e+1)*SUM_W+:SUM_W]),
          .norm_en     (norm_en),
          .scale_en    (scale_en),
          .start_en    (start_en),
          .resume_en   (resume_en),
          .resume_x    (fields_reg[LSB+:CORDIC_X_W]),
          .resume_y    (fields_reg[LSB+CORDIC_X_W+:CORDIC_Y_W]),
          .resume_angle(fields_reg[LSB+CORDIC_X_W+CORDIC_Y_W+:ANGLE_W]),
          .step_en     (step_en),
          .step_index  (step_index_reg),
          .x           (engines[LSB+:CORDIC_X_W]),
          .y           (engines[LSB+CORDIC_X_W+:CORDIC_Y_W]),
          .angle       (engines[LSB+CORDIC_X_W+CORDIC_Y_W+:ANGLE_W])
      );

      assign angle[e] = engines[LSB+CORDIC_X_W+CORDIC_Y_W+:ANGLE_W];
    end
  endgenerate

  // ==========================================================================
  // Offset from the angles, units of 2^-20 Rs
  // ==========================================================================
  // The angles are final at stage 6 of the third sample of SOLVE.
  //   u1  = floor(K a1 / 4),   K = 0, 21 or 23
  //   u4  = a4 - 2^19, modulo 2^20
  //   v4  = u4 + c20(u1 - u4 + 2^19)
  //   u16 = floor(a16 / 4)
  //   u   = u16 + c18(v4 - u16 + 2^17)
  localparam PRODUCT_W = ANGLE_W + 5;

  wire [PRODUCT_W-1:0] a1_wide = {{5{angle[SUM_C1][ANGLE_W-1]}}, angle[SUM_C1]};

  reg [PRODUCT_W-1:0] k_high_reg;
  reg [PRODUCT_W-1:0] k_low_reg;
  reg [OFFSET_W-1:0] u1_reg;
  reg [OFFSET_W-1:0] u4_reg;
  reg [OFFSET_W-1:0] u16_reg;
  reg [OFFSET_W-21:0] turns4_reg;
  reg [OFFSET_W-1:0] v4_reg;
  reg [OFFSET_W-19:0] turns16_reg;
  reg [OFFSET_W-1:0] u_reg;
  reg [EST_W-1:0] estimate_reg;
  reg [THETA_W-1:0] theta_reg;

  // Only the whole turns of the two differences are kept
  /* verilator lint_off UNUSEDSIGNAL */
  wire [PRODUCT_W-1:0] k_product = k_high_reg + k_low_reg;
  wire [OFFSET_W-1:0] d4 = u1_reg - u4_reg + 23'd524288;
  wire [OFFSET_W-1:0] d16 = v4_reg - u16_reg + 23'd131072;
  /* verilator lint_on UNUSEDSIGNAL */
  wire [1:0] theta_turns = phase_reg - 2'd1 + angle[SUM_T][ANGLE_W-1-:2];

  always @(posedge clk) begin
    if (stage[6]) begin
      k_high_reg <= narrow_reg ? {PRODUCT_W{1'b0}} : (a1_wide << 4) + (a1_wide << 2);
      k_low_reg <= (rate_reg == `MTK_RATE_2K4) ? a1_wide + (a1_wide << 1) :
          (rate_reg == `MTK_RATE_4K8) ? a1_wide : {PRODUCT_W{1'b0}};
      u4_reg <= {
        {(OFFSET_W - ANGLE_W) {~angle[SUM_C4][ANGLE_W-1]}},
        ~angle[SUM_C4][ANGLE_W-1],
        angle[SUM_C4][ANGLE_W-2:0]
      };
      u16_reg <= {
        {(OFFSET_W - ANGLE_W + 2) {angle[SUM_C16][ANGLE_W-1]}}, angle[SUM_C16][ANGLE_W-1:2]
      };
      theta_reg <= {theta_turns, angle[SUM_T][ANGLE_W-3:0], 4'b0000};
    end
    if (stage[7]) begin
      u1_reg <= k_product[2+:OFFSET_W];
    end
    if (stage[8]) begin
      turns4_reg <= d4[OFFSET_W-1:20];
    end
    if (stage[9]) begin
      v4_reg <= u4_reg + {turns4_reg, 20'd0};
    end
    if (stage[10]) begin
      turns16_reg <= d16[OFFSET_W-1:18];
    end
    if (stage[11]) begin
      u_reg <= u16_reg + {turns16_reg, 18'd0};
    end
    if (stage[12]) begin
      estimate_reg <= rounded_estimate(u_reg, rate_reg);
    end
  end

  // E = floor((u + 2^(s - 1)) / 2^s), s = 2 + log2(D)
  function [EST_W-1:0] rounded_estimate;
    input [OFFSET_W-1:0] offset;
    input [`MTK_RATE_W-1:0] rate;
    reg [OFFSET_W-1:0] sum;
    begin
      case (rate)
        `MTK_RATE_4K8: begin
          sum = offset + 23'd4;
          rounded_estimate = {sum[OFFSET_W-1], sum[OFFSET_W-1:3]};
        end
        `MTK_RATE_2K4: begin
          sum = offset + 23'd8;
          rounded_estimate = {{2{sum[OFFSET_W-1]}}, sum[OFFSET_W-1:4]};
        end
        default: begin
          sum = offset + 23'd2;
          rounded_estimate = sum[OFFSET_W-1:2];
        end
      endcase
    end
  endfunction

  // ==========================================================================
  // Row write-back at stage 15
  // ==========================================================================
  wire [SUMS_W-1:0] sums_next;

  genvar t;
  generate
    for (t = 0; t < 2 * SUMS; t = t + 1) begin : g_sums
      assign sums_next[t*SUM_W+:SUM_W] = sum_reg[t];
    end
  endgenerate

  wire [FIELDS_W-1:0] wait_fields = {count_next_reg, power_reg, sums_next};

  assign bank_wr_data = {
    reference_reg, guard_reg, step_next_reg, state_next_reg, solving ? engines : wait_fields
  };

  // ==========================================================================
  // Outputs at stage 18
  // ==========================================================================
  reg m_valid_reg;
  reg m_est_valid_reg;
  reg [EST_W-1:0] m_est_freq_reg;
  reg [THETA_W-1:0] m_est_theta_reg;
  reg m_est_busy_reg;
  reg m_est_settle_reg;

  wire result = stage[LAST_STAGE];

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg      <= 1'b0;
      m_est_valid_reg  <= 1'b0;
      m_est_freq_reg   <= {EST_W{1'b0}};
      m_est_theta_reg  <= {THETA_W{1'b0}};
      m_est_busy_reg   <= 1'b0;
      m_est_settle_reg <= 1'b0;
    end else begin
      m_valid_reg      <= result;
      m_est_valid_reg  <= result && solve_last;
      m_est_freq_reg   <= (result && solve_last) ? estimate_reg : {EST_W{1'b0}};
      m_est_theta_reg  <= (result && solve_last) ? theta_reg : {THETA_W{1'b0}};
      m_est_busy_reg   <= result && (waiting || settling || (solving && !solve_last));
      m_est_settle_reg <= result && settling;
    end
  end

  assign m_valid      = m_valid_reg;
  assign m_est_valid  = m_est_valid_reg;
  assign m_est_freq   = m_est_freq_reg;
  assign m_est_theta  = m_est_theta_reg;
  assign m_est_busy   = m_est_busy_reg;
  assign m_est_settle = m_est_settle_reg;

endmodule
