// ============================================================================
// RM_IHPSG13_2P_64x32_c2.v : behavioral model of the SRAM macro
// ============================================================================
// BIST and delay pins are not modeled
/* verilator lint_off UNUSEDSIGNAL */
module RM_IHPSG13_2P_64x32_c2 (
    input  wire        A_CLK, A_MEN, A_WEN, A_REN,
    input  wire [ 5:0] A_ADDR,
    input  wire [31:0] A_DIN,
    input  wire        A_DLY,
    output wire [31:0] A_DOUT,
    input  wire        B_CLK, B_MEN, B_WEN, B_REN,
    input  wire [ 5:0] B_ADDR,
    input  wire [31:0] B_DIN,
    input  wire        B_DLY,
    output wire [31:0] B_DOUT
);

  // No bit mask pins, whole-word writes
  mtk_sram_model_2p #(
      .DEPTH (64),
      .WIDTH (32),
      .ADDR_W(6)
  ) u_model (
      .A_CLK(A_CLK), .A_MEN(A_MEN), .A_WEN(A_WEN), .A_REN(A_REN),
      .A_ADDR(A_ADDR), .A_DIN(A_DIN), .A_BM({32{1'b1}}), .A_DOUT(A_DOUT),
      .B_CLK(B_CLK), .B_MEN(B_MEN), .B_WEN(B_WEN), .B_REN(B_REN),
      .B_ADDR(B_ADDR), .B_DIN(B_DIN), .B_BM({32{1'b1}}), .B_DOUT(B_DOUT)
  );

endmodule
