// ============================================================================
// mtk_filter_mac.v : one multiplier lane of the filter array
// ============================================================================
module mtk_filter_mac #(
    parameter PRE_W         = 11,
    parameter COEF_W        = 12,
    parameter ACC_W         = 24,
    parameter CYCLE_W       = 4,
    parameter FIRST_FILTER  = 0,
    parameter FIRST_TAP     = 0,
    parameter FIRST_LEN     = 14,
    parameter SECOND_FILTER = 0,
    parameter SECOND_TAP    = 0,
    parameter SECOND_LEN    = 0,
    parameter HAS_EARLY     = 1,
    parameter ROUND_BIAS    = 0
) (
    input wire clk,

    input wire [33*PRE_W-1:0] operands_i,
    input wire [33*PRE_W-1:0] operands_q,

    input wire               issue_valid,
    input wire [CYCLE_W-1:0] issue_cycle,
    input wire               product_valid,

    output wire                    lane_issue,
    output wire [       ACC_W-1:0] late_acc_i,
    output wire [       ACC_W-1:0] late_acc_q,
    output wire [PRE_W+COEF_W-1:0] late_product_i,
    output wire [PRE_W+COEF_W-1:0] late_product_q,
    output wire [       ACC_W-1:0] early_i,
    output wire [       ACC_W-1:0] early_q
);

  // ==========================================================================
  // Filter codes and operand layout
  // ==========================================================================
  localparam FILTER_W = 3;
  localparam TAP_W = 5;
  localparam INDEX_W = 6;
  localparam integer SUMS = 17;
  localparam OPERANDS = 33;
  localparam PADDED = 1 << INDEX_W;
  // Codes 3 and 4 are the odd (b) filters
  localparam FILTER_FIRST_ODD = 3;
  localparam PROD_W = PRE_W + COEF_W;
  localparam integer RUN_LEN = FIRST_LEN + SECOND_LEN;
  localparam FIRST_ODD = (FIRST_FILTER >= FILTER_FIRST_ODD);
  localparam SECOND_ODD = (SECOND_FILTER >= FILTER_FIRST_ODD);

  localparam [CYCLE_W-1:0] FIRST_LEN_C = FIRST_LEN[CYCLE_W-1:0];
  localparam integer FIRST_END = FIRST_LEN - 1;
  localparam [CYCLE_W-1:0] FIRST_END_C = FIRST_END[CYCLE_W-1:0];
  localparam [CYCLE_W-1:0] RUN_LEN_C = RUN_LEN[CYCLE_W-1:0];
  localparam [TAP_W-1:0] FIRST_TAP_C = FIRST_TAP[TAP_W-1:0];
  localparam [TAP_W-1:0] SECOND_TAP_C = SECOND_TAP[TAP_W-1:0];
  localparam [FILTER_W-1:0] FIRST_FILTER_C = FIRST_FILTER[FILTER_W-1:0];
  localparam [FILTER_W-1:0] SECOND_FILTER_C = SECOND_FILTER[FILTER_W-1:0];
  localparam [INDEX_W-1:0] DIFF_BASE_C = SUMS[INDEX_W-1:0];
  localparam [ACC_W-1:0] ROUND_BIAS_C = ROUND_BIAS[ACC_W-1:0];

  // ==========================================================================
  // Issue: operand and coefficient of this cycle
  // ==========================================================================
  wire                in_first = (issue_cycle < FIRST_LEN_C);
  wire [ CYCLE_W-1:0] run_offset = in_first ? issue_cycle : issue_cycle - FIRST_LEN_C;
  wire [   TAP_W-1:0] run_tap = in_first ? FIRST_TAP_C : SECOND_TAP_C;
  wire [   TAP_W-1:0] tap = run_tap + {{(TAP_W - CYCLE_W) {1'b0}}, run_offset};
  wire [FILTER_W-1:0] filter_sel = in_first ? FIRST_FILTER_C : SECOND_FILTER_C;
  wire                odd = in_first ? FIRST_ODD : SECOND_ODD;
  wire [ INDEX_W-1:0] index = {1'b0, tap} + (odd ? DIFF_BASE_C : {INDEX_W{1'b0}});

  assign lane_issue = issue_valid && (issue_cycle < RUN_LEN_C);

  wire [COEF_W-1:0] coeff;
  wire [COEF_W-1:0] coeff_gated = lane_issue ? coeff : {COEF_W{1'b0}};

  // Padded to the index range so that no select passes the end
  wire [PADDED*PRE_W-1:0] padded_i = {{(PADDED - OPERANDS) * PRE_W{1'b0}}, operands_i};
  wire [PADDED*PRE_W-1:0] padded_q = {{(PADDED - OPERANDS) * PRE_W{1'b0}}, operands_q};
  wire [PRE_W-1:0] operand_i = lane_issue ? padded_i[index*PRE_W+:PRE_W] : {PRE_W{1'b0}};
  wire [PRE_W-1:0] operand_q = lane_issue ? padded_q[index*PRE_W+:PRE_W] : {PRE_W{1'b0}};

  mtk_filter_coeffs u_coeffs (
      .filter_sel(filter_sel),
      .tap       (tap),
      .coeff     (coeff)
  );

  // ==========================================================================
  // Multipliers, shared coefficient
  // ==========================================================================
  wire [PROD_W-1:0] product_i;
  wire [PROD_W-1:0] product_q;

  mtk_mult #(
      .A_W(PRE_W),
      .B_W(COEF_W)
  ) u_mult_i (
      .clk(clk),
      .a  (operand_i),
      .b  (coeff_gated),
      .p  (product_i)
  );

  mtk_mult #(
      .A_W(PRE_W),
      .B_W(COEF_W)
  ) u_mult_q (
      .clk(clk),
      .a  (operand_q),
      .b  (coeff_gated),
      .p  (product_q)
  );

  // ==========================================================================
  // Accumulators
  // ==========================================================================
  // Each run starts from its first product. The first run of a lane carries
  // the rounding bias of the filter output that it belongs to.
  // The product cycle is the issue cycle two clocks later, so the run starts
  // are decoded at issue and follow the multiplier stages in registers.
  reg [1:0] first_start_reg;
  reg [1:0] second_start_reg;

  always @(posedge clk) begin
    first_start_reg  <= {first_start_reg[0], issue_cycle == {CYCLE_W{1'b0}}};
    second_start_reg <= {second_start_reg[0], issue_cycle == FIRST_LEN_C};
  end

  wire             run_start = first_start_reg[1] || second_start_reg[1];
  wire [ACC_W-1:0] start_value = first_start_reg[1] ? ROUND_BIAS_C : {ACC_W{1'b0}};
  wire [ACC_W-1:0] product_i_ext = {{(ACC_W - PROD_W) {product_i[PROD_W-1]}}, product_i};
  wire [ACC_W-1:0] product_q_ext = {{(ACC_W - PROD_W) {product_q[PROD_W-1]}}, product_q};
  reg  [ACC_W-1:0] acc_i_reg;
  reg  [ACC_W-1:0] acc_q_reg;
  wire [ACC_W-1:0] acc_i_next = (run_start ? start_value : acc_i_reg) + product_i_ext;
  wire [ACC_W-1:0] acc_q_next = (run_start ? start_value : acc_q_reg) + product_q_ext;

  always @(posedge clk) begin
    if (product_valid) begin
      acc_i_reg <= acc_i_next;
      acc_q_reg <= acc_q_next;
    end
  end

  assign late_acc_i     = acc_i_reg;
  assign late_acc_q     = acc_q_reg;
  assign late_product_i = product_i;
  assign late_product_q = product_q;

  // First run held for the output stage
  generate
    if (HAS_EARLY != 0) begin : g_early
      reg [ACC_W-1:0] early_i_reg;
      reg [ACC_W-1:0] early_q_reg;
      reg [      1:0] first_end_reg;

      always @(posedge clk) begin
        first_end_reg <= {first_end_reg[0], issue_cycle == FIRST_END_C};
      end

      always @(posedge clk) begin
        if (product_valid && first_end_reg[1]) begin
          early_i_reg <= acc_i_next;
          early_q_reg <= acc_q_next;
        end
      end

      assign early_i = early_i_reg;
      assign early_q = early_q_reg;
    end else begin : g_no_early
      assign early_i = {ACC_W{1'b0}};
      assign early_q = {ACC_W{1'b0}};
    end
  endgenerate

endmodule
