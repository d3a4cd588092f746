// ============================================================================
// mtk_fll_timing_checker.sv : assertions of the FLL and timing unit
// ============================================================================
`include "mtk_defs.vh"

module mtk_fll_timing_checker (
    input wire                  clk,
    input wire                  rst_n,
    input wire                  s_valid,
    input wire [`MTK_TAG_W-1:0] s_tag,
    input wire                  m_valid,
    input wire [`MTK_TAG_W-1:0] m_tag,
    input wire [`MTK_SYM_W-1:0] m_i,
    input wire [`MTK_SYM_W-1:0] m_q,
    input wire                  bank_wr_en,
    input wire                  hist_pending,
    input wire                  hist_wr_en,
    input wire [ `MTK_CH_W-1:0] hist_addr,
    input wire                  fll_rd_en,
    input wire [ `MTK_CH_W-1:0] fll_rd_channel
);

  localparam LATENCY = 16;
  localparam WRITE_BACK = 14;
  localparam HIST_FIRST = 9;

  // At most one sample in any 16 cycles
  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |=> !s_valid [* 15])
  else $error("mtk_fll_timing: s_valid closer than 16 cycles at %0t", $time);

  // Fixed latency, so at most one strobe per sample
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> $past(s_valid, LATENCY))
  else $error("mtk_fll_timing: m_valid not %0d cycles after s_valid at %0t", LATENCY, $time);

  a_tag :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_tag == $past(s_tag, LATENCY))
  else $error("mtk_fll_timing: tag not handed on at %0t", $time);

  a_known_output :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      m_valid
  ) && (!m_valid || !$isunknown(
      {m_i, m_q}
  )))
  else $error("mtk_fll_timing: unknown output at %0t", $time);

  // A clear or reacquire always leaves, never with a strobe, because its
  // row reads with the wrap cleared
  a_restart_output :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && (s_tag[`MTK_TAG_CLR] || s_tag[`MTK_TAG_REACQ]) |-> ##LATENCY m_valid)
  else $error("mtk_fll_timing: clear or reacquire without an output at %0t", $time);

  a_restart_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && (m_tag[`MTK_TAG_CLR] || m_tag[`MTK_TAG_REACQ]) |-> m_i == '0 && m_q == '0)
  else $error("mtk_fll_timing: nonzero symbol on a clear or reacquire at %0t", $time);

  // Nothing leaves or is written in the cycle after a reset cycle
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_valid && !hist_pending && !bank_wr_en)
  else $error("mtk_fll_timing: activity after a reset cycle at %0t", $time);

  // Timing row written back within the slot
  a_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##WRITE_BACK bank_wr_en)
  else $error("mtk_fll_timing: timing row not written back at %0t", $time);

  a_no_stray_write :
  assert property (@(posedge clk) disable iff (!rst_n) bank_wr_en |-> $past(s_valid, WRITE_BACK))
  else $error("mtk_fll_timing: timing row write without a sample at %0t", $time);

  // History row written within the 16-cycle window
  a_history_window :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid |-> ##[HIST_FIRST:LATENCY] hist_wr_en)
  else $error("mtk_fll_timing: FLL history not written within %0d cycles at %0t", LATENCY, $time);

  a_history_once :
  assert property (@(posedge clk) disable iff (!rst_n) hist_wr_en |=> !hist_pending)
  else $error("mtk_fll_timing: FLL history write left pending at %0t", $time);

  // The two-port RAM never sees a read and a write of one row
  a_history_collision :
  assert property (@(posedge clk) disable iff (!rst_n)
      !(hist_wr_en && fll_rd_en && (fll_rd_channel == hist_addr)))
  else $error("mtk_fll_timing: history row %0d read and written together at %0t", hist_addr, $time);

endmodule

bind mtk_fll_timing mtk_fll_timing_checker u_fll_timing_checker (
    .clk           (clk),
    .rst_n         (rst_n),
    .s_valid       (s_valid),
    .s_tag         (s_tag),
    .m_valid       (m_valid),
    .m_tag         (m_tag),
    .m_i           (m_i),
    .m_q           (m_q),
    .bank_wr_en    (stage[WRITE_STAGE]),
    .hist_pending  (hist_pending_reg),
    .hist_wr_en    (hist_wr_en),
    .hist_addr     (hist_addr_reg),
    .fll_rd_en     (fll_rd_en),
    .fll_rd_channel(fll_rd_channel)
);
