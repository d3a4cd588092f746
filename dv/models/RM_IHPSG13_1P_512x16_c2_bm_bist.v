// ============================================================================
// RM_IHPSG13_1P_512x16_c2_bm_bist.v : behavioral model of the SRAM macro
// ============================================================================
// BIST and delay pins are not modeled
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_1P_512x16_c2_bm_bist (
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
    A_BIST_BM
);
  input A_CLK;
  input A_MEN;
  input A_WEN;
  input A_REN;
  input [8:0] A_ADDR;
  input [15:0] A_DIN;
  input A_DLY;
  output [15:0] A_DOUT;
  input [15:0] A_BM;
  input A_BIST_CLK;
  input A_BIST_EN;
  input A_BIST_MEN;
  input A_BIST_WEN;
  input A_BIST_REN;
  input [8:0] A_BIST_ADDR;
  input [15:0] A_BIST_DIN;
  input [15:0] A_BIST_BM;

  reg [15:0] memory[0:511];
  reg [15:0] dout_reg;

  always @(posedge A_CLK) begin
    if (A_MEN && A_WEN) begin
      memory[A_ADDR] <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
      if (A_REN) dout_reg <= (memory[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
    end else if (A_MEN && A_REN) begin
      dout_reg <= memory[A_ADDR];
    end
  end

  assign A_DOUT = dout_reg;

endmodule
