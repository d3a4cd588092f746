// ============================================================================
// mtk_freq_est_checker.sv : assertions of the carrier estimate
// ============================================================================
`include "mtk_defs.vh"

module mtk_freq_est_checker #(
    parameter NUM_CHANNELS = 128
) (
    input wire                   clk,
    input wire                   rst_n,
    input wire                   s_valid,
    input wire [ `MTK_TAG_W-1:0] s_tag,
    input wire [`MTK_SIDE_W-1:0] s_side,
    input wire                   m_valid,
    input wire                   m_est_valid,
    input wire                   m_est_busy,
    input wire                   m_est_settle,
    input wire                   bank_wr_en
);

  localparam LATENCY = 18;
  localparam WRITE_BACK = 10;

  // At most one sample in any 16 cycles
  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |=> !s_valid [* 15])
  else $error("mtk_freq_est: s_valid closer than 16 cycles at %0t", $time);

  // Fixed latency of every result
  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##LATENCY m_valid)
  else $error("mtk_freq_est: no result %0d cycles after s_valid at %0t", LATENCY, $time);

  a_no_stray_output :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> $past(s_valid, LATENCY))
  else $error("mtk_freq_est: m_valid without a sample at %0t", $time);

  a_estimate_with_result :
  assert property (@(posedge clk) disable iff (!rst_n) (m_est_valid || m_est_busy) |-> m_valid)
  else $error("mtk_freq_est: estimate or busy outside a result at %0t", $time);

  a_estimate_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_est_valid |-> !m_est_busy)
  else $error("mtk_freq_est: estimate while busy at %0t", $time);

  a_settle_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_est_settle |-> m_est_busy)
  else $error("mtk_freq_est: settle without busy at %0t", $time);

  a_known_output :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_valid, m_est_valid, m_est_busy, m_est_settle}
  ))
  else $error("mtk_freq_est: unknown output at %0t", $time);

  // Row written back within the slot
  a_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##WRITE_BACK bank_wr_en)
  else $error("mtk_freq_est: row not written back at %0t", $time);

  a_no_stray_write :
  assert property (@(posedge clk) disable iff (!rst_n) bank_wr_en |-> $past(s_valid, WRITE_BACK))
  else $error("mtk_freq_est: row write without a sample at %0t", $time);

  // Nothing leaves in the cycle after a reset cycle
  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_valid && !m_est_valid && !bank_wr_en)
  else $error("mtk_freq_est: activity after a reset cycle at %0t", $time);

  // ==========================================================================
  // At most one estimate per arming, and none in tracking mode
  // ==========================================================================
  // A clear, a reacquire or a rising SQ arms the channel
  reg     [ `MTK_TAG_W-1:0] tag_delay [     LATENCY];
  reg     [`MTK_SIDE_W-1:0] side_delay[     LATENCY];
  reg                       estimated [NUM_CHANNELS];
  reg                       squelch   [NUM_CHANNELS];
  integer                   k;

  always @(posedge clk) begin
    tag_delay[0]  <= s_tag;
    side_delay[0] <= s_side;
    for (k = 1; k < LATENCY; k = k + 1) begin
      tag_delay[k]  <= tag_delay[k-1];
      side_delay[k] <= side_delay[k-1];
    end
  end

  wire [`MTK_TAG_W-1:0] out_tag = tag_delay[LATENCY-1];
  wire [`MTK_CH_W-1:0] out_channel = out_tag[`MTK_TAG_CH];
  wire out_squelch = side_delay[LATENCY-1][`MTK_SIDE_SQ];
  wire out_armed = out_tag[`MTK_TAG_CLR] || out_tag[`MTK_TAG_REACQ] ||
      (out_squelch && !squelch[out_channel]);

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_CHANNELS; k = k + 1) begin
        estimated[k] <= 1'b0;
        squelch[k]   <= 1'b0;
      end
    end else if (m_valid) begin
      squelch[out_channel] <= out_squelch;
      if (out_armed) begin
        estimated[out_channel] <= 1'b0;
      end
      if (m_est_valid) begin
        estimated[out_channel] <= 1'b1;
      end
    end
  end

  a_one_estimate_per_arming :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_est_valid |-> !estimated[out_channel] && !out_armed)
  else
    $error(
        "mtk_freq_est: second estimate of channel %0d since its arming at %0t", out_channel, $time
    );

  a_no_estimate_in_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid |-> !(out_tag[`MTK_TAG_TRACK] && (m_est_valid || m_est_busy)))
  else $error("mtk_freq_est: estimate or busy in tracking mode at %0t", $time);

endmodule

bind mtk_freq_est mtk_freq_est_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_freq_est_checker (
    .clk         (clk),
    .rst_n       (rst_n),
    .s_valid     (s_valid),
    .s_tag       (s_tag),
    .s_side      (s_side),
    .m_valid     (m_valid),
    .m_est_valid (m_est_valid),
    .m_est_busy  (m_est_busy),
    .m_est_settle(m_est_settle),
    .bank_wr_en  (stage[10])
);
