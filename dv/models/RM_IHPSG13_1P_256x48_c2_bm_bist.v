// ============================================================================
// RM_IHPSG13_1P_256x48_c2_bm_bist.v : behavioral model of the SRAM macro
// ============================================================================
// BIST and delay pins are not modeled
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_1P_256x48_c2_bm_bist (
    input  wire        A_CLK, A_MEN, A_WEN, A_REN,
    input  wire [ 7:0] A_ADDR,
    input  wire [47:0] A_DIN,
    input  wire        A_DLY,
    output wire [47:0] A_DOUT,
    input  wire [47:0] A_BM,
    input  wire        A_BIST_CLK, A_BIST_EN, A_BIST_MEN, A_BIST_WEN, A_BIST_REN,
    input  wire [ 7:0] A_BIST_ADDR,
    input  wire [47:0] A_BIST_DIN, A_BIST_BM
);

  mtk_sram_model_1p #(
      .DEPTH (256),
      .WIDTH (48),
      .ADDR_W(8)
  ) u_model (
      .A_CLK(A_CLK), .A_MEN(A_MEN), .A_WEN(A_WEN), .A_REN(A_REN),
      .A_ADDR(A_ADDR), .A_DIN(A_DIN), .A_BM(A_BM), .A_DOUT(A_DOUT)
  );

endmodule
