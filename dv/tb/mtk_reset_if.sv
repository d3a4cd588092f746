// ============================================================================
// mtk_reset_if.sv : clock, reset and cycle count of the testbench
// ============================================================================
interface mtk_reset_if (
    input logic clk
);

  logic    rst_n;
  longint  cycle;

  initial begin
    cycle = 0;
  end

  always @(posedge clk) begin
    cycle <= cycle + 1;
  end

  clocking cb @(posedge clk);
    default input #1step output #0;
    output rst_n;
  endclocking

endinterface
