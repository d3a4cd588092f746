// ============================================================================
// mtk_sram_model_1p.v : behavioral model of the single-port SRAM macros
// ============================================================================
module mtk_sram_model_1p #(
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
    output wire [ WIDTH-1:0] A_DOUT
);

  reg [WIDTH-1:0] memory[0:DEPTH-1];
  reg [WIDTH-1:0] dout_reg;

  // A read of the row being written returns the new word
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
