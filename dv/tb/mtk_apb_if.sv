// ============================================================================
// mtk_apb_if.sv : APB4 bus of the testbench
// ============================================================================
interface mtk_apb_if #(
    parameter ADDR_W = 16
) (
    input logic clk,
    input logic rst_n
);

  logic              psel;
  logic              penable;
  logic              pwrite;
  logic [ADDR_W-1:0] paddr;
  logic [31:0]       pwdata;
  logic [3:0]        pstrb;
  logic [2:0]        pprot;
  logic [31:0]       prdata;
  logic              pready;
  logic              pslverr;
  logic              irq;

  clocking cb @(posedge clk);
    default input #1step output #0;
    output psel;
    output penable;
    output pwrite;
    output paddr;
    output pwdata;
    output pstrb;
    output pprot;
    input  prdata;
    input  pready;
    input  pslverr;
    input  irq;
  endclocking

endinterface
