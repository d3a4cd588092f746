// ============================================================================
// RM_IHPSG13_2P_512x8_c2_bm_bist.v : behavioral model of the SRAM macro
// ============================================================================
// BIST and delay pins are not modeled
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_2P_512x8_c2_bm_bist (
    input  wire       A_CLK, A_MEN, A_WEN, A_REN,
    input  wire [8:0] A_ADDR,
    input  wire [7:0] A_DIN,
    input  wire       A_DLY,
    output wire [7:0] A_DOUT,
    input  wire [7:0] A_BM,
    input  wire       A_BIST_CLK, A_BIST_EN, A_BIST_MEN, A_BIST_WEN, A_BIST_REN,
    input  wire [8:0] A_BIST_ADDR,
    input  wire [7:0] A_BIST_DIN, A_BIST_BM,
    input  wire       B_CLK, B_MEN, B_WEN, B_REN,
    input  wire [8:0] B_ADDR,
    input  wire [7:0] B_DIN,
    input  wire       B_DLY,
    output wire [7:0] B_DOUT,
    input  wire [7:0] B_BM,
    input  wire       B_BIST_CLK, B_BIST_EN, B_BIST_MEN, B_BIST_WEN, B_BIST_REN,
    input  wire [8:0] B_BIST_ADDR,
    input  wire [7:0] B_BIST_DIN, B_BIST_BM
);

  mtk_sram_model_2p #(
      .DEPTH (512),
      .WIDTH (8),
      .ADDR_W(9)
  ) u_model (
      .A_CLK(A_CLK), .A_MEN(A_MEN), .A_WEN(A_WEN), .A_REN(A_REN),
      .A_ADDR(A_ADDR), .A_DIN(A_DIN), .A_BM(A_BM), .A_DOUT(A_DOUT),
      .B_CLK(B_CLK), .B_MEN(B_MEN), .B_WEN(B_WEN), .B_REN(B_REN),
      .B_ADDR(B_ADDR), .B_DIN(B_DIN), .B_BM(B_BM), .B_DOUT(B_DOUT)
  );

endmodule
