// ============================================================================
// mtk_fll_timing_checker.sv : assertions of the FLL and timing unit
// ============================================================================
`include "mtk_defs.vh"

module mtk_fll_timing_checker (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_valid,
    input wire [ `MTK_TAG_W-1:0] s_tag,
    input wire [`MTK_SIDE_W-1:0] s_side,
    input wire                   s_sq,
    input wire [`MTK_RSSI_W-1:0] s_rssi,
    input wire                   s_est_valid,
    input wire                   s_est_busy,
    input wire                   s_est_settle,
    input wire                   m_valid,
    input wire [ `MTK_TAG_W-1:0] m_tag,
    input wire [`MTK_SIDE_W-1:0] m_side,
    input wire [ `MTK_SYM_W-1:0] m_i,
    input wire [ `MTK_SYM_W-1:0] m_q,
    input wire                   bank_wr_en,
    input wire                   hist_pending,
    input wire                   hist_wr_en,
    input wire [  `MTK_CH_W-1:0] hist_addr,
    input wire [`MTK_FLLH_W-1:0] hist_data,
    input wire [           23:0] integrator,
    input wire [           23:0] integrator_next,
    input wire                   fll_rd_en,
    input wire [  `MTK_CH_W-1:0] fll_rd_channel
);

  localparam LATENCY = 16;
  localparam WRITE_BACK = 14;
  localparam HIST_FIRST = 10;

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

  // Estimator outputs: the estimate sample is not busy, SETTLE is busy
  a_estimate_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && s_est_valid |-> !s_est_busy)
  else $error("mtk_fll_timing: estimate on a busy sample at %0t", $time);

  a_settle_busy :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid && s_est_settle |-> s_est_busy)
  else $error("mtk_fll_timing: SETTLE without busy at %0t", $time);

  // The preset clears the wrap, so the estimate sample strobes only when it
  // also clears or reacquires
  a_preset_no_strobe :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && s_est_valid && !s_tag[`MTK_TAG_CLR] && !s_tag[`MTK_TAG_REACQ] |-> ##LATENCY !m_valid)
  else $error("mtk_fll_timing: strobe on the sample that presets the timing NCO at %0t", $time);

  // The FLL writes zero corrections while the estimator is busy
  a_busy_zero_correction :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && s_est_busy |-> ##HIST_FIRST hist_data[`MTK_FLLH_ERR0] == '0)
  else $error("mtk_fll_timing: correction while the estimator is busy at %0t", $time);

  a_track_zero_correction :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && s_tag[`MTK_TAG_TRACK] && !s_est_valid |-> ##HIST_FIRST
      hist_data[`MTK_FLLH_ERR0] == '0)
  else $error("mtk_fll_timing: FLL correction in tracking at %0t", $time);

  // The timing integrator holds while the estimator is busy and on the
  // sample of the estimate
  a_integrator_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_valid && (s_est_busy || s_est_valid) |-> ##WRITE_BACK integrator_next == integrator)
  else $error("mtk_fll_timing: timing integrator moved while the estimator is busy at %0t", $time);

  // Side band: SETTLE of the sample with a zero symbol, and the burst
  // detector's SQ and RSSI of the same sample
  a_settle_side :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> m_side[`MTK_SIDE_SETTLE] == $past(
      s_est_settle, LATENCY
  ))
  else $error("mtk_fll_timing: SETTLE not that of the sample at %0t", $time);

  a_settle_symbol :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && m_side[`MTK_SIDE_SETTLE] |-> m_i == '0 && m_q == '0)
  else $error("mtk_fll_timing: nonzero symbol with SETTLE at %0t", $time);

  a_squelch_rssi :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> m_side[`MTK_SIDE_SQ] == $past(
      s_sq, LATENCY
  ) && m_side[`MTK_SIDE_RSSI] == $past(
      s_rssi, LATENCY
  ))
  else $error("mtk_fll_timing: SQ or RSSI not that of the sample at %0t", $time);

  // SETTLE covers the samples of the channel after its estimate, as many as
  // the rate's EST_SETTLE, unless a clear, a REACQ or TRACK ends it
  localparam CHANNELS = 1 << `MTK_CH_W;

  integer settle_left[CHANNELS];

  function automatic integer settle_length(input [`MTK_RATE_W-1:0] rate);
    case (rate)
      `MTK_RATE_4K8: return `MTK_EST_SETTLE_4K8;
      `MTK_RATE_2K4: return `MTK_EST_SETTLE_2K4;
      default:       return `MTK_EST_SETTLE_9K6;
    endcase
  endfunction

  always @(posedge clk) begin
    integer channel;
    if (!rst_n) begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) settle_left[channel] = 0;
    end else if (s_valid) begin
      channel = s_tag[`MTK_TAG_CH];
      if (s_tag[`MTK_TAG_CLR] || s_tag[`MTK_TAG_REACQ] || s_tag[`MTK_TAG_TRACK]) begin
        settle_left[channel] = 0;
      end else if (s_est_valid) begin
        a_settle_after_estimate :
        assert (!s_est_settle)
        else $error("mtk_fll_timing: SETTLE on the estimate of ch %0d at %0t", channel, $time);
        settle_left[channel] = settle_length(s_tag[`MTK_TAG_RATE]);
      end else begin
        a_settle_length :
        assert (s_est_settle == (settle_left[channel] > 0))
        else
          $error(
              "mtk_fll_timing: SETTLE %0d on ch %0d with %0d samples of it left at %0t",
              s_est_settle,
              channel,
              settle_left[channel],
              $time
          );
        if (settle_left[channel] > 0) settle_left[channel] = settle_left[channel] - 1;
      end
    end
  end

  // CLIP of an output is the OR over the channel's samples since its last
  // output. Reset leaves the bank as it is, so a channel is checked only
  // from its next clear on.
  reg clip_held[CHANNELS];
  reg clip_known[CHANNELS];
  reg clip_expected;
  reg clip_check;

  always @(posedge clk) begin
    integer channel;
    if (!rst_n) begin
      for (channel = 0; channel < CHANNELS; channel = channel + 1) begin
        clip_held[channel]  = 1'b0;
        clip_known[channel] = 1'b0;
      end
      clip_check = 1'b0;
    end else begin
      if (m_valid) begin
        channel = m_tag[`MTK_TAG_CH];
        a_clip_side :
        assert (!clip_check || m_side[`MTK_SIDE_CLIP] == clip_expected)
        else
          $error(
              "mtk_fll_timing: CLIP %0d on ch %0d, expected %0d at %0t",
              m_side[`MTK_SIDE_CLIP],
              channel,
              clip_expected,
              $time
          );
        clip_held[channel] = 1'b0;
      end
      if (s_valid) begin
        channel = s_tag[`MTK_TAG_CH];
        if (s_tag[`MTK_TAG_CLR]) begin
          clip_held[channel]  = 1'b0;
          clip_known[channel] = 1'b1;
        end
        clip_expected      = clip_held[channel] || s_side[`MTK_SIDE_CLIP];
        clip_check         = clip_known[channel];
        clip_held[channel] = clip_expected;
      end
    end
  end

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
    .clk            (clk),
    .rst_n          (rst_n),
    .s_valid        (s_valid),
    .s_tag          (s_tag),
    .s_side         (s_side),
    .s_sq           (s_sq),
    .s_rssi         (s_rssi),
    .s_est_valid    (s_est_valid),
    .s_est_busy     (s_est_busy),
    .s_est_settle   (s_est_settle),
    .m_valid        (m_valid),
    .m_tag          (m_tag),
    .m_side         (m_side),
    .m_i            (m_i),
    .m_q            (m_q),
    .bank_wr_en     (stage[WRITE_STAGE]),
    .hist_pending   (hist_pending_reg),
    .hist_wr_en     (hist_wr_en),
    .hist_addr      (hist_addr_reg),
    .hist_data      (hist_data_reg),
    .integrator     (integrator),
    .integrator_next(integrator_next),
    .fll_rd_en      (fll_rd_en),
    .fll_rd_channel (fll_rd_channel)
);
