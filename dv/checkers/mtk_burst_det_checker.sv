// ============================================================================
// mtk_burst_det_checker.sv : assertions of the burst detector
// ============================================================================
`include "mtk_defs.vh"

module mtk_burst_det_checker #(
    parameter NUM_CHANNELS = 128,
    parameter LATENCY      = 18,
    parameter LAG_DELAY    = 2,
    parameter BAND_DELAY   = 4,
    parameter BAND         = 1,
    parameter WRITE_DELAY  = 10,
    parameter GAIN_AVG_W   = 16,
    parameter GAIN_JUMP    = 0,
    parameter TAG_W        = `MTK_TAG_W
) (
    input wire                     clk,
    input wire                     rst_n,
    input wire                     s_valid,
    input wire [        TAG_W-1:0] s_tag,
    input wire [  `MTK_SIDE_W-1:0] s_side,
    input wire                     s_lag_valid,
    input wire [2*`MTK_LINE_W-1:0] s_lag0,
    input wire                     s_burst_valid,
    input wire [2*`MTK_LINE_W-1:0] s_burst,
    input wire                     m_valid,
    input wire                     m_sq,
    input wire [  `MTK_RSSI_W-1:0] sq_rssi,
    input wire                     bank_rd_en,
    input wire                     bank_wr_en,
    input wire                     gain_update,
    input wire                     avg_empty,
    input wire [   GAIN_AVG_W-1:0] gain_avg,
    input wire [   GAIN_AVG_W-1:0] gain_target,
    input wire [   GAIN_AVG_W-1:0] gain_next
);

  localparam SLOT_LIMIT = 15;
  localparam CODE_MAX = 191;
  localparam LEVEL_W = `MTK_RSSI_W + 3;

  default clocking @(posedge clk);
  endclocking

  default disable iff (!rst_n);

  initial begin
    if (WRITE_DELAY > SLOT_LIMIT || WRITE_DELAY >= LATENCY) begin
      $error("mtk_burst_det: row written %0d cycles after the read", WRITE_DELAY);
    end
  end

  // Cycles since reset ended, saturating
  reg [4:0] up_count_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      up_count_reg <= 5'd0;
    end else if (up_count_reg != 5'd31) begin
      up_count_reg <= up_count_reg + 5'd1;
    end
  end

  wire settled = (up_count_reg >= LATENCY);

  // Tag of the sample that leaves
  reg [TAG_W-1:0] tag_delay[LATENCY];

  always @(posedge clk) begin
    tag_delay[0] <= s_tag;
    for (int k = 1; k < LATENCY; k++) tag_delay[k] <= tag_delay[k-1];
  end

  wire        [`MTK_CH_W-1:0] channel_out = tag_delay[LATENCY-1][`MTK_TAG_CH];
  wire                        clear_out = tag_delay[LATENCY-1][`MTK_TAG_CLR];
  wire        [          7:0] level_out = tag_delay[LATENCY-1][`MTK_TAG_SQ_LEVEL];

  // RSSI of B, which the squelch follows at every rate
  wire signed [  LEVEL_W-1:0] rssi = $signed(sq_rssi);
  wire signed [  LEVEL_W-1:0] open_level = -$signed({3'b000, level_out});
  wire signed [  LEVEL_W-1:0] close_level = open_level - 11'sd3;

  // At most one sample in any 16 cycles
  a_slot_spacing :
  assert property (s_valid |=> !s_valid [* 15])
  else $error("mtk_burst_det: s_valid closer than 16 cycles at %0t", $time);

  // Band-limited sample two cycles after s_valid, within -511 to 511
  a_lag_timing :
  assert property (settled |-> s_lag_valid == $past(s_valid, LAG_DELAY))
  else $error("mtk_burst_det: s_lag_valid not %0d cycles after s_valid at %0t", LAG_DELAY, $time);

  a_input_range :
  assert property (s_lag_valid |-> s_lag0[9:0] != 10'h200 && s_lag0[19:10] != 10'h200)
  else $error("mtk_burst_det: sample at -512 at %0t", $time);

  // Sample of the RSSI band limit four cycles after s_valid, within -511 to 511
  a_band_timing :
  assert property (settled && BAND != 0 |-> s_burst_valid == $past(s_valid, BAND_DELAY))
  else
    $error("mtk_burst_det: s_burst_valid not %0d cycles after s_valid at %0t", BAND_DELAY, $time);

  a_band_range :
  assert property (BAND != 0 && s_burst_valid |-> s_burst[9:0] != 10'h200 &&
                   s_burst[19:10] != 10'h200)
  else $error("mtk_burst_det: band sample at -512 at %0t", $time);

  // Gain code of E up to 23

  a_code_range :
  assert property (s_valid |-> s_side[`MTK_SIDE_RSSI] <= CODE_MAX)
  else $error("mtk_burst_det: gain code past E = 23 at %0t", $time);

  // Fixed latency
  a_latency :
  assert property (settled |-> m_valid == $past(s_valid, LATENCY))
  else $error("mtk_burst_det: m_valid not %0d cycles after s_valid at %0t", LATENCY, $time);

  // Squelch open at or above the level, shut at 3 dB below
  a_open :
  assert property (m_valid && rssi >= open_level |-> m_sq)
  else
    $error(
        "mtk_burst_det: squelch shut at RSSI %0d, level %0d at %0t",
        $sampled(
            rssi
        ),
        $sampled(
            level_out
        ),
        $time
    );

  a_shut :
  assert property (m_valid && rssi <= close_level |-> !m_sq)
  else
    $error(
        "mtk_burst_det: squelch open at RSSI %0d, level %0d at %0t",
        $sampled(
            rssi
        ),
        $sampled(
            level_out
        ),
        $time
    );

  // In between, the state of the channel's previous sample, shut after a clear
  reg [NUM_CHANNELS-1:0] known_reg;
  reg [NUM_CHANNELS-1:0] state_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      known_reg <= {NUM_CHANNELS{1'b0}};
    end else if (m_valid) begin
      known_reg[channel_out] <= 1'b1;
      state_reg[channel_out] <= m_sq;
    end
  end

  wire previous_sq = !clear_out && state_reg[channel_out];

  a_hysteresis :
  assert property (m_valid && (known_reg[channel_out] || clear_out) && rssi > close_level &&
                   rssi < open_level |-> m_sq == previous_sq)
  else $error("mtk_burst_det: squelch changed inside the hysteresis at %0t", $time);

  // A moves towards the sample's gain and never past it, and takes it on a
  // restart, when B is zero or the gain drops more than GAIN_JUMP below A. A
  // row that B left empty may hold no A at all, as after a clear.
  wire signed [GAIN_AVG_W:0] old_gain = $signed(gain_avg);
  wire signed [GAIN_AVG_W:0] target_gain = $signed(gain_target);
  wire signed [GAIN_AVG_W:0] new_gain = $signed(gain_next);
  wire signed [GAIN_AVG_W:0] gain_distance = target_gain - old_gain;
  wire gain_jump = (GAIN_JUMP != 0) && (gain_distance > GAIN_JUMP);

  a_gain_between :
  assert property (gain_update && !avg_empty |=> (new_gain >= old_gain && new_gain <= target_gain) ||
                   (new_gain <= old_gain && new_gain >= target_gain))
  else
    $error(
        "mtk_burst_det: gain average %0d outside %0d to %0d at %0t",
        new_gain,
        old_gain,
        target_gain,
        $time
    );

  a_gain_restart :
  assert property (gain_update && (avg_empty || gain_jump) |=> new_gain == target_gain)
  else
    $error(
        "mtk_burst_det: gain average %0d not restarted to %0d at %0t", new_gain, target_gain, $time
    );

  // Row written back within the slot
  a_write_back :
  assert property (bank_rd_en |-> ##WRITE_DELAY bank_wr_en)
  else $error("mtk_burst_det: row not written back at %0t", $time);

  a_no_stray_write :
  assert property (bank_wr_en |-> $past(bank_rd_en, WRITE_DELAY))
  else $error("mtk_burst_det: write without a read at %0t", $time);

endmodule

bind mtk_burst_det mtk_burst_det_checker #(
    .NUM_CHANNELS(NUM_CHANNELS),
    .LATENCY     (LATENCY),
    .LAG_DELAY   (LAG_STAGE),
    .BAND_DELAY  (BAND_STAGE),
    .BAND        (BAND),
    .WRITE_DELAY (WRITE_STAGE),
    .GAIN_AVG_W  (GAIN_AVG_W),
    .GAIN_JUMP   (GAIN_JUMP),
    .TAG_W       (TAG_W)
) u_burst_det_checker (
    .clk          (clk),
    .rst_n        (rst_n),
    .s_valid      (s_valid),
    .s_tag        (s_tag),
    .s_side       (s_side),
    .s_lag_valid  (s_lag_valid),
    .s_lag0       (s_lag0),
    .s_burst_valid(s_burst_valid),
    .s_burst      (s_burst),
    .m_valid      (m_valid),
    .m_sq         (m_sq),
    .sq_rssi      (rssi_reg),
    .bank_rd_en   (s_valid),
    .bank_wr_en   (stage[WRITE_STAGE]),
    .gain_update  (stage[2]),
    .avg_empty    (avg_empty),
    .gain_avg     (gain_avg_reg),
    .gain_target  (gain_restart),
    .gain_next    (gain_avg_next_reg)
);
