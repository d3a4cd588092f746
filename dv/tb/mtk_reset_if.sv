// ============================================================================
// mtk_reset_if.sv : clock, reset and cycle count of the testbench
// ============================================================================
interface mtk_reset_if (
    input logic clk
);

  logic    rst_n;
  longint  cycle;

  // Reset is asserted from time zero, so that checkers see a defined reset
  initial begin
    cycle = 0;
    rst_n = 1'b0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  clocking cb @(posedge clk);
    default input #1step output #0;
    output rst_n;
  endclocking

endinterface
