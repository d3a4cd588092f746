// ============================================================================
// mtk_freq_est_checker.sv : assertions of the carrier and timing estimate
// ============================================================================
`include "mtk_defs.vh"

module mtk_freq_est_checker #(
    parameter NUM_CHANNELS = 128
) (
    input wire                        clk,
    input wire                        rst_n,
    input wire                        s_valid,
    input wire [      `MTK_TAG_W-1:0] s_tag,
    input wire                        s_lag_valid,
    input wire [   2*`MTK_LINE_W-1:0] s_lag0,
    input wire [   2*`MTK_LINE_W-1:0] s_lag1,
    input wire [   2*`MTK_LINE_W-1:0] s_lag4,
    input wire [   2*`MTK_LINE_W-1:0] s_lag16,
    input wire                        m_valid,
    input wire                        m_est_valid,
    input wire [      `MTK_EST_W-1:0] m_est_freq,
    input wire [`MTK_EST_THETA_W-1:0] m_est_theta,
    input wire                        m_est_busy,
    input wire                        m_est_settle,
    input wire                        bank_wr_en,
    input wire                        cordic_write,
    input wire [                 3:0] cordic_x_sign
);

  localparam LATENCY = 18;
  localparam LAG_DELAY = 2;
  localparam WRITE_BACK = 15;
  localparam X_W = `MTK_LINE_W;
  localparam [X_W-1:0] MOST_NEGATIVE = {1'b1, {(X_W - 1) {1'b0}}};

  // ==========================================================================
  // Slot, latency and write-back
  // ==========================================================================
  a_slot_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |=> !s_valid [* 15])
  else $error("mtk_freq_est: s_valid closer than 16 cycles at %0t", $time);

  a_latency :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##LATENCY m_valid)
  else $error("mtk_freq_est: no result %0d cycles after s_valid at %0t", LATENCY, $time);

  a_no_stray_output :
  assert property (@(posedge clk) disable iff (!rst_n) m_valid |-> $past(s_valid, LATENCY))
  else $error("mtk_freq_est: m_valid without a sample at %0t", $time);

  a_write_back :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##WRITE_BACK bank_wr_en)
  else $error("mtk_freq_est: row not written back at %0t", $time);

  a_no_stray_write :
  assert property (@(posedge clk) disable iff (!rst_n) bank_wr_en |-> $past(s_valid, WRITE_BACK))
  else $error("mtk_freq_est: row write without a sample at %0t", $time);

  a_reset_quiet :
  assert property (@(posedge clk) !rst_n |=> !m_valid && !m_est_valid && !bank_wr_en)
  else $error("mtk_freq_est: activity after a reset cycle at %0t", $time);

  // ==========================================================================
  // Inputs
  // ==========================================================================
  a_lag_timing :
  assert property (@(posedge clk) disable iff (!rst_n) s_valid |-> ##LAG_DELAY s_lag_valid)
  else $error("mtk_freq_est: lagged samples not %0d cycles after s_valid at %0t", LAG_DELAY, $time);

  a_no_stray_lag :
  assert property (@(posedge clk) disable iff (!rst_n) s_lag_valid |-> $past(s_valid, LAG_DELAY))
  else $error("mtk_freq_est: lagged samples without a sample at %0t", $time);

  // The word lengths of the sums hold for samples within -511 to 511. z0
  // comes with s_lag_valid, z1, z4 and z16 a clock later.
  a_sample_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_lag_valid |-> s_lag0[X_W-1:0] != MOST_NEGATIVE && s_lag0[2*X_W-1:X_W] != MOST_NEGATIVE)
  else $error("mtk_freq_est: z0 at -512 at %0t", $time);

  a_lag_range :
  assert property (@(posedge clk) disable iff (!rst_n)
      s_lag_valid |=> s_lag1[X_W-1:0] != MOST_NEGATIVE && s_lag1[2*X_W-1:X_W] != MOST_NEGATIVE &&
      s_lag4[X_W-1:0] != MOST_NEGATIVE && s_lag4[2*X_W-1:X_W] != MOST_NEGATIVE &&
      s_lag16[X_W-1:0] != MOST_NEGATIVE && s_lag16[2*X_W-1:X_W] != MOST_NEGATIVE)
  else $error("mtk_freq_est: lagged sample at -512 at %0t", $time);

  // ==========================================================================
  // Outputs
  // ==========================================================================
  a_flags_with_result :
  assert property (@(posedge clk) disable iff (!rst_n)
      (m_est_valid || m_est_busy || m_est_settle) |-> m_valid)
  else $error("mtk_freq_est: estimate flags outside a result at %0t", $time);

  a_estimate_not_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_est_valid |-> !m_est_busy)
  else $error("mtk_freq_est: estimate while busy at %0t", $time);

  a_settle_is_busy :
  assert property (@(posedge clk) disable iff (!rst_n) m_est_settle |-> m_est_busy)
  else $error("mtk_freq_est: settle without busy at %0t", $time);

  a_zero_without_estimate :
  assert property (@(posedge clk) disable iff (!rst_n)
      !m_est_valid |-> m_est_freq == '0 && m_est_theta == '0)
  else $error("mtk_freq_est: frequency or phase without an estimate at %0t", $time);

  a_known_output :
  assert property (@(posedge clk) disable iff (!rst_n) !$isunknown(
      {m_valid, m_est_valid, m_est_busy, m_est_settle, m_est_freq, m_est_theta}
  ))
  else $error("mtk_freq_est: unknown output at %0t", $time);

  // x of every CORDIC stays non-negative, so the row keeps it in 17 bits
  a_cordic_x_positive :
  assert property (@(posedge clk) disable iff (!rst_n) cordic_write |-> cordic_x_sign == 4'b0000)
  else $error("mtk_freq_est: negative CORDIC x at %0t", $time);

  // ==========================================================================
  // Per-channel sequence of the results
  // ==========================================================================
  // An estimate is followed by SETTLE samples of its channel until a clear,
  // a reacquire or TRACK, and TRACK never comes with an estimate or busy.
  reg     [`MTK_TAG_W-1:0] tag_delay  [     LATENCY];
  integer                  settle_left[NUM_CHANNELS];

  function automatic integer settle_of(input [`MTK_RATE_W-1:0] rate);
    case (rate)
      `MTK_RATE_4K8: return `MTK_EST_SETTLE_4K8;
      `MTK_RATE_2K4: return `MTK_EST_SETTLE_2K4;
      default:       return `MTK_EST_SETTLE_9K6;
    endcase
  endfunction
  integer k;

  always @(posedge clk) begin
    tag_delay[0] <= s_tag;
    for (k = 1; k < LATENCY; k = k + 1) begin
      tag_delay[k] <= tag_delay[k-1];
    end
  end

  wire [`MTK_TAG_W-1:0] out_tag = tag_delay[LATENCY-1];
  wire [`MTK_CH_W-1:0] out_channel = out_tag[`MTK_TAG_CH];
  wire out_restart = out_tag[`MTK_TAG_CLR] || out_tag[`MTK_TAG_REACQ] || out_tag[`MTK_TAG_TRACK];

  always @(posedge clk) begin
    if (!rst_n) begin
      for (k = 0; k < NUM_CHANNELS; k = k + 1) begin
        settle_left[k] <= 0;
      end
    end else if (m_valid) begin
      if (m_est_valid) begin
        settle_left[out_channel] <= settle_of(out_tag[`MTK_TAG_RATE]);
      end else if (out_restart) begin
        settle_left[out_channel] <= 0;
      end else if (settle_left[out_channel] > 0) begin
        settle_left[out_channel] <= settle_left[out_channel] - 1;
      end
    end
  end

  a_settle_run :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && !out_restart |-> m_est_settle == (settle_left[out_channel] > 0))
  else $error("mtk_freq_est: SETTLE of channel %0d out of sequence at %0t", out_channel, $time);

  a_no_estimate_in_tracking :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && out_tag[`MTK_TAG_TRACK] |-> !m_est_valid && !m_est_busy)
  else $error("mtk_freq_est: estimate or busy in tracking mode at %0t", $time);

  a_no_estimate_on_restart :
  assert property (@(posedge clk) disable iff (!rst_n)
      m_valid && (out_tag[`MTK_TAG_CLR] || out_tag[`MTK_TAG_REACQ]) |-> !m_est_valid)
  else $error("mtk_freq_est: estimate on a clear or reacquire at %0t", $time);

endmodule

bind mtk_freq_est mtk_freq_est_checker #(
    .NUM_CHANNELS(NUM_CHANNELS)
) u_freq_est_checker (
    .clk(clk),
    .rst_n(rst_n),
    .s_valid(s_valid),
    .s_tag(s_tag),
    .s_lag_valid(s_lag_valid),
    .s_lag0(s_lag0),
    .s_lag1(s_lag1),
    .s_lag4(s_lag4),
    .s_lag16(s_lag16),
    .m_valid(m_valid),
    .m_est_valid(m_est_valid),
    .m_est_freq(m_est_freq),
    .m_est_theta(m_est_theta),
    .m_est_busy(m_est_busy),
    .m_est_settle(m_est_settle),
    .bank_wr_en(stage[15]),
    .cordic_write(stage[15] && solving),
    .cordic_x_sign({
      g_cordic[3].u_cordic.x_reg[17],
      g_cordic[2].u_cordic.x_reg[17],
      g_cordic[1].u_cordic.x_reg[17],
      g_cordic[0].u_cordic.x_reg[17]
    })
);
