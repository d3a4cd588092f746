// ============================================================================
// mtk_freq_est.v : feed-forward carrier offset estimate per burst
// ============================================================================
`include "mtk_defs.vh"

module mtk_freq_est #(
    parameter NUM_CHANNELS = 128,
    parameter DELAY        = 8,
    parameter WINDOW       = 64,
    parameter SETTLE       = 24,
    parameter EST_W        = `MTK_EST_W
) (
    input  wire                   clk,
    input  wire                   rst_n,
    input  wire                   s_valid,
    input  wire [ `MTK_TAG_W-1:0] s_tag,
    input  wire [`MTK_SIDE_W-1:0] s_side,
    input  wire [`MTK_LINE_W-1:0] s_line_i,
    input  wire [`MTK_LINE_W-1:0] s_line_q,
    output wire                   m_valid,
    output wire                   m_est_valid,
    output wire [      EST_W-1:0] m_est_freq,
    output wire                   m_est_busy,
    output wire                   m_est_settle
);

  // ==========================================================================
  // Widths and bank row
  // ==========================================================================
  localparam CH_W = `MTK_CH_W;
  localparam X_W = `MTK_LINE_W;
  localparam MULT_W = 16;
  localparam PROD_W = 2 * MULT_W;
  localparam Y_W = 16;
  localparam SQUARE_SUM_W = 39;
  localparam SQUARE_TERM_W = 33;
  localparam LAG_SUM_W = 27;
  localparam LAG_TERM_W = 21;
  localparam POWER_SUM_W = 26;
  localparam POWER_TERM_W = 20;
  localparam DATA_W = 18;
  localparam ANGLE_W = 20;
  localparam ENGINE_W = 2 * DATA_W + ANGLE_W;
  localparam MODE_W = 3;
  localparam COUNT_W = 7;
  localparam LAST_STAGE = 18;
  localparam RESULT_STAGE = 11;
  localparam WRITE_STAGE = 10;
  localparam HISTORY = 8;

  localparam MODE_LSB = 0;
  localparam COUNT_LSB = MODE_LSB + MODE_W;
  localparam HIST_LSB = COUNT_LSB + COUNT_W;
  localparam HIST_W = 2 * HISTORY * X_W;
  localparam YPREV_LSB = HIST_LSB + HIST_W;
  localparam SUMS_LSB = YPREV_LSB + 2 * Y_W;
  localparam SUMS_W = 2 * SQUARE_SUM_W + 4 * LAG_SUM_W;
  localparam POWER_LSB = SUMS_LSB + SUMS_W;
  localparam SQUELCH_BIT = POWER_LSB + POWER_SUM_W;
  localparam COHERENT_BIT = SQUELCH_BIT + 1;
  localparam STATE_W = COHERENT_BIT + 1;

  // Between the two passes the three CORDIC states replace the sums
  localparam SQUARE_ENGINE_LSB = SUMS_LSB;
  localparam LAG4_ENGINE_LSB = SQUARE_ENGINE_LSB + ENGINE_W;
  localparam LAG8_ENGINE_LSB = LAG4_ENGINE_LSB + ENGINE_W;

  localparam [MODE_W-1:0] MODE_IDLE = 3'd0;
  localparam [MODE_W-1:0] MODE_WAIT = 3'd1;
  localparam [MODE_W-1:0] MODE_OPEN = 3'd2;
  localparam [MODE_W-1:0] MODE_SOLVE = 3'd3;
  localparam [MODE_W-1:0] MODE_FINISH = 3'd4;
  localparam [MODE_W-1:0] MODE_SOLVE_MORE = 3'd5;
  localparam [MODE_W-1:0] MODE_SETTLE = 3'd6;

  localparam [COUNT_W-1:0] LAST_POSITION = DELAY + WINDOW - 1;
  localparam [COUNT_W-1:0] LAST_SETTLE = SETTLE - 1;
  localparam [COUNT_W-1:0] FIRST_SUM = DELAY;
  localparam [COUNT_W-1:0] SECOND_SUM = DELAY + 1;
  localparam BLOCK_W = 4;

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
  // Input capture
  // ==========================================================================
  // Only the channel, the rate, the mode flags and SQ are used here
  /* verilator lint_off UNUSEDSIGNAL */
  reg [ `MTK_TAG_W-1:0] tag_reg;
  reg [`MTK_SIDE_W-1:0] side_reg;
  /* verilator lint_on UNUSEDSIGNAL */
  reg [        X_W-1:0] line_i_reg;
  reg [        X_W-1:0] line_q_reg;

  always @(posedge clk) begin
    if (s_valid) begin
      tag_reg    <= s_tag;
      side_reg   <= s_side;
      line_i_reg <= s_line_i;
      line_q_reg <= s_line_q;
    end
  end

  wire [   CH_W-1:0] channel = tag_reg[`MTK_TAG_CH];
  wire               track = tag_reg[`MTK_TAG_TRACK];
  wire               squelch_open = side_reg[`MTK_SIDE_SQ];

  // ==========================================================================
  // Estimate bank
  // ==========================================================================
  wire [STATE_W-1:0] bank_rd_data;
  wire [STATE_W-1:0] bank_wr_data;

  mtk_ctx_bank #(
      .DEPTH (NUM_CHANNELS),
      .WIDTH (STATE_W),
      .ADDR_W(CH_W)
  ) u_estimate_bank (
      .clk    (clk),
      .rst_n  (rst_n),
      .rd_en  (s_valid),
      .rd_addr(s_tag[`MTK_TAG_CH]),
      .rd_data(bank_rd_data),
      .wr_en  (stage[WRITE_STAGE]),
      .wr_addr(channel),
      .wr_data(bank_wr_data)
  );

  // A clear, a reacquire or the opening squelch arms the channel with empty
  // history and sums
  wire               squelch_rise = squelch_open && !bank_rd_data[SQUELCH_BIT];
  wire               restart = tag_reg[`MTK_TAG_CLR] || tag_reg[`MTK_TAG_REACQ] || squelch_rise;
  wire [STATE_W-1:0] row = restart ? {{(STATE_W - MODE_W) {1'b0}}, MODE_WAIT} : bank_rd_data;
  wire [ MODE_W-1:0] mode = row[MODE_LSB+:MODE_W];
  wire [COUNT_W-1:0] count = row[COUNT_LSB+:COUNT_W];
  wire               coherent = row[COHERENT_BIT];

  // ==========================================================================
  // Window control
  // ==========================================================================
  reg  [COUNT_W-1:0] position;
  reg  [ MODE_W-1:0] mode_next;
  reg  [COUNT_W-1:0] count_next;
  reg                accumulate;
  reg                fresh;
  reg                block_check;

  always @(*) begin
    position    = count;
    mode_next   = mode;
    count_next  = count;
    accumulate  = 1'b0;
    fresh       = 1'b0;
    block_check = 1'b0;
    if (track) begin
      mode_next = MODE_IDLE;
    end else begin
      case (mode)
        MODE_WAIT, MODE_OPEN: begin
          if (mode == MODE_WAIT) begin
            position = {COUNT_W{1'b0}};
          end
          if (mode == MODE_OPEN || squelch_open) begin
            mode_next = (position == LAST_POSITION) ? MODE_SOLVE : MODE_OPEN;
            count_next = position + 1'b1;
            accumulate = (position >= DELAY);
            fresh = (position == DELAY);
            block_check = (position > FIRST_SUM) &&
                (position[BLOCK_W-1:0] == FIRST_SUM[BLOCK_W-1:0]);
          end
        end
        MODE_SOLVE:      mode_next = MODE_SOLVE_MORE;
        MODE_SOLVE_MORE: mode_next = MODE_FINISH;
        // A window that fails the coherence test is followed at once by
        // another. The history runs on, so it starts at the first sum.
        MODE_FINISH: begin
          if (coherent) begin
            mode_next  = MODE_SETTLE;
            count_next = {COUNT_W{1'b0}};
          end else begin
            mode_next  = MODE_OPEN;
            count_next = DELAY;
          end
        end
        // The filters still hold samples from before the estimate
        MODE_SETTLE: begin
          mode_next  = (count == LAST_SETTLE) ? MODE_IDLE : MODE_SETTLE;
          count_next = count + 1'b1;
        end
        default:         mode_next = MODE_IDLE;
      endcase
    end
  end

  wire busy = !track && (mode == MODE_WAIT || mode == MODE_OPEN || mode == MODE_SOLVE ||
      mode == MODE_SOLVE_MORE || (mode == MODE_FINISH && !coherent) || mode == MODE_SETTLE);
  wire first_pass = !track && (mode == MODE_SOLVE);
  wire middle_pass = !track && (mode == MODE_SOLVE_MORE);
  wire last_pass = !track && (mode == MODE_FINISH);
  wire estimate_due = last_pass && coherent;
  wire settle = !track && (mode == MODE_SETTLE);

  reg [STATE_W-1:HIST_LSB] row_reg;
  reg [MODE_W-1:0] mode_next_reg;
  reg [COUNT_W-1:0] count_next_reg;
  reg accumulate_reg;
  reg fresh_reg;
  reg block_check_reg;
  reg busy_reg;
  reg estimate_due_reg;
  reg settle_reg;
  reg first_pass_reg;
  reg middle_pass_reg;
  reg last_pass_reg;

  always @(posedge clk) begin
    if (stage[1]) begin
      row_reg          <= row[STATE_W-1:HIST_LSB];
      mode_next_reg    <= mode_next;
      count_next_reg   <= count_next;
      accumulate_reg   <= accumulate;
      fresh_reg        <= fresh;
      block_check_reg  <= block_check;
      busy_reg         <= busy;
      estimate_due_reg <= estimate_due;
      settle_reg       <= settle;
      first_pass_reg   <= first_pass;
      middle_pass_reg  <= middle_pass;
      last_pass_reg    <= last_pass;
    end
  end

  // ==========================================================================
  // Row fields
  // ==========================================================================
  localparam EXT_W = MULT_W - X_W;

  function [MULT_W-1:0] widen;
    input [X_W-1:0] value;
    begin
      widen = {{EXT_W{value[X_W-1]}}, value};
    end
  endfunction

  wire signed [MULT_W-1:0] x_i = widen(line_i_reg);
  wire signed [MULT_W-1:0] x_q = widen(line_q_reg);
  wire signed [MULT_W-1:0] lag4_i = widen(row_reg[HIST_LSB+6*X_W+:X_W]);
  wire signed [MULT_W-1:0] lag4_q = widen(row_reg[HIST_LSB+7*X_W+:X_W]);
  wire signed [MULT_W-1:0] lag8_i = widen(row_reg[HIST_LSB+14*X_W+:X_W]);
  wire signed [MULT_W-1:0] lag8_q = widen(row_reg[HIST_LSB+15*X_W+:X_W]);
  wire signed [Y_W-1:0] y_prev_re = row_reg[YPREV_LSB+:Y_W];
  wire signed [Y_W-1:0] y_prev_im = row_reg[YPREV_LSB+Y_W+:Y_W];

  localparam SQUARE_SUM_LSB = SUMS_LSB;
  localparam LAG4_SUM_LSB = SQUARE_SUM_LSB + 2 * SQUARE_SUM_W;
  localparam LAG8_SUM_LSB = LAG4_SUM_LSB + 2 * LAG_SUM_W;

  wire [SQUARE_SUM_W-1:0] square_sum_re = row_reg[SQUARE_SUM_LSB+:SQUARE_SUM_W];
  wire [SQUARE_SUM_W-1:0] square_sum_im = row_reg[SQUARE_SUM_LSB+SQUARE_SUM_W+:SQUARE_SUM_W];
  wire [LAG_SUM_W-1:0] lag4_sum_re = row_reg[LAG4_SUM_LSB+:LAG_SUM_W];
  wire [LAG_SUM_W-1:0] lag4_sum_im = row_reg[LAG4_SUM_LSB+LAG_SUM_W+:LAG_SUM_W];
  wire [LAG_SUM_W-1:0] lag8_sum_re = row_reg[LAG8_SUM_LSB+:LAG_SUM_W];
  wire [LAG_SUM_W-1:0] lag8_sum_im = row_reg[LAG8_SUM_LSB+LAG_SUM_W+:LAG_SUM_W];
  wire [POWER_SUM_W-1:0] power_sum = row_reg[POWER_LSB+:POWER_SUM_W];

  // ==========================================================================
  // Multiplier schedule
  // ==========================================================================
  // Stage 2: square, (x_i + x_q)(x_i - x_q) and x_i x_q, lag-4 real part
  // Stage 3: lag-8 real part, lag-4 imaginary part
  // Stage 4: lag-8 imaginary part, power
  // Stage 5: lag 1 of the squares
  reg signed [MULT_W-1:0] mult_a[0:3];
  reg signed [MULT_W-1:0] mult_b[0:3];
  wire [PROD_W-1:0] product[0:3];

  reg signed [Y_W-1:0] y_re_reg;
  reg signed [Y_W-1:0] y_im_reg;

  always @(*) begin
    mult_a[0] = x_i + x_q;
    mult_b[0] = x_i - x_q;
    mult_a[1] = x_i;
    mult_b[1] = x_q;
    mult_a[2] = x_i;
    mult_b[2] = lag4_i;
    mult_a[3] = x_q;
    mult_b[3] = lag4_q;
    if (stage[3]) begin
      mult_a[0] = x_i;
      mult_b[0] = lag8_i;
      mult_a[1] = x_q;
      mult_b[1] = lag8_q;
      mult_a[2] = x_q;
      mult_b[2] = lag4_i;
      mult_a[3] = x_i;
      mult_b[3] = lag4_q;
    end else if (stage[4]) begin
      mult_a[0] = x_q;
      mult_b[0] = lag8_i;
      mult_a[1] = x_i;
      mult_b[1] = lag8_q;
      mult_a[2] = x_i;
      mult_b[2] = x_i;
      mult_a[3] = x_q;
      mult_b[3] = x_q;
    end else if (stage[5]) begin
      mult_a[0] = y_re_reg;
      mult_b[0] = y_prev_re;
      mult_a[1] = y_im_reg;
      mult_b[1] = y_prev_im;
      mult_a[2] = y_im_reg;
      mult_b[2] = y_prev_re;
      mult_a[3] = y_re_reg;
      mult_b[3] = y_prev_im;
    end
  end

  genvar m;
  generate
    for (m = 0; m < 4; m = m + 1) begin : g_mult
      mtk_mult #(
          .A_W(MULT_W),
          .B_W(MULT_W)
      ) u_mult (
          .clk(clk),
          .a  (mult_a[m]),
          .b  (mult_b[m]),
          .p  (product[m])
      );
    end
  endgenerate

  wire signed [PROD_W-1:0] p0 = product[0];
  wire signed [PROD_W-1:0] p1 = product[1];
  wire signed [PROD_W-1:0] p2 = product[2];
  wire signed [PROD_W-1:0] p3 = product[3];

  // ==========================================================================
  // Square, scaled by 2^-4 with rounding
  // ==========================================================================
  // The magnitudes stay below 2^15, so the square needs no saturation.
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [PROD_W-1:0] square_re_round = p0 + 32'sd8;
  wire signed [PROD_W-1:0] square_im_round = p1 + 32'sd4;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (stage[4]) begin
      y_re_reg <= square_re_round[4+:Y_W];
      y_im_reg <= square_im_round[3+:Y_W];
    end
  end

  // ==========================================================================
  // Lag terms
  // ==========================================================================
  // The products of 10-bit samples fit 19 bits and their sums 21, so the
  // low product bits are added modulo 2^21.
  reg [LAG_TERM_W-1:0] lag4_term_re_reg;
  reg [LAG_TERM_W-1:0] lag4_term_im_reg;
  reg [LAG_TERM_W-1:0] lag8_term_re_reg;
  reg [LAG_TERM_W-1:0] lag8_term_im_reg;
  reg [SQUARE_TERM_W-1:0] square_term_re_reg;
  reg [SQUARE_TERM_W-1:0] square_term_im_reg;
  reg [POWER_TERM_W-1:0] power_term_reg;

  always @(posedge clk) begin
    if (stage[4]) begin
      lag4_term_re_reg <= p2[LAG_TERM_W-1:0] + p3[LAG_TERM_W-1:0];
    end
    if (stage[5]) begin
      lag4_term_im_reg <= p2[LAG_TERM_W-1:0] - p3[LAG_TERM_W-1:0];
      lag8_term_re_reg <= p0[LAG_TERM_W-1:0] + p1[LAG_TERM_W-1:0];
    end
    if (stage[6]) begin
      lag8_term_im_reg <= p0[LAG_TERM_W-1:0] - p1[LAG_TERM_W-1:0];
      power_term_reg   <= p2[POWER_TERM_W-1:0] + p3[POWER_TERM_W-1:0];
    end
    if (stage[7]) begin
      square_term_re_reg <= {p0[PROD_W-1], p0} + {p1[PROD_W-1], p1};
      square_term_im_reg <= {p2[PROD_W-1], p2} - {p3[PROD_W-1], p3};
    end
  end

  // ==========================================================================
  // Window sums
  // ==========================================================================
  // Every 16 samples the sums so far are tested, and a window that fails
  // starts again with the current sample. The verdict is ready at stage 6.
  reg  coherent_reg;
  wire block_restart = block_check_reg && !coherent_reg;
  wire fresh_now = fresh_reg || block_restart;

  function [LAG_SUM_W-1:0] lag_add;
    input [LAG_SUM_W-1:0] sum;
    input [LAG_TERM_W-1:0] term;
    input enable;
    begin
      lag_add = (fresh_now ? {LAG_SUM_W{1'b0}} : sum) +
          (enable ? {{(LAG_SUM_W - LAG_TERM_W) {term[LAG_TERM_W-1]}}, term} : {LAG_SUM_W{1'b0}});
    end
  endfunction

  localparam LOW_W = 20;
  localparam HIGH_W = SQUARE_SUM_W - LOW_W;

  wire [SQUARE_SUM_W-1:0] square_add_re = accumulate_reg ? {
    {(SQUARE_SUM_W - SQUARE_TERM_W) {square_term_re_reg[SQUARE_TERM_W-1]}}, square_term_re_reg
  } : {SQUARE_SUM_W{1'b0}};
  wire [SQUARE_SUM_W-1:0] square_add_im = accumulate_reg ? {
    {(SQUARE_SUM_W - SQUARE_TERM_W) {square_term_im_reg[SQUARE_TERM_W-1]}}, square_term_im_reg
  } : {SQUARE_SUM_W{1'b0}};

  // The first summed position of a window starts from zero
  wire [SQUARE_SUM_W-1:0] square_base_re = fresh_now ? {SQUARE_SUM_W{1'b0}} : square_sum_re;
  wire [SQUARE_SUM_W-1:0] square_base_im = fresh_now ? {SQUARE_SUM_W{1'b0}} : square_sum_im;
  wire [POWER_SUM_W-1:0] power_base = fresh_now ? {POWER_SUM_W{1'b0}} : power_sum;

  reg [LAG_SUM_W-1:0] lag4_re_reg;
  reg [LAG_SUM_W-1:0] lag4_im_reg;
  reg [LAG_SUM_W-1:0] lag8_re_reg;
  reg [LAG_SUM_W-1:0] lag8_im_reg;
  reg [SQUARE_SUM_W-1:0] square_re_reg;
  reg [SQUARE_SUM_W-1:0] square_im_reg;
  reg [POWER_SUM_W-1:0] power_reg;
  reg square_carry_re_reg;
  reg square_carry_im_reg;

  always @(posedge clk) begin
    if (stage[6]) begin
      lag4_re_reg <= lag_add(lag4_sum_re, lag4_term_re_reg, accumulate_reg);
      lag4_im_reg <= lag_add(lag4_sum_im, lag4_term_im_reg, accumulate_reg);
    end
    if (stage[7]) begin
      lag8_re_reg <= lag_add(lag8_sum_re, lag8_term_re_reg, accumulate_reg);
      lag8_im_reg <= lag_add(lag8_sum_im, lag8_term_im_reg, accumulate_reg);
    end
    if (stage[7]) begin
      power_reg <= power_base + (accumulate_reg ?
          {{(POWER_SUM_W - POWER_TERM_W) {1'b0}}, power_term_reg} : {POWER_SUM_W{1'b0}});
    end
    // The 39-bit sums of the squares are added in two halves
    if (stage[8]) begin
      {square_carry_re_reg, square_re_reg[LOW_W-1:0]} <=
          {1'b0, square_base_re[LOW_W-1:0]} + {1'b0, square_add_re[LOW_W-1:0]};
      {square_carry_im_reg, square_im_reg[LOW_W-1:0]} <=
          {1'b0, square_base_im[LOW_W-1:0]} + {1'b0, square_add_im[LOW_W-1:0]};
    end
    if (stage[9]) begin
      square_re_reg[SQUARE_SUM_W-1:LOW_W] <= square_base_re[SQUARE_SUM_W-1:LOW_W] +
          square_add_re[SQUARE_SUM_W-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, square_carry_re_reg};
      square_im_reg[SQUARE_SUM_W-1:LOW_W] <= square_base_im[SQUARE_SUM_W-1:LOW_W] +
          square_add_im[SQUARE_SUM_W-1:LOW_W] + {{(HIGH_W - 1) {1'b0}}, square_carry_im_reg};
    end
  end

  // ==========================================================================
  // Coherence test of the window
  // ==========================================================================
  // The window passes when abs(S4) >= 7/16 of the sum of abs(x)^2, and the
  // sums of each 16-sample check when abs(S4) >= 5/16 of it, with abs(S4)
  // taken as max + min / 2 of the absolute components.
  localparam MAG_W = LAG_SUM_W + 1;
  localparam COHERENCE_W = MAG_W + 4;

  reg [LAG_SUM_W-1:0] abs_re_reg;
  reg [LAG_SUM_W-1:0] abs_im_reg;
  reg [LAG_SUM_W-1:0] larger_reg;
  reg [LAG_SUM_W-2:0] half_smaller_reg;
  reg [MAG_W-1:0] magnitude_reg;
  reg [COHERENCE_W-1:0] power_limit_reg;

  always @(posedge clk) begin
    if (stage[2]) begin
      abs_re_reg <= lag4_sum_re[LAG_SUM_W-1] ? -lag4_sum_re : lag4_sum_re;
      abs_im_reg <= lag4_sum_im[LAG_SUM_W-1] ? -lag4_sum_im : lag4_sum_im;
    end
    if (stage[3]) begin
      larger_reg <= (abs_re_reg > abs_im_reg) ? abs_re_reg : abs_im_reg;
      half_smaller_reg <= (abs_re_reg > abs_im_reg) ? abs_im_reg[LAG_SUM_W-1:1] : abs_re_reg[LAG_SUM_W-1:1];
      if (block_check_reg) begin
        power_limit_reg <= {{(COHERENCE_W - POWER_SUM_W - 2) {1'b0}}, power_sum, 2'b00} +
            {{(COHERENCE_W - POWER_SUM_W) {1'b0}}, power_sum};
      end else begin
        power_limit_reg <= {{(COHERENCE_W - POWER_SUM_W - 3) {1'b0}}, power_sum, 3'b000} -
            {{(COHERENCE_W - POWER_SUM_W) {1'b0}}, power_sum};
      end
    end
    if (stage[4]) begin
      magnitude_reg <= {1'b0, larger_reg} + {2'b00, half_smaller_reg};
    end
    if (stage[5]) begin
      coherent_reg <= ({magnitude_reg, 4'b0000} >= power_limit_reg);
    end
  end

  // ==========================================================================
  // Angles
  // ==========================================================================
  // First pass: normalise (stages 2 and 3), pre-rotate (4), iterations 0
  // to 4 (5 to 9). Middle pass: iterations 5 to 12 (2 to 9). Last pass:
  // iterations 13 to 15 (2 to 4). The state is kept in the row in between.
  wire norm_en = stage[2] && first_pass_reg;
  wire scale_en = stage[3] && first_pass_reg;
  wire start_en = stage[4] && first_pass_reg;
  wire resume_en = stage[1] && (middle_pass || last_pass);
  wire step_en = (first_pass_reg && (stage[5] || stage[6] || stage[7] || stage[8] || stage[9])) ||
      (middle_pass_reg && (stage[2] || stage[3] || stage[4] || stage[5] || stage[6] ||
                           stage[7] || stage[8] || stage[9])) ||
      (last_pass_reg && (stage[2] || stage[3] || stage[4]));

  // The index is registered to keep its decode off the iteration
  reg [3:0] step_index_reg;

  always @(posedge clk) begin
    if (stage[1]) begin
      step_index_reg <= last_pass ? 4'd13 : middle_pass ? 4'd5 : 4'd0;
    end else if (step_en) begin
      step_index_reg <= step_index_reg + 4'd1;
    end
  end

  wire [ENGINE_W-1:0] square_engine;
  wire [ENGINE_W-1:0] lag4_engine;
  wire [ENGINE_W-1:0] lag8_engine;

  mtk_freq_cordic #(
      .Z_W(SQUARE_SUM_W)
  ) u_square_cordic (
      .clk         (clk),
      .z_re        (square_sum_re),
      .z_im        (square_sum_im),
      .norm_en     (norm_en),
      .scale_en    (scale_en),
      .start_en    (start_en),
      .resume_en   (resume_en),
      .resume_x    (row[SQUARE_ENGINE_LSB+:DATA_W]),
      .resume_y    (row[SQUARE_ENGINE_LSB+DATA_W+:DATA_W]),
      .resume_angle(row[SQUARE_ENGINE_LSB+2*DATA_W+:ANGLE_W]),
      .step_en     (step_en),
      .step_index  (step_index_reg),
      .x           (square_engine[0+:DATA_W]),
      .y           (square_engine[DATA_W+:DATA_W]),
      .angle       (square_engine[2*DATA_W+:ANGLE_W])
  );

  mtk_freq_cordic #(
      .Z_W(LAG_SUM_W)
  ) u_lag4_cordic (
      .clk         (clk),
      .z_re        (lag4_sum_re),
      .z_im        (lag4_sum_im),
      .norm_en     (norm_en),
      .scale_en    (scale_en),
      .start_en    (start_en),
      .resume_en   (resume_en),
      .resume_x    (row[LAG4_ENGINE_LSB+:DATA_W]),
      .resume_y    (row[LAG4_ENGINE_LSB+DATA_W+:DATA_W]),
      .resume_angle(row[LAG4_ENGINE_LSB+2*DATA_W+:ANGLE_W]),
      .step_en     (step_en),
      .step_index  (step_index_reg),
      .x           (lag4_engine[0+:DATA_W]),
      .y           (lag4_engine[DATA_W+:DATA_W]),
      .angle       (lag4_engine[2*DATA_W+:ANGLE_W])
  );

  mtk_freq_cordic #(
      .Z_W(LAG_SUM_W)
  ) u_lag8_cordic (
      .clk         (clk),
      .z_re        (lag8_sum_re),
      .z_im        (lag8_sum_im),
      .norm_en     (norm_en),
      .scale_en    (scale_en),
      .start_en    (start_en),
      .resume_en   (resume_en),
      .resume_x    (row[LAG8_ENGINE_LSB+:DATA_W]),
      .resume_y    (row[LAG8_ENGINE_LSB+DATA_W+:DATA_W]),
      .resume_angle(row[LAG8_ENGINE_LSB+2*DATA_W+:ANGLE_W]),
      .step_en     (step_en),
      .step_index  (step_index_reg),
      .x           (lag8_engine[0+:DATA_W]),
      .y           (lag8_engine[DATA_W+:DATA_W]),
      .angle       (lag8_engine[2*DATA_W+:ANGLE_W])
  );

  wire [ANGLE_W-1:0] square_angle = square_engine[2*DATA_W+:ANGLE_W];
  wire [ANGLE_W-1:0] lag4_angle = lag4_engine[2*DATA_W+:ANGLE_W];
  wire [ANGLE_W-1:0] lag8_angle = lag8_engine[2*DATA_W+:ANGLE_W];

  // ==========================================================================
  // Offset from the three angles
  // ==========================================================================
  // Units of 2^-20 of the symbol rate. The lag-1 angle of the squares is
  // pi f / Rs and is doubled. On the alternating preamble the lag-4 sum
  // points half a turn away from 2 pi f / Rs, so its sign bit is flipped,
  // and the lag-8 angle is 4 pi f / Rs, so it is halved. Each finer angle
  // takes its whole turns from the coarser offset.
  localparam OFFSET_W = 22;
  localparam [OFFSET_W-1:0] HALF_LAG4 = 22'd524288;
  localparam [OFFSET_W-1:0] HALF_LAG8 = 22'd262144;
  localparam [OFFSET_W-1:0] TURN_LAG4 = 22'h30_0000;
  localparam [OFFSET_W-1:0] TURN_LAG8 = 22'h38_0000;

  wire [OFFSET_W-1:0] square_offset = {square_angle[ANGLE_W-1], square_angle, 1'b0};
  wire [OFFSET_W-1:0] lag4_offset = {
    {(OFFSET_W - ANGLE_W + 1) {~lag4_angle[ANGLE_W-1]}}, lag4_angle[ANGLE_W-2:0]
  };
  wire [OFFSET_W-1:0] lag8_offset = {
    {(OFFSET_W - ANGLE_W + 1) {lag8_angle[ANGLE_W-1]}}, lag8_angle[ANGLE_W-1:1]
  };

  reg [OFFSET_W-1:0] lag4_offset_reg;
  reg [OFFSET_W-1:0] lag8_offset_reg;
  reg [OFFSET_W-1:0] lag4_turns_reg;
  reg [OFFSET_W-1:0] lag4_resolved_reg;
  reg [OFFSET_W-1:0] lag8_turns_reg;
  reg signed [OFFSET_W-1:0] offset_reg;

  wire [OFFSET_W-1:0] lag4_resolved = lag4_offset_reg + (lag4_turns_reg & TURN_LAG4);
  wire [OFFSET_W-1:0] lag8_resolved = lag8_offset_reg + (lag8_turns_reg & TURN_LAG8);

  // The offset is known modulo twice the symbol rate, so every step folds
  // it into -Rs to Rs rather than clamping it.
  always @(posedge clk) begin
    if (stage[5]) begin
      lag4_offset_reg <= lag4_offset;
      lag8_offset_reg <= lag8_offset;
      lag4_turns_reg  <= square_offset - lag4_offset + HALF_LAG4;
    end
    if (stage[6]) begin
      lag4_resolved_reg <= {lag4_resolved[OFFSET_W-2], lag4_resolved[OFFSET_W-2:0]};
    end
    if (stage[7]) begin
      lag8_turns_reg <= lag4_resolved_reg - lag8_offset_reg + HALF_LAG8;
    end
    if (stage[8]) begin
      offset_reg <= {lag8_resolved[OFFSET_W-2], lag8_resolved[OFFSET_W-2:0]};
    end
  end

  // ==========================================================================
  // Frequency-word units, 4 fraction bits: offset / (4 D), rounded
  // ==========================================================================
  /* verilator lint_off UNUSEDSIGNAL */
  reg signed [OFFSET_W-1:0] offset_round;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(*) begin
    case (tag_reg[`MTK_TAG_RATE])
      `MTK_RATE_4K8: offset_round = (offset_reg + 22'sd4) >>> 3;
      `MTK_RATE_2K4: offset_round = (offset_reg + 22'sd8) >>> 4;
      default:       offset_round = (offset_reg + 22'sd2) >>> 2;
    endcase
  end

  reg [EST_W-1:0] estimate_reg;

  always @(posedge clk) begin
    if (stage[9] && estimate_due_reg) begin
      estimate_reg <= offset_round[EST_W-1:0];
    end
  end

  // ==========================================================================
  // Row write-back
  // ==========================================================================
  wire [SUMS_W-1:0] sums = {
    lag8_im_reg, lag8_re_reg, lag4_im_reg, lag4_re_reg, square_im_reg, square_re_reg
  };
  wire [SUMS_W-1:0] engines = {
    {(SUMS_W - 3 * ENGINE_W) {1'b0}}, lag8_engine, lag4_engine, square_engine
  };

  // The verdict of the first pass is held until the last
  wire coherent_write = first_pass_reg ? coherent_reg : middle_pass_reg && row_reg[COHERENT_BIT];

  assign bank_wr_data = {
    coherent_write,
    squelch_open,
    power_reg,
    (first_pass_reg || middle_pass_reg) ? engines : sums,
    y_im_reg,
    y_re_reg,
    row_reg[HIST_LSB+:HIST_W-2*X_W],
    line_q_reg,
    line_i_reg,
    block_restart ? SECOND_SUM : count_next_reg,
    mode_next_reg
  };

  // ==========================================================================
  // Outputs
  // ==========================================================================
  // The result is held from RESULT_STAGE so that it leaves with the filter
  // array outputs of the same sample.
  reg estimate_hold_reg;
  reg busy_hold_reg;
  reg settle_hold_reg;
  reg m_valid_reg;
  reg m_est_valid_reg;
  reg m_est_busy_reg;
  reg m_est_settle_reg;

  always @(posedge clk) begin
    if (stage[RESULT_STAGE]) begin
      estimate_hold_reg <= estimate_due_reg;
      busy_hold_reg     <= busy_reg;
      settle_hold_reg   <= settle_reg;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      m_valid_reg      <= 1'b0;
      m_est_valid_reg  <= 1'b0;
      m_est_busy_reg   <= 1'b0;
      m_est_settle_reg <= 1'b0;
    end else begin
      m_valid_reg      <= stage[LAST_STAGE-1];
      m_est_valid_reg  <= stage[LAST_STAGE-1] && estimate_hold_reg;
      m_est_busy_reg   <= stage[LAST_STAGE-1] && busy_hold_reg;
      m_est_settle_reg <= stage[LAST_STAGE-1] && settle_hold_reg;
    end
  end

  assign m_valid      = m_valid_reg;
  assign m_est_valid  = m_est_valid_reg;
  assign m_est_freq   = m_est_valid_reg ? estimate_reg : {EST_W{1'b0}};
  assign m_est_busy   = m_est_busy_reg;
  assign m_est_settle = m_est_settle_reg;

endmodule
