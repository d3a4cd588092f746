// ============================================================================
// tb_fll_timing_pullin.sv : carrier estimate and FLL through the derotator
// ============================================================================
`include "mtk_defs.vh"

module tb_fll_timing_pullin #(
    parameter NUM_CHANNELS = 4
);

  // ==========================================================================
  // Settings
  // ==========================================================================
  localparam MAX_ACTIVE = 4;
  localparam MAX_BEATS = 1024;
  localparam SPS = 4;
  localparam PREAMBLE = 32;

  // The estimator is busy up to sample EST_AT, which carries the estimate,
  // and SETTLE covers the EST_SETTLE samples after it. The word holds zero
  // until the estimate arrives three samples later and then holds the
  // estimate exactly through SETTLE. The FLL then removes about 1/840 of the
  // residual per sample on random data, so on a clean input the mean
  // residual over the last FINAL_SYMS symbols is between FINAL_LOW and
  // FINAL_HIGH of the residual left by the estimate. With noise the rms
  // error from the end of SETTLE on is at most NOISY_RMS_BOUND header units.
  localparam EST_AT = 40;
  localparam EST_SETTLE = `MTK_EST_SETTLE_9K6;
  localparam HISTORY_DELAY = 3;
  localparam FINAL_SYMS = 40;
  localparam real FINAL_LOW = -0.1;
  localparam real FINAL_HIGH = 0.6;
  localparam real NOISY_RMS_BOUND = 600.0;

  string  path;
  integer seed;
  integer noisy;
  integer active;
  integer beats;
  integer target       [          MAX_ACTIVE];
  integer estimate     [          MAX_ACTIVE];
  integer beat_ch      [MAX_ACTIVE*MAX_BEATS];
  integer beat_i       [MAX_ACTIVE*MAX_BEATS];
  integer beat_q       [MAX_ACTIVE*MAX_BEATS];
  integer freq_seen    [          MAX_ACTIVE] [MAX_BEATS];

  // ==========================================================================
  // Clock, reset and chain
  // ==========================================================================
  reg     clk = 1'b0;
  reg     rst_n = 1'b0;
  always #5 clk = ~clk;

  reg                    s_valid = 1'b0;
  reg  [ `MTK_TAG_W-1:0] s_tag = '0;
  reg  [`MTK_SIDE_W-1:0] s_side = '0;
  reg  [ `MTK_AGC_W-1:0] s_i = '0;
  reg  [ `MTK_AGC_W-1:0] s_q = '0;
  wire                   fll_rd_en;
  wire [  `MTK_CH_W-1:0] fll_rd_channel;
  wire [`MTK_FLLH_W-1:0] fll_rd_data;
  wire                   r_valid;
  wire [ `MTK_TAG_W-1:0] r_tag;
  wire [`MTK_SIDE_W-1:0] r_side;
  wire [ `MTK_ROT_W-1:0] r_i;
  wire [ `MTK_ROT_W-1:0] r_q;
  wire                   d_valid;
  wire [ `MTK_TAG_W-1:0] d_tag;
  wire [`MTK_SIDE_W-1:0] d_side;
  wire [`MTK_LINE_W-1:0] d_i;
  wire [`MTK_LINE_W-1:0] d_q;
  wire                   f_valid;
  wire [ `MTK_TAG_W-1:0] f_tag;
  wire [`MTK_SIDE_W-1:0] f_side;
  wire [`MTK_FILT_W-1:0] f_out          [6];
  wire                   m_valid;
  wire [ `MTK_TAG_W-1:0] m_tag;
  wire [`MTK_SIDE_W-1:0] m_side;
  wire [ `MTK_SYM_W-1:0] m_i;
  wire [ `MTK_SYM_W-1:0] m_q;

  mtk_derotator #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_derotator (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (s_valid),
      .s_tag         (s_tag),
      .s_side        (s_side),
      .s_i           (s_i),
      .s_q           (s_q),
      .fll_rd_en     (fll_rd_en),
      .fll_rd_channel(fll_rd_channel),
      .fll_rd_data   (fll_rd_data),
      .m_valid       (r_valid),
      .m_tag         (r_tag),
      .m_side        (r_side),
      .m_i           (r_i),
      .m_q           (r_q)
  );

  mtk_decimator #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_decimator (
      .clk    (clk),
      .rst_n  (rst_n),
      .s_valid(r_valid),
      .s_tag  (r_tag),
      .s_side (r_side),
      .s_i    (r_i),
      .s_q    (r_q),
      .m_valid(d_valid),
      .m_tag  (d_tag),
      .m_side (d_side),
      .m_i    (d_i),
      .m_q    (d_q)
  );

  mtk_filter_array #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) u_filter_array (
      .clk         (clk),
      .rst_n       (rst_n),
      .s_valid     (d_valid),
      .s_tag       (d_tag),
      .s_side      (d_side),
      .s_i         (d_i),
      .s_q         (d_q),
      .m_valid     (f_valid),
      .m_tag       (f_tag),
      .m_side      (f_side),
      .m_mf_i      (f_out[0]),
      .m_mf_q      (f_out[1]),
      .m_narrow_a_i(f_out[2]),
      .m_narrow_a_q(f_out[3]),
      .m_narrow_b_i(f_out[4]),
      .m_narrow_b_q(f_out[5])
  );

  // Carrier estimator outputs of each filter output's sample
  wire [`MTK_SIDX_W-1:0] f_sidx = f_tag[`MTK_TAG_SIDX];
  wire [`MTK_CH_W-1:0] f_channel = f_tag[`MTK_TAG_CH];
  wire est_valid = (f_sidx == EST_AT);
  wire est_busy = (f_sidx < EST_AT) || (f_sidx > EST_AT && f_sidx <= EST_AT + EST_SETTLE);
  wire est_settle = (f_sidx > EST_AT && f_sidx <= EST_AT + EST_SETTLE);
  wire [`MTK_EST_W-1:0] est_freq = est_valid ? estimate[f_channel] : '0;

  mtk_fll_timing #(
      .NUM_CHANNELS(NUM_CHANNELS)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .s_valid       (f_valid),
      .s_tag         (f_tag),
      .s_side        (f_side),
      .s_mf_i        (f_out[0]),
      .s_mf_q        (f_out[1]),
      .s_narrow_a_i  (f_out[2]),
      .s_narrow_a_q  (f_out[3]),
      .s_narrow_b_i  (f_out[4]),
      .s_narrow_b_q  (f_out[5]),
      .s_sq          (1'b0),
      .s_rssi        ({`MTK_RSSI_W{1'b0}}),
      .s_est_valid   (est_valid),
      .s_est_freq    (est_freq),
      .s_est_theta   ({`MTK_EST_THETA_W{1'b0}}),
      .s_est_busy    (est_busy),
      .s_est_settle  (est_settle),
      .fll_rd_en     (fll_rd_en),
      .fll_rd_channel(fll_rd_channel),
      .fll_rd_data   (fll_rd_data),
      .m_valid       (m_valid),
      .m_tag         (m_tag),
      .m_side        (m_side),
      .m_i           (m_i),
      .m_q           (m_q)
  );

  integer cycle = 0;
  integer errors = 0;

  always @(posedge clk) cycle <= cycle + 1;

  always @(posedge clk) begin
    if (cycle > 2_000_000) $fatal(1, "tb_fll_timing_pullin: watchdog at cycle %0d", cycle);
  end

  // ==========================================================================
  // Frequency word after each beat's correction, header units
  // ==========================================================================
  always @(posedge clk) begin
    integer ch;
    integer n;
    if (r_valid) begin
      ch = r_tag[`MTK_TAG_CH];
      n  = r_tag[`MTK_TAG_SIDX];
      if (ch < active && n < MAX_BEATS) freq_seen[ch][n] = $signed(r_side[`MTK_SIDE_FREQ]);
    end
  end

  // ==========================================================================
  // Sequence and checks
  // ==========================================================================
  initial begin
    integer                  file;
    integer                  ch;
    integer                  k;
    integer                  n;
    integer                  last;
    integer                  error;
    integer                  worst;
    integer                  expected;
    integer                  residual;
    real                     sum;
    real                     final_mean;
    reg     [`MTK_TAG_W-1:0] tag;

    seed = $urandom;
    if (!$value$plusargs("beats=%s", path)) $fatal(1, "no beat file");
    if (!$value$plusargs("noisy=%d", noisy)) noisy = 0;
    file = $fopen(path, "r");
    if (file == 0) $fatal(1, "beat file %s not read", path);
    if ($fscanf(file, "%d", active) != 1 || active > MAX_ACTIVE || active > NUM_CHANNELS)
      $fatal(1, "bad channel count");
    for (ch = 0; ch < active; ch = ch + 1) begin
      if ($fscanf(file, "%d %d", target[ch], estimate[ch]) != 2) $fatal(1, "bad offset line");
      for (n = 0; n < MAX_BEATS; n = n + 1) freq_seen[ch][n] = 0;
    end
    beats = 0;
    while (beats < MAX_ACTIVE * MAX_BEATS && $fscanf(
        file, "%d %d %d", beat_ch[beats], beat_i[beats], beat_q[beats]
    ) == 3)
    beats = beats + 1;
    $fclose(file);
    last = beats / active;
    if (last < SPS * (PREAMBLE + FINAL_SYMS + 8)) $fatal(1, "beat file short");

    repeat (4) @(posedge clk);
    rst_n <= 1'b1;
    @(posedge clk);

    // One beat per 16-clock slot; at 9.6 kbaud a beat is a 4-sps sample
    for (k = 0; k < beats; k = k + 1) begin
      ch = beat_ch[k];
      n = k / active;
      tag = '0;
      tag[`MTK_TAG_CH] = ch;
      tag[`MTK_TAG_IDX] = n;
      tag[`MTK_TAG_SIDX] = n;
      tag[`MTK_TAG_GEN] = 4'd3;
      tag[`MTK_TAG_RATE] = `MTK_RATE_9K6;
      tag[`MTK_TAG_DSTROBE] = 1'b1;
      tag[`MTK_TAG_CLR] = (n == 0);
      s_tag <= tag;
      s_side <= $urandom;
      s_i <= beat_i[k];
      s_q <= beat_q[k];
      s_valid <= 1'b1;
      @(posedge clk);
      s_valid <= 1'b0;
      repeat (`MTK_SLOT_CYCLES - 1) @(posedge clk);
    end
    repeat (80) @(posedge clk);

    for (ch = 0; ch < active; ch = ch + 1) begin
      $display(
          "ch %0d: offset %0d, word at symbol 8, 16, 24, 32, 48, 64, last: %0d %0d %0d %0d %0d %0d %0d",
          ch, target[ch], freq_seen[ch][SPS*8], freq_seen[ch][SPS*16], freq_seen[ch][SPS*24],
          freq_seen[ch][SPS*32], freq_seen[ch][SPS*48], freq_seen[ch][SPS*64],
          freq_seen[ch][last-1]);

      // Zero while the estimator is busy, then the estimate through SETTLE
      for (n = 0; n <= EST_AT + HISTORY_DELAY + EST_SETTLE; n = n + 1) begin
        expected = (n < EST_AT + HISTORY_DELAY) ? 0 : (estimate[ch] >>> 4);
        if (freq_seen[ch][n] != expected) begin
          errors = errors + 1;
          $error("seed %0d ch %0d: word %0d at sample %0d, expected %0d", seed, ch,
                 freq_seen[ch][n], n, expected);
          break;
        end
      end

      // Residual left by the estimate, then tracked by the FLL
      residual = (estimate[ch] >>> 4) - target[ch];
      worst = 0;
      sum = 0.0;
      for (n = EST_AT + HISTORY_DELAY + EST_SETTLE; n < last; n = n + 1) begin
        error = freq_seen[ch][n] - target[ch];
        sum   = sum + error * error;
      end
      sum = $sqrt(sum / (last - EST_AT - HISTORY_DELAY - EST_SETTLE));
      final_mean = 0.0;
      for (n = last - SPS * FINAL_SYMS; n < last; n = n + 1)
      final_mean = final_mean + (freq_seen[ch][n] - target[ch]);
      final_mean = final_mean / (SPS * FINAL_SYMS);
      $display("ch %0d: residual %0d after the estimate, %0.1f at the end, rms %0.1f", ch,
               residual, final_mean, sum);
      if (noisy ? sum > NOISY_RMS_BOUND : (final_mean / residual > FINAL_HIGH ||
                                           final_mean / residual < FINAL_LOW)) begin
        errors = errors + 1;
        $error("seed %0d ch %0d: residual %0.1f at the end of %0d", seed, ch, final_mean, residual);
      end
    end
    if (errors != 0) $fatal(1, "tb_fll_timing_pullin: %0d errors", errors);
    $display("TEST PASSED");
    $finish;
  end

endmodule
