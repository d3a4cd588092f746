// ============================================================================
// mtk_mult.v : signed multiplier, two pipeline stages
// ============================================================================
module mtk_mult #(
    parameter A_W = 16,
    parameter B_W = 16
) (
    input  wire               clk,
    input  wire [    A_W-1:0] a,
    input  wire [    B_W-1:0] b,
    output wire [A_W+B_W-1:0] p
);

  // Operand registers
  reg signed [A_W-1:0] a_reg;
  reg signed [B_W-1:0] b_reg;

  always @(posedge clk) begin
    a_reg <= a;
    b_reg <= b;
  end

  // Product register
  reg signed [A_W+B_W-1:0] p_reg;

  always @(posedge clk) begin
    p_reg <= a_reg * b_reg;
  end

  assign p = p_reg;

endmodule
