// ============================================================================
// mtk_axis_if.sv : AXI4-Stream buses of the testbench
// ============================================================================

// ----------------------------------------------------------------------------
// Sample input, driven by the testbench
// ----------------------------------------------------------------------------
interface mtk_axis_in_if #(
    parameter DATA_W = 32,
    parameter USER_W = 7
) (
    input logic clk,
    input logic rst_n
);

  logic [DATA_W-1:0] tdata;
  logic [USER_W-1:0] tuser;
  logic              tvalid;
  logic              tready;

  clocking source_cb @(posedge clk);
    default input #1step output #0;
    output tdata;
    output tuser;
    output tvalid;
    input  tready;
    input  rst_n;
  endclocking

endinterface

// ----------------------------------------------------------------------------
// Frame output, received by the testbench
// ----------------------------------------------------------------------------
interface mtk_axis_out_if #(
    parameter DATA_W = 32,
    parameter KEEP_W = DATA_W / 8
) (
    input logic clk,
    input logic rst_n
);

  logic [DATA_W-1:0] tdata;
  logic [KEEP_W-1:0] tkeep;
  logic              tlast;
  logic              tvalid;
  logic              tready;

  clocking sink_cb @(posedge clk);
    default input #1step output #0;
    input  tdata;
    input  tkeep;
    input  tlast;
    input  tvalid;
    output tready;
    input  rst_n;
  endclocking

endinterface
