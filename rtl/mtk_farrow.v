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
  // Multipliers, one per lane
  // ==========================================================================
  // Lane I also forms mu / 6 in its free issue cycle 4.
  reg [A_W-1:0] mult_i_a;
  reg [MU_W-1:0] mult_i_b;
  reg [A_W-1:0] mult_q_a;
  reg [MU_W-1:0] mult_q_b;
  wire [P_W-1:0] mult_i_p;
  wire [P_W-1:0] mult_q_p;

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

  mtk_mult #(
      .A_W(A_W),
      .B_W(MU_W)
  ) u_mult_i (
      .clk(clk),
      .a  (mult_i_a),
      .b  (mult_i_b),
      .p  (mult_i_p)
  );

  mtk_mult #(
      .A_W(A_W),
      .B_W(MU_W)
  ) u_mult_q (
      .clk(clk),
      .a  (mult_q_a),
      .b  (mult_q_b),
      .p  (mult_q_p)
  );

  // ==========================================================================
  // Horner steps
  // ==========================================================================
  wire signed [P_W-1:0] product_i = mult_i_p;
  wire signed [P_W-1:0] product_q = mult_q_p;
  // Each Horner result fits its narrower word by range, so the top bits go
  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [P_W-1:0] scaled_i = product_i >>> MU_FRAC;
  wire signed [P_W-1:0] scaled_q = product_q >>> MU_FRAC;
  /* verilator lint_on UNUSEDSIGNAL */

  always @(posedge clk) begin
    if (stage[5]) begin
      t2_i_reg <= d2x3_i_reg + scaled_i[T2_W-1:0];
      t2_q_reg <= d2x3_q_reg + scaled_q[T2_W-1:0];
    end
    if (stage[6]) begin
      mu_sixth_reg <= mult_i_p[SIXTH_SHIFT+MU_W-1:SIXTH_SHIFT];
    end
    if (stage[8]) begin
      t1_i_reg <= {{(T1_W - D1_W) {d1_i_reg[D1_W-1]}}, d1_i_reg} + scaled_i[T1_W-1:0];
      t1_q_reg <= {{(T1_W - D1_W) {d1_q_reg[D1_W-1]}}, d1_q_reg} + scaled_q[T1_W-1:0];
    end
  end

  // ==========================================================================
  // Final step, rounding and saturation
  // ==========================================================================
  localparam SUM_W = P_W - MU_FRAC + 1;

  /* verilator lint_off UNUSEDSIGNAL */
  wire signed [  P_W-1:0] rounded_i = (product_i + (1 << (MU_FRAC - 1))) >>> MU_FRAC;
  wire signed [  P_W-1:0] rounded_q = (product_q + (1 << (MU_FRAC - 1))) >>> MU_FRAC;
  /* verilator lint_on UNUSEDSIGNAL */

  reg signed  [SUM_W-1:0] sum_i_reg;
  reg signed  [SUM_W-1:0] sum_q_reg;

  always @(posedge clk) begin
    if (stage[11]) begin
      sum_i_reg <= {{(SUM_W - X_W) {x1_i_reg[X_W-1]}}, x1_i_reg} + rounded_i[SUM_W-1:0];
      sum_q_reg <= {{(SUM_W - X_W) {x1_q_reg[X_W-1]}}, x1_q_reg} + rounded_q[SUM_W-1:0];
    end
  end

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
