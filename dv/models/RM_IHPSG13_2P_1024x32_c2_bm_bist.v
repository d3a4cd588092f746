// ============================================================================
// RM_IHPSG13_2P_1024x32_c2_bm_bist.v : behavioral model of the SRAM macro
// ============================================================================
// BIST and delay pins are not modeled
/* verilator lint_off UNUSEDSIGNAL */
// Both ports write the one array
/* verilator lint_off MULTIDRIVEN */
module RM_IHPSG13_2P_1024x32_c2_bm_bist (
    A_CLK,
    A_MEN,
    A_WEN,
    A_REN,
    A_ADDR,
    A_DIN,
    A_DLY,
    A_DOUT,
    A_BM,
    A_BIST_CLK,
    A_BIST_EN,
    A_BIST_MEN,
    A_BIST_WEN,
    A_BIST_REN,
    A_BIST_ADDR,
    A_BIST_DIN,
    A_BIST_BM,
    B_CLK,
    B_MEN,
    B_WEN,
    B_REN,
    B_ADDR,
    B_DIN,
    B_DLY,
    B_DOUT,
    B_BM,
    B_BIST_CLK,
    B_BIST_EN,
    B_BIST_MEN,
    B_BIST_WEN,
    B_BIST_REN,
    B_BIST_ADDR,
    B_BIST_DIN,
    B_BIST_BM
);
  input A_CLK;
  input A_MEN;
  input A_WEN;
  input A_REN;
  input [9:0] A_ADDR;
  input [31:0] A_DIN;
  input A_DLY;
  output [31:0] A_DOUT;
  input [31:0] A_BM;
  input A_BIST_CLK;
  input A_BIST_EN;
  input A_BIST_MEN;
  input A_BIST_WEN;
  input A_BIST_REN;
  input [9:0] A_BIST_ADDR;
  input [31:0] A_BIST_DIN;
  input [31:0] A_BIST_BM;
  input B_CLK;
  input B_MEN;
  input B_WEN;
  input B_REN;
  input [9:0] B_ADDR;
  input [31:0] B_DIN;
  input B_DLY;
  output [31:0] B_DOUT;
  input [31:0] B_BM;
  input B_BIST_CLK;
  input B_BIST_EN;
  input B_BIST_MEN;
  input B_BIST_WEN;
  input B_BIST_REN;
  input [9:0] B_BIST_ADDR;
  input [31:0] B_BIST_DIN;
  input [31:0] B_BIST_BM;

  reg [31:0] memory[0:1023];
  reg [31:0] dout_a_reg;
  reg [31:0] dout_b_reg;

  // A read of a row that the other port writes in the same cycle is undefined
  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      if (A_REN) dout_a_reg <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      if (B_MEN && B_WEN && B_ADDR == A_ADDR) dout_a_reg <= {32{1'bx}};
      else dout_a_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
      if (B_REN) dout_b_reg <= (memory[B_ADDR] & ~B_BM) | (B_DIN & B_BM);
    end else if (B_MEN && B_REN) begin
      if (A_MEN && A_WEN && A_ADDR == B_ADDR) dout_b_reg <= {32{1'bx}};
      else dout_b_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = dout_a_reg;
  assign B_DOUT = dout_b_reg;

endmodule
