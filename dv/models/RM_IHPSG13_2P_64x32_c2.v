// ============================================================================
// RM_IHPSG13_2P_64x32_c2.v : behavioral model of the SRAM macro
// ============================================================================
// BIST and delay pins are not modeled
/* verilator lint_off UNUSEDSIGNAL */
// Both ports write the one array
/* verilator lint_off MULTIDRIVEN */
module RM_IHPSG13_2P_64x32_c2 (
    A_CLK,
    A_MEN,
    A_WEN,
    A_REN,
    A_ADDR,
    A_DIN,
    A_DLY,
    A_DOUT,
    B_CLK,
    B_MEN,
    B_WEN,
    B_REN,
    B_ADDR,
    B_DIN,
    B_DLY,
    B_DOUT
);
  input A_CLK;
  input A_MEN;
  input A_WEN;
  input A_REN;
  input [5:0] A_ADDR;
  input [31:0] A_DIN;
  input A_DLY;
  output [31:0] A_DOUT;
  input B_CLK;
  input B_MEN;
  input B_WEN;
  input B_REN;
  input [5:0] B_ADDR;
  input [31:0] B_DIN;
  input B_DLY;
  output [31:0] B_DOUT;

  reg [31:0] memory[0:63];
  reg [31:0] dout_a_reg;
  reg [31:0] dout_b_reg;

  // A read of a row that the other port writes in the same cycle is undefined
  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= A_DIN;
      if (A_REN) dout_a_reg <= A_DIN;
    end else if (A_MEN && A_REN) begin
      if (B_MEN && B_WEN && B_ADDR == A_ADDR) dout_a_reg <= {32{1'bx}};
      else dout_a_reg <= memory[A_ADDR];
    end
  end

  always @(posedge B_CLK) begin
    if (B_MEN && B_WEN) begin
      memory[B_ADDR] <= B_DIN;
      if (B_REN) dout_b_reg <= B_DIN;
    end else if (B_MEN && B_REN) begin
      if (A_MEN && A_WEN && A_ADDR == B_ADDR) dout_b_reg <= {32{1'bx}};
      else dout_b_reg <= memory[B_ADDR];
    end
  end

  assign A_DOUT = dout_a_reg;
  assign B_DOUT = dout_b_reg;

endmodule
