// ============================================================================
// mtk_sram_model_2p.v : behavioral model of the two-port SRAM macros
// ============================================================================
// Both ports write the one array
/* verilator lint_off MULTIDRIVEN */
module mtk_sram_model_2p #(
    parameter DEPTH  = 256,
    parameter WIDTH  = 32,
    parameter ADDR_W = 8
) (
    input  wire              A_CLK,
    input  wire              A_MEN,
    input  wire              A_WEN,
    input  wire              A_REN,
    input  wire [ADDR_W-1:0] A_ADDR,
    input  wire [ WIDTH-1:0] A_DIN,
    input  wire [ WIDTH-1:0] A_BM,
    output wire [ WIDTH-1:0] A_DOUT,
    input  wire              B_CLK,
    input  wire              B_MEN,
    input  wire              B_WEN,
    input  wire              B_REN,
    input  wire [ADDR_W-1:0] B_ADDR,
    input  wire [ WIDTH-1:0] B_DIN,
    input  wire [ WIDTH-1:0] B_BM,
    output wire [ WIDTH-1:0] B_DOUT
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] dout_a_reg;
  reg [WIDTH-1:0] dout_b_reg;

  // A read of a row that the other port writes in the same cycle is undefined
  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      if (A_REN) dout_a_reg <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      if (B_MEN && B_WEN && B_ADDR == A_ADDR) dout_a_reg <= {WIDTH{1'bx}};
      else dout_a_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
      if (B_REN) dout_b_reg <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
    end else if (B_MEN && B_REN) begin
      if (A_MEN && A_WEN && A_ADDR == B_ADDR) dout_b_reg <= {WIDTH{1'bx}};
      else dout_b_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = dout_a_reg;
  assign B_DOUT = dout_b_reg;

endmodule
