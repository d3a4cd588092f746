// ============================================================================
// mtk_tb_pkg.sv : classes of the top-level testbench
// ============================================================================
`include "mtk_defs.vh"
`include "mtk_ds_defs.vh"

package mtk_tb_pkg;

  // 78.6432 MHz
  localparam real CLK_PERIOD_NS = 12.716;

  typedef class mtk_scoreboard;

  `include "mtk_tb_report.svh"
  `include "mtk_frame.svh"
  `include "mtk_expect.svh"
  `include "mtk_reset_ctl.svh"
  `include "mtk_apb_driver.svh"
  `include "mtk_scoreboard.svh"
  `include "mtk_axis_source.svh"
  `include "mtk_axis_sink.svh"
  `include "mtk_env.svh"
  `include "mtk_reg_item.svh"
  `include "mtk_directed_tests.svh"
  `include "mtk_ds_frame.svh"
  `include "mtk_ds_scoreboard.svh"
  `include "mtk_ds_sink.svh"
  `include "mtk_ds_env.svh"
  `include "mtk_ds_directed_tests.svh"

endpackage
