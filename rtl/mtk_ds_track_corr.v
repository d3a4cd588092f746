// ============================================================================
// mtk_ds_track_corr.v : code NCO, Farrow and despreading correlators
// ============================================================================
`include "mtk_ds_defs.vh"

module mtk_ds_track_corr (
    input  wire                     clk,
    input  wire [             16:0] stage,
    input  wire                     active,
    input  wire                     place,
    input  wire [              7:0] place_count,
    input  wire [             25:0] place_frac,
    input  wire [              7:0] count,
    input  wire [             25:0] frac,
    input  wire [             11:0] rate,
    input  wire                     open,
    input  wire                     close,
    input  wire [`MTK_DS_CHIPS-1:0] chips,
    input  wire [  `MTK_FILT_W-1:0] x0_i,
    input  wire [  `MTK_FILT_W-1:0] x0_q,
    input  wire [  `MTK_FILT_W-1:0] x1_i,
    input  wire [  `MTK_FILT_W-1:0] x1_q,
    input  wire [  `MTK_FILT_W-1:0] x2_i,
    input  wire [  `MTK_FILT_W-1:0] x2_q,
    input  wire [  `MTK_FILT_W-1:0] x3_i,
    input  wire [  `MTK_FILT_W-1:0] x3_q,
    input  wire [             87:0] sums,
    input  wire [             87:0] sums_half,
    input  wire [             27:0] energy,
    input  wire [   `MTK_SYM_W-1:0] half_i,
    input  wire [   `MTK_SYM_W-1:0] half_q,
    input  wire [              7:0] sample_low,
    input  wire [             25:0] dll_step,
    output wire [              7:0] count_next,
    output wire [             25:0] frac_next,
    output wire                     open_next,
    output wire                     close_next,
    output wire [             87:0] sums_next,
    output wire [             87:0] sums_half_next,
    output wire [             27:0] energy_next,
    output wire [   `MTK_SYM_W-1:0] half_i_next,
    output wire [   `MTK_SYM_W-1:0] half_q_next,
    output wire                     phase_load,
    output wire [             15:0] phase_next
);

  // ==========================================================================
  // Widths and stages
  // ==========================================================================
  localparam FRAC_W = 24;
  localparam NCO_W = 26;
  localparam RATE_W = 12;
  localparam COUNT_W = 8;
  localparam SUM_W = 22;
  localparam ENERGY_W = 28;
  localparam Y_W = `MTK_SYM_W;
  localparam LAG_W = 14;
  localparam LAG_DROP = 11;
  localparam [LAG_W-1:0] LAG_ONE = 14'd4096;
  localparam ENERGY_SHIFT = 5;
  localparam SQUARE_W = Y_W - ENERGY_SHIFT;
  localparam PHASE_DROP = 4;
  localparam [COUNT_W-1:0] LAST_POINT = 8'd127;
  localparam [NCO_W-1:0] STEP_NOMINAL = 26'd8388608;
  localparam [NCO_W-1:0] WRAP = 26'd16777216;

  localparam NCO_STAGE = 2;
  localparam OUT_STAGE = 13;

  // ==========================================================================
  // Code NCO, one step per beat
  // ==========================================================================
  // The step is half a half-chip per beat plus the code rate. A carry marks
  // a due point, which the NCO passed 2 x excess beats before this beat.
  wire signed [NCO_W-1:0] step = $signed(
      STEP_NOMINAL
  ) + {{(NCO_W - RATE_W) {rate[RATE_W-1]}}, rate};
  wire signed [NCO_W-1:0] advanced = $signed(frac) + step;
  wire carry = active && !place && (advanced >= $signed(WRAP));
  wire [NCO_W-1:0] excess = advanced - WRAP;
  wire lag_full = (excess[NCO_W-1:FRAC_W-1] != {(NCO_W - FRAC_W + 1) {1'b0}});
  wire [LAG_W-1:0] lag = lag_full ? LAG_ONE : {2'b00, excess[FRAC_W-2:LAG_DROP]};

  reg due_reg;
  reg [COUNT_W-1:0] index_reg;
  reg [NCO_W-1:0] frac_step_reg;
  reg [COUNT_W-1:0] count_step_reg;
  reg [LAG_W-PHASE_DROP-1:0] lag_reg;

  always @(posedge clk) begin
    if (stage[NCO_STAGE]) begin
      due_reg   <= carry;
      index_reg <= count;
      lag_reg   <= lag[LAG_W-1:PHASE_DROP];
      if (place) begin
        frac_step_reg  <= place_frac;
        count_step_reg <= place_count;
      end else if (!active) begin
        frac_step_reg  <= frac;
        count_step_reg <= count;
      end else if (carry) begin
        frac_step_reg  <= excess;
        count_step_reg <= (count == LAST_POINT) ? {COUNT_W{1'b0}} : count + 8'd1;
      end else begin
        frac_step_reg  <= advanced;
        count_step_reg <= count;
      end
    end
  end

  // DLL correction of a closed symbol, known by stage 13
  assign frac_next  = frac_step_reg + dll_step;
  assign count_next = count_step_reg;

  // ==========================================================================
  // Interpolator
  // ==========================================================================
  wire [Y_W-1:0] y_i;
  wire [Y_W-1:0] y_q;

  mtk_farrow u_farrow (
      .clk  (clk),
      .stage(stage),
      .x0_i (x0_i),
      .x0_q (x0_q),
      .x1_i (x1_i),
      .x1_q (x1_q),
      .x2_i (x2_i),
      .x2_q (x2_q),
      .x3_i (x3_i),
      .x3_q (x3_q),
      .lag  (lag),
      .y_i  (y_i),
      .y_q  (y_q)
  );

  // ==========================================================================
  // Symbol boundary
  // ==========================================================================
  // The point k = 127 sets CLOSE, and the channel's next beat starts the new
  // sums. The first CLOSE after a handoff only opens the correlators.
  reg open_reg;
  reg close_reg;
  reg [Y_W-1:0] half_i_reg;
  reg [Y_W-1:0] half_q_reg;

  always @(posedge clk) begin
    if (stage[NCO_STAGE]) begin
      open_reg  <= place ? 1'b0 : (open || close);
      close_reg <= close;
    end
  end

  wire accumulate = due_reg && open_reg;
  wire on_time = !index_reg[0];
  wire [5:0] chip_index = index_reg[6:1];
  wire [5:0] next_chip = chip_index + 6'd1;
  wire chip_now = chips[chip_index];
  wire chip_next = chips[next_chip];

  assign open_next  = open_reg;
  assign close_next = due_reg && (index_reg == LAST_POINT);

  // ==========================================================================
  // Correlator sums
  // ==========================================================================
  function [SUM_W-1:0] widen;
    input [Y_W-1:0] value;
    input negate;
    reg [SUM_W-1:0] wide;
    begin
      wide  = {{(SUM_W - Y_W) {value[Y_W-1]}}, value};
      widen = negate ? -wide : wide;
    end
  endfunction

  // Sums of the row, or the start of a symbol at CLOSE: zero, and the early
  // arm of chip 0 from the half-time sample k = 127
  wire [SUM_W-1:0] prompt_i = close_reg ? {SUM_W{1'b0}} : sums[0*SUM_W+:SUM_W];
  wire [SUM_W-1:0] prompt_q = close_reg ? {SUM_W{1'b0}} : sums[1*SUM_W+:SUM_W];
  wire [SUM_W-1:0] first_i = close_reg ? {SUM_W{1'b0}} : sums[2*SUM_W+:SUM_W];
  wire [SUM_W-1:0] first_q = close_reg ? {SUM_W{1'b0}} : sums[3*SUM_W+:SUM_W];
  wire [SUM_W-1:0] early_i = close_reg ? widen(half_i_reg, chips[0]) : sums_half[0*SUM_W+:SUM_W];
  wire [SUM_W-1:0] early_q = close_reg ? widen(half_q_reg, chips[0]) : sums_half[1*SUM_W+:SUM_W];
  wire [SUM_W-1:0] late_i = close_reg ? {SUM_W{1'b0}} : sums_half[2*SUM_W+:SUM_W];
  wire [SUM_W-1:0] late_q = close_reg ? {SUM_W{1'b0}} : sums_half[3*SUM_W+:SUM_W];
  wire [ENERGY_W-1:0] energy_base = close_reg ? {ENERGY_W{1'b0}} : energy;

  wire add_prompt = accumulate && on_time;
  wire add_first = add_prompt && !chip_index[5];
  wire add_late = accumulate && !on_time;
  wire add_early = add_late && (chip_index != 6'd63);

  reg [4*SUM_W-1:0] sums_reg;
  reg [4*SUM_W-1:0] sums_half_reg;
  reg [ENERGY_W-1:0] energy_base_reg;
  reg add_prompt_reg;

  always @(posedge clk) begin
    if (stage[OUT_STAGE]) begin
      sums_reg <= {
        add_first ? first_q + widen(y_q, chip_now) : first_q,
        add_first ? first_i + widen(y_i, chip_now) : first_i,
        add_prompt ? prompt_q + widen(y_q, chip_now) : prompt_q,
        add_prompt ? prompt_i + widen(y_i, chip_now) : prompt_i
      };
      sums_half_reg <= {
        add_late ? late_q + widen(y_q, chip_now) : late_q,
        add_late ? late_i + widen(y_i, chip_now) : late_i,
        add_early ? early_q + widen(y_q, chip_next) : early_q,
        add_early ? early_i + widen(y_i, chip_next) : early_i
      };
      energy_base_reg <= energy_base;
      add_prompt_reg <= add_prompt;
    end
  end

  // Half-time sample, the row's until a half-time point replaces it
  always @(posedge clk) begin
    if (stage[NCO_STAGE]) begin
      half_i_reg <= half_i;
      half_q_reg <= half_q;
    end else if (stage[OUT_STAGE] && due_reg && !on_time) begin
      half_i_reg <= y_i;
      half_q_reg <= y_q;
    end
  end

  assign sums_next      = sums_reg;
  assign sums_half_next = sums_half_reg;
  assign half_i_next    = half_i_reg;
  assign half_q_next    = half_q_reg;

  // ==========================================================================
  // Energy of the on-time samples
  // ==========================================================================
  wire [2*SQUARE_W-1:0] square_i;
  wire [2*SQUARE_W-1:0] square_q;

  mtk_mult #(
      .A_W(SQUARE_W),
      .B_W(SQUARE_W)
  ) u_square_i (
      .clk(clk),
      .a  (y_i[Y_W-1:ENERGY_SHIFT]),
      .b  (y_i[Y_W-1:ENERGY_SHIFT]),
      .p  (square_i)
  );

  mtk_mult #(
      .A_W(SQUARE_W),
      .B_W(SQUARE_W)
  ) u_square_q (
      .clk(clk),
      .a  (y_q[Y_W-1:ENERGY_SHIFT]),
      .b  (y_q[Y_W-1:ENERGY_SHIFT]),
      .p  (square_q)
  );

  // The squares of stage 13 come back at stage 15, the write stage
  wire [ENERGY_W-1:0] square_sum = {{(ENERGY_W - 2 * SQUARE_W) {1'b0}}, square_i} +
      {{(ENERGY_W - 2 * SQUARE_W) {1'b0}}, square_q};
  assign energy_next = add_prompt_reg ? energy_base_reg + square_sum : energy_base_reg;

  // ==========================================================================
  // Position of chip 0
  // ==========================================================================
  // The point lies 1 + lag beats before the beat that forms it.
  wire [15:0] lag_fine = {{(16 - LAG_W + PHASE_DROP) {1'b0}}, lag_reg};

  assign phase_load = accumulate && (index_reg == {COUNT_W{1'b0}});
  assign phase_next = {sample_low - 8'd1, 8'd0} - lag_fine;

endmodule
