// ============================================================================
// mtk_farrow.v : cubic Lagrange Farrow interpolator, I and Q
// ============================================================================
`include "mtk_defs.vh"

module mtk_farrow (
    input  wire                   clk,
    // The slot sequence is shared, and each block uses only its own cycles
    /* verilator lint_off UNUSEDSIGNAL */
    input  wire [           16:0] stage,
    /* verilator lint_on UNUSEDSIGNAL */
    input  wire [`MTK_FILT_W-1:0] x0_i,
    input  wire [`MTK_FILT_W-1:0] x0_q,
    input  wire [`MTK_FILT_W-1:0] x1_i,
    input  wire [`MTK_FILT_W-1:0] x1_q,
    input  wire [`MTK_FILT_W-1:0] x2_i,
    input  wire [`MTK_FILT_W-1:0] x2_q,
    input  wire [`MTK_FILT_W-1:0] x3_i,
    input  wire [`MTK_FILT_W-1:0] x3_q,
    input  wire [           13:0] lag,
    output wire [ `MTK_SYM_W-1:0] y_i,
    output wire [ `MTK_SYM_W-1:0] y_q
);

  // ==========================================================================
  // Widths
  // ==========================================================================
  localparam X_W = `MTK_FILT_W;
  localparam MU_FRAC = 12;
  localparam MU_W = MU_FRAC + 2;
  localparam D3_W = X_W + 3;
  localparam D1_W = X_W + 4;
  localparam T2_W = X_W + 5;
  localparam T1_W = X_W + 6;
  localparam A_W = T1_W;
  localparam P_W = A_W + MU_W;
  localparam LOW_W = 11;
  localparam HIGH_W = A_W - LOW_W;
  localparam HIGH_P_W = HIGH_W + MU_W;
  localparam LOW_P_W = LOW_W + 1 + MU_W;
  localparam Y_W = `MTK_SYM_W;

  // round(2^14 / 6), mu / 6 in MU_FRAC fraction bits after a shift of 14
  localparam [MU_W-1:0] SIXTH = 14'd2731;
  localparam SIXTH_SHIFT = 14;

  // ==========================================================================
  // Interpolation point
  // ==========================================================================
  // The NCO passed the symbol centre lag = 4 frac(phase) samples before the
  // newest sample. mu counts from x1 and saturates at zero.
  localparam [MU_W-1:0] MU_ONE = 1 << MU_FRAC;
  wire            lag_full = (lag >= MU_ONE);
  wire [MU_W-1:0] mu_next = lag_full ? {MU_W{1'b0}} : MU_ONE - lag[MU_W-1:0];

  reg  [MU_W-1:0] mu_reg;
  reg  [MU_W-1:0] mu_sixth_reg;

  // ==========================================================================
  // Farrow coefficients, scaled by 6, 2 and 6
  // ==========================================================================
  function signed [D3_W-1:0] coeff3;
    input signed [X_W-1:0] x0;
    input signed [X_W-1:0] x1;
    input signed [X_W-1:0] x2;
    input signed [X_W-1:0] x3;
    reg signed [D3_W-1:0] e0;
    reg signed [D3_W-1:0] e1;
    reg signed [D3_W-1:0] e2;
    reg signed [D3_W-1:0] e3;
    begin
      e0 = {{3{x0[X_W-1]}}, x0};
      e1 = {{3{x1[X_W-1]}}, x1};
      e2 = {{3{x2[X_W-1]}}, x2};
      e3 = {{3{x3[X_W-1]}}, x3};
      coeff3 = e3 - e0 + (e1 <<< 1) + e1 - (e2 <<< 1) - e2;
    end
  endfunction

  function signed [T2_W-1:0] coeff2x3;
    input signed [X_W-1:0] x0;
    input signed [X_W-1:0] x1;
    input signed [X_W-1:0] x2;
    reg signed [T2_W-1:0] e0;
    reg signed [T2_W-1:0] e1;
    reg signed [T2_W-1:0] e2;
    begin
      e0 = {{5{x0[X_W-1]}}, x0};
      e1 = {{5{x1[X_W-1]}}, x1};
      e2 = {{5{x2[X_W-1]}}, x2};
      coeff2x3 = (e0 <<< 1) + e0 - (e1 <<< 2) - (e1 <<< 1) + (e2 <<< 1) + e2;
    end
  endfunction

  function signed [D1_W-1:0] coeff1;
    input signed [X_W-1:0] x0;
    input signed [X_W-1:0] x1;
    input signed [X_W-1:0] x2;
    input signed [X_W-1:0] x3;
    reg signed [D1_W-1:0] e0;
    reg signed [D1_W-1:0] e1;
    reg signed [D1_W-1:0] e2;
    reg signed [D1_W-1:0] e3;
    begin
      e0 = {{4{x0[X_W-1]}}, x0};
      e1 = {{4{x1[X_W-1]}}, x1};
      e2 = {{4{x2[X_W-1]}}, x2};
      e3 = {{4{x3[X_W-1]}}, x3};
      coeff1 = (e2 <<< 2) + (e2 <<< 1) - (e0 <<< 1) - (e1 <<< 1) - e1 - e3;
    end
  endfunction

  reg signed [D3_W-1:0] d3_i_reg;
  reg signed [D3_W-1:0] d3_q_reg;
  reg signed [T2_W-1:0] d2x3_i_reg;
  reg signed [T2_W-1:0] d2x3_q_reg;
  reg signed [D1_W-1:0] d1_i_reg;
  reg signed [D1_W-1:0] d1_q_reg;
  reg signed [ X_W-1:0] x1_i_reg;
  reg signed [ X_W-1:0] x1_q_reg;

  always @(posedge clk) begin
    if (stage[2]) begin
      mu_reg     <= mu_next;
      d3_i_reg   <= coeff3(x0_i, x1_i, x2_i, x3_i);
      d3_q_reg   <= coeff3(x0_q, x1_q, x2_q, x3_q);
      d2x3_i_reg <= coeff2x3(x0_i, x1_i, x2_i);
      d2x3_q_reg <= coeff2x3(x0_q, x1_q, x2_q);
      d1_i_reg   <= coeff1(x0_i, x1_i, x2_i, x3_i);
      d1_q_reg   <= coeff1(x0_q, x1_q, x2_q, x3_q);
      x1_i_reg   <= x1_i;
      x1_q_reg   <= x1_q;
    end
  end

  // ==========================================================================
  // Multipliers, two per lane
  // ==========================================================================
  // Lane I also forms mu / 6 in its free issue cycle 4.
  reg [A_W-1:0] mult_i_a;
  reg [MU_W-1:0] mult_i_b;
  reg [A_W-1:0] mult_q_a;
  reg [MU_W-1:0] mult_q_b;

  reg signed [T2_W-1:0] t2_i_reg;
  reg signed [T2_W-1:0] t2_q_reg;
  reg signed [T1_W-1:0] t1_i_reg;
  reg signed [T1_W-1:0] t1_q_reg;

  always @(*) begin
    mult_i_a = {{(A_W - D3_W) {d3_i_reg[D3_W-1]}}, d3_i_reg};
    mult_i_b = mu_reg;
    mult_q_a = {{(A_W - D3_W) {d3_q_reg[D3_W-1]}}, d3_q_reg};
    mult_q_b = mu_reg;
    if (stage[4]) begin
      mult_i_a = {{(A_W - MU_W) {1'b0}}, mu_reg};
      mult_i_b = SIXTH;
    end else if (stage[6]) begin
      mult_i_a = {{(A_W - T2_W) {t2_i_reg[T2_W-1]}}, t2_i_reg};
      mult_q_a = {{(A_W - T2_W) {t2_q_reg[T2_W-1]}}, t2_q_reg};
    end else if (stage[9]) begin
      mult_i_a = t1_i_reg;
      mult_i_b = mu_sixth_reg;
      mult_q_a = t1_q_reg;
      mult_q_b = mu_sixth_reg;
    end
  end

  // Each product is split into two partial products on the A operand, and
  // the consuming step adds both, because the full width misses the clock.
  wire [HIGH_P_W-1:0] mult_i_high_p;
  wire [ LOW_P_W-1:0] mult_i_low_p;
  wire [HIGH_P_W-1:0] mult_q_high_p;
  wire [ LOW_P_W-1:0] mult_q_low_p;

  mtk_mult #(
      .A_W(HIGH_W),
      .B_W(MU_W)
  ) u_mult_i_high (
      .clk(clk),
      .a  (mult_i_a[A_W-1:LOW_W]),
      .b  (mult_i_b),
      .p  (mult_i_high_p)
  );

  mtk_mult #(
      .A_W(LOW_W + 1),
      .B_W(MU_W)
  ) u_mult_i_low (
      .clk(clk),
      .a  ({1'b0, mult_i_a[LOW_W-1:0]}),
      .b  (mult_i_b),
      .p  (mult_i_low_p)
  );

  mtk_mult #(
      .A_W(HIGH_W),
      .B_W(MU_W)
  ) u_mult_q_high (
      .clk(clk),
      .a  (mult_q_a[A_W-1:LOW_W]),
      .b  (mult_q_b),
      .p  (mult_q_high_p)
  );

  mtk_mult #(
      .A_W(LOW_W + 1),
      .B_W(MU_W)
  ) u_mult_q_low (
      .clk(clk),
      .a  ({1'b0, mult_q_a[LOW_W-1:0]}),
      .b  (mult_q_b),
      .p  (mult_q_low_p)
  );

  // ==========================================================================
  // Horner steps
  // ==========================================================================
  // The addend goes in above the fraction bits, so one three-input sum gives
  // the step and its scaling. The final step adds half an LSB to round.
  localparam SUM_W = P_W - MU_FRAC + 1;
  localparam WIDE_W = P_W + 1;
  localparam [MU_FRAC-1:0] ROUND_HALF = 1 << (MU_FRAC - 1);

  // Each addend is loaded in the cycle before its step, so that the stage
  // decode stays off the sum.
  reg signed [WIDE_W-1:0] addend_i_reg;
  reg signed [WIDE_W-1:0] addend_q_reg;

  always @(posedge clk) begin
    if (stage[4]) begin
      addend_i_reg <= {
        {(WIDE_W - T2_W - MU_FRAC) {d2x3_i_reg[T2_W-1]}}, d2x3_i_reg, {MU_FRAC{1'b0}}
      };
      addend_q_reg <= {
        {(WIDE_W - T2_W - MU_FRAC) {d2x3_q_reg[T2_W-1]}}, d2x3_q_reg, {MU_FRAC{1'b0}}
      };
    end else if (stage[5]) begin
      addend_i_reg <= {WIDE_W{1'b0}};
      addend_q_reg <= {WIDE_W{1'b0}};
    end else if (stage[7]) begin
      addend_i_reg <= {{(WIDE_W - D1_W - MU_FRAC) {d1_i_reg[D1_W-1]}}, d1_i_reg, {MU_FRAC{1'b0}}};
      addend_q_reg <= {{(WIDE_W - D1_W - MU_FRAC) {d1_q_reg[D1_W-1]}}, d1_q_reg, {MU_FRAC{1'b0}}};
    end else if (stage[10]) begin
      addend_i_reg <= {{(WIDE_W - X_W - MU_FRAC) {x1_i_reg[X_W-1]}}, x1_i_reg, ROUND_HALF};
      addend_q_reg <= {{(WIDE_W - X_W - MU_FRAC) {x1_q_reg[X_W-1]}}, x1_q_reg, ROUND_HALF};
    end
  end

  wire signed [WIDE_W-1:0] high_i = {
    {(WIDE_W - HIGH_P_W) {mult_i_high_p[HIGH_P_W-1]}}, mult_i_high_p
  };
  wire signed [WIDE_W-1:0] high_q = {
    {(WIDE_W - HIGH_P_W) {mult_q_high_p[HIGH_P_W-1]}}, mult_q_high_p
  };
  wire signed [WIDE_W-1:0] low_i = {{(WIDE_W - LOW_P_W) {mult_i_low_p[LOW_P_W-1]}}, mult_i_low_p};
  wire signed [WIDE_W-1:0] low_q = {{(WIDE_W - LOW_P_W) {mult_q_low_p[LOW_P_W-1]}}, mult_q_low_p};
  // Each Horner result fits its narrower word by range, so the top bits go
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [WIDE_W-1:0] step_i = addend_i_reg + (high_i <<< LOW_W) + low_i;
  wire signed [WIDE_W-1:0] step_q = addend_q_reg + (high_q <<< LOW_W) + low_q;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed [SUM_W-1:0] sum_i_reg;
  reg signed [SUM_W-1:0] sum_q_reg;

  always @(posedge clk) begin
    if (stage[5]) begin
      t2_i_reg <= step_i[MU_FRAC+:T2_W];
      t2_q_reg <= step_q[MU_FRAC+:T2_W];
    end
    if (stage[6]) begin
      mu_sixth_reg <= step_i[SIXTH_SHIFT+:MU_W];
    end
    if (stage[8]) begin
      t1_i_reg <= step_i[MU_FRAC+:T1_W];
      t1_q_reg <= step_q[MU_FRAC+:T1_W];
    end
    if (stage[11]) begin
      sum_i_reg <= step_i[MU_FRAC+:SUM_W];
      sum_q_reg <= step_q[MU_FRAC+:SUM_W];
    end
  end

  // ==========================================================================
  // Saturation
  // ==========================================================================
  function [Y_W-1:0] saturate;
    input signed [SUM_W-1:0] value;
    begin
      if (value > $signed({{(SUM_W - Y_W + 1) {1'b0}}, {(Y_W - 1) {1'b1}}})) begin
        saturate = {1'b0, {(Y_W - 1) {1'b1}}};
      end else if (value < $signed({{(SUM_W - Y_W + 1) {1'b1}}, {(Y_W - 1) {1'b0}}})) begin
        saturate = {1'b1, {(Y_W - 1) {1'b0}}};
      end else begin
        saturate = value[Y_W-1:0];
      end
    end
  endfunction

  reg [Y_W-1:0] y_i_reg;
  reg [Y_W-1:0] y_q_reg;

  always @(posedge clk) begin
    if (stage[12]) begin
      y_i_reg <= saturate(sum_i_reg);
      y_q_reg <= saturate(sum_q_reg);
    end
  end

  assign y_i = y_i_reg;
  assign y_q = y_q_reg;

endmodule
